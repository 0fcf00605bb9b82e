// Random stimulus for the arbiter property harness

module rdc_rr_arb_fv_tb;

  localparam int CYCLES = 4000;

  logic       clk;
  logic       rst_n;
  logic [3:0] req4;
  logic       adv4;
  logic [4:0] req5;
  logic       adv5;

  rdc_rr_arb_fv #(
      .N(4)
  ) u_fv4 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req4),
      .i_advance(adv4)
  );

  rdc_rr_arb_fv #(
      .N                    (5),
      .ADVANCE_ONLY_ON_GRANT(1'b1)
  ) u_fv5 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req5),
      .i_advance(adv5)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Hold each request until it is taken, then drop it now and then
  initial begin
    rst_n = 1'b0;
    req4  = '0;
    adv4  = 1'b0;
    req5  = '0;
    adv5  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      for (int i = 0; i < 4; i++) begin
        if (!req4[i] || (u_fv4.grant[i] && adv4)) begin
          req4[i] = ($urandom_range(3) != 0);
        end
      end
      for (int i = 0; i < 5; i++) begin
        if (!req5[i] || (u_fv5.grant[i] && adv5)) begin
          req5[i] = ($urandom_range(2) == 0);
        end
      end
      adv4 = ($urandom_range(3) != 0);
      #1;
      adv5 = (|req5) && ($urandom_range(1) == 0);
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
      end
    end
    $display("PASS rdc_rr_arb_fv_tb: %0d cycles", CYCLES);
    $finish;
  end

endmodule

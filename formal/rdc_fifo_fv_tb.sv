// Random stimulus for the FIFO property harness

module rdc_fifo_fv_tb;

  localparam int CYCLES = 4000;

  logic       clk;
  logic       rst_n;
  logic       push4;
  logic [3:0] data4;
  logic       pop4;
  logic       push3;
  logic [3:0] data3;
  logic       pop3;
  logic [2:0] watch4;
  logic [2:0] watch3;

  rdc_fifo_fv #(
      .DEPTH(4)
  ) u_fv4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push4),
      .i_data (data4),
      .i_pop  (pop4),
      .i_watch(watch4)
  );

  rdc_fifo_fv #(
      .DEPTH(3)
  ) u_fv3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push3),
      .i_data (data3),
      .i_pop  (pop3),
      .i_watch(watch3)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Push and pop at random within the contract
  initial begin
    rst_n  = 1'b0;
    push4  = 1'b0;
    pop4   = 1'b0;
    push3  = 1'b0;
    pop3   = 1'b0;
    data4  = '0;
    data3  = '0;
    watch4 = 3'($urandom);
    watch3 = 3'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      pop4  = !u_fv4.empty && ($urandom_range(2) != 0);
      push4 = (!u_fv4.full || pop4) && ($urandom_range(2) != 0);
      data4 = 4'($urandom);
      pop3  = !u_fv3.empty && ($urandom_range(1) == 0);
      push3 = (!u_fv3.full || pop3) && ($urandom_range(2) != 0);
      data3 = 4'($urandom);
    end
    $display("PASS rdc_fifo_fv_tb: %0d cycles", CYCLES);
    $finish;
  end

endmodule

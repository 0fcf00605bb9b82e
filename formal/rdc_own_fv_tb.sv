// Random stimulus for the ownership unit property harness

module rdc_own_fv_tb;

  import rdc_pkg::*;

  localparam int CYCLES = 8000;
  localparam int REGION_LSB = 21 - LINE_OFFSET_W;

  logic                                       clk;
  logic                                       rst_n;
  logic    [ HDM_BASE_W-1:0]                  hdm_base;
  logic                                       commit;
  bias_e   [    REGIONS-1:0]                  bias_shadow;
  logic    [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_line;
  logic    [LINE_ADDR_W-1:0]                  snp_line;
  logic                                       op_start;
  op_cmd_t                                    op_cmd;
  logic    [  NUM_BANKS-1:0]                  walk_done;
  logic    [  NUM_BANKS-1:0]                  snap_busy;
  logic    [  NUM_BANKS-1:0]                  mshr_match_busy;
  logic    [  NUM_BANKS-1:0]                  wbb_match_busy;
  logic    [  NUM_BANKS-1:0]                  wbb_walk_busy;
  logic                                       dm_wr_err;

  int                                         flips = 0;
  int                                         ranges = 0;
  int                                         empty_ops = 0;
  int                                         longest = 0;
  logic                                       calm;

  rdc_own_fv u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hdm_base       (hdm_base),
      .i_commit         (commit),
      .i_bias_shadow    (bias_shadow),
      .i_bank_line      (bank_line),
      .i_snp_line       (snp_line),
      .i_op_start       (op_start),
      .i_op_cmd         (op_cmd),
      .i_walk_done      (walk_done),
      .i_snap_busy      (snap_busy),
      .i_mshr_match_busy(mshr_match_busy),
      .i_wbb_match_busy (wbb_match_busy),
      .i_wbb_walk_busy  (wbb_walk_busy),
      .i_dm_wr_err      (dm_wr_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count the operations that end
  always @(posedge clk) begin
    if (rst_n && (int'(u_fv.run_r) > longest)) begin
      longest = int'(u_fv.run_r);
    end
    if (rst_n && u_fv.op_done) begin
      flips += int'(u_fv.flip_r);
      ranges += int'((u_fv.op_r == WALK_FLUSH) || (u_fv.op_r == WALK_INVAL));
      empty_ops += int'(u_fv.op_r == WALK_NONE);
    end
  end

  // Pick a line in one of the first four regions, inside the window or not
  function automatic logic [LINE_ADDR_W-1:0] pick_line();
    logic [LINE_ADDR_W-1:0] line;
    line = {$urandom, $urandom};
    line[REGION_LSB+:REGION_W] = REGION_W'($urandom_range(3));
    if ($urandom_range(3) != 0) begin
      line[LINE_ADDR_W-1-:HDM_BASE_W] = hdm_base;
    end
    return line;
  endfunction

  // Commit while idle, start an operation with some commits, and let the banks lag
  initial begin
    rst_n           = 1'b0;
    hdm_base        = HDM_BASE_W'($urandom);
    commit          = 1'b0;
    bias_shadow     = {REGIONS{BIAS_HOST}};
    bank_line       = '0;
    snp_line        = '0;
    op_start        = 1'b0;
    op_cmd          = '0;
    op_cmd.log2     = 6'(ADDR_W);
    walk_done       = '0;
    snap_busy       = '0;
    mshr_match_busy = '0;
    wbb_match_busy  = '0;
    wbb_walk_busy   = '0;
    dm_wr_err       = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 500) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end

      // A start keeps the command and shadow table of the cycle before
      commit   = !u_fv.busy && ($urandom_range(5) == 0);
      op_start = commit && ($urandom_range(1) == 0);
      if (!op_start) begin
        bias_shadow = u_fv.bias_live;
        if ($urandom_range(2) == 0) begin
          bias_shadow[$urandom_range(3)] = bias_e'($urandom_range(1));
        end
        op_cmd.flip = ($urandom_range(1) == 0);
        op_cmd.region = REGION_W'($urandom_range(3));
        op_cmd.target = 1'($urandom);
        op_cmd.base = {$urandom, $urandom};
        op_cmd.log2 = 6'($urandom_range(ADDR_W, LINE_OFFSET_W));
        op_cmd.range_op = 2'($urandom);
      end

      // Let every bank go on for a stretch now and then
      calm = (cycle % 64) < 24;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_line[b]       = pick_line();
        walk_done[b]       = calm || ($urandom_range(3) != 0);
        snap_busy[b]       = !calm && ($urandom_range(3) == 0);
        mshr_match_busy[b] = !calm && ($urandom_range(3) == 0);
        wbb_match_busy[b]  = !calm && ($urandom_range(3) == 0);
        wbb_walk_busy[b]   = !calm && ($urandom_range(3) == 0);
      end
      snp_line  = pick_line();
      dm_wr_err = ($urandom_range(49) == 0);
    end
    $display(
        "rdc_own_fv_tb: %0d flips, %0d range operations, %0d operations with nothing to walk, longest run %0d",
        flips, ranges, empty_ops, longest);
    if ((flips == 0) || (ranges == 0) || (empty_ops == 0) || (longest < 8)) begin
      $display("FAIL rdc_own_fv_tb: an operation kind never ended");
    end else begin
      $display("PASS rdc_own_fv_tb: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule

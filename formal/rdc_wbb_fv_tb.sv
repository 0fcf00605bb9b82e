// Random stimulus for the writeback buffer property harness

module rdc_wbb_fv_tb;

  import rdc_pkg::*;

  localparam int CYCLES = 6000;
  localparam int LINES = 8;

  logic                        clk;
  logic                        rst_n;
  logic      [BANK_LINE_W-1:0] cam_line;
  logic                        snp_op_valid;
  logic                        snp_op_ready;
  logic      [BANK_LINE_W-1:0] snp_op_line;
  logic                        vict_valid;
  vict_t                       vict;
  logic                        vict_data_valid;
  logic      [      WBB_W-1:0] vict_data_idx;
  logic      [     DATA_W-1:0] vict_data;
  logic                        snp_valid;
  snp_op_e                     snp_op;
  logic                        ev_take;
  logic                        ev_done;
  logic                        dm_wr_ready;
  logic                        dm_b_valid;
  logic      [      WBB_W-1:0] dm_b_idx;
  logic                        dm_b_err;
  walk_ctl_t                   walk;
  logic      [            2:0] walk_quota;
  logic      [            8:0] watch_bit;

  int                          takes = 0;
  int                          writes = 0;
  int                          snoops = 0;
  int                          frees = 0;
  int                          drops = 0;

  rdc_wbb_fv u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cam_line       (cam_line),
      .i_snp_op_valid   (snp_op_valid),
      .i_snp_op_ready   (snp_op_ready),
      .i_snp_op_line    (snp_op_line),
      .i_vict_valid     (vict_valid),
      .i_vict           (vict),
      .i_vict_data_valid(vict_data_valid),
      .i_vict_data_idx  (vict_data_idx),
      .i_vict_data      (vict_data),
      .i_snp_valid      (snp_valid),
      .i_snp_op         (snp_op),
      .i_ev_take        (ev_take),
      .i_ev_done        (ev_done),
      .i_dm_wr_ready    (dm_wr_ready),
      .i_dm_b_valid     (dm_b_valid),
      .i_dm_b_idx       (dm_b_idx),
      .i_dm_b_err       (dm_b_err),
      .i_walk           (walk),
      .i_walk_quota     (walk_quota),
      .i_watch_bit      (watch_bit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count the events seen
  always @(posedge clk) begin
    if (rst_n) begin
      takes += int'(ev_take);
      writes += int'(dm_b_valid);
      snoops += int'(snp_valid);
      frees += int'(u_fv.wake_any);
      drops += int'(u_fv.dm_wr_err);
    end
  end

  // Pick a line that no live entry holds
  function automatic logic [BANK_LINE_W-1:0] new_line();
    logic [BANK_LINE_W-1:0] line;
    logic                   clash;
    do begin
      line  = BANK_LINE_W'($urandom_range(LINES - 1));
      clash = 1'b0;
      for (int i = 0; i < WBBS; i++) begin
        clash |= u_fv.live_r[i] && (u_fv.line_r[i] == line);
      end
    end while (clash);
    return line;
  endfunction

  // Drive the bank side, the host request stage and device memory within the contract
  initial begin
    rst_n           = 1'b0;
    cam_line        = '0;
    snp_op_valid    = 1'b0;
    snp_op_ready    = 1'b0;
    snp_op_line     = '0;
    vict_valid      = 1'b0;
    vict            = '0;
    vict_data_valid = 1'b0;
    vict_data_idx   = '0;
    vict_data       = '0;
    snp_valid       = 1'b0;
    snp_op          = SNP_INV;
    ev_take         = 1'b0;
    ev_done         = 1'b0;
    dm_wr_ready     = 1'b0;
    dm_b_valid      = 1'b0;
    dm_b_idx        = '0;
    dm_b_err        = 1'b0;
    walk            = '0;
    walk_quota      = 3'd4;
    watch_bit       = 9'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int pick;
      @(negedge clk);

      // Snoop entering the pipeline, its lookup and its action
      snp_op_valid = ($urandom_range(3) == 0);
      snp_op_ready = ($urandom_range(3) != 0);
      snp_op_line = BANK_LINE_W'($urandom_range(LINES - 1));
      cam_line = u_fv.snp_c2_r ? u_fv.snp_c2_line_r : BANK_LINE_W'($urandom_range(LINES - 1));
      snp_valid    = u_fv.snp_c3_r && u_fv.snp_c3_cam_r.hit && !u_fv.snp_c3_cam_r.presented
                     && (u_fv.snp_c3_cam_r.kind != VICT_DM_WRITE)
                     && (u_fv.data_ok_r[u_fv.snp_c3_cam_r.idx]
                         || (u_fv.snp_c3_cam_r.kind == VICT_CLEAN_EVICT))
                     && ($urandom_range(3) != 0);
      snp_op = snp_op_e'($urandom_range(2));

      // Victim into a free entry
      vict_valid = 1'b0;
      pick = $urandom_range(WBBS - 1);
      if (!u_fv.live_r[pick] && ($urandom_range(2) == 0)) begin
        vict_valid = 1'b1;
        vict.idx   = WBB_W'(pick);
        vict.line  = new_line();
        vict.kind  = vict_kind_e'($urandom_range(2));
        vict.walk  = 1'b0;
      end

      // Victim data for a live entry that waits for it
      pick = $urandom_range(WBBS - 1);
      vict_data_idx = WBB_W'(pick);
      vict_data = {16{$urandom}};
      vict_data_valid = u_fv.live_r[pick] && !u_fv.data_ok_r[pick]
                        && (u_fv.kind_r[pick] != VICT_CLEAN_EVICT)
                        && !(snp_valid && (u_fv.snp_c3_cam_r.idx == WBB_W'(pick)))
                        && ($urandom_range(1) == 0);

      // Device-memory write channel
      dm_wr_ready = ($urandom_range(1) == 0);
      pick = $urandom_range(WBBS - 1);
      dm_b_idx = WBB_W'(pick);
      dm_b_valid = u_fv.dm_out_r[pick] && ($urandom_range(2) == 0);
      dm_b_err = ($urandom_range(1) == 0);

      // Host request stage: one evict at a time, none of a snooped line
      ev_done = u_fv.ev_out_r && ($urandom_range(2) == 0);
      #1;
      ev_take = u_fv.ev_valid && (!u_fv.ev_out_r || ev_done) && !u_fv.ev_line_snooped
                && ($urandom_range(1) == 0);
    end
    $display(
        "rdc_wbb_fv_tb: %0d evicts, %0d write responses, %0d snoop actions, %0d frees, %0d drops",
        takes, writes, snoops, frees, drops);
    if ((takes == 0) || (writes == 0) || (snoops == 0) || (drops == 0)) begin
      $display("FAIL rdc_wbb_fv_tb: an event kind never occurred");
    end else begin
      $display("PASS rdc_wbb_fv_tb: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule

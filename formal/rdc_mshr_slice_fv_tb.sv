// Random stimulus for the miss tracker slice property harness

module rdc_mshr_slice_fv_tb;

  import rdc_pkg::*;

  localparam int CYCLES = 20000;
  localparam logic [BANK_LINE_W-1:0] LINE_A = {TAG_W'(1), SET_W'(5)};
  localparam logic [BANK_LINE_W-1:0] LINE_B = {TAG_W'(2), SET_W'(5)};

  logic                        clk;
  logic                        rst_n;
  logic      [BANK_LINE_W-1:0] cam_line;
  logic                        cmd_valid;
  mshr_cmd_t                   cmd;
  logic                        fill_ready;
  logic                        rd_take;
  logic                        ev_take;
  logic                        ev_done;
  logic                        go_valid;
  logic      [     MSHR_W-1:0] go_idx;
  go_kind_e                    go_kind;
  logic                        data_valid;
  logic      [     MSHR_W-1:0] data_idx;
  logic                        dm_rd_ready;
  logic                        dlv_ready;
  logic                        snp_chk_valid;
  logic      [BANK_LINE_W-1:0] snp_chk_line;
  snp_op_e                     snp_chk_op;
  logic      [            2:0] walk_quota;
  logic      [     PORT_W-1:0] watch_port;
  logic      [     SLOT_W-1:0] watch_slot;
  logic      [     MSHR_W-1:0] watch_idx;

  int                          allocs = 0;
  int                          merges = 0;
  int                          exclusive_fills = 0;
  int                          poisons = 0;
  int                          retries = 0;
  int                          evicts = 0;
  int                          watched = 0;
  int                          end_wait_max = 0;
  int                          dlv_wait_max = 0;
  logic                        eager = 1'b0;

  rdc_mshr_slice_fv #(
      .LIVE_MAX(3)
  ) u_fv (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cam_line     (cam_line),
      .i_cmd_valid    (cmd_valid),
      .i_cmd          (cmd),
      .i_fill_ready   (fill_ready),
      .i_rd_take      (rd_take),
      .i_ev_take      (ev_take),
      .i_ev_done      (ev_done),
      .i_go_valid     (go_valid),
      .i_go_idx       (go_idx),
      .i_go_kind      (go_kind),
      .i_data_valid   (data_valid),
      .i_data_idx     (data_idx),
      .i_dm_rd_ready  (dm_rd_ready),
      .i_dlv_ready    (dlv_ready),
      .i_snp_chk_valid(snp_chk_valid),
      .i_snp_chk_line (snp_chk_line),
      .i_snp_chk_op   (snp_chk_op),
      .i_walk_quota   (walk_quota),
      .i_watch_port   (watch_port),
      .i_watch_slot   (watch_slot),
      .i_watch_idx    (watch_idx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count the events seen
  always @(posedge clk) begin
    if (rst_n) begin
      allocs += int'(u_fv.cmd_alloc);
      merges += int'(u_fv.cmd_merge);
      exclusive_fills += int'(u_fv.fill_fire && u_fv.fill_em);
      poisons += int'(snp_chk_valid && (snp_chk_op == SNP_INV) && (u_fv.snp_outstanding != '0));
      retries += int'(go_valid && (go_kind == GO_RETRY));
      evicts += int'(ev_take);
      watched += int'(u_fv.dlv_watch);
      if ((int'(u_fv.end_wait_r) > end_wait_max) && (u_fv.kind_r[u_fv.watch_idx_r] != GO_RETRY)) begin
        end_wait_max = int'(u_fv.end_wait_r);
      end
      if (int'(u_fv.dlv_wait_r) > dlv_wait_max) begin
        dlv_wait_max = int'(u_fv.dlv_wait_r);
      end
    end
  end

  function automatic logic [BANK_LINE_W-1:0] any_line();
    return ($urandom_range(1) == 0) ? LINE_A : LINE_B;
  endfunction

  // Pick a GO kind the request accepts, GO-Retry now and then
  function automatic go_kind_e pick_kind(input logic write);
    if ($urandom_range(7) == 0) begin
      return GO_RETRY;
    end
    if (write) begin
      return ($urandom_range(1) == 0) ? GO_E : GO_M;
    end
    return ($urandom_range(1) == 0) ? GO_S : GO_E;
  endfunction

  function automatic logic watch_match();
    return (cmd.port == watch_port) && (cmd.slot == watch_slot);
  endfunction

  // Build an allocation or a merge; the harness decides whether it is legal
  task automatic pick_cmd();
    cmd       = '0;
    cmd.port  = PORT_W'($urandom_range(1));
    cmd.slot  = SLOT_W'($urandom_range(3));
    cmd_valid = 1'b0;
    if (u_fv.offer_r && ($urandom_range(2) == 0)) begin
      cmd.op    = MCMD_ALLOC;
      cmd.idx   = u_fv.offer_idx_r;
      cmd.line  = any_line();
      cmd.way   = WAY_W'($urandom_range(15));
      cmd.write = ($urandom_range(3) == 0);
      cmd.strb  = cmd.write ? (($urandom_range(1) == 0) ? '1 : STRB_W'($urandom)) : '0;
      cmd.rd_op = !cmd.write ? REQ_RD_SHARED : (&cmd.strb) ? REQ_RD_OWN_NODATA : REQ_RD_OWN;
      #1;
      cmd_valid = u_fv.alloc_ok && !(watch_match() && u_fv.watch_out_r);
    end
    if (!cmd_valid && u_fv.cam_r.hit && ($urandom_range(1) == 0)) begin
      cmd.op = MCMD_MERGE;
      cmd.idx = u_fv.cam_r.idx;
      cmd.line = u_fv.cam_line_r;
      cmd.write = 1'b0;
      cmd.strb = '0;
      cmd.rd_op = REQ_RD_SHARED;
      #1;
      cmd_valid = u_fv.merge_ok && !(watch_match() && u_fv.watch_out_r);
    end
  endtask

  // Drive the tag pipeline, the host, the snoop checks and the lanes within the contract
  initial begin
    rst_n         = 1'b0;
    cam_line      = LINE_A;
    cmd_valid     = 1'b0;
    cmd           = '0;
    fill_ready    = 1'b0;
    rd_take       = 1'b0;
    ev_take       = 1'b0;
    ev_done       = 1'b0;
    go_valid      = 1'b0;
    go_idx        = '0;
    go_kind       = GO_S;
    data_valid    = 1'b0;
    data_idx      = '0;
    dm_rd_ready   = 1'b0;
    dlv_ready     = 1'b0;
    snp_chk_valid = 1'b0;
    snp_chk_line  = LINE_A;
    snp_chk_op    = SNP_INV;
    walk_quota    = 3'd4;
    watch_port    = PORT_W'($urandom_range(1));
    watch_slot    = SLOT_W'($urandom_range(3));
    watch_idx     = MSHR_W'($urandom_range(3));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int pick;
      @(negedge clk);

      if ((cycle % 5000) == 0) begin
        $display("rdc_mshr_slice_fv_tb: cycle %0d, %0d allocations, %0d watched deliveries", cycle,
                 allocs, watched);
      end

      // Reset once in mid-run
      rst_n = (cycle != CYCLES / 2) && (cycle != CYCLES / 2 + 1);

      // Neighbours ready most of the time, and in every cycle of an eager stretch
      if ((cycle % 200) == 0) begin
        eager = ($urandom_range(1) == 0);
      end
      fill_ready    = eager || ($urandom_range(3) != 0);
      dlv_ready     = eager || ($urandom_range(3) != 0);
      dm_rd_ready   = eager || ($urandom_range(1) == 0);
      cam_line      = any_line();

      // Snoop check of the line shown in the cycle before
      snp_chk_op    = snp_op_e'($urandom_range(2));
      snp_chk_valid = u_fv.snp_ok && ($urandom_range(eager ? 30 : 5) == 0);
      snp_chk_line  = any_line();

      // Host GO and data
      pick          = $urandom_range(MSHRS - 1);
      go_idx        = MSHR_W'(pick);
      go_kind       = pick_kind(u_fv.write_r[pick]);
      go_valid      = u_fv.go_ok[pick] && ($urandom_range(1) == 0);
      pick          = $urandom_range(MSHRS - 1);
      data_idx      = MSHR_W'(pick);
      data_valid    = u_fv.data_ok[pick] && ($urandom_range(1) == 0);

      // Tag pipeline command
      pick_cmd();

      // Host request lanes
      ev_done = u_fv.ev_out_r && (eager || ($urandom_range(1) == 0));
      #1;
      rd_take = u_fv.rd_take_ok && (eager || ($urandom_range(3) != 0));
      ev_take = u_fv.ev_valid && u_fv.ev_take_ok && (eager || ($urandom_range(1) == 0));
    end
    $display(
        "rdc_mshr_slice_fv_tb: longest wait %0d cycles for an ended attempt, %0d for a due read",
        end_wait_max, dlv_wait_max);
    $display(
        "rdc_mshr_slice_fv_tb: %0d allocations, %0d merges, %0d E or M fills, %0d poisons, %0d retries, %0d evicts, %0d watched deliveries",
        allocs, merges, exclusive_fills, poisons, retries, evicts, watched);
    if ((allocs == 0) || (merges == 0) || (exclusive_fills == 0) || (poisons == 0)
        || (retries == 0) || (evicts == 0) || (watched == 0)) begin
      $display("FAIL rdc_mshr_slice_fv_tb: an event kind never occurred");
    end else begin
      $display("PASS rdc_mshr_slice_fv_tb: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule

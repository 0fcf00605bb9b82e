// Snoop engine and writeback buffer unit testbench

module rdc_snoop_tb;
  import rdc_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [DATA_W-1:0] data_t;

  logic                                        clk;
  logic                                        rst_n;
  logic                                        init_done;

  // Snoop channels
  logic                                        snp_valid;
  logic                                        snp_ready;
  logic     [            1:0]                  snp_opcode;
  line_t                                       snp_addr;
  logic     [   SNP_ID_W-1:0]                  snp_id;
  logic                                        rsp_valid;
  logic                                        rsp_ready;
  logic     [            1:0]                  rsp_opcode;
  logic     [   SNP_ID_W-1:0]                  rsp_id;
  data_t                                       rsp_data;

  // Engine to banks
  line_t                                       bias_line;
  bias_e                                       bias;
  logic     [  NUM_BANKS-1:0]                  chk_valid;
  logic     [BANK_LINE_W-1:0]                  chk_line;
  snp_op_e                                     chk_op;
  snp_chk_t [  NUM_BANKS-1:0]                  chk;
  logic     [  NUM_BANKS-1:0]                  op_valid;
  snp_op_t  [  NUM_BANKS-1:0]                  op;
  logic     [  NUM_BANKS-1:0]                  op_ready;
  logic     [  NUM_BANKS-1:0]                  res_valid;
  snp_res_t [  NUM_BANKS-1:0]                  res;
  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] res_data;
  logic     [  NUM_BANKS-1:0]                  fill_done_valid;
  logic     [  NUM_BANKS-1:0][     MSHR_W-1:0] fill_done_idx;
  wake_t    [  NUM_BANKS-1:0]                  wake;
  logic                                        proto_err;
  logic     [  NUM_BANKS-1:0][      MSHRS-1:0] mshr_wake;
  logic     [     SNOOPS-1:0]                  pend_valid;
  logic     [     SNOOPS-1:0][LINE_ADDR_W-1:0] pend_line;
  logic                                        new_valid;
  logic     [LINE_ADDR_W-1:0]                  new_line;

  // Writeback buffers
  logic     [  NUM_BANKS-1:0][BANK_LINE_W-1:0] cam_line;
  wbb_cam_t [  NUM_BANKS-1:0]                  cam;
  logic     [  NUM_BANKS-1:0]                  free_avail;
  logic     [  NUM_BANKS-1:0][      WBB_W-1:0] free_idx;
  logic     [  NUM_BANKS-1:0]                  vict_valid;
  vict_t    [  NUM_BANKS-1:0]                  vict;
  logic     [  NUM_BANKS-1:0]                  vict_data_valid;
  logic     [  NUM_BANKS-1:0][      WBB_W-1:0] vict_data_idx;
  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] vict_data;
  logic     [  NUM_BANKS-1:0]                  wsnp_valid;
  logic     [  NUM_BANKS-1:0][      WBB_W-1:0] wsnp_idx;
  snp_op_e  [  NUM_BANKS-1:0]                  wsnp_op;
  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] wsnp_data;
  logic     [  NUM_BANKS-1:0]                  ev_valid;
  req_ev_t  [  NUM_BANKS-1:0]                  ev;
  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] ev_data;
  logic     [  NUM_BANKS-1:0]                  ev_take;
  logic     [  NUM_BANKS-1:0]                  ev_done;
  logic     [  NUM_BANKS-1:0]                  dm_valid;
  dm_wr_t   [  NUM_BANKS-1:0]                  dm_wr;
  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] dm_data;
  logic     [  NUM_BANKS-1:0]                  dm_ready;
  logic     [  NUM_BANKS-1:0]                  dm_b_valid;
  logic     [      WBB_W-1:0]                  dm_b_idx;
  logic                                        dm_b_err;
  logic     [  NUM_BANKS-1:0]                  dm_wr_err;
  logic     [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] dm_wr_err_line;

  rdc_snoop u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_done      (init_done),
      .i_snp_valid      (snp_valid),
      .o_snp_ready      (snp_ready),
      .i_snp_opcode     (snp_opcode),
      .i_snp_addr       (snp_addr),
      .i_snp_id         (snp_id),
      .o_snprsp_valid   (rsp_valid),
      .i_snprsp_ready   (rsp_ready),
      .o_snprsp_opcode  (rsp_opcode),
      .o_snprsp_id      (rsp_id),
      .o_snprsp_data    (rsp_data),
      .o_bias_line      (bias_line),
      .i_bias           (bias),
      .o_chk_valid      (chk_valid),
      .o_chk_line       (chk_line),
      .o_chk_op         (chk_op),
      .i_chk            (chk),
      .o_op_valid       (op_valid),
      .o_op             (op),
      .i_op_ready       (op_ready),
      .i_res_valid      (res_valid),
      .i_res            (res),
      .i_res_data       (res_data),
      .i_fill_done_valid(fill_done_valid),
      .i_fill_done_idx  (fill_done_idx),
      .i_wake           (wake),
      .o_pend_valid     (pend_valid),
      .o_pend_line      (pend_line),
      .o_proto_err      (proto_err)
  );

  // The line being accepted, as the top level passes it to the request lanes
  assign new_valid = snp_valid && snp_ready;
  assign new_line  = snp_addr;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cyc;
  int errors;
  int responses;

  function automatic void fail(input string msg);
    $display("FAIL: cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // Line helpers
  function automatic line_t mk_line(input int bank, input int n);
    return {LINE_ADDR_W'(n + 16'h100) << BANK_W} | LINE_ADDR_W'(bank);
  endfunction

  function automatic data_t mk_data(input int n);
    return {16{32'(n) ^ 32'h5a5a0000}};
  endfunction

  // Fake tags, shared by the fake banks
  line_state_e tag_st  [line_t];
  data_t       tag_dt  [line_t];
  bit          dev_line[line_t];

  function automatic line_state_e tag_state(input line_t l);
    return tag_st.exists(l) ? tag_st[l] : LINE_I;
  endfunction

  // Region bias: listed lines are device-bias or in a flipping region
  bias_e region_st[line_t];

  always_comb begin
    if (region_st.exists(bias_line)) begin
      bias = region_st[bias_line];
    end else begin
      bias = dev_line.exists(bias_line) ? BIAS_DEVICE : BIAS_HOST;
    end
  end

  // MSHR check script: an entry answers the next check of its line once; the line comes a cycle
  // ahead of the check
  logic [BANK_LINE_W-1:0] chk_line_q;
  always @(posedge clk) chk_line_q <= chk_line;

  localparam int SCRIPTS = 8;
  logic     scr_used  [SCRIPTS];
  line_t    scr_line  [SCRIPTS];
  snp_chk_t scr_chk   [SCRIPTS];
  int       chk_count;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      chk[b].action = SCHK_LOOKUP;
      chk[b].rsp    = RSP_I;
      chk[b].idx    = '0;
      for (int s = SCRIPTS - 1; s >= 0; s--) begin
        if (scr_used[s] && (scr_line[s][LINE_ADDR_W-1:BANK_W] == chk_line_q)
            && (scr_line[s][BANK_W-1:0] == BANK_W'(b))) begin
          chk[b] = scr_chk[s];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (chk_valid != '0)) begin
      chk_count++;
      if (!init_done) fail("MSHR check during the reset walk");
      for (int s = 0; s < SCRIPTS; s++) begin
        if (scr_used[s] && (scr_line[s][LINE_ADDR_W-1:BANK_W] == chk_line_q) && chk_valid[scr_line[s][BANK_W-1:0]]) begin
          scr_used[s] <= 1'b0;
          break;
        end
      end
    end
  end

  function automatic void script(input line_t l, input snp_chk_e action, input snp_rsp_e rsp,
                                 input int idx);
    for (int s = 0; s < SCRIPTS; s++) begin
      if (!scr_used[s]) begin
        scr_used[s]       = 1'b1;
        scr_line[s]       = l;
        scr_chk[s].action = action;
        scr_chk[s].rsp    = rsp;
        scr_chk[s].idx    = MSHR_W'(idx);
        return;
      end
    end
    fail("check script full");
  endfunction

  // Bank operation log for order checks
  int                       op_issue_cycle [   line_t];
  int                       op_issues;
  int                       ready_pct;

  // Evict lane and device-memory logs
  int                       ev_count       [   line_t];
  req_ev_e                  ev_op          [   line_t];
  data_t                    ev_dt          [   line_t];
  int                       ev_done_cycle  [   line_t];
  int                       dm_count       [   line_t];
  int                       dm_fail_left   [   line_t];
  data_t                    dm_dt          [   line_t];
  int                       dm_err_seen    [   line_t];
  bit                       ev_hold        [NUM_BANKS];
  int                       ev_delay;
  int                       ev_pending_done[NUM_BANKS] [$];
  int                       dm_resp_cycle  [NUM_BANKS] [$];
  int                       dm_resp_idx    [NUM_BANKS] [$];
  bit                       dm_resp_err    [NUM_BANKS] [$];
  logic     [NUM_BANKS-1:0] op_rdy_r;
  logic                     rsp_rdy_r;
  snp_rsp_e                 last_rsp;
  data_t                    last_data;
  bit                       no_expect;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // Writeback buffer
    rdc_wbb #(
        .BANK(BANK_W'(b))
    ) u_wbb (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_cam_line       (cam_line[b]),
        .o_cam            (cam[b]),
        .o_free_avail     (free_avail[b]),
        .o_free_idx       (free_idx[b]),
        .i_snp_op_valid   (op_valid[b]),
        .i_snp_op_ready   (op_ready[b]),
        .i_vict_valid     (vict_valid[b]),
        .i_vict           (vict[b]),
        .i_vict_data_valid(vict_data_valid[b]),
        .i_vict_data_idx  (vict_data_idx[b]),
        .i_vict_data      (vict_data[b]),
        .i_snp_valid      (wsnp_valid[b]),
        .i_snp_idx        (wsnp_idx[b]),
        .i_snp_op         (wsnp_op[b]),
        .o_snp_data       (wsnp_data[b]),
        .o_ev_valid       (ev_valid[b]),
        .o_ev             (ev[b]),
        .o_ev_data        (ev_data[b]),
        .i_ev_take        (ev_take[b]),
        .i_ev_done        (ev_done[b]),
        .o_dm_wr_valid    (dm_valid[b]),
        .o_dm_wr          (dm_wr[b]),
        .o_dm_wr_data     (dm_data[b]),
        .i_dm_wr_ready    (dm_ready[b]),
        .i_dm_b_valid     (dm_b_valid[b]),
        .i_dm_b_idx       (dm_b_idx),
        .i_dm_b_err       (dm_b_err),
        .o_wake_wbb_any   (wake[b].wbb_any),
        .o_wake_wbb       (wake[b].wbb),
        .o_dm_wr_err      (dm_wr_err[b]),
        .o_dm_wr_err_line (dm_wr_err_line[b]),
        .i_walk           ('0),
        .i_walk_quota     (3'd2),
        .o_walk_avail     (),
        .o_match_busy     (),
        .o_walk_busy      ()
    );

    assign wake[b].mshr_grant = 1'b0;
    assign wake[b].mshr     = mshr_wake[b];

    // Fake tag pipeline: C1 accept, C2 lookups, C3 decide and act, C5 result
    logic     c2_valid;
    snp_op_t  c2_op;
    logic     c3_valid;
    snp_op_t  c3_op;
    wbb_cam_t c3_cam;
    logic     c4_valid;
    snp_res_t c4_res;
    logic     c4_from_wbb;
    data_t    c4_data;
    logic     c5_valid;
    snp_res_t c5_res;
    data_t    c5_data;

    assign op_ready[b] = op_rdy_r[b];
    always @(posedge clk) op_rdy_r[b] <= ($urandom_range(99, 0) < ready_pct);
    assign cam_line[b]   = c2_op.line[LINE_ADDR_W-1:BANK_W];
    assign wsnp_valid[b] = c3_valid && c3_cam.hit && !c3_cam.presented;
    assign wsnp_idx[b]   = c3_cam.idx;
    assign wsnp_op[b]    = c3_op.op;
    assign res_valid[b]  = c5_valid;
    assign res[b]        = c5_res;
    assign res_data[b]   = c5_data;

    always @(posedge clk) begin
      if (!rst_n) begin
        c2_valid <= 1'b0;
        c3_valid <= 1'b0;
        c4_valid <= 1'b0;
        c5_valid <= 1'b0;
        c2_op    <= '0;
      end else begin
        c2_valid <= op_valid[b] && op_ready[b];
        if (op_valid[b] && op_ready[b]) begin
          c2_op <= op[b];
          op_issues++;
          if (!op_issue_cycle.exists(op[b].line)) op_issue_cycle[op[b].line] = cyc;
          if (line_bank(op[b].line) != BANK_W'(b)) fail("bank operation in the wrong bank");
        end
        c3_valid       <= c2_valid;
        c3_op          <= c2_op;
        c3_cam         <= cam[b];

        // Decide from the writeback buffer, else from the tags
        c4_valid       <= c3_valid;
        c4_res.tracker <= c3_op.tracker;
        c4_res.retry   <= 1'b0;
        c4_from_wbb    <= 1'b0;
        if (c3_valid) begin
          line_state_e st;
          st = tag_state(c3_op.line);
          if (c3_cam.hit) begin
            c4_res.retry <= c3_cam.presented;
            c4_from_wbb  <= (c3_cam.kind == VICT_DIRTY_EVICT);
            if (c3_cam.kind == VICT_DIRTY_EVICT) c4_res.rsp <= RSP_FWD_M;
            else if (c3_op.op == SNP_INV) c4_res.rsp <= RSP_I;
            else c4_res.rsp <= RSP_S;
          end else begin
            c4_data <= tag_dt.exists(c3_op.line) ? tag_dt[c3_op.line] : '0;
            unique case (st)
              LINE_I:  c4_res.rsp <= RSP_I;
              LINE_S:  c4_res.rsp <= (c3_op.op == SNP_INV) ? RSP_I : RSP_S;
              LINE_E:  c4_res.rsp <= (c3_op.op == SNP_INV) ? RSP_I : RSP_S;
              default: c4_res.rsp <= RSP_FWD_M;
            endcase
            if (c3_op.op == SNP_INV) tag_st[c3_op.line] = LINE_I;
            else if (c3_op.op == SNP_DATA && st != LINE_I) tag_st[c3_op.line] = LINE_S;
            else if (c3_op.op == SNP_CUR && st == LINE_M) tag_st[c3_op.line] = LINE_E;
          end
        end

        c5_valid <= c4_valid;
        c5_res   <= c4_res;
        c5_data  <= c4_from_wbb ? wsnp_data[b] : c4_data;
      end
    end

    // Host evict lane: take when not held and, as the host request lanes do,
    // never for a line with a snoop pending or being accepted; done later
    assign ev_take[b] = ev_valid[b] && !ev_hold[b] && !lane_blocked(ev[b].line);
    always @(posedge clk) begin
      ev_done[b] <= 1'b0;
      if (!rst_n) begin
        ev_pending_done[b].delete();
      end else begin
        if (ev_valid[b] && ev_take[b]) begin
          line_t l;
          l = ev[b].line;
          ev_count[l] = ev_count.exists(l) ? ev_count[l] + 1 : 1;
          ev_op[l] = ev[b].op;
          ev_dt[l] = ev_data[b];
          ev_pending_done[b].push_back(cyc + ev_delay);
        end
        if (ev_pending_done[b].size() > 0 && ev_pending_done[b][0] <= cyc) begin
          void'(ev_pending_done[b].pop_front());
          ev_done[b] <= 1'b1;
        end
      end
    end

    // Device-memory writes: always ready, response some cycles later
    assign dm_ready[b] = 1'b1;
    always @(posedge clk) begin
      if (!rst_n) begin
        dm_resp_cycle[b].delete();
        dm_resp_idx[b].delete();
        dm_resp_err[b].delete();
      end else if (dm_valid[b] && dm_ready[b]) begin
        line_t l;
        bit err;
        l = dm_wr[b].line;
        dm_count[l] = dm_count.exists(l) ? dm_count[l] + 1 : 1;
        dm_dt[l] = dm_data[b];
        err = dm_fail_left.exists(l) && dm_fail_left[l] > 0;
        if (err) dm_fail_left[l]--;
        dm_resp_cycle[b].push_back(cyc + 6);
        dm_resp_idx[b].push_back(int'(dm_wr[b].idx));
        dm_resp_err[b].push_back(err);
      end
      if (rst_n && dm_wr_err[b]) begin
        dm_err_seen[dm_wr_err_line[b]] = 1;
      end
    end
  end

  // One device-memory response per cycle over all banks
  always @(posedge clk) begin
    dm_b_valid <= '0;
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (dm_resp_cycle[b].size() > 0 && dm_resp_cycle[b][0] <= cyc) begin
          dm_b_valid[b] <= 1'b1;
          dm_b_idx      <= WBB_W'(dm_resp_idx[b].pop_front());
          dm_b_err      <= dm_resp_err[b].pop_front();
          void'(dm_resp_cycle[b].pop_front());
          break;
        end
      end
    end
  end

  // Response monitor: responses must match the expected list in order
  typedef struct {
    logic [SNP_ID_W-1:0] id;
    snp_rsp_e            rsp;
    bit                  check_data;
    data_t               data;
  } exp_s;

  exp_s  exp_q [$];
  int    rsp_cycle [int];
  int    rsp_pct;
  int    proto_errs;

  assign rsp_ready = rsp_rdy_r;
  always @(posedge clk) rsp_rdy_r <= ($urandom_range(99, 0) < rsp_pct);

  always @(posedge clk) begin
    if (rst_n && proto_err) proto_errs++;
    if (rst_n && rsp_valid && rsp_ready) begin
      responses++;
      rsp_cycle[int'(rsp_id)] = cyc;
      if (no_expect) begin
      end else if (exp_q.size() == 0) begin
        fail($sformatf("unexpected response id %0d", rsp_id));
      end else begin
        exp_s e;
        e = exp_q.pop_front();
        if (rsp_id != e.id) begin
          fail($sformatf("response id %0d, expected %0d", rsp_id, e.id));
        end
        if (rsp_opcode != 2'(e.rsp)) begin
          fail($sformatf("response to id %0d is %0d, expected %0d", rsp_id, rsp_opcode, e.rsp));
        end
        if (e.check_data && (rsp_data != e.data)) begin
          fail($sformatf("response data of id %0d wrong", rsp_id));
        end
      end
    end
  end

  function automatic void expect_rsp(input int id, input snp_rsp_e rsp, input bit check_data,
                                     input data_t data);
    exp_s e;
    e.id         = SNP_ID_W'(id);
    e.rsp        = rsp;
    e.check_data = check_data;
    e.data       = data;
    exp_q.push_back(e);
  endfunction

  // Tasks drive just after a clock edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  // Host snoop driver
  task automatic send_snoop(input snp_op_e opc, input line_t l, input int id);
    snp_valid  = 1'b1;
    snp_opcode = 2'(opc);
    snp_addr   = l;
    snp_id     = SNP_ID_W'(id);
    forever begin
      @(posedge clk);
      if (snp_ready) break;
    end
    #1 snp_valid = 1'b0;
  endtask

  // Victim hand-over as a tag bank does it: allocation in C3, data in C5
  task automatic put_victim(input int b, input line_t l, input vict_kind_e kind, input data_t d,
                            output int idx);
    while (!free_avail[b]) tick();
    idx           = int'(free_idx[b]);
    vict_valid[b] = 1'b1;
    vict[b].idx   = free_idx[b];
    vict[b].line  = l[LINE_ADDR_W-1:BANK_W];
    vict[b].kind  = kind;
    vict[b].walk  = 1'b0;
    tag_st[l]     = LINE_I;
    tick();
    vict_valid[b] = 1'b0;
    tick();
    if (kind != VICT_CLEAN_EVICT) begin
      vict_data_valid[b] = 1'b1;
      vict_data_idx[b]   = WBB_W'(idx);
      vict_data[b]       = d;
      tick();
      vict_data_valid[b] = 1'b0;
    end
  endtask

  task automatic fill_done(input int b, input int idx);
    fill_done_valid[b] = 1'b1;
    fill_done_idx[b]   = MSHR_W'(idx);
    tick();
    fill_done_valid[b] = 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while ((exp_q.size() > 0) && (n < limit)) begin
      tick();
      n++;
    end
    if (exp_q.size() > 0) fail($sformatf("%0d responses missing", exp_q.size()));
    ticks(10);
  endtask

  // Check the outputs that reset clears, in the cycle after reset is released
  task automatic check_reset_outputs();
    #1;
    if (snp_ready !== 1'b0) fail("snoop ready out of reset");
    if (free_avail !== '0) fail("free writeback entry offered out of reset");
    if (rsp_valid !== 1'b0 || chk_valid !== '0 || op_valid !== '0 || pend_valid !== '0) begin
      fail("engine busy out of reset");
    end
  endtask

  // Nothing may leave the engine after reset until a snoop is sent
  bit quiet;

  always @(posedge clk) begin
    if (rst_n && quiet) begin
      if (chk_valid !== '0) fail("MSHR check without a snoop");
      if (op_valid !== '0) fail("bank operation without a snoop");
      if (rsp_valid !== 1'b0) fail("snoop response without a snoop");
      if (pend_valid !== '0) fail("pending line without a snoop");
      if (proto_err !== 1'b0) fail("protocol error without a snoop");
    end
  end

  task automatic check_quiet(input int n);
    quiet = 1'b1;
    ticks(n);
    quiet = 1'b0;
  endtask

  // During the reset walk every snoop answers RspI without a lookup
  task automatic test_reset_walk();
    line_t l;
    $display("test: snoops during the reset walk");
    l = mk_line(0, 1);
    tag_st[l] = LINE_M;
    tag_dt[l] = mk_data(1);
    for (int k = 0; k < 3; k++) begin
      expect_rsp(k, RSP_I, 1'b0, '0);
      send_snoop(SNP_INV, l, k);
    end
    wait_idle(50);
    if (chk_count != 0 || op_issues != 0) fail("lookup during the reset walk");
    init_done = 1'b1;
    tick();
  endtask

  // Device-bias lines answer RspI with a protocol error
  task automatic test_device_bias();
    line_t l;
    $display("test: snoop to a device-bias line");
    l = mk_line(1, 2);
    dev_line[l] = 1'b1;
    tag_st[l] = LINE_M;
    tag_dt[l] = mk_data(2);
    expect_rsp(10, RSP_I, 1'b0, '0);
    send_snoop(SNP_DATA, l, 10);
    wait_idle(50);
    if (proto_errs != 1) fail($sformatf("%0d protocol errors, expected 1", proto_errs));
    if (tag_state(l) != LINE_M) fail("device-bias line changed by a snoop");
  endtask

  // Mixed latencies leave in arrival order, and a snoop waits for its fill
  task automatic test_arrival_order();
    line_t la;
    line_t lb;
    line_t lc;
    line_t le;
    line_t lf;
    int fill_cycle;
    $display("test: arrival order and wait for fill");
    la = mk_line(0, 3);
    lb = mk_line(1, 4);
    lc = mk_line(2, 5);
    le = mk_line(3, 6);
    lf = mk_line(0, 7);
    tag_st[la] = LINE_M;
    tag_dt[la] = mk_data(3);
    tag_st[lc] = LINE_S;
    script(le, SCHK_ANSWERED, RSP_S, 0);
    script(lf, SCHK_WAIT_FILL, RSP_I, 7);
    ready_pct = 50;
    rsp_pct   = 40;
    expect_rsp(20, RSP_FWD_M, 1'b1, mk_data(8));
    expect_rsp(21, RSP_FWD_M, 1'b1, mk_data(3));
    expect_rsp(22, RSP_I, 1'b0, '0);
    expect_rsp(23, RSP_S, 1'b0, '0);
    expect_rsp(24, RSP_S, 1'b0, '0);
    expect_rsp(25, RSP_I, 1'b0, '0);
    send_snoop(SNP_DATA, lf, 20);
    send_snoop(SNP_INV, la, 21);
    send_snoop(SNP_CUR, lb, 22);
    send_snoop(SNP_DATA, le, 23);
    send_snoop(SNP_DATA, lc, 24);
    send_snoop(SNP_DATA, la, 25);
    ticks(20);
    tag_st[lf] = LINE_M;
    tag_dt[lf] = mk_data(8);
    fill_cycle = cyc;
    fill_done(0, 7);
    wait_idle(200);
    if (!op_issue_cycle.exists(lf) || op_issue_cycle[lf] <= fill_cycle) begin
      fail("snoop did not wait for its fill");
    end
    if (tag_state(lf) != LINE_S || tag_state(la) != LINE_I) fail("tag states after snoops");
    ready_pct = 100;
    rsp_pct   = 100;
  endtask

  // Entries not yet presented answer from the buffer; a presented one holds the response
  task automatic test_wbb_snoops();
    line_t x1;
    line_t x2;
    line_t x3;
    int i1;
    int i2;
    int i3;
    int n0;
    int saved_delay;
    $display("test: snoops on writeback entries");
    x1 = mk_line(1, 11);
    x2 = mk_line(1, 12);
    x3 = mk_line(1, 13);
    // x1 is taken by the lane and then not accepted for a while; x2 and x3
    // stay offered behind it and are not yet presented
    saved_delay = ev_delay;
    ev_delay = 60;
    put_victim(1, x1, VICT_DIRTY_EVICT, mk_data(11), i1);
    while (!ev_count.exists(x1)) ticks(1);
    ev_hold[1] = 1'b1;
    put_victim(1, x2, VICT_DIRTY_EVICT, mk_data(12), i2);
    put_victim(1, x3, VICT_DIRTY_EVICT, mk_data(13), i3);
    ticks(3);
    n0 = responses;
    expect_rsp(31, RSP_I, 1'b0, '0);
    expect_rsp(32, RSP_FWD_M, 1'b1, mk_data(12));
    expect_rsp(33, RSP_FWD_M, 1'b1, mk_data(13));
    send_snoop(SNP_DATA, x1, 31);
    send_snoop(SNP_INV, x2, 32);
    send_snoop(SNP_CUR, x3, 33);
    ticks(30);
    if (responses != n0) fail("response left before the held evict was accepted");
    ev_hold[1] = 1'b0;
    ev_delay   = saved_delay;
    wait_idle(100);
    if (!ev_count.exists(
            x1
        ) || ev_count[x1] != 1 || ev_op[x1] != REQ_DIRTY_EVICT || ev_dt[x1] != mk_data(
            11
        )) begin
      fail("DirtyEvict of the presented entry");
    end
    if (ev_count.exists(x2)) fail("cancelled evict was sent");
    if (!ev_count.exists(x3) || ev_op[x3] != REQ_CLEAN_EVICT)
      fail("SnpCur did not turn the entry into a CleanEvict");
  endtask

  // A younger snoop to the same line waits for the older one's bank operation
  task automatic test_same_line();
    line_t y;
    $display("test: same-line snoops keep their order");
    y = mk_line(2, 14);
    tag_st[y] = LINE_M;
    tag_dt[y] = mk_data(14);
    script(y, SCHK_WAIT_FILL, RSP_I, 3);
    expect_rsp(40, RSP_FWD_M, 1'b1, mk_data(14));
    expect_rsp(41, RSP_I, 1'b0, '0);
    send_snoop(SNP_DATA, y, 40);
    send_snoop(SNP_INV, y, 41);
    ticks(15);
    fill_done(2, 3);
    wait_idle(100);
    if (tag_state(y) != LINE_I) fail("same-line snoops left the line valid");
  endtask

  // SnpInv on an S upgrade: answer from the check, invalidate the tags first
  task automatic test_inv_tags();
    line_t z;
    $display("test: check answer with a tag invalidation");
    z = mk_line(3, 15);
    tag_st[z] = LINE_S;
    script(z, SCHK_INV_TAGS, RSP_I, 9);
    ready_pct = 30;
    expect_rsp(50, RSP_I, 1'b0, '0);
    send_snoop(SNP_INV, z, 50);
    while (exp_q.size() > 0) begin
      tick();
    end
    if (tag_state(z) != LINE_I) fail("S line not invalidated before the response");
    ready_pct = 100;
    wait_idle(10);
  endtask

  // Device-memory writes: snoops wait for the write response; retries and drop
  task automatic test_dm_write();
    line_t w1;
    line_t w2;
    int i1;
    int i2;
    int t0;
    $display("test: device-memory writes, retries and drop");
    w1 = mk_line(0, 16);
    w2 = mk_line(0, 17);
    dm_fail_left[w1] = 2;
    dm_fail_left[w2] = DM_WRITE_TRIES + 1;
    put_victim(0, w1, VICT_DM_WRITE, mk_data(16), i1);
    put_victim(0, w2, VICT_DM_WRITE, mk_data(17), i2);
    expect_rsp(60, RSP_I, 1'b0, '0);
    t0 = cyc;
    send_snoop(SNP_INV, w1, 60);
    ticks(100);
    wait_idle(100);
    if (!dm_count.exists(w1) || dm_count[w1] != 3 || dm_dt[w1] != mk_data(16))
      fail("device-memory write retries");
    if (dm_err_seen.exists(w1)) fail("write error reported for a line that was written");
    if (!dm_count.exists(w2) || dm_count[w2] != DM_WRITE_TRIES + 1) fail("dropped write tries");
    if (!dm_err_seen.exists(w2)) fail("dropped write not reported");
    if (rsp_cycle[60] < t0 + 15) fail("snoop did not wait for the device-memory write");
  endtask

  // Snoop against an evict at every offset: the dirty line leaves exactly once
  task automatic test_evict_race();
    $display("test: snoop and evict offer race");
    ev_delay  = 3;
    no_expect = 1'b1;
    for (int opn = 0; opn < 2; opn++) begin
      for (int k = -3; k <= 4; k++) begin
        line_t r;
        int idx;
        int n;
        snp_op_e so;
        so = (opn == 0) ? SNP_INV : SNP_CUR;
        r = mk_line(2, 100 + opn * 20 + k + 5);
        tag_st[r] = LINE_M;
        tag_dt[r] = mk_data(100 + opn * 20 + k);
        // Offset -1 puts the snoop lookup in the cycle before the entry can be offered
        fork
          begin
            if (k > 0) ticks(k);
            send_snoop(so, r, 70 + opn * 20 + k + 5);
          end
          begin
            if (k < 0) ticks(-k);
            put_victim(2, r, VICT_DIRTY_EVICT, mk_data(100 + opn * 20 + k), idx);
          end
        join
        ticks(40);
        // Work out which way the line went and check it went once
        n = 0;
        if (ev_count.exists(r) && ev_op[r] == REQ_DIRTY_EVICT) begin
          n++;
          if (ev_dt[r] != mk_data(100 + opn * 20 + k)) fail("evict data wrong");
        end
        if (last_rsp == RSP_FWD_M) begin
          n++;
          if (last_data != mk_data(100 + opn * 20 + k)) fail("RspFwdM data wrong");
        end
        if (n != 1)
          fail($sformatf("dirty line delivered %0d times (offset %0d, op %0d)", n, k, opn));
        if (!ev_count.exists(r) && so == SNP_CUR) fail("SnpCur lost the CleanEvict");
      end
    end
    no_expect = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      last_rsp  = snp_rsp_e'(rsp_opcode);
      last_data = rsp_data;
    end
  end

  // The request lanes hold back a line from the cycle its snoop is accepted
  function automatic bit lane_blocked(input line_t l);
    if (new_valid && new_line == l) return 1'b1;
    for (int i = 0; i < SNOOPS; i++) begin
      if (pend_valid[i] && pend_line[i] == l) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A line is pending from the cycle after acceptance until its response is accepted
  function automatic bit line_pending(input line_t l);
    for (int i = 0; i < SNOOPS; i++) begin
      if (pend_valid[i] && pend_line[i] == l) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit    pend_track;
  line_t pend_watch;
  int    pend_acc_cycle;
  int    pend_rsp_cycle;

  always @(posedge clk) begin
    if (rst_n && pend_track) begin
      if (new_valid && new_line == pend_watch) pend_acc_cycle = cyc;
      if (pend_acc_cycle >= 0 && cyc > pend_acc_cycle && pend_rsp_cycle < 0 && !line_pending(
              pend_watch
          )) begin
        fail("snooped line not pending before its response");
      end
      if (rsp_valid && rsp_ready && pend_acc_cycle >= 0 && pend_rsp_cycle < 0) begin
        pend_rsp_cycle = cyc;
      end
    end
  end

  // A snoop on a presented CleanEvict of a miss answers RspI only after the MSHR wakes
  task automatic test_wait_evict();
    line_t v;
    line_t u;
    int n0;
    $display("test: snoop waits for a presented CleanEvict");
    v = mk_line(1, 30);
    u = mk_line(2, 31);
    tag_st[u] = LINE_E;
    script(v, SCHK_WAIT_EVICT, RSP_I, 6);
    expect_rsp(80, RSP_I, 1'b0, '0);
    expect_rsp(81, RSP_S, 1'b0, '0);
    pend_watch     = v;
    pend_acc_cycle = -1;
    pend_rsp_cycle = -1;
    pend_track     = 1'b1;
    n0             = responses;
    send_snoop(SNP_INV, v, 80);
    send_snoop(SNP_DATA, u, 81);
    ticks(5);
    // A wake of another MSHR or bank does not release it
    mshr_wake[1][5] = 1'b1;
    mshr_wake[2][6] = 1'b1;
    tick();
    mshr_wake = '0;
    ticks(10);
    if (responses != n0) fail("response left before the CleanEvict was accepted");
    if (!line_pending(v) || !line_pending(u)) fail("snooped lines not pending");
    mshr_wake[1][6] = 1'b1;
    tick();
    mshr_wake = '0;
    wait_idle(50);
    pend_track = 1'b0;
    if (line_pending(v) || line_pending(u)) fail("lines still pending after the responses");
    if (pend_acc_cycle < 0 || pend_rsp_cycle < 0) fail("pending window not observed");
  endtask

  // A second reset leaves the trackers' fields loaded but must start the engine empty
  task automatic test_second_reset();
    line_t l;
    $display("test: reset with the snoop fields loaded");
    l         = mk_line(1, 40);
    init_done = 1'b0;
    rst_n     = 1'b0;
    ticks(3);
    rst_n = 1'b1;
    check_reset_outputs();
    check_quiet(10);
    expect_rsp(90, RSP_I, 1'b0, '0);
    send_snoop(SNP_DATA, l, 90);
    wait_idle(50);
    init_done = 1'b1;
    tick();
  endtask

  // Reset with snoops in flight; a snoop already valid in the first cycle after it
  task automatic test_reset_mid_traffic();
    line_t l;
    $display("test: reset with snoops in flight, a snoop valid in the first cycle after it");
    no_expect = 1'b1;
    ready_pct = 30;
    rsp_pct   = 20;
    for (int k = 0; k < 5; k++) tag_st[mk_line(k%NUM_BANKS, 380+k)] = LINE_M;
    script(mk_line(2, 382), SCHK_WAIT_FILL, RSP_I, 4);
    fork
      begin
        for (int k = 0; k < 12; k++) begin
          send_snoop((k % 3 == 0) ? SNP_INV : SNP_DATA, mk_line(k % NUM_BANKS, 380 + k % 5),
                     200 + k);
        end
      end
    join_none
    ticks(9);
    disable fork;
    if (pend_valid == '0) fail("no snoop in flight at the reset");
    snp_valid = 1'b0;
    init_done = 1'b0;
    rst_n     = 1'b0;
    exp_q.delete();
    for (int s = 0; s < SCRIPTS; s++) scr_used[s] = 1'b0;
    ticks(2);
    l = mk_line(0, 390);
    tag_st[l] = LINE_M;
    rst_n = 1'b1;
    check_reset_outputs();
    no_expect = 1'b0;
    expect_rsp(99, RSP_I, 1'b0, '0);
    send_snoop(SNP_INV, l, 99);
    wait_idle(50);
    if (tag_state(l) != LINE_M) fail("snoop during the reset walk changed a line");
    init_done = 1'b1;
    tick();
    ready_pct = 100;
    rsp_pct   = 100;
  endtask

  // Eight snoops in flight with a slow response channel
  task automatic test_full();
    $display("test: eight snoops in flight");
    rsp_pct = 0;
    for (int k = 0; k < SNOOPS; k++) begin
      line_t l;
      l = mk_line(k % NUM_BANKS, 200 + k);
      tag_st[l] = LINE_E;
      expect_rsp(150 + k, (k % 2 == 0) ? RSP_I : RSP_S, 1'b0, '0);
      send_snoop((k % 2 == 0) ? SNP_INV : SNP_DATA, l, 150 + k);
    end
    ticks(10);
    if (snp_ready) fail("snoop ready with eight trackers busy");
    rsp_pct = 50;
    wait_idle(100);
    rsp_pct = 100;
  endtask

  // Expected answers of the snoop table for a line in the tags
  function automatic snp_rsp_e table_rsp(input snp_op_e opc, input line_state_e st);
    if (st == LINE_I) return RSP_I;
    if (st == LINE_M) return RSP_FWD_M;
    return (opc == SNP_INV) ? RSP_I : RSP_S;
  endfunction

  function automatic line_state_e table_next(input snp_op_e opc, input line_state_e st);
    if (st == LINE_I || opc == SNP_INV) return LINE_I;
    if (opc == SNP_DATA) return LINE_S;
    return (st == LINE_S) ? LINE_S : LINE_E;
  endfunction

  // Every snoop against every tag state, in host, to-host and to-device regions
  task automatic test_table();
    snp_op_e     ops   [3];
    line_state_e states[4];
    bias_e       biases[3];
    int          n;
    int          e0;
    $display(
        "test: snoop table against I, S, E and M lines in HOST, TO_HOST and TO_DEVICE regions");
    ops    = '{SNP_INV, SNP_DATA, SNP_CUR};
    states = '{LINE_I, LINE_S, LINE_E, LINE_M};
    biases = '{BIAS_HOST, BIAS_TO_HOST, BIAS_TO_DEVICE};
    e0     = proto_errs;
    n      = 0;
    for (int r = 0; r < 3; r++) begin
      for (int o = 0; o < 3; o++) begin
        for (int t = 0; t < 4; t++) begin
          line_t l;
          l = mk_line(n % NUM_BANKS, 300 + n);
          tag_st[l] = states[t];
          tag_dt[l] = mk_data(300 + n);
          region_st[l] = biases[r];
          expect_rsp(n % 256, table_rsp(ops[o], states[t]), states[t] == LINE_M, mk_data(300 + n));
          send_snoop(ops[o], l, n % 256);
          wait_idle(50);
          if (tag_state(l) != table_next(ops[o], states[t])) begin
            fail($sformatf(
                 "%s on %s in region state %0d left %s",
                 ops[o].name(),
                 states[t].name(),
                 biases[r],
                 tag_state(
                     l
                 ).name()
                 ));
          end
          n++;
        end
      end
    end
    if (proto_errs != e0) fail("protocol error for a snoop outside a DEVICE region");
  endtask

  // A flipping region's snoops go to the miss tracker check; only DEVICE skips it
  task automatic test_region_check();
    line_t l;
    int c0;
    int e0;
    $display("test: snoops in flipping regions are checked against the misses");
    for (int r = 0; r < 3; r++) begin
      l = mk_line(r, 360 + r);
      region_st[l] = (r == 0) ? BIAS_TO_HOST : (r == 1) ? BIAS_TO_DEVICE : BIAS_DEVICE;
      tag_st[l] = LINE_E;
      c0 = chk_count;
      e0 = proto_errs;
      expect_rsp(100 + r, (r == 2) ? RSP_I : RSP_S, 1'b0, '0);
      send_snoop(SNP_DATA, l, 100 + r);
      wait_idle(50);
      if ((r < 2) && (chk_count != c0 + 1)) fail("snoop in a flipping region not checked");
      if ((r == 2) && (chk_count != c0)) fail("snoop in a DEVICE region checked");
      if (proto_errs != e0 + ((r == 2) ? 1 : 0)) begin
        fail($sformatf("protocol errors %0d for region state %0d", proto_errs - e0, region_st[l]));
      end
      if (tag_state(l) != ((r == 2) ? LINE_E : LINE_S)) fail("tag state after the snoop");
    end
  endtask

  // The fill that a snoop waits for completes in the cycle of the snoop's check
  task automatic test_fill_at_check();
    line_t l;
    int fill_cycle;
    $display("test: fill done in the cycle of the check");
    l = mk_line(3, 370);
    tag_st[l] = LINE_M;
    tag_dt[l] = mk_data(370);
    script(l, SCHK_WAIT_FILL, RSP_I, 12);
    expect_rsp(110, RSP_FWD_M, 1'b1, mk_data(370));
    send_snoop(SNP_INV, l, 110);
    while (!chk_valid[3]) tick();
    fill_cycle         = cyc;
    fill_done_valid[3] = 1'b1;
    fill_done_idx[3]   = MSHR_W'(12);
    tick();
    fill_done_valid[3] = 1'b0;
    wait_idle(50);
    if (!op_issue_cycle.exists(l) || op_issue_cycle[l] <= fill_cycle) begin
      fail("snoop did not run its lookup after the fill");
    end
    if (tag_state(l) != LINE_I) fail("line valid after SnpInv");
  endtask

  // An opcode outside the three snoops answers RspI and flags a protocol error
  task automatic test_bad_opcode();
    line_t l;
    int c0;
    int o0;
    int e0;
    $display("test: unknown snoop opcode");
    l = mk_line(2, 371);
    tag_st[l] = LINE_M;
    c0 = chk_count;
    o0 = op_issues;
    e0 = proto_errs;
    expect_rsp(111, RSP_I, 1'b0, '0);
    send_snoop(snp_op_e'(2'd3), l, 111);
    wait_idle(50);
    if (chk_count != c0 || op_issues != o0) fail("unknown opcode looked up");
    if (proto_errs != e0 + 1) fail("unknown opcode did not flag a protocol error");
    if (tag_state(l) != LINE_M) fail("unknown opcode changed the line");
  endtask

  // Eight snoops to one line are applied and answered in arrival order
  task automatic test_same_line_eight();
    line_t l;
    snp_op_e ops[SNOOPS];
    line_state_e st;
    $display("test: eight snoops to one line");
    l = mk_line(1, 372);
    tag_st[l] = LINE_M;
    tag_dt[l] = mk_data(372);
    ops = '{SNP_CUR, SNP_CUR, SNP_DATA, SNP_CUR, SNP_DATA, SNP_INV, SNP_DATA, SNP_CUR};
    ready_pct = 40;
    rsp_pct = 30;
    st = LINE_M;
    for (int k = 0; k < SNOOPS; k++) begin
      expect_rsp(120 + k, table_rsp(ops[k], st), st == LINE_M, mk_data(372));
      st = table_next(ops[k], st);
    end
    for (int k = 0; k < SNOOPS; k++) send_snoop(ops[k], l, 120 + k);
    wait_idle(300);
    if (tag_state(l) != LINE_I) fail("line state after eight snoops");
    ready_pct = 100;
    rsp_pct   = 100;
  endtask

  // Random snoops to a few lines, some waiting for fills, with slow banks and a slow channel.
  // A fill is scripted only for a line with no snoop in flight, one fill at a time.
  bit fill_busy;
  int max_busy;

  always @(posedge clk) begin
    if (rst_n && ($countones(pend_valid) > max_busy)) max_busy = $countones(pend_valid);
  end

  task automatic test_random(input int count);
    localparam int LINES = 6;
    line_t       lines    [LINES];
    line_state_e model    [LINES];
    snp_op_e     ops      [    3];
    line_state_e states   [    4];
    int          fill_idx;
    int          fills;
    $display("test: %0d random snoops", count);
    fills    = 0;
    max_busy = 0;
    ops    = '{SNP_INV, SNP_DATA, SNP_CUR};
    states = '{LINE_I, LINE_S, LINE_E, LINE_M};
    for (int k = 0; k < LINES; k++) begin
      // Two lines share bank 0 and one set of lines shares nothing
      lines[k] = mk_line((k < 2) ? 0 : k % NUM_BANKS, 400 + k);
      model[k] = states[$urandom_range(3, 0)];
      tag_st[lines[k]] = model[k];
      tag_dt[lines[k]] = mk_data(400 + k);
    end
    fill_idx = 0;
    for (int n = 0; n < count; n++) begin
      int k;
      snp_op_e opc;
      k = $urandom_range(LINES - 1, 0);
      opc = ops[$urandom_range(2, 0)];
      ready_pct = $urandom_range(100, 20);
      rsp_pct = $urandom_range(100, 10);
      // Now and then a line is refilled in M, and a snoop finds its fill pending
      if ($urandom_range(99, 0) < 10 && !fill_busy && !line_pending(lines[k])) begin
        int s;
        int idx;
        line_t l;
        l = lines[k];
        idx = fill_idx;
        fill_idx = (fill_idx + 1) % MSHRS;
        script(l, SCHK_WAIT_FILL, RSP_I, idx);
        for (s = 0; s < SCRIPTS; s++) begin
          if (scr_used[s] && scr_line[s] == l && scr_chk[s].idx == MSHR_W'(idx)) break;
        end
        model[k]  = LINE_M;
        fill_busy = 1'b1;
        fills++;
        fork
          automatic int slot = s;
          automatic int bank = int'(line_bank(l));
          automatic int fidx = idx;
          automatic line_t fl = l;
          begin
            while (scr_used[slot]) tick();
            ticks($urandom_range(6, 0));
            tag_st[fl] = LINE_M;
            fill_done(bank, fidx);
            fill_busy = 1'b0;
          end
        join_none
      end
      expect_rsp(n % 256, table_rsp(opc, model[k]), model[k] == LINE_M, mk_data(400 + k));
      model[k] = table_next(opc, model[k]);
      send_snoop(opc, lines[k], n % 256);
    end
    wait_idle(2000);
    $display("random: %0d snoops waited for a fill, up to %0d in flight", fills, max_busy);
    for (int k = 0; k < LINES; k++) begin
      if (tag_state(lines[k]) != model[k])
        fail($sformatf("line %0d left in %s", k, tag_state(lines[k]).name()));
    end
    ready_pct = 100;
    rsp_pct   = 100;
  endtask

  initial begin
    errors          = 0;
    responses       = 0;
    chk_count       = 0;
    op_issues       = 0;
    proto_errs      = 0;
    ready_pct       = 100;
    rsp_pct         = 100;
    ev_delay        = 5;
    rst_n           = 1'b0;
    init_done       = 1'b0;
    snp_valid       = 1'b0;
    snp_opcode      = '0;
    snp_addr        = '0;
    snp_id          = '0;
    fill_done_valid = '0;
    fill_done_idx   = '0;
    vict_valid      = '0;
    vict            = '0;
    vict_data_valid = '0;
    vict_data_idx   = '0;
    vict_data       = '0;
    dm_b_idx        = '0;
    dm_b_err        = 1'b0;
    mshr_wake       = '0;
    pend_track      = 1'b0;
    fill_busy       = 1'b0;
    for (int s = 0; s < SCRIPTS; s++) scr_used[s] = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) ev_hold[b] = 1'b0;
    no_expect = 1'b0;
    quiet     = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    check_reset_outputs();
    check_quiet(8);

    test_reset_walk();
    test_device_bias();
    test_arrival_order();
    test_wbb_snoops();
    test_same_line();
    test_inv_tags();
    test_dm_write();
    test_evict_race();
    test_full();
    test_wait_evict();
    test_table();
    test_region_check();
    test_fill_at_check();
    test_bad_opcode();
    test_same_line_eight();
    test_random(2000);
    test_reset_mid_traffic();
    test_second_reset();

    $display("%0d responses", responses);
    if (errors == 0 && responses > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 1_000_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

// Tag pipeline unit testbench

module rdc_tag_bank_tb;
  import rdc_pkg::*;

  localparam int KEYS = NUM_PORTS * SLOTS;

  logic                                        clk;
  logic                                        rst_n;
  int unsigned                                 cycle;
  int                                          errors;

  // DUT ports
  logic                                        init_done;
  logic        [  NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
  logic                                        req_valid;
  bank_req_t                                   req;
  logic                                        req_ready;
  wdata_t                                      wdata;
  logic                                        res_valid;
  bank_res_t                                   res;
  logic        [     DATA_W-1:0]               res_data;
  logic        [LINE_ADDR_W-1:0]               bias_line;
  bias_e                                       bias;
  logic        [BANK_LINE_W-1:0]               cam_line;
  mshr_cam_t                                   cam;
  logic        [      MSHRS-1:0]               way_held;
  logic                                        mshr_free_avail;
  logic        [     MSHR_W-1:0]               mshr_free_idx;
  logic                                        cmd_valid;
  mshr_cmd_t                                   cmd;
  logic        [     DATA_W-1:0]               cmd_wdata;
  logic                                        fill_valid;
  fill_t                                       fill;
  logic        [     DATA_W-1:0]               fill_data;
  logic                                        fill_ready;
  logic                                        fill_done_valid;
  logic        [     MSHR_W-1:0]               fill_done_idx;
  logic        [BANK_LINE_W-1:0]               wbb_cam_line;
  wbb_cam_t                                    wbb_cam;
  logic                                        wbb_free_avail;
  logic        [      WBB_W-1:0]               wbb_free_idx;
  logic                                        vict_valid;
  vict_t                                       vict;
  logic                                        vict_data_valid;
  logic        [      WBB_W-1:0]               vict_data_idx;
  logic        [     DATA_W-1:0]               vict_data;
  logic                                        wbb_snp_valid;
  logic        [      WBB_W-1:0]               wbb_snp_idx;
  snp_op_e                                     wbb_snp_op;
  logic        [     DATA_W-1:0]               wbb_snp_data;
  logic                                        snp_valid;
  snp_op_t                                     snp;
  logic                                        snp_ready;
  logic                                        snp_res_valid;
  snp_res_t                                    snp_res;
  logic        [     DATA_W-1:0]               snp_res_data;
  logic                                        data_en;
  logic                                        data_we;
  logic        [      SET_W-1:0]               data_set;
  logic        [   NUM_WAYS-1:0]               data_way_en;
  logic        [     DATA_W-1:0]               data_wdata;
  logic        [     DATA_W-1:0]               data_rdata;
  bank_evt_t                                   evt;
  walk_ctl_t                                   walk;
  logic                                        walk_mshr_avail;
  logic                                        walk_wbb_avail;
  logic                                        walk_done;
  logic                                        wake_hold;
  logic                                        wake_line;
  logic        [ WAKE_KEY_W-1:0]               wake_line_key;
  logic                                        req_cancel;
  logic                                        mshr_waiting;
  logic                                        mshr_claimant;
  logic        [ MSHR_CNT_W-1:0]               mshr_free_count;
  logic                                        wake_mshr_grant;
  int                                          grants_seen;
  bit                                          dir_waiting;
  bit                                          dir_claimant;

  // Snoop engine exports
  typedef logic [SNOOPS-1:0][LINE_ADDR_W-1:0] snp_lines_t;
  logic       [     SNOOPS-1:0] snp_pend_valid;
  snp_lines_t                   snp_pend_line;
  logic                         snp_new_valid;
  logic       [LINE_ADDR_W-1:0] snp_new_line;

  rdc_tag_bank #(
      .BANK(2'd0)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_init_done      (init_done),
      .i_way_mask       (way_mask),
      .i_req_valid      (req_valid),
      .i_req            (req),
      .o_req_ready      (req_ready),
      .i_wdata          (wdata),
      .i_req_cancel     (req_cancel),
      .o_res_valid      (res_valid),
      .o_res            (res),
      .o_res_data       (res_data),
      .o_bias_line      (bias_line),
      .i_bias           (bias),
      .o_cam_line       (cam_line),
      .i_cam            (cam),
      .i_way_held       (way_held),
      .i_mshr_free_avail(mshr_free_avail),
      .i_mshr_free_idx  (mshr_free_idx),
      .i_mshr_waiting   (mshr_waiting),
      .i_mshr_claimant  (mshr_claimant),
      .i_mshr_free_count(mshr_free_count),
      .o_wake_mshr_grant(wake_mshr_grant),
      .o_mshr_cmd_valid (cmd_valid),
      .o_mshr_cmd       (cmd),
      .o_mshr_wdata     (cmd_wdata),
      .i_fill_valid     (fill_valid),
      .i_fill           (fill),
      .i_fill_data      (fill_data),
      .o_fill_ready     (fill_ready),
      .o_fill_done_valid(fill_done_valid),
      .o_fill_done_idx  (fill_done_idx),
      .o_wbb_cam_line   (wbb_cam_line),
      .i_wbb_cam        (wbb_cam),
      .i_wbb_free_avail (wbb_free_avail),
      .i_wbb_free_idx   (wbb_free_idx),
      .o_vict_valid     (vict_valid),
      .o_vict           (vict),
      .o_vict_data_valid(vict_data_valid),
      .o_vict_data_idx  (vict_data_idx),
      .o_vict_data      (vict_data),
      .o_wbb_snp_valid  (wbb_snp_valid),
      .o_wbb_snp_idx    (wbb_snp_idx),
      .o_wbb_snp_op     (wbb_snp_op),
      .i_wbb_snp_data   (wbb_snp_data),
      .i_snp_valid      (snp_valid),
      .i_snp            (snp),
      .o_snp_ready      (snp_ready),
      .o_snp_res_valid  (snp_res_valid),
      .o_snp_res        (snp_res),
      .o_snp_res_data   (snp_res_data),
      .o_data_en        (data_en),
      .o_data_we        (data_we),
      .o_data_way_en    (data_way_en),
      .o_data_set       (data_set),
      .o_data_wdata     (data_wdata),
      .i_data_rdata     (data_rdata),
      .o_evt            (evt),
      .i_walk           (walk),
      .i_walk_mshr_avail(walk_mshr_avail),
      .i_walk_wbb_avail (walk_wbb_avail),
      .o_walk_done      (walk_done),
      .o_wake_hold      (wake_hold),
      .o_wake_line      (wake_line),
      .o_wake_line_key  (wake_line_key),
      .i_snp_pend_valid (snp_pend_valid),
      .i_snp_pend_line  (snp_pend_line),
      .i_snp_new_valid  (snp_new_valid),
      .i_snp_new_line   (snp_new_line)
  );

  rdc_data_bank u_data (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_en    (data_en),
      .i_we    (data_we),
      .i_way_en(data_way_en),
      .i_set   (data_set),
      .i_wdata (data_wdata),
      .o_rdata (data_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Fake miss tracker slice
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   busy;
    logic [BANK_LINE_W-1:0] line;
    logic [WAY_W-1:0]       way;
    logic                   upgrade;
    logic                   has_data;
    logic                   go;
    logic                   full;
    logic [NUM_PORTS-1:0]   spec_full;
    logic                   walk;
  } fake_mshr_t;

  fake_mshr_t              mshr                [MSHRS];
  logic       [ MSHRS-1:0] mshr_hold;
  logic       [ MSHRS-1:0] mshr_release;
  int                      walk_q;
  bit                      walk_stale;
  int                      walk_mshr_cnt;
  int                      walk_mshr_max;
  logic                    walk_mshr_avail_now;
  logic                    walk_mshr_avail_old;
  int                      walk_wbb_cnt;
  int                      walk_wbb_max;
  logic                    walk_wbb_avail_now;
  logic                    walk_wbb_avail_old;
  bit                      lag_free;
  logic                    free_c_avail;
  logic       [MSHR_W-1:0] free_c_idx;
  logic                    free_r_avail;
  logic       [MSHR_W-1:0] free_r_idx;

  always_comb begin
    cam = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr[i].busy && mshr[i].line == cam_line) begin
        cam.hit       = 1'b1;
        cam.idx       = MSHR_W'(i);
        cam.upgrade   = mshr[i].upgrade;
        cam.has_data  = mshr[i].has_data;
        cam.go        = mshr[i].go;
        cam.full      = mshr[i].full;
        cam.spec_full = mshr[i].spec_full;
        cam.walk      = mshr[i].walk;
      end
      // A walker miss that is not an upgrade reserves no way
      way_held[i] = mshr[i].busy && (!mshr[i].walk || mshr[i].upgrade);
    end
  end

  // Free index that already excludes the command in flight
  always_comb begin
    free_c_avail = 1'b0;
    free_c_idx   = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (!mshr[i].busy && !mshr_hold[i] &&
          !(cmd_valid && cmd.op == MCMD_ALLOC && cmd.idx == MSHR_W'(i))) begin
        free_c_avail = 1'b1;
        free_c_idx   = MSHR_W'(i);
      end
    end
  end

  // Idle MSHRs as the miss tracker counts them: its table changes in the cycle
  // after a command, and the count is registered from the table
  int free_mid;

  always @(negedge clk) begin
    free_mid = 0;
    for (int i = 0; i < MSHRS; i++) begin
      free_mid += int'(!mshr[i].busy && !mshr_hold[i]);
    end
  end

  always @(posedge clk) begin
    mshr_free_count <= rst_n ? MSHR_CNT_W'(free_mid) : '0;
  end

  assign mshr_free_avail = lag_free ? free_r_avail : free_c_avail;
  assign walk_mshr_avail = walk_stale ? walk_mshr_avail_old : walk_mshr_avail_now;
  assign walk_wbb_avail  = walk_stale ? walk_wbb_avail_old : walk_wbb_avail_now;
  assign mshr_free_idx   = lag_free ? free_r_idx : free_c_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MSHRS; i++) begin
        mshr[i] = '0;
      end
    end else begin
      if (cmd_valid && cmd.op == MCMD_ALLOC) begin
        if (mshr[cmd.idx].busy) begin
          $error("ALLOC of busy MSHR %0d", cmd.idx);
          errors++;
        end
        // A pending fill keeps its way from every other miss
        for (int i = 0; i < MSHRS; i++) begin
          if (way_held[i] && (!cmd.walk || cmd.upgrade) &&
              mshr[i].line[SET_W-1:0] == cmd.line[SET_W-1:0] && mshr[i].way == cmd.way) begin
            $error("ALLOC of MSHR %0d into way %0d, which MSHR %0d holds", cmd.idx, cmd.way, i);
            errors++;
          end
        end
        mshr[cmd.idx]         = '0;
        mshr[cmd.idx].busy    = 1'b1;
        mshr[cmd.idx].line    = cmd.line;
        mshr[cmd.idx].way     = cmd.way;
        mshr[cmd.idx].upgrade = cmd.upgrade;
        mshr[cmd.idx].walk    = cmd.walk;
      end
      if (cmd_valid && cmd.op == MCMD_MERGE && !mshr[cmd.idx].busy) begin
        $error("MERGE into idle MSHR %0d", cmd.idx);
        errors++;
      end
      if (cmd_valid && cmd.op == MCMD_UNUPGRADE) begin
        if (!mshr[cmd.idx].busy || !mshr[cmd.idx].upgrade || mshr[cmd.idx].line != cmd.line) begin
          $error("UNUPGRADE of MSHR %0d, which is no upgrade of the line", cmd.idx);
          errors++;
        end
        mshr[cmd.idx].upgrade = 1'b0;
      end
      if (fill_done_valid) begin
        mshr[fill_done_idx].busy = 1'b0;
      end
      for (int i = 0; i < MSHRS; i++) begin
        if (mshr_release[i]) begin
          mshr[i].busy = 1'b0;
        end
      end
    end
    mshr_release  = '0;
    // Walker quota: a free MSHR and fewer than walk_q walker misses
    walk_mshr_cnt = 0;
    for (int i = 0; i < MSHRS; i++) begin
      walk_mshr_cnt += int'(mshr[i].busy && mshr[i].walk);
    end
    walk_mshr_max = (walk_mshr_cnt > walk_mshr_max) ? walk_mshr_cnt : walk_mshr_max;
    walk_mshr_avail_old = walk_mshr_avail_now;
    walk_mshr_avail_now = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      walk_mshr_avail_now |= !mshr[i].busy && !mshr_hold[i];
    end
    walk_mshr_avail_now &= walk_mshr_cnt < walk_q;
    // Registered free index, one cycle behind the commands
    free_r_avail = 1'b0;
    free_r_idx   = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (!mshr[i].busy && !mshr_hold[i]) begin
        free_r_avail = 1'b1;
        free_r_idx   = MSHR_W'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fake writeback buffer
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   busy;
    logic [BANK_LINE_W-1:0] line;
    vict_kind_e             kind;
    logic                   presented;
    logic                   has_data;
    logic [DATA_W-1:0]      data;
    logic                   walk;
  } fake_wbb_t;

  fake_wbb_t              wbb            [WBBS];
  logic      [  WBBS-1:0] wbb_hold;
  logic      [DATA_W-1:0] wbb_snp_data_r;

  always_comb begin
    wbb_cam = '0;
    for (int i = 0; i < WBBS; i++) begin
      if (wbb[i].busy && wbb[i].line == wbb_cam_line) begin
        wbb_cam.hit       = 1'b1;
        wbb_cam.idx       = WBB_W'(i);
        wbb_cam.presented = wbb[i].presented;
        wbb_cam.kind      = wbb[i].kind;
      end
    end
  end

  always_comb begin
    wbb_free_avail = 1'b0;
    wbb_free_idx   = '0;
    for (int i = WBBS - 1; i >= 0; i--) begin
      if (!wbb[i].busy && !wbb_hold[i] && !(vict_valid && vict.idx == WBB_W'(i))) begin
        wbb_free_avail = 1'b1;
        wbb_free_idx   = WBB_W'(i);
      end
    end
  end

  assign wbb_snp_data = wbb_snp_data_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WBBS; i++) begin
        wbb[i] = '0;
      end
    end else begin
      if (vict_valid) begin
        if (wbb[vict.idx].busy) begin
          $error("victim into busy WBB entry %0d", vict.idx);
          errors++;
        end
        for (int i = 0; i < WBBS; i++) begin
          if (wbb[i].busy && wbb[i].line == vict.line) begin
            $error("line %h leaves twice", vict.line);
            errors++;
          end
        end
        wbb[vict.idx]      = '0;
        wbb[vict.idx].busy = 1'b1;
        wbb[vict.idx].line = vict.line;
        wbb[vict.idx].kind = vict.kind;
        wbb[vict.idx].walk = vict.walk;
      end
      if (vict_data_valid) begin
        wbb[vict_data_idx].has_data = 1'b1;
        wbb[vict_data_idx].data     = vict_data;
      end
      if (wbb_snp_valid) begin
        wbb_snp_data_r = wbb[wbb_snp_idx].data;
        if (wbb[wbb_snp_idx].kind == VICT_DIRTY_EVICT && wbb_snp_op == SNP_CUR) begin
          wbb[wbb_snp_idx].kind = VICT_CLEAN_EVICT;
        end else if (wbb_snp_op != SNP_CUR) begin
          wbb[wbb_snp_idx].busy = 1'b0;
        end
      end
    end
    // Walker quota: a free entry and fewer than walk_q walker entries
    walk_wbb_cnt = 0;
    for (int i = 0; i < WBBS; i++) begin
      walk_wbb_cnt += int'(wbb[i].busy && wbb[i].walk);
    end
    walk_wbb_max = (walk_wbb_cnt > walk_wbb_max) ? walk_wbb_cnt : walk_wbb_max;
    walk_wbb_avail_old = walk_wbb_avail_now;
    walk_wbb_avail_now = 1'b0;
    for (int i = 0; i < WBBS; i++) begin
      walk_wbb_avail_now |= !wbb[i].busy && !wbb_hold[i];
    end
    walk_wbb_avail_now &= walk_wbb_cnt < walk_q;
  end

  // Device bias for lines whose two top address bits are set, and one region that can flip
  localparam int REGION_LINE_LSB = 15;

  bit                                    flip_on;
  logic  [LINE_ADDR_W-1:REGION_LINE_LSB] flip_region;
  bias_e                                 flip_bias;

  always_comb begin
    bias = (bias_line[LINE_ADDR_W-1-:2] == 2'b11) ? BIAS_DEVICE : BIAS_HOST;
    if (flip_on && bias_line[LINE_ADDR_W-1:REGION_LINE_LSB] == flip_region) begin
      bias = flip_bias;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  int unsigned              grant_cyc      [     KEYS];
  int                       res_n          [     KEYS];
  int unsigned              res_cyc        [     KEYS];
  bank_res_t                res_log        [     KEYS];
  logic        [DATA_W-1:0] res_data_log   [     KEYS];
  int                       cmd_n          [     KEYS];
  int unsigned              cmd_cyc        [     KEYS];
  mshr_cmd_t                cmd_log        [     KEYS];
  logic        [DATA_W-1:0] cmd_wdata_log  [     KEYS];
  int                       vict_n;
  int unsigned              vict_cyc;
  vict_t                    vict_last;
  int                       vict_data_n;
  int unsigned              vict_data_cyc;
  logic        [DATA_W-1:0] vict_data_last;
  int                       snp_n          [   SNOOPS];
  int unsigned              snp_cyc        [   SNOOPS];
  snp_res_t                 snp_log        [   SNOOPS];
  logic        [DATA_W-1:0] snp_data_log   [   SNOOPS];
  int unsigned              fill_done_cyc  [    MSHRS];
  int                       hits           [NUM_PORTS];
  int                       misses         [NUM_PORTS];
  int                       wake_n;
  logic        [WAKE_KEY_W-1:0] wake_keys     [$];
  int unsigned              wake_key_cyc   [$];

  typedef struct {
    logic [BANK_LINE_W-1:0] line;
    vict_kind_e             kind;
    logic                   walk;
    logic [WBB_W-1:0]       idx;
    logic                   has_data;
    logic [DATA_W-1:0]      data;
    int unsigned            cyc;
  } vlog_t;

  mshr_cmd_t   walk_cmds     [$];
  mshr_cmd_t   unupgrade_cmds[$];
  int unsigned unupgrade_cyc [$];
  vlog_t       vlog          [$];

  always @(posedge clk) begin
    int key;
    if (rst_n) begin
      if (res_valid) begin
        key = int'({res.port, res.slot});
        res_n[key]++;
        res_cyc[key]      = cycle;
        res_log[key]      = res;
        res_data_log[key] = res_data;
      end
      if (cmd_valid && cmd.walk) begin
        walk_cmds.push_back(cmd);
        check(cmd.op == MCMD_ALLOC && !cmd.write && cmd.strb == '0 && !cmd.device,
              "walker command is a plain allocation");
      end
      if (cmd_valid && cmd.op == MCMD_MERGE) begin
        check(!mshr[cmd.idx].walk, "no merge into a walker miss");
      end
      if (vict_valid) begin
        vlog.push_back('{line: vict.line, kind: vict.kind, walk: vict.walk, idx: vict.idx,
                       has_data: 1'b0, data: '0, cyc: cycle});
      end
      if (vict_data_valid) begin
        for (int i = vlog.size() - 1; i >= 0; i--) begin
          if (vlog[i].idx == vict_data_idx) begin
            vlog[i].has_data = 1'b1;
            vlog[i].data     = vict_data;
            break;
          end
        end
      end
      wake_n += int'(wake_hold);
      if (wake_line) begin
        wake_keys.push_back(wake_line_key);
        wake_key_cyc.push_back(cycle);
      end
      check(walk_mshr_cnt <= walk_q && walk_wbb_cnt <= walk_q, "walker within its quota");
      if (cmd_valid && cmd.op == MCMD_UNUPGRADE) begin
        unupgrade_cmds.push_back(cmd);
        unupgrade_cyc.push_back(cycle);
      end
      if (cmd_valid && !cmd.walk && cmd.op != MCMD_UNUPGRADE) begin
        key = int'({cmd.port, cmd.slot});
        cmd_n[key]++;
        cmd_cyc[key]       = cycle;
        cmd_log[key]       = cmd;
        cmd_wdata_log[key] = cmd_wdata;
      end
      if (vict_valid) begin
        vict_n++;
        vict_cyc  = cycle;
        vict_last = vict;
      end
      if (vict_data_valid) begin
        vict_data_n++;
        vict_data_cyc  = cycle;
        vict_data_last = vict_data;
      end
      if (snp_res_valid) begin
        snp_n[snp_res.tracker]++;
        snp_cyc[snp_res.tracker]      = cycle;
        snp_log[snp_res.tracker]      = snp_res;
        snp_data_log[snp_res.tracker] = snp_res_data;
      end
      if (fill_done_valid) begin
        fill_done_cyc[fill_done_idx] = cycle;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        hits[p] += int'(evt.hit[p]);
        misses[p] += int'(evt.miss[p]);
      end
    end
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Drivers: every task starts and ends just after a rising edge
  // ---------------------------------------------------------------------------

  task automatic step(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic logic [LINE_ADDR_W-1:0] mk_line(input int tag, input int set);
    return {TAG_W'(tag), SET_W'(set), BANK_W'(0)};
  endfunction

  function automatic logic [BANK_LINE_W-1:0] bank_line(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:BANK_W];
  endfunction

  function automatic logic [DATA_W-1:0] pattern(input int seed);
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) begin
      d[i*32+:32] = 32'(seed) * 32'h9e37_79b9 + 32'(i);
    end
    return d;
  endfunction

  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] old, input logic [DATA_W-1:0] wd, input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] m;
    for (int b = 0; b < STRB_W; b++) begin
      m[b*8+:8] = strb[b] ? wd[b*8+:8] : old[b*8+:8];
    end
    return m;
  endfunction

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      $error("FAIL at cycle %0d: %s", cycle, what);
      errors++;
    end
  endtask

  // Port request in C1; write data follows in C2
  task automatic send(input int port, input int slot, input logic [LINE_ADDR_W-1:0] line,
                      input bit write = 1'b0, input int part = 0,
                      input logic [DATA_W-1:0] data = '0, input logic [STRB_W-1:0] strb = '0,
                      input bit grant = 1'b0);
    int key;
    key = port * SLOTS + slot;
    res_n[key] = 0;
    cmd_n[key] = 0;
    while (!req_ready) begin
      step();
    end
    req_valid = 1'b1;
    req.port = PORT_W'(port);
    req.slot = SLOT_W'(slot);
    req.line = line;
    req.write = write;
    req.part = PART_W'(part);
    req.mshr_grant = grant;
    grant_cyc[key] = cycle;
    step();
    req_valid  = 1'b0;
    // Write data lines carry junk for a read
    wdata.data = write ? data : ~data;
    wdata.strb = write ? strb : '1;
  endtask

  task automatic send_fill(input int idx, input logic [LINE_ADDR_W-1:0] line, input int way,
                           input line_state_e state, input bit device,
                           input logic [DATA_W-1:0] data, output int unsigned c1,
                           input bit tag_only = 1'b0);
    fill_valid  = 1'b1;
    fill.tag_only = tag_only;
    fill.idx    = MSHR_W'(idx);
    fill.set    = line_set(line);
    fill.tag    = line_tag(line);
    fill.way    = WAY_W'(way);
    fill.state  = state;
    fill.device = device;
    fill_data   = data;
    while (!fill_ready) begin
      step();
    end
    c1 = cycle;
    step();
    fill_valid = 1'b0;
  endtask

  task automatic send_snp(input int tracker, input logic [LINE_ADDR_W-1:0] line, input snp_op_e op);
    snp_n[tracker] = 0;
    snp_valid      = 1'b1;
    snp.tracker    = SNOOP_W'(tracker);
    snp.line       = line;
    snp.op         = op;
    while (!snp_ready) begin
      step();
    end
    step();
    snp_valid = 1'b0;
  endtask

  // Result checks at the fixed pipeline latency
  task automatic settle();
    step(7);
  endtask

  task automatic expect_read(input int port, input int slot, input logic [DATA_W-1:0] data,
                             input string what);
    int key;
    key = port * SLOTS + slot;
    check(res_n[key] == 1 && cmd_n[key] == 0, {what, ": one result, no command"});
    check(res_cyc[key] == grant_cyc[key] + 4, {what, ": result in C5"});
    check(res_log[key].kind == RES_READ && res_log[key].resp == AXI_RESP_OKAY, {
          what, ": RES_READ OKAY"});
    check(res_data_log[key] == data, {what, ": read data"});
  endtask

  task automatic expect_write(input int port, input int slot, input string what);
    int key;
    key = port * SLOTS + slot;
    check(res_n[key] == 1 && cmd_n[key] == 0, {what, ": one result, no command"});
    check(res_cyc[key] == grant_cyc[key] + 4, {what, ": result in C5"});
    check(res_log[key].kind == RES_WRITE && res_log[key].resp == AXI_RESP_OKAY, {what, ": RES_WRITE"
          });
  endtask

  task automatic expect_park(input int port, input int slot, input wait_e kind, input int wait_key,
                             input string what);
    int key;
    key = port * SLOTS + slot;
    check(res_n[key] == 1 && cmd_n[key] == 0, {what, ": one result, no command"});
    check(res_cyc[key] == grant_cyc[key] + 4, {what, ": result in C5"});
    check(res_log[key].kind == RES_PARK && res_log[key].wait_kind == kind, {what, ": park kind"});
    if (kind inside {WAIT_MSHR, WAIT_WBB}) begin
      check(res_log[key].wait_key == MSHR_W'(wait_key), {what, ": wait key"});
    end
  endtask

  task automatic expect_cmd(input int port, input int slot, input mshr_op_e op, output mshr_cmd_t c,
                            input string what);
    int key;
    key = port * SLOTS + slot;
    c   = cmd_log[key];
    check(cmd_n[key] == 1 && res_n[key] == 0, {what, ": one command, no result"});
    check(cmd_cyc[key] == grant_cyc[key] + 3, {what, ": command in C4"});
    check(c.op == op, {what, ": command kind"});
  endtask

  // Miss then fill: installs a line and returns its way
  task automatic install(input int port, input int slot, input logic [LINE_ADDR_W-1:0] line,
                         input int part, input line_state_e state, input logic [DATA_W-1:0] data,
                         output int way);
    mshr_cmd_t   c;
    int unsigned c1;
    send(port, slot, line, 1'b0, part);
    settle();
    expect_cmd(port, slot, MCMD_ALLOC, c, "install miss");
    check(!c.write && c.strb == '0 && !c.upgrade, "read miss command has no write bytes");
    check(c.rd_op == REQ_RD_SHARED, "read miss sends RdShared");
    way = int'(c.way);
    send_fill(int'(c.idx), line, way, state, line[LINE_ADDR_W-1-:2] == 2'b11, data, c1);
    settle();
    check(fill_done_cyc[c.idx] == c1 + 3, "fill done in C4 of the fill");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic t_reset_walk();
    int n;
    $display("[%0d] reset walk", cycle);
    n = 0;
    while (!init_done) begin
      check(!req_ready && !fill_ready && !snp_ready, "no op accepted during the walk");
      step();
      n++;
    end
    check(n == NUM_SETS, $sformatf("walk took %0d cycles", n));
    check(req_ready, "port ready after the walk");
  endtask

  task automatic t_read_hit_after_fill();
    int way;
    logic [LINE_ADDR_W-1:0] l;
    $display("[%0d] read miss, fill, read hit", cycle);
    l = mk_line(100, 1);
    install(0, 1, l, 0, LINE_E, pattern(1), way);
    check(way == 0, "first way of an empty set is way 0");
    send(1, 2, l);
    settle();
    expect_read(1, 2, pattern(1), "read hit");
    check(hits[1] == 1 && misses[0] == 1, "hit and miss events");
  endtask

  // Fill followed by a read of the same line 1 to 4 cycles later
  task automatic t_fill_bypass();
    mshr_cmd_t c;
    int unsigned c1;
    logic [LINE_ADDR_W-1:0] l;
    $display("[%0d] same-set bypass after fill", cycle);
    for (int gap = 1; gap <= 4; gap++) begin
      l = mk_line(200 + gap, 2);
      send(0, 3, l);
      settle();
      expect_cmd(0, 3, MCMD_ALLOC, c, "bypass miss");
      send_fill(int'(c.idx), l, int'(c.way), LINE_S, 1'b0, pattern(10 + gap), c1);
      if (gap > 1) begin
        step(gap - 1);
      end
      send(1, 4, l);
      settle();
      expect_read(1, 4, pattern(10 + gap), $sformatf("read %0d cycles after fill", gap));
    end
  endtask

  // Invalid ways first, then pseudo-LRU, inside the mask and off reserved ways
  task automatic t_victim_mask();
    mshr_cmd_t c;
    int way_a;
    int way_b;
    logic [LINE_ADDR_W-1:0] la;
    logic [LINE_ADDR_W-1:0] lb;
    logic [LINE_ADDR_W-1:0] lc;
    $display("[%0d] victim choice under a way mask", cycle);
    way_mask[1] = 16'h0030;
    la = mk_line(300, 3);
    lb = mk_line(301, 3);
    lc = mk_line(302, 3);
    install(0, 5, la, 1, LINE_S, pattern(20), way_a);
    install(0, 6, lb, 1, LINE_S, pattern(21), way_b);
    check(way_a == 4 && way_b == 5, "lowest invalid ways of the mask");
    // Touch A, so B is the pseudo-LRU victim
    send(2, 7, la);
    settle();
    expect_read(2, 7, pattern(20), "touch A");
    send(0, 8, lc, 1'b0, 1);
    settle();
    expect_cmd(0, 8, MCMD_ALLOC, c, "miss under mask");
    check(int'(c.way) == way_b, "pseudo-LRU victim is B");
    check(vict_n == 0, "clean S victim dropped");
    send(1, 9, lb, 1'b0, 1);
    settle();
    expect_cmd(1, 9, MCMD_ALLOC, c, "evicted line misses");
    check(int'(c.way) == way_a, "only unreserved way in the mask");
  endtask

  // An invalid way in the mask wins over the pseudo-LRU way
  task automatic t_invalid_first();
    mshr_cmd_t c;
    int way_a;
    int way_b;
    logic [LINE_ADDR_W-1:0] la;
    $display("[%0d] invalid way before pseudo-LRU", cycle);
    way_mask[7] = 16'h0003;
    la = mk_line(350, 16);
    install(0, 0, la, 7, LINE_E, pattern(25), way_a);
    install(0, 1, mk_line(351, 16), 7, LINE_E, pattern(26), way_b);
    send(1, 0, la);
    settle();
    expect_read(1, 0, pattern(25), "touch A");
    send_snp(0, la, SNP_INV);
    settle();
    check(snp_log[0].rsp == RSP_I, "SnpInv on E: RspI");
    send(2, 0, mk_line(352, 16), 1'b0, 7);
    settle();
    expect_cmd(2, 0, MCMD_ALLOC, c, "miss with an invalid way");
    check(int'(c.way) == way_a, "invalid way chosen over the pseudo-LRU way");
    check(vict_n == 0, "no victim for an invalid way");
  endtask

  // Own in-flight allocations reserve their ways; a full mask parks
  task automatic t_reserved();
    mshr_cmd_t c0;
    mshr_cmd_t c1;
    $display("[%0d] reserved ways and own allocations", cycle);
    way_mask[2] = 16'h0003;
    send(0, 10, mk_line(400, 4), 1'b0, 2);
    send(1, 11, mk_line(401, 4), 1'b0, 2);
    send(2, 12, mk_line(402, 4), 1'b0, 2);
    settle();
    expect_cmd(0, 10, MCMD_ALLOC, c0, "first miss");
    expect_cmd(1, 11, MCMD_ALLOC, c1, "second miss, back to back");
    check(c0.way != c1.way, "back-to-back misses take different ways");
    check(c0.idx != c1.idx, "back-to-back misses take different MSHRs");
    expect_park(2, 12, WAIT_MSHR_ANY, 0, "no way left in the mask");
    // Same line twice back to back: the second sees the first allocation
    send(0, 13, mk_line(403, 5));
    send(1, 14, mk_line(403, 5));
    settle();
    expect_cmd(0, 13, MCMD_ALLOC, c0, "first of same line");
    expect_park(1, 14, WAIT_NOW, 0, "second of same line looks again");
    send(1, 14, mk_line(403, 5));
    settle();
    expect_cmd(1, 14, MCMD_MERGE, c1, "merge after retry");
    check(c1.idx == c0.idx, "merge into the allocated MSHR");
    send(2, 15, mk_line(403, 5), 1'b1, 0, pattern(30), '1);
    settle();
    expect_park(2, 15, WAIT_MSHR, int'(c0.idx), "write to a line with an MSHR");
    mshr[c0.idx].full = 1'b1;
    send(3, 16, mk_line(403, 5));
    settle();
    expect_park(3, 16, WAIT_MSHR, int'(c0.idx), "merge list full");
    mshr[c0.idx].full = 1'b0;
  endtask

  // A miss into a set whose invalid ways wait for their fills and whose other
  // ways are dirty evicts a dirty way at once. It must not replay until the
  // fills end, whether the reservation is in flight or in the table.
  task automatic t_reserved_dirty();
    mshr_cmd_t c;
    mshr_cmd_t ca;
    mshr_cmd_t cb;
    int way;
    int key;
    int replays;
    int unsigned c1;
    logic [LINE_ADDR_W-1:0] la;
    logic [LINE_ADDR_W-1:0] lb;
    logic [LINE_ADDR_W-1:0] lm;
    $display("[%0d] miss into dirty ways beside ways reserved by pending fills", cycle);
    way_mask[6] = 16'h000f;
    srv_on      = 1'b1;
    srv_lat     = 4;
    for (int gap = 1; gap <= 6; gap++) begin
      install(0, 20, mk_line(9000 + 10 * gap, 80 + gap), 6, LINE_M, pattern(400 + gap), way);
      check(way == 0, $sformatf("gap %0d: first dirty line in way 0", gap));
      install(0, 21, mk_line(9001 + 10 * gap, 80 + gap), 6, LINE_M, pattern(410 + gap), way);
      check(way == 1, $sformatf("gap %0d: second dirty line in way 1", gap));
      la = mk_line(9002 + 10 * gap, 80 + gap);
      lb = mk_line(9003 + 10 * gap, 80 + gap);
      lm = mk_line(9004 + 10 * gap, 80 + gap);
      send(1, 22, la, 1'b0, 6);
      settle();
      expect_cmd(1, 22, MCMD_ALLOC, ca, "first miss takes an invalid way");
      send(1, 23, lb, 1'b0, 6);
      if (gap > 1) begin
        step(gap - 1);
      end
      // Send the miss again while it is retried at once, and count the retries
      key = 2 * SLOTS + 24;
      replays = 0;
      send(2, 24, lm, 1'b0, 6);
      settle();
      while (res_n[key] == 1 && res_log[key].kind == RES_PARK && res_log[key].wait_kind == WAIT_NOW &&
             replays < 20) begin
        replays++;
        send(2, 24, lm, 1'b0, 6);
        settle();
      end
      expect_cmd(1, 23, MCMD_ALLOC, cb, "second miss takes the other invalid way");
      check(ca.way == 2 && cb.way == 3, $sformatf("gap %0d: invalid ways 2 and 3 reserved", gap));
      // Right behind the second miss the early choice cannot see it, and one retry is expected
      check(replays == ((gap == 1) ? 1 : 0), $sformatf("gap %0d: %0d replays", gap, replays));
      expect_cmd(2, 24, MCMD_ALLOC, c, "miss into the dirty ways");
      check(c.way < 2 && vict_last.kind == VICT_DIRTY_EVICT && vict_data_last == pattern(
            (c.way == 0) ? 400 + gap : 410 + gap), $sformatf("gap %0d: dirty victim with its data",
                                                             gap));
      check(mshr[ca.idx].busy && mshr[cb.idx].busy, $sformatf("gap %0d: the fills are still pending",
                                                             gap));
      send_fill(int'(ca.idx), la, int'(ca.way), LINE_S, 1'b0, pattern(420), c1);
      send_fill(int'(cb.idx), lb, int'(cb.way), LINE_S, 1'b0, pattern(421), c1);
      send_fill(int'(c.idx), lm, int'(c.way), LINE_S, 1'b0, pattern(422), c1);
      settle();
    end
    step(10);
    srv_on = 1'b0;
  endtask

  // Free MSHRs granted one at a time to reported claimants, and kept from new misses
  task automatic t_mshr_grant();
    localparam int WAIT_LIMIT = 20;
    mshr_cmd_t c;
    int seen;
    $display("[%0d] MSHR grants to reported claimants", cycle);
    // Start from idle MSHRs, whatever misses the tests before left open
    mshr_release = '1;
    step();
    mshr_hold    = '1;
    dir_waiting  = 1'b1;
    dir_claimant = 1'b1;
    seen         = grants_seen;
    step(WAIT_LIMIT);
    check(grants_seen == seen, "no grant without a free MSHR");

    // One free MSHR gives exactly one grant while the claimant is reported
    mshr_hold[9] = 1'b0;
    step(WAIT_LIMIT);
    check(grants_seen == seen + 1, $sformatf("one grant for one free MSHR, %0d seen",
                                             grants_seen - seen));
    send(2, 20, mk_line(520, 9));
    settle();
    expect_park(2, 20, WAIT_MSHR_ANY, 0, "new miss behind a granted claimant");
    send(3, 21, mk_line(521, 9), 1'b0, 0, '0, '0, 1'b1);
    settle();
    expect_cmd(3, 21, MCMD_ALLOC, c, "granted claimant");
    check(c.idx == MSHR_W'(9), "granted claimant takes the free MSHR");
    step(WAIT_LIMIT);
    check(grants_seen == seen + 1, "no grant once the MSHR is taken");

    // A granted claimant that finds no MSHR parks again and uses up its grant
    mshr_hold[10] = 1'b0;
    step(WAIT_LIMIT);
    check(grants_seen == seen + 2, "grant for a second free MSHR");
    mshr_hold[10] = 1'b1;
    step(4);
    send(3, 22, mk_line(522, 9), 1'b0, 0, '0, '0, 1'b1);
    settle();
    expect_park(3, 22, WAIT_MSHR_ANY, 0, "granted claimant with no MSHR");
    mshr_hold[10] = 1'b0;
    step(WAIT_LIMIT);
    check(grants_seen == seen + 3, "grant again once the claimant parked again");
    send(3, 22, mk_line(522, 9), 1'b0, 0, '0, '0, 1'b1);
    settle();
    expect_cmd(3, 22, MCMD_ALLOC, c, "granted claimant after parking again");

    // No claimant left: a new miss allocates
    dir_waiting  = 1'b0;
    dir_claimant = 1'b0;
    mshr_hold[11] = 1'b0;
    step(WAIT_LIMIT);
    check(grants_seen == seen + 3, "no grant without a claimant");
    send(2, 20, mk_line(520, 9));
    settle();
    expect_cmd(2, 20, MCMD_ALLOC, c, "new miss with no claimant");
    mshr_hold = '0;
  endtask

  // A registered free index still showing the index just allocated
  task automatic t_free_lag();
    mshr_cmd_t c;
    $display("[%0d] free index one cycle late", cycle);
    lag_free = 1'b1;
    step();
    send(0, 17, mk_line(500, 6));
    send(1, 18, mk_line(501, 7));
    settle();
    expect_cmd(0, 17, MCMD_ALLOC, c, "first miss");
    expect_park(1, 18, WAIT_NOW, 0, "stale free index");
    lag_free  = 1'b0;
    mshr_hold = '1;
    send(1, 18, mk_line(501, 7));
    settle();
    expect_park(1, 18, WAIT_MSHR_ANY, 0, "no free MSHR");
    mshr_hold = '0;
  endtask

  task automatic t_write_hits();
    int way;
    logic [LINE_ADDR_W-1:0] l;
    logic [DATA_W-1:0] d;
    logic [STRB_W-1:0] s1;
    logic [STRB_W-1:0] s2;
    $display("[%0d] write hits, E to M, RMW and its bypass", cycle);
    l = mk_line(600, 8);
    install(0, 19, l, 0, LINE_E, pattern(40), way);
    send(1, 20, l, 1'b1, 0, pattern(41), '1);
    settle();
    expect_write(1, 20, "full write on E");
    send(2, 21, l);
    settle();
    expect_read(2, 21, pattern(41), "read after E to M");
    // Partial write, then read in the next cycle and two cycles later
    s1 = 64'h0000_0000_0000_00ff;
    s2 = 64'hff00_0000_0000_0000;
    d  = merge(pattern(41), pattern(42), s1);
    send(0, 22, l, 1'b1, 0, pattern(42), s1);
    send(1, 23, l);
    send(2, 24, l);
    settle();
    expect_write(0, 22, "partial write on M");
    expect_read(1, 23, d, "read right after RMW");
    expect_read(2, 24, d, "read two cycles after RMW");
    // Two partial writes back to back, then a full write behind an RMW
    send(0, 25, l, 1'b1, 0, pattern(43), s2);
    send(1, 26, l, 1'b1, 0, pattern(44), s1);
    d = merge(merge(d, pattern(43), s2), pattern(44), s1);
    send(2, 27, l);
    settle();
    expect_write(0, 25, "RMW one");
    expect_write(1, 26, "RMW two");
    expect_read(2, 27, d, "both RMWs merged");
    send(0, 28, l, 1'b1, 0, pattern(45), s1);
    send(1, 29, l, 1'b1, 0, pattern(46), '1);
    settle();
    send(2, 30, l);
    settle();
    expect_read(2, 30, pattern(46), "full write after RMW lands last");
  endtask

  task automatic t_upgrade();
    int way;
    mshr_cmd_t c;
    logic [LINE_ADDR_W-1:0] l;
    $display("[%0d] S upgrade", cycle);
    l = mk_line(700, 9);
    install(0, 31, l, 0, LINE_S, pattern(50), way);
    send(1, 32, l, 1'b1, 0, pattern(51), 64'h0f);
    settle();
    expect_cmd(1, 32, MCMD_ALLOC, c, "partial write on S");
    check(c.upgrade && int'(c.way) == way && c.rd_op == REQ_RD_OWN, "upgrade, RdOwn, S way");
    check(c.write && c.strb == 64'h0f && cmd_wdata_log[32+SLOTS] == pattern(51), "write data");
    send(2, 33, l, 1'b1, 0, pattern(52), '1);
    settle();
    expect_park(2, 33, WAIT_MSHR, int'(c.idx), "second write waits for the upgrade");
    send(3, 34, l);
    settle();
    expect_read(3, 34, pattern(50), "read of S line during upgrade hits");
    send(0, 35, mk_line(701, 9), 1'b1, 0, pattern(53), '1);
    settle();
    expect_cmd(0, 35, MCMD_ALLOC, c, "full write miss");
    check(!c.upgrade && c.rd_op == REQ_RD_OWN_NODATA, "RdOwnNoData");
    check(int'(c.way) != way, "upgrade way reserved");
  endtask

  task automatic t_victims();
    int way;
    mshr_cmd_t c;
    logic [LINE_ADDR_W-1:0] lx;
    logic [LINE_ADDR_W-1:0] ly;
    logic [LINE_ADDR_W-1:0] lz;
    logic [LINE_ADDR_W-1:0] ld;
    int n;
    $display("[%0d] victim hand-off", cycle);
    way_mask[3] = 16'h0100;
    lx = mk_line(800, 10);
    ly = mk_line(801, 10);
    lz = mk_line(802, 10);
    install(0, 36, lx, 3, LINE_E, pattern(60), way);
    send(1, 37, lx, 1'b1, 0, pattern(61), '1);
    settle();
    expect_write(1, 37, "dirty X");
    // Miss on Y evicts dirty X; a read of X right behind it sees the hand-off
    n = vict_n;
    send(2, 38, ly, 1'b0, 3);
    send(3, 39, lx);
    settle();
    expect_cmd(2, 38, MCMD_ALLOC, c, "miss evicting X");
    check(int'(c.way) == way, "victim way");
    check(vict_n == n + 1 && vict_last.kind == VICT_DIRTY_EVICT && vict_last.line == bank_line(lx),
          "DirtyEvict hand-off");
    check(vict_cyc == grant_cyc[2*SLOTS+38] + 3, "victim in C4");
    check(vict_data_cyc == grant_cyc[2*SLOTS+38] + 4 && vict_data_last == pattern(61),
          "victim data in C5");
    expect_park(3, 39, WAIT_WBB, int'(vict_last.idx), "read of X behind its eviction");
    send(3, 40, lx);
    settle();
    expect_park(3, 40, WAIT_WBB, int'(vict_last.idx), "read of X in the buffer");
    // Clean E host-bias victim: CleanEvict without data
    send_fill(int'(c.idx), ly, way, LINE_E, 1'b0, pattern(62), n);
    settle();
    n = vict_data_n;
    send(0, 41, lz, 1'b0, 3);
    settle();
    expect_cmd(0, 41, MCMD_ALLOC, c, "miss evicting clean E");
    check(vict_last.kind == VICT_CLEAN_EVICT && vict_last.line == bank_line(ly), "CleanEvict");
    check(vict_data_n == n, "no data for CleanEvict");
    // Dirty device-bias victim goes to device memory
    ld = mk_line(900, 11);
    ld[LINE_ADDR_W-1-:2] = 2'b11;
    way_mask[4] = 16'h0001;
    send(1, 42, ld, 1'b0, 4);
    settle();
    expect_cmd(1, 42, MCMD_ALLOC, c, "device-bias miss");
    check(c.device, "device bit in the command");
    send_fill(int'(c.idx), ld, int'(c.way), LINE_M, 1'b1, pattern(63), n);
    settle();
    send(2, 43, mk_line(901, 11), 1'b0, 4);
    settle();
    expect_cmd(2, 43, MCMD_ALLOC, c, "miss evicting device line");
    check(!c.device, "host-bias miss");
    check(vict_last.kind == VICT_DM_WRITE && vict_data_last == pattern(63), "device-memory write");
  endtask

  task automatic t_wbb_full();
    int way;
    $display("[%0d] victim with no free buffer entry", cycle);
    way_mask[5] = 16'h0001;
    install(0, 45, mk_line(1000, 12), 5, LINE_M, pattern(70), way);
    wbb_hold = '1;
    send(1, 46, mk_line(1001, 12), 1'b0, 5);
    settle();
    expect_park(1, 46, WAIT_WBB_ANY, 0, "dirty victim, buffer full");
    wbb_hold = '0;
  endtask

  task automatic t_snoops();
    int way;
    logic [LINE_ADDR_W-1:0] l;
    logic [LINE_ADDR_W-1:0] lw;
    logic [DATA_W-1:0] d;
    mshr_cmd_t c;
    $display("[%0d] snoops", cycle);
    l = mk_line(1100, 13);
    install(0, 47, l, 0, LINE_M, pattern(80), way);
    send_snp(1, l, SNP_DATA);
    settle();
    check(snp_n[1] == 1 && snp_log[1].rsp == RSP_FWD_M && !snp_log[1].retry,
          "SnpData on M: RspFwdM");
    check(snp_data_log[1] == pattern(80), "RspFwdM data");
    send(1, 48, l, 1'b1, 0, pattern(81), '1);
    settle();
    expect_cmd(1, 48, MCMD_ALLOC, c, "write after SnpData");
    check(c.upgrade, "line went to S");
    // Snoop right behind an RMW takes the merged line
    lw = mk_line(1101, 14);
    install(0, 49, lw, 0, LINE_M, pattern(82), way);
    d = merge(pattern(82), pattern(83), 64'hf0);
    send(2, 50, lw, 1'b1, 0, pattern(83), 64'hf0);
    send_snp(2, lw, SNP_INV);
    settle();
    expect_write(2, 50, "RMW before snoop");
    check(snp_log[2].rsp == RSP_FWD_M && snp_data_log[2] == d, "SnpInv sees the RMW bytes");
    send(3, 51, lw);
    settle();
    expect_cmd(3, 51, MCMD_ALLOC, c, "line invalid after SnpInv");
    send_snp(3, mk_line(1102, 14), SNP_CUR);
    settle();
    check(snp_log[3].rsp == RSP_I, "absent line: RspI");
    // SnpCur keeps the line, M to E
    l = mk_line(1103, 17);
    install(0, 54, l, 0, LINE_M, pattern(84), way);
    send_snp(4, l, SNP_CUR);
    settle();
    check(snp_log[4].rsp == RSP_FWD_M && snp_data_log[4] == pattern(84), "SnpCur on M: RspFwdM");
    send_snp(5, l, SNP_CUR);
    settle();
    check(snp_log[5].rsp == RSP_S, "SnpCur on E: RspS");
    send(1, 55, l, 1'b1, 0, pattern(85), '1);
    settle();
    expect_write(1, 55, "write hit on E after SnpCur");
  endtask

  // SnpInv on an S line with an upgrade allocated behind the snoop's MSHR check
  task automatic t_snoop_upgrade();
    int way;
    int unsigned write_cyc;
    logic [LINE_ADDR_W-1:0] l;
    mshr_cmd_t c;
    $display("[%0d] SnpInv and S upgrades", cycle);

    // Upgrade allocated in C4 while the SnpInv decides in C3
    l = mk_line(1150, 18);
    install(0, 56, l, 0, LINE_S, pattern(86), way);
    unupgrade_cmds.delete();
    unupgrade_cyc.delete();
    // The snoop appears with the write and takes the slot right behind it
    snp_n[6]    = 0;
    snp_valid   = 1'b1;
    snp.tracker = SNOOP_W'(6);
    snp.line    = l;
    snp.op      = SNP_INV;
    send(1, 57, l, 1'b1, 0, pattern(87), 64'h3c);
    write_cyc = grant_cyc[1*SLOTS+57];
    while (!snp_ready) begin
      step();
    end
    step();
    snp_valid = 1'b0;
    settle();
    expect_cmd(1, 57, MCMD_ALLOC, c, "partial write on S ahead of SnpInv");
    check(c.upgrade, "write ahead of SnpInv upgrades");
    check(snp_n[6] == 1 && snp_log[6].rsp == RSP_I && !snp_log[6].retry, "SnpInv on S: RspI");
    check(unupgrade_cmds.size() == 1, "SnpInv clears the upgrade in flight");
    if (unupgrade_cmds.size() == 1) begin
      check(unupgrade_cmds[0].idx == c.idx && unupgrade_cmds[0].line == bank_line(l),
            "cleared upgrade is the write's MSHR");
      check(unupgrade_cyc[0] == write_cyc + 4, "clear in C4 of the snoop");
    end
    check(!mshr[c.idx].upgrade, "upgrade flag cleared");

    // Upgrade already in the MSHR lookup
    l = mk_line(1151, 19);
    install(0, 58, l, 0, LINE_S, pattern(88), way);
    send(2, 59, l, 1'b1, 0, pattern(89), 64'hc3);
    settle();
    expect_cmd(2, 59, MCMD_ALLOC, c, "partial write on S");
    check(c.upgrade, "write on S upgrades");
    unupgrade_cmds.delete();
    send_snp(7, l, SNP_CUR);
    settle();
    check(snp_log[7].rsp == RSP_S && unupgrade_cmds.size() == 0,
          "SnpCur keeps the S line and upgrade");
    send_snp(0, l, SNP_INV);
    settle();
    check(snp_log[0].rsp == RSP_I, "SnpInv on S under upgrade: RspI");
    check(unupgrade_cmds.size() == 1 && unupgrade_cmds[0].idx == c.idx,
          "SnpInv clears the upgrade in the lookup");
    check(!mshr[c.idx].upgrade, "upgrade flag cleared");
  endtask

  task automatic t_snoop_wbb();
    int way;
    mshr_cmd_t c;
    logic [LINE_ADDR_W-1:0] lx;
    $display("[%0d] snoops on the writeback buffer", cycle);
    way_mask[6] = 16'h0001;
    lx = mk_line(1200, 15);
    install(0, 52, lx, 6, LINE_M, pattern(90), way);
    // Snoop right behind the eviction: retry
    send(1, 53, mk_line(1201, 15), 1'b0, 6);
    send_snp(4, lx, SNP_INV);
    settle();
    expect_cmd(1, 53, MCMD_ALLOC, c, "miss evicting dirty line");
    check(snp_log[4].retry, "snoop behind hand-off retries");
    // Presented evict: retry
    wbb[vict_last.idx].presented = 1'b1;
    send_snp(5, lx, SNP_INV);
    settle();
    check(snp_log[5].retry, "presented evict: retry");
    wbb[vict_last.idx].presented = 1'b0;
    send_snp(6, lx, SNP_INV);
    settle();
    check(!snp_log[6].retry && snp_log[6].rsp == RSP_FWD_M && snp_data_log[6] == pattern(90),
          "evict not presented: RspFwdM with buffer data");
    check(!wbb[vict_last.idx].busy, "evict cancelled");
  endtask


  // ---------------------------------------------------------------------------
  // Ownership walks
  // ---------------------------------------------------------------------------

  localparam logic [LINE_ADDR_W-1:0] REGION_MASK = {
    {(LINE_ADDR_W - REGION_LINE_LSB) {1'b1}}, {REGION_LINE_LSB{1'b0}}
  };
  localparam logic [LINE_ADDR_W-1:0] TAG_MASK = {{TAG_W{1'b1}}, {(SET_W + BANK_W) {1'b0}}};
  localparam int REGION_LINES = 8192;

  // Stand-in for the miss tracker and writeback buffer while a walk runs: walker
  // misses end after srv_lat cycles (an upgrade with a tag-only fill), and
  // buffer entries drain after srv_lat cycles
  bit                            srv_on;
  int                            srv_lat;
  bit                            srv_hold_mshr;
  logic        [BANK_LINE_W-1:0] srv_hold_line;
  bit                            srv_hold_wbb;
  bit                            srv_filling;
  int                            srv_state     [MSHRS];
  int unsigned                   srv_due       [MSHRS];
  int unsigned                   srv_wbb_due   [ WBBS];
  bit                            srv_wbb_seen  [ WBBS];

  always begin
    @(posedge clk);
    #1;
    if (srv_on) begin
      if (srv_filling && fill_take_seen) begin
        fill_valid  = 1'b0;
        srv_filling = 1'b0;
      end
      for (int i = 0; i < MSHRS; i++) begin
        if (!mshr[i].busy || !mshr[i].walk) begin
          srv_state[i] = 0;
        end else if (srv_state[i] == 0) begin
          srv_state[i] = 1;
          srv_due[i]   = cycle + srv_lat;
        end else if (srv_state[i] == 1 && srv_due[i] <= cycle &&
                     !(srv_hold_mshr && mshr[i].line == srv_hold_line)) begin
          if (!mshr[i].upgrade) begin
            mshr_release[i] = 1'b1;
            srv_state[i]    = 2;
          end else if (!fill_valid) begin
            fill_valid    = 1'b1;
            fill.idx      = MSHR_W'(i);
            fill.set      = mshr[i].line[SET_W-1:0];
            fill.tag      = mshr[i].line[BANK_LINE_W-1:SET_W];
            fill.way      = mshr[i].way;
            fill.state    = LINE_E;
            fill.device   = 1'b1;
            fill.tag_only = 1'b1;
            fill_data     = '0;
            srv_filling   = 1'b1;
            srv_state[i]  = 2;
          end
        end
      end
      for (int i = 0; i < WBBS; i++) begin
        if (!wbb[i].busy) begin
          srv_wbb_seen[i] = 1'b0;
        end else if (!srv_wbb_seen[i]) begin
          srv_wbb_seen[i] = 1'b1;
          srv_wbb_due[i]  = cycle + srv_lat;
        end else if (srv_wbb_due[i] <= cycle && !srv_hold_wbb &&
                     (wbb[i].has_data || wbb[i].kind == VICT_CLEAN_EVICT)) begin
          wbb[i].busy = 1'b0;
        end
      end
    end
  end

  function automatic logic [LINE_ADDR_W-1:0] rline(input int region, input int k, input int set);
    return mk_line(region * 32 + k, set);
  endfunction

  function automatic int vlog_find(input logic [LINE_ADDR_W-1:0] line, input int from);
    for (int i = from; i < vlog.size(); i++) begin
      if (vlog[i].line == bank_line(line)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Miss, then fill in the given state and bias
  task automatic install_as(input int port, input int slot, input logic [LINE_ADDR_W-1:0] line,
                            input line_state_e state, input bit device,
                            input logic [DATA_W-1:0] data, output int way, input int part = 0);
    mshr_cmd_t   c;
    int unsigned c1;
    send(port, slot, line, 1'b0, part);
    settle();
    expect_cmd(port, slot, MCMD_ALLOC, c, "install miss");
    way = int'(c.way);
    send_fill(int'(c.idx), line, way, state, device, data, c1);
    settle();
  endtask

  // Snapshot phase, then the walk phase with its start pulse
  task automatic walk_begin(input walk_op_e op, input logic [LINE_ADDR_W-1:0] base,
                            input logic [LINE_ADDR_W-1:0] mask);
    walk.op    = op;
    walk.base  = base;
    walk.mask  = mask;
    walk.phase = PHASE_SNAP;
    walk.snap  = 1'b1;
    step(4);
    walk.snap  = 1'b0;
    walk.phase = PHASE_WALK;
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    check(!walk_done, "walk done falls at the start pulse");
  endtask

  task automatic walk_wait(input int limit, output int n);
    n = 0;
    while (!walk_done && n < limit) begin
      step();
      n++;
    end
    check(walk_done, $sformatf("walk done within %0d cycles", limit));
  endtask

  task automatic walk_end();
    walk.phase = PHASE_DRAIN;
    step(2);
    walk.phase = PHASE_IDLE;
    walk.op    = WALK_NONE;
    step(2);
  endtask

  task automatic walk_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    while (!init_done) begin
      step();
    end
    way_mask = '1;
    vlog.delete();
    walk_cmds.delete();
    walk_mshr_max = 0;
    walk_wbb_max  = 0;
  endtask

  // Flush: dirty lines of the region leave, clean lines and other regions stay
  task automatic t_walk_flush();
    int way;
    int n;
    int i;
    logic [LINE_ADDR_W-1:0] la, lb, lc, ld, le, lf;
    $display("[%0d] walk: region flush", cycle);
    walk_reset();
    la = rline(100, 0, 40);
    lb = rline(100, 1, 40);
    lc = rline(100, 2, 40);
    ld = rline(101, 0, 40);
    le = rline(100, 3, 40);
    lf = rline(100, 4, 41);
    install_as(0, 0, la, LINE_M, 1'b0, pattern(300), way);
    install_as(0, 1, lb, LINE_E, 1'b0, pattern(301), way);
    install_as(0, 2, lc, LINE_S, 1'b0, pattern(302), way);
    install_as(0, 3, ld, LINE_M, 1'b0, pattern(303), way);
    install_as(0, 4, le, LINE_M, 1'b1, pattern(304), way);
    install_as(0, 5, lf, LINE_M, 1'b0, pattern(305), way);
    srv_on  = 1'b1;
    srv_lat = 6;
    walk_begin(WALK_FLUSH, rline(100, 0, 0), REGION_MASK);
    walk_wait(4000, n);
    walk_end();
    step(10);
    check(vlog.size() == 3, $sformatf("flush: three victims, saw %0d", vlog.size()));
    i = vlog_find(la, 0);
    check(
        i >= 0 && vlog[i].kind == VICT_DIRTY_EVICT && vlog[i].walk && vlog[i].has_data &&
          vlog[i].data == pattern(
        300), "flush: dirty host line, DirtyEvict with data");
    i = vlog_find(le, 0);
    check(
        i >= 0 && vlog[i].kind == VICT_DM_WRITE && vlog[i].walk && vlog[i].has_data &&
          vlog[i].data == pattern(
        304), "flush: dirty device line, device-memory write");
    i = vlog_find(lf, 0);
    check(i >= 0 && vlog[i].kind == VICT_DIRTY_EVICT && vlog[i].data == pattern(305),
          "flush: dirty line of a second set");
    send(1, 0, lb);
    send(1, 1, lc);
    send(1, 2, ld);
    settle();
    expect_read(1, 0, pattern(301), "flush keeps clean E");
    expect_read(1, 1, pattern(302), "flush keeps S");
    expect_read(1, 2, pattern(303), "flush keeps dirty line of another region");
    send(1, 3, la);
    settle();
    check(cmd_n[SLOTS+3] == 1 && cmd_log[SLOTS+3].op == MCMD_ALLOC, "flushed line misses");
    srv_on = 1'b0;
  endtask

  // Invalidate: every line of the range leaves by its own bias
  task automatic t_walk_inval();
    int way;
    int n;
    int i;
    mshr_cmd_t c;
    logic [LINE_ADDR_W-1:0] l[6];
    $display("[%0d] walk: range invalidate", cycle);
    walk_reset();
    l[0] = mk_line(4000, 50);
    l[1] = mk_line(4000, 51);
    l[2] = mk_line(4000, 52);
    l[3] = mk_line(4000, 53);
    l[4] = mk_line(4000, 54);
    l[5] = mk_line(4001, 50);
    install_as(0, 0, l[0], LINE_M, 1'b0, pattern(310), way);
    install_as(0, 1, l[1], LINE_E, 1'b0, pattern(311), way);
    install_as(0, 2, l[2], LINE_S, 1'b0, pattern(312), way);
    install_as(0, 3, l[3], LINE_E, 1'b1, pattern(313), way);
    install_as(0, 4, l[4], LINE_M, 1'b1, pattern(314), way);
    install_as(0, 5, l[5], LINE_M, 1'b0, pattern(315), way);
    srv_on  = 1'b1;
    srv_lat = 4;
    // A one-line range in another bank touches nothing here
    walk_begin(WALK_INVAL, {l[5][LINE_ADDR_W-1:BANK_W], 2'd1}, '1);
    walk_wait(4000, n);
    walk_end();
    check(vlog.size() == 0, "invalidate of another bank: no victim");
    check(n <= NUM_SETS + 8, $sformatf("sets outside the range need no walk op, took %0d", n));
    // A one-line range walks one set
    walk_begin(WALK_FLUSH, l[5], '1);
    walk_wait(4000, n);
    walk_end();
    step(10);
    check(vlog.size() == 1 && vlog[0].line == bank_line(l[5]) && vlog[0].data == pattern(315),
          "one-line flush writes the line back");
    check(n <= NUM_SETS + 16, $sformatf("one-line flush took %0d cycles", n));
    vlog.delete();
    install_as(0, 6, l[5], LINE_M, 1'b0, pattern(315), way);
    walk_begin(WALK_INVAL, l[0], TAG_MASK);
    walk_wait(4000, n);
    walk_end();
    step(10);
    check(vlog.size() == 3, $sformatf("invalidate: three victims, saw %0d", vlog.size()));
    i = vlog_find(l[0], 0);
    check(i >= 0 && vlog[i].kind == VICT_DIRTY_EVICT && vlog[i].data == pattern(310),
          "invalidate: dirty host line, DirtyEvict");
    i = vlog_find(l[1], 0);
    check(i >= 0 && vlog[i].kind == VICT_CLEAN_EVICT && !vlog[i].has_data && vlog[i].walk,
          "invalidate: clean host E line, CleanEvict");
    i = vlog_find(l[4], 0);
    check(i >= 0 && vlog[i].kind == VICT_DM_WRITE && vlog[i].data == pattern(314),
          "invalidate: dirty device line, device-memory write");
    for (int k = 0; k < 5; k++) begin
      send(1, k, l[k]);
      settle();
      expect_cmd(1, k, MCMD_ALLOC, c, $sformatf("invalidated line %0d misses", k));
    end
    send(2, 0, l[5]);
    settle();
    expect_read(2, 0, pattern(315), "line outside the range stays");
    srv_on = 1'b0;
  endtask

  // Quota of one walker entry, seen one cycle late, and held entries stop the walk
  task automatic t_walk_quota();
    int way;
    int n;
    $display("[%0d] walk: writeback quota and walking a set again", cycle);
    walk_reset();
    for (int k = 0; k < 3; k++) begin
      install_as(0, k, mk_line(4100 + k, 90), LINE_M, 1'b0, pattern(320 + k), way);
    end
    install_as(0, 3, mk_line(4100, 91), LINE_M, 1'b0, pattern(323), way);
    walk_q       = 1;
    walk_stale   = 1'b1;
    srv_on       = 1'b1;
    srv_lat      = 3;
    srv_hold_wbb = 1'b1;
    walk_begin(WALK_FLUSH, mk_line(4100, 0), {{(TAG_W - 2) {1'b1}}, {(SET_W + BANK_W + 2) {1'b0}}});
    step(600);
    check(vlog.size() == 1, $sformatf("quota 1: one victim while held, saw %0d", vlog.size()));
    check(!walk_done, "walk waits for the quota");
    srv_hold_wbb = 1'b0;
    walk_wait(4000, n);
    walk_end();
    step(10);
    check(vlog.size() == 4, $sformatf("quota 1: all four victims in the end, saw %0d", vlog.size()
          ));
    check(walk_wbb_max == 1, $sformatf("quota 1: at most one walker entry, saw %0d", walk_wbb_max));
    for (int k = 0; k < 3; k++) begin
      check(vlog_find(mk_line(4100 + k, 90), 0) >= 0, $sformatf("quota: line %0d written back", k));
    end
    walk_q     = 4;
    walk_stale = 1'b0;
    srv_on     = 1'b0;
  endtask

  // Wait until a line wake of the given line is seen, from index from on
  function automatic int wake_find(input logic [LINE_ADDR_W-1:0] line, input int from);
    for (int i = from; i < wake_keys.size(); i++) begin
      if (wake_keys[i] == line_wake_key(line)) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic wake_wait(input logic [LINE_ADDR_W-1:0] line, input int from, input int limit,
                           output int idx);
    int n;
    n = 0;
    idx = wake_find(line, from);
    while (idx < 0 && n < limit) begin
      step();
      n++;
      idx = wake_find(line, from);
    end
  endtask

  // Device-to-host flip: held in the snapshot only; in the walk a request waits
  // only for its own line. A line with no copy misses host-bias at once, a
  // device-bias copy is flushed by a demand flush ahead of the walk, and the set
  // walk leaves host-bias lines brought in during the flip alone.
  task automatic t_walk_to_host();
    int way;
    int n;
    int i200;
    int i60;
    int i61;
    int w61;
    int w62;
    int w63;
    int iw;
    int w0;
    int k0;
    int unsigned c1;
    mshr_cmd_t c;
    logic [LINE_ADDR_W-1:0] x60, x61, x62, x63, x200, h, a1, a2;
    $display("[%0d] walk: device-to-host flip, requests wait for their own line", cycle);
    walk_reset();
    flip_on     = 1'b1;
    flip_region = (LINE_ADDR_W - REGION_LINE_LSB)'(120);
    flip_bias   = BIAS_DEVICE;
    x60         = rline(120, 0, 60);
    x61         = rline(120, 1, 61);
    x62         = rline(120, 5, 62);
    x63         = rline(120, 6, 63);
    x200        = rline(120, 2, 200);
    a1          = rline(120, 3, 100);
    a2          = rline(120, 4, 101);
    h           = mk_line(5000, 60);
    install_as(0, 0, x60, LINE_M, 1'b1, pattern(330), way);
    install_as(0, 1, x61, LINE_E, 1'b1, pattern(331), way);
    w61 = way;
    install_as(0, 4, x62, LINE_E, 1'b1, pattern(335), way);
    w62 = way;
    install_as(0, 5, x63, LINE_E, 1'b1, pattern(336), way);
    w63 = way;
    // Partition 6 excludes the way of the clean copy of x63
    way_mask[6] = 16'(1 << ((w63 + 1) % NUM_WAYS));
    step(2);
    install_as(0, 2, x200, LINE_M, 1'b1, pattern(332), way);
    install_as(0, 3, h, LINE_E, 1'b0, pattern(333), way);
    srv_on  = 1'b1;
    srv_lat = 30;
    // Snapshot holds the region, hits included, and serves other lines
    flip_bias  = BIAS_TO_HOST;
    walk.op    = WALK_TO_HOST;
    walk.base  = rline(120, 0, 0);
    walk.mask  = REGION_MASK;
    walk.phase = PHASE_SNAP;
    step(2);
    send(1, 0, x60);
    send(1, 1, h);
    settle();
    expect_park(1, 0, WAIT_HOLD, 0, "snapshot: hit in the region held");
    expect_read(1, 1, pattern(333), "snapshot: other region served");
    w0 = wake_n;
    walk.phase = PHASE_WALK;
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    step(2);
    check(wake_n > w0, "phase change wakes held requests");
    // No copy in the bank: a host-bias miss at once, in a set not yet walked
    send(1, 2, a1);
    settle();
    expect_cmd(1, 2, MCMD_ALLOC, c, "walk: line absent, served at once");
    check(c.rd_op == REQ_RD_SHARED && !c.device && !c.to_device, "walk: absent line misses host-bias");
    send_fill(int'(c.idx), a1, int'(c.way), LINE_E, 1'b0, pattern(334), c1);
    settle();
    send(1, 3, a1);
    settle();
    expect_read(1, 3, pattern(334), "walk: host-bias line of the flip hits");
    // A dirty device-bias copy is flushed ahead of the walk, into any free entry
    k0 = wake_keys.size();
    send(1, 4, x200);
    settle();
    expect_park(1, 4, WAIT_LINE, 0, "walk: dirty device-bias hit waits for its line");
    wake_wait(x200, k0, 100, iw);
    check(iw >= 0, "demand flush wakes the line");
    i200 = vlog_find(x200, 0);
    check(i200 == 0, "the demand flush goes ahead of the set walk");
    check(i200 >= 0 && vlog[i200].kind == VICT_DM_WRITE && !vlog[i200].walk,
          "demand flush: device-memory write outside the walk quota");
    check(iw >= 0 && i200 >= 0 && wake_key_cyc[iw] > vlog[i200].cyc,
          "the wake follows the flush");
    step(3);
    check(i200 >= 0 && vlog[i200].has_data && vlog[i200].data == pattern(332),
          "demand flush: the dirty data leaves");
    // Decided again: the line is in the writeback buffer until its write returns
    send(1, 5, x200);
    settle();
    expect_park(1, 5, WAIT_WBB, int'(vlog[i200].idx), "walk: flushed line waits for its entry");
    n = 0;
    while (wbb[vlog[i200].idx].busy && n < 200) begin
      step();
      n++;
    end
    send(1, 6, x200);
    settle();
    expect_cmd(1, 6, MCMD_ALLOC, c, "walk: written back line misses");
    check(c.rd_op == REQ_RD_SHARED && !c.device, "walk: host-bias miss after the flush");
    // A clean device-bias copy is its own flush: a host-bias miss into its way
    k0 = wake_keys.size();
    n = vlog.size();
    send(2, 0, x61);
    settle();
    expect_cmd(2, 0, MCMD_ALLOC, c, "walk: clean device-bias hit misses at once");
    check(c.rd_op == REQ_RD_SHARED && !c.device && !c.to_device && !c.upgrade,
          "walk: host-bias miss of the clean line");
    check(int'(c.way) == w61, "walk: the miss takes the clean copy's way");
    wake_wait(x61, k0, 100, iw);
    check(iw >= 0, "the miss wakes the line");
    check(vlog_find(x61, 0) < 0, "clean device-bias line dropped");
    // A write to a clean device-bias copy misses the same way
    send(3, 0, x62, 1'b1, 0, pattern(337), '1);
    settle();
    expect_cmd(3, 0, MCMD_ALLOC, c, "walk: write to a clean device-bias copy misses at once");
    check(c.write && !c.device && !c.to_device && int'(c.way) == w62,
          "walk: host-bias write miss in the clean copy's way");
    // A copy whose way is outside the request's partition is flushed instead
    k0 = wake_keys.size();
    send(3, 1, x63, 1'b0, 6);
    settle();
    expect_park(3, 1, WAIT_LINE, 0, "walk: clean copy outside the partition waits for its line");
    wake_wait(x63, k0, 100, iw);
    check(iw >= 0, "the demand flush of the clean copy wakes the line");
    check(vlog_find(x63, 0) < 0, "clean copy outside the partition dropped");
    way_mask[6] = '1;
    step(2);
    // The set walk takes the remaining device-bias line and wakes it, and
    // leaves the host-bias line of the flip alone
    k0 = wake_keys.size();
    walk_wait(8000, n);
    step(10);
    i60 = vlog_find(x60, 0);
    check(i60 > i200 && vlog[i60].kind == VICT_DM_WRITE && vlog[i60].walk &&
          vlog[i60].data == pattern(330), "set walk: dirty device line written to device memory");
    check(wake_find(x60, k0) >= 0, "set walk wakes the line it takes");
    check(vlog_find(a1, 0) < 0, "set walk leaves the host-bias line alone");
    send(1, 7, a1);
    settle();
    expect_read(1, 7, pattern(334), "after the walk: host-bias line of the flip still hits");
    // Drain: nothing held any more; host-bias misses
    walk.phase = PHASE_DRAIN;
    step(2);
    send(2, 2, a2);
    send(2, 3, h);
    settle();
    expect_cmd(2, 2, MCMD_ALLOC, c, "drain: line served at once");
    check(c.rd_op == REQ_RD_SHARED && !c.device, "drain: host-bias miss");
    expect_read(2, 3, pattern(333), "drain: other region served");
    walk.phase = PHASE_IDLE;
    walk.op    = WALK_NONE;
    flip_bias  = BIAS_HOST;
    step(2);
    i61 = vlog.size();
    send(2, 4, x60);
    settle();
    expect_cmd(2, 4, MCMD_ALLOC, c, "after the flip: walked line misses");
    check(c.rd_op == REQ_RD_SHARED && !c.device, "after the flip: host miss");
    flip_on = 1'b0;
    srv_on  = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      mshr_release[i] = mshr[i].busy && !mshr[i].walk;
    end
    step(2);
  endtask

  // Host-to-device flip: line walk of the region's 8,192 lines of this bank
  task automatic t_walk_to_device();
    int way_e, way_m, way_s, way;
    int n;
    int idx;
    int last;
    int seen_hold;
    mshr_cmd_t c;
    mshr_cmd_t cp;
    logic [LINE_ADDR_W-1:0] le, lm, ls, lmshr, lwbb, lheld, lrd, lwr;
    bit skip[REGION_LINES];
    $display("[%0d] walk: host-to-device flip", cycle);
    walk_reset();
    flip_on     = 1'b1;
    flip_region = (LINE_ADDR_W - REGION_LINE_LSB)'(130);
    flip_bias   = BIAS_HOST;
    le          = rline(130, 0, 70);
    lm          = rline(130, 0, 71);
    ls          = rline(130, 0, 72);
    lmshr       = rline(130, 0, 73);
    lwbb        = rline(130, 0, 74);
    lheld       = rline(130, 0, 80);
    lrd         = rline(130, 5, 10);
    lwr         = rline(130, 6, 10);
    install_as(0, 0, le, LINE_E, 1'b0, pattern(340), way_e);
    install_as(0, 1, lm, LINE_M, 1'b0, pattern(341), way_m);
    install_as(0, 2, ls, LINE_S, 1'b0, pattern(342), way_s);
    send(0, 3, lmshr);
    settle();
    expect_cmd(0, 3, MCMD_ALLOC, cp, "outstanding miss before the flip");
    wbb[3].busy     = 1'b1;
    wbb[3].line     = bank_line(lwbb);
    wbb[3].kind     = VICT_DIRTY_EVICT;
    wbb[3].has_data = 1'b1;
    wbb[3].walk     = 1'b0;
    srv_hold_wbb    = 1'b1;
    walk_q          = 2;
    walk_stale      = 1'b1;
    srv_on          = 1'b1;
    srv_lat         = 8;
    srv_hold_mshr   = 1'b1;
    srv_hold_line   = bank_line(lheld);
    // Snapshot: held, hits included
    flip_bias       = BIAS_TO_DEVICE;
    walk.op         = WALK_TO_DEVICE;
    walk.base       = rline(130, 0, 0);
    walk.mask       = REGION_MASK;
    walk.phase      = PHASE_SNAP;
    step(2);
    send(1, 0, le);
    settle();
    expect_park(1, 0, WAIT_HOLD, 0, "snapshot: hit in the region held");
    walk.phase = PHASE_WALK;
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    // Misses in the walk phase take ownership and install device-bias
    send(1, 1, lrd);
    settle();
    expect_cmd(1, 1, MCMD_ALLOC, c, "walk phase: read miss");
    check(c.rd_op == REQ_RD_OWN && c.to_device && !c.device && !c.walk,
          "read miss: RdOwn to device");
    send(1, 2, lwr, 1'b1, 0, pattern(343), '1);
    settle();
    expect_cmd(1, 2, MCMD_ALLOC, c, "walk phase: full write miss");
    check(c.rd_op == REQ_RD_OWN_NODATA && c.to_device && !c.device, "full write: RdOwnNoData");
    send(1, 3, le);
    settle();
    expect_read(1, 3, pattern(340), "walk phase: hits served");
    // The line in the writeback buffer stops the walk until the entry frees
    n = 0;
    while (walk_cmds.size() == 0 || walk_cmds[$].line != bank_line(
        ls
    )) begin
      step();
      n++;
      if (n > 20000) break;
    end
    step(300);
    check(walk_cmds[$].line == bank_line(ls), $sformatf(
          "walk waits at the buffered line, last walker miss %h after %0d cycles",
          walk_cmds[$].line,
          n
          ));
    srv_hold_wbb = 1'b0;
    // A request to a line with a walker miss waits on it and never merges
    n = 0;
    seen_hold = -1;
    while (seen_hold < 0 && n < 2000) begin
      foreach (walk_cmds[k]) begin
        if (walk_cmds[k].line == bank_line(lheld)) seen_hold = int'(walk_cmds[k].idx);
      end
      step();
      n++;
    end
    check(seen_hold >= 0, "walker miss for the held line");
    send(2, 0, lheld);
    settle();
    expect_park(2, 0, WAIT_MSHR, seen_hold, "request behind a walker miss");
    srv_hold_mshr = 1'b0;
    walk_wait(400000, n);
    step(40);
    // Every line once, in order, but E, M and lines with misses
    skip[70] = 1'b1;
    skip[71] = 1'b1;
    skip[73] = 1'b1;
    skip[5*256+10] = 1'b1;
    skip[6*256+10] = 1'b1;
    check(walk_cmds.size() == REGION_LINES - 5, $sformatf(
          "line walk: %0d walker misses, expected %0d", walk_cmds.size(), REGION_LINES - 5));
    last = -1;
    foreach (walk_cmds[k]) begin
      idx = int'(walk_cmds[k].line[SET_W+5-1:0]);
      check(walk_cmds[k].line[BANK_LINE_W-1:SET_W+5] == bank_line(rline(130, 0, 0)
            ) [BANK_LINE_W-1:SET_W+5], "walker miss inside the region");
      check(idx > last && !skip[idx], $sformatf("walker miss for line %0d in order", idx));
      check(walk_cmds[k].rd_op == REQ_RD_OWN_NODATA, "walker miss sends RdOwnNoData");
      if (idx == 72) begin
        check(walk_cmds[k].upgrade && int'(walk_cmds[k].way) == way_s,
              "S line upgraded in its way");
      end else begin
        check(!walk_cmds[k].upgrade, "absent line: no upgrade");
      end
      last = idx;
    end
    check(walk_mshr_max <= 2 && walk_mshr_max > 0, $sformatf(
          "line walk: at most two walker misses, saw %0d", walk_mshr_max));
    // Drain: held
    walk.phase = PHASE_DRAIN;
    step(2);
    send(2, 1, lm);
    settle();
    expect_park(2, 1, WAIT_HOLD, 0, "drain: region held");
    walk.phase = PHASE_IDLE;
    walk.op    = WALK_NONE;
    flip_bias  = BIAS_DEVICE;
    step(2);
    // Check the upgraded line kept its data and that E, M and it are device-bias
    send(2, 2, ls);
    settle();
    expect_read(2, 2, pattern(342), "upgraded line keeps its data");
    n = vlog.size();
    way_mask[6] = 16'(1 << way_m);
    send(3, 0, rline(131, 0, 71), 1'b0, 6);
    settle();
    check(vlog.size() == n + 1 && vlog[$].kind == VICT_DM_WRITE && vlog[$].data == pattern(341),
          "walked M line leaves by a device-memory write");
    way_mask[6] = 16'(1 << way_e);
    send(3, 1, rline(131, 0, 70), 1'b0, 6);
    settle();
    check(vlog.size() == n + 1, "walked E line is device-bias and dropped");
    way_mask[6] = 16'(1 << way_s);
    send(3, 2, rline(131, 0, 72), 1'b0, 6);
    settle();
    check(vlog.size() == n + 1, "upgraded S line is device-bias E and dropped");
    flip_on    = 1'b0;
    srv_on     = 1'b0;
    walk_q     = 4;
    walk_stale = 1'b0;
  endtask

  // Accept a snoop of a line, then keep its tracker busy as the snoop engine does
  task automatic snoop_accept(input int tracker, input logic [LINE_ADDR_W-1:0] line);
    snp_new_valid = 1'b1;
    snp_new_line  = line;
    step();
    snp_new_valid           = 1'b0;
    snp_pend_valid[tracker] = 1'b1;
    snp_pend_line[tracker]  = line;
  endtask

  // Evict a line of region 150 through a miss of region 151 confined to its way
  task automatic evict_way(input int slot, input logic [LINE_ADDR_W-1:0] line, input int way,
                           output int found);
    int n;
    n = vlog.size();
    way_mask[6] = 16'(1 << way);
    send(3, slot, mk_line(151 * 32 + 31, line_set(line)), 1'b0, 6);
    settle();
    way_mask[6] = '1;
    found = -1;
    for (int i = n; i < vlog.size(); i++) begin
      if (vlog[i].line == bank_line(line)) found = i;
    end
  endtask

  // Wait for a number of walker misses or a cycle limit
  task automatic walk_cmds_wait(input int count, input int limit);
    int n;
    n = 0;
    while (walk_cmds.size() < count && n < limit) begin
      step();
      n++;
    end
  endtask

  function automatic int walk_idx(input mshr_cmd_t c);
    return int'(c.line[SET_W+5-1:0]);
  endfunction

  // A host-to-device walk leaves a line with a pending snoop until the
  // snoop's response has been accepted, then takes it again
  task automatic t_walk_snoop_pending();
    int way_x;
    int found;
    int n;
    int last;
    int way_r[3];
    logic [LINE_ADDR_W-1:0] lx;
    logic [LINE_ADDR_W-1:0] lr[3];
    $display("[%0d] walk: host-to-device flip and pending snoops", cycle);
    walk_reset();
    flip_on     = 1'b1;
    flip_region = (LINE_ADDR_W - REGION_LINE_LSB)'(150);
    flip_bias   = BIAS_HOST;
    walk_q      = 4;
    walk_stale  = 1'b0;
    srv_lat     = 2;
    lx          = rline(150, 0, 3);
    install_as(0, 0, lx, LINE_M, 1'b0, pattern(400), way_x);
    for (int k = 0; k < 3; k++) begin
      lr[k] = rline(150, 0, 20 + 8 * k);
      install_as(0, 1 + k, lr[k], LINE_E, 1'b0, pattern(401 + k), way_r[k]);
    end

    // Two SnpCur of the M line before the flip, both answered and held by the host
    snoop_accept(1, lx);
    send_snp(1, lx, SNP_CUR);
    settle();
    check(snp_log[1].rsp == RSP_FWD_M && snp_data_log[1] == pattern(400),
          "pending snoop: SnpCur on M answered RspFwdM");
    snoop_accept(5, lx);
    send_snp(5, lx, SNP_CUR);
    settle();
    check(snp_log[5].rsp == RSP_S, "pending snoop: second SnpCur answered RspS");

    // Walk: lines 0 to 2 get walker misses and the snooped line stops the walk
    srv_on    = 1'b1;
    flip_bias = BIAS_TO_DEVICE;
    walk_begin(WALK_TO_DEVICE, rline(150, 0, 0), REGION_MASK);
    walk_cmds_wait(4, 300);
    check(walk_cmds.size() == 3 && walk_idx(walk_cmds[$]) == 2, $sformatf(
          "pending snoop: walk stops ahead of the snooped line after %0d walker misses",
          walk_cmds.size()
          ));
    evict_way(10, lx, way_x, found);
    check(found >= 0 && vlog[found].kind == VICT_CLEAN_EVICT,
          "pending snoop: line left host-bias E, leaves by CleanEvict");
    snp_pend_valid[1] = 1'b0;
    step(60);
    check(walk_cmds.size() == 3, "pending snoop: walk waits for the second response");
    snp_pend_valid[5] = 1'b0;
    walk_cmds_wait(5, 300);
    check(walk_cmds.size() >= 5 && walk_idx(walk_cmds[3]) == 3 && walk_idx(walk_cmds[4]) == 4,
          "pending snoop: snooped line walked again after the responses");

    // Snoop accepted in the cycle the walk op issues (C1), in C2 and in C3
    for (int k = 0; k < 3; k++) begin
      n = 0;
      while (!(u_dut.take_walk && u_dut.walk_line == bank_line(
          lr[k]
      )) && n < 2000) begin
        step();
        n++;
      end
      check(n < 2000, $sformatf("race %0d: walk op issued", k));
      step(k);
      snoop_accept(2, lr[k]);
      n = walk_cmds.size();
      step(60);
      check(walk_cmds.size() == n, $sformatf("race %0d: walk waits at the snooped line", k));
      evict_way(11 + k, lr[k], way_r[k], found);
      if (k < 2) begin
        check(found >= 0 && vlog[found].kind == VICT_CLEAN_EVICT, $sformatf(
              "race %0d: line left host-bias E, leaves by CleanEvict", k));
      end else begin
        check(found < 0, "race 2: op ahead of the snoop made the line device-bias, dropped");
      end
      check(walk_cmds.size() == n, $sformatf("race %0d: walk still waits", k));
      snp_pend_valid[2] = 1'b0;
      walk_cmds_wait(n + 2, 300);
      check(walk_cmds.size() >= n + 2 && walk_cmds[n].line == bank_line(lr[k]) && walk_idx(
            walk_cmds[n+1]) == walk_idx(walk_cmds[n]) + 1, $sformatf(
            "race %0d: line walked again after the response", k));
    end

    // The walk ends with every line once and in order
    walk_wait(400000, n);
    check(walk_cmds.size() == REGION_LINES, $sformatf(
          "pending snoop: %0d walker misses, expected %0d", walk_cmds.size(), REGION_LINES));
    last = -1;
    foreach (walk_cmds[k]) begin
      check(walk_idx(walk_cmds[k]) > last, "pending snoop: walker misses in order");
      last = walk_idx(walk_cmds[k]);
    end
    walk_end();
    flip_on   = 1'b0;
    flip_bias = BIAS_HOST;
    srv_on    = 1'b0;
  endtask

  // Wait until the walker holds the given set and wants a slot. The walker's
  // own state is read only to time the stimulus.
  task automatic wait_walker_at(input int set);
    int n;
    n = 0;
    while (!(u_dut.u_walk.cur_valid_r && int'(u_dut.u_walk.cur_set_r) == set && u_dut.walk_want) &&
           n < 5000) begin
      step();
      n++;
    end
    check(n < 5000, $sformatf("walker reaches set %0d", set));
  endtask

  // The cycle before the walker wants the set
  task automatic wait_walker_pick(input int set);
    int n;
    n = 0;
    while (!(u_dut.u_walk.pick_seq && int'(u_dut.u_walk.seq_r[SET_W-1:0]) == set) && n < 5000) begin
      step();
      n++;
    end
    check(n < 5000, $sformatf("walker picks set %0d", set));
  endtask

  // Walk ops right behind tag writes of the same set see them through the bypass
  task automatic t_walk_bypass();
    int way;
    int n;
    int i;
    logic [LINE_ADDR_W-1:0] lx, ly, lz;
    $display("[%0d] walk: bypass of older tag writes in the set", cycle);
    for (int gap = 0; gap < 2; gap++) begin
      walk_reset();
      srv_on = 1'b1;
      srv_lat = 4;
      ly = rline(150, 0, 30);
      lx = rline(150, 1, 30);
      install_as(0, 0, ly, LINE_E, 1'b0, pattern(360), way);
      install_as(0, 1, lx, LINE_M, 1'b0, pattern(361), way);
      walk.op    = WALK_FLUSH;
      walk.base  = rline(150, 0, 0);
      walk.mask  = REGION_MASK;
      walk.phase = PHASE_WALK;
      walk.start = 1'b1;
      step();
      walk.start = 1'b0;
      wait_walker_at(30);
      // Write hit E to M one or two cycles ahead of the walk op
      send(1, 0, ly, 1'b1, 0, pattern(362), '1);
      if (gap == 1) begin
        send(1, 1, mk_line(7100, 99));
      end
      walk_wait(4000, n);
      step(10);
      i = vlog_find(ly, 0);
      check(i >= 0 && vlog[i].kind == VICT_DIRTY_EVICT && vlog[i].data == pattern(362), $sformatf(
            "gap %0d: line written just ahead of the walk is flushed", gap));
      check(vlog_find(ly, i + 1) < 0 && vlog_find(lx, vlog_find(lx, 0) + 1) < 0, $sformatf(
            "gap %0d: each line leaves once", gap));
      check(vlog.size() == 2, $sformatf("gap %0d: two victims, saw %0d", gap, vlog.size()));
      walk.phase = PHASE_IDLE;
      walk.op    = WALK_NONE;
    end
    // A victim handed off one or two cycles ahead of the walk op leaves once,
    // and a line snooped away two cycles ahead is not walked
    for (int gap = 0; gap < 3; gap++) begin
      walk_reset();
      lz = rline(151, 0, 31);
      install_as(0, 0, lz, LINE_M, 1'b0, pattern(363 + gap), way);
      way_mask[5] = 16'(1 << way);
      srv_on = 1'b1;
      srv_lat = 4;
      walk.op = WALK_INVAL;
      walk.base = rline(151, 0, 0);
      walk.mask = REGION_MASK;
      walk.phase = PHASE_WALK;
      walk.start = 1'b1;
      step();
      walk.start = 1'b0;
      if (gap == 2) begin
        // The snoop claims the slot in which the walker first wants set 31
        wait_walker_pick(31);
        send_snp(7, lz, SNP_INV);
        // Let the port ready see the snoop gone before the next request
        #1;
      end else begin
        wait_walker_at(31);
        send(1, 2, mk_line(7000, 31), 1'b0, 5);
      end
      if (gap >= 1) begin
        send(1, 3, mk_line(7100, 99));
      end
      walk_wait(4000, n);
      step(10);
      if (gap == 2) begin
        check(snp_log[7].rsp == RSP_FWD_M && snp_data_log[7] == pattern(365),
              "snooped line answered with its data");
        check(vlog.size() == 0, $sformatf("snooped line not walked, %0d victims", vlog.size()));
      end else begin
        check(vlog.size() == 1 && !vlog[0].walk && vlog[0].data == pattern(363 + gap), $sformatf(
              "gap %0d: victim of a miss leaves once, %0d victims", gap, vlog.size()));
      end
      walk.phase = PHASE_IDLE;
      walk.op    = WALK_NONE;
    end
    srv_on = 1'b0;
  endtask


  // A request parked with WAIT_NOW is sent again until it is served
  task automatic send_until_served(input int port, input int slot,
                                   input logic [LINE_ADDR_W-1:0] line, input int part,
                                   output int tries);
    int key;
    key   = port * SLOTS + slot;
    tries = 0;
    do begin
      send(port, slot, line, 1'b0, part);
      settle();
      tries++;
    end while (res_n[key] == 1 && res_log[key].kind == RES_PARK &&
               res_log[key].wait_kind == WAIT_NOW && tries < 4);
  endtask

  // Victim choice right behind a recency update and behind a way-mask change
  task automatic t_victim_behind();
    int way_a, way_b, tries, n;
    mshr_cmd_t c;
    logic [LINE_ADDR_W-1:0] la, lb;
    $display("[%0d] victim choice right behind a touch and a mask change", cycle);
    walk_reset();
    way_mask[3] = 16'h0003;
    la = mk_line(8000, 44);
    lb = mk_line(8001, 44);
    install_as(0, 0, la, LINE_M, 1'b0, pattern(370), way_a, 3);
    install_as(0, 1, lb, LINE_M, 1'b0, pattern(371), way_b, 3);
    // B was filled last, so a read of A just ahead makes B the victim
    n = vlog.size();
    send(1, 0, la);
    send_until_served(1, 1, mk_line(8002, 44), 3, tries);
    expect_read(1, 0, pattern(370), "touch just ahead of the miss");
    expect_cmd(1, 1, MCMD_ALLOC, c, "miss right behind a touch");
    check(int'(c.way) == way_b, "victim is the way not touched");
    check(vlog.size() == n + 1 && vlog[$].line == bank_line(lb) && vlog[$].data == pattern(371),
          $sformatf("dirty victim B with its data after %0d tries", tries));
    // A mask changed while the miss is in flight applies to its victim
    way_mask[4] = 16'h0003;
    send(2, 0, mk_line(8003, 45), 1'b0, 4);
    way_mask[4] = 16'h0030;
    settle();
    if (res_n[2*SLOTS] == 1) begin
      expect_park(2, 0, WAIT_NOW, 0, "miss behind a mask change looks again");
      send(2, 0, mk_line(8003, 45), 1'b0, 4);
      settle();
    end
    expect_cmd(2, 0, MCMD_ALLOC, c, "miss under the new mask");
    check(c.way inside {4'd4, 4'd5}, $sformatf("victim way %0d inside the new mask", c.way));
    way_mask = '1;
  endtask


  // Port read offered early and cancelled in its C2: nothing changes
  task automatic send_cancel(input int port, input int slot, input logic [LINE_ADDR_W-1:0] line,
                             input int part = 0);
    send(port, slot, line, 1'b0, part);
    req_cancel = 1'b1;
    step();
    req_cancel = 1'b0;
  endtask

  task automatic t_cancel();
    int way_a;
    int way_b;
    int vn;
    int hn;
    int mn;
    int wk;
    mshr_cmd_t c;
    mshr_cmd_t m;
    logic [LINE_ADDR_W-1:0] la, lb, lc;
    $display("[%0d] cancelled port reads change nothing", cycle);
    walk_reset();
    way_mask[6] = 16'h0300;
    la = mk_line(700, 30);
    lb = mk_line(701, 30);
    lc = mk_line(702, 30);
    install_as(0, 30, la, LINE_M, 1'b0, pattern(700), way_a, 6);
    install_as(0, 31, lb, LINE_E, 1'b0, pattern(701), way_b, 6);
    check(way_a == 8 && way_b == 9, "cancel: lines in ways 8 and 9");
    vn = vict_n;
    hn = hits[0] + hits[1] + hits[2] + hits[3];
    mn = misses[0] + misses[1] + misses[2] + misses[3];
    wk = wake_keys.size();
    // A cancelled hit on A would make B the pseudo-LRU victim
    send_cancel(1, 30, la, 6);
    settle();
    check(res_n[1 * SLOTS + 30] == 0 && cmd_n[1 * SLOTS + 30] == 0, "cancelled hit: no result");
    check(hits[0] + hits[1] + hits[2] + hits[3] == hn, "cancelled hit: no hit event");
    // A cancelled miss would allocate and hand the dirty A over as a victim
    send_cancel(1, 31, lc, 6);
    settle();
    check(res_n[1 * SLOTS + 31] == 0 && cmd_n[1 * SLOTS + 31] == 0,
          "cancelled miss: no result, no command");
    check(vict_n == vn && misses[0] + misses[1] + misses[2] + misses[3] == mn,
          "cancelled miss: no victim, no miss event");
    for (int i = 0; i < MSHRS; i++) begin
      check(!(mshr[i].busy && mshr[i].line == bank_line(lc)), "cancelled miss: no MSHR");
    end
    // The same miss, not cancelled, finds the recency and the ways unchanged
    send(1, 32, lc, 1'b0, 6);
    settle();
    expect_cmd(1, 32, MCMD_ALLOC, c, "miss after the cancels");
    check(int'(c.way) == way_a, "recency unchanged: A is still the victim");
    check(vict_n == vn + 1 && vict_last.line == bank_line(la) &&
          vict_last.kind == VICT_DIRTY_EVICT, "dirty A leaves once");
    // A cancelled read of the line with the MSHR would merge
    send_cancel(2, 30, lc, 6);
    settle();
    check(res_n[2 * SLOTS + 30] == 0 && cmd_n[2 * SLOTS + 30] == 0, "cancelled merge: nothing");
    send(2, 31, lc, 1'b0, 6);
    settle();
    expect_cmd(2, 31, MCMD_MERGE, m, "merge after the cancel");
    check(m.idx == c.idx, "merge into the allocated MSHR");
    check(wake_keys.size() == wk, "no wake from the cancelled reads");
    // A cancel for a request behind a cancelled one only cancels its own op
    send_cancel(3, 30, lb, 6);
    send(3, 31, lb, 1'b0, 6);
    settle();
    check(res_n[3 * SLOTS + 30] == 0, "cancelled hit: no result");
    expect_read(3, 31, pattern(701), "read right behind a cancelled one hits");
    mshr_release[c.idx] = 1'b1;
    step(2);
    for (int i = 0; i < WBBS; i++) begin
      wbb[i].busy = 1'b0;
    end
    way_mask = '1;
  endtask

  // More device-bias copies asked for than the flush list holds: the rest have
  // their sets walked first, and every line is woken. Then a reset in mid-walk.
  task automatic t_walk_urgent_full();
    int way;
    int n;
    int i;
    int k0;
    logic [LINE_ADDR_W-1:0] l[6];
    $display("[%0d] walk: flush list overflow and reset in mid-walk", cycle);
    walk_reset();
    flip_on     = 1'b1;
    flip_region = (LINE_ADDR_W - REGION_LINE_LSB)'(160);
    flip_bias   = BIAS_DEVICE;
    for (int k = 0; k < 6; k++) begin
      l[k] = rline(160, k, 250 - k);
      install_as(0, k, l[k], LINE_M, 1'b1, pattern(380 + k), way);
    end
    srv_on     = 1'b1;
    srv_lat    = 2;
    flip_bias  = BIAS_TO_HOST;
    walk.op    = WALK_TO_HOST;
    walk.base  = rline(160, 0, 0);
    walk.mask  = REGION_MASK;
    walk.phase = PHASE_WALK;
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    // No writeback entry free: flushes wait in the list, which takes four lines
    wbb_hold = '1;
    k0 = wake_keys.size();
    for (int k = 0; k < 6; k++) begin
      send(1, k, l[k]);
    end
    settle();
    for (int k = 0; k < 6; k++) begin
      expect_park(1, k, WAIT_LINE, 0, $sformatf("device-bias line in set %0d waits", 250 - k));
    end
    step(30);
    check(vlog.size() == 0 && wake_keys.size() == k0, "no flush while no entry is free");
    wbb_hold = '0;
    n = 0;
    while (vlog.size() < 6 && n < 300) begin
      step();
      n++;
    end
    step(4);
    check(vlog.size() == 6, $sformatf("six lines written back within 300 cycles, saw %0d",
                                      vlog.size()));
    // The four listed lines are flushed on demand, the other two had their sets
    // listed as urgent and walked ahead of the set order
    for (int k = 0; k < 6; k++) begin
      i = vlog_find(l[k], 0);
      check(i >= 0 && vlog[i].kind == VICT_DM_WRITE && vlog[i].data == pattern(380 + k),
            $sformatf("line %0d written to device memory", k));
      check(i >= 0 && vlog[i].walk == (k >= 4), $sformatf("line %0d %s", k,
            (k >= 4) ? "taken by the urgent set walk" : "flushed on demand"));
      check(wake_find(l[k], k0) >= 0, $sformatf("line %0d woken", k));
    end
    check(!walk_done, "walk still running");
    // Reset in mid-walk: the walker stops and the next walk starts afresh
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    check(!walk_done && !wake_hold && !wake_line, "walk done and wakes low in reset");
    while (!init_done) begin
      check(!walk_done, "no walk done during the reset walk");
      step();
    end
    n = vlog.size();
    step(50);
    check(vlog.size() == n && !walk_done, "no walk after reset until a start");
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    walk_wait(4000, i);
    check(vlog.size() == n, "the cache is empty after reset");
    walk.phase = PHASE_IDLE;
    walk.op    = WALK_NONE;
    flip_bias  = BIAS_HOST;
    flip_on    = 1'b0;
    srv_on     = 1'b0;
  endtask

  // Saturated port traffic: the walker still takes one slot in 32
  task automatic t_walk_rate();
    int way;
    int n;
    int lows;
    int taken;
    $display("[%0d] walk: slot rate under saturated port traffic", cycle);
    walk_reset();
    install_as(0, 0, mk_line(6000, 3), LINE_E, 1'b0, pattern(350), way);
    walk.op    = WALK_FLUSH;
    walk.base  = rline(140, 0, 0);
    walk.mask  = REGION_MASK;
    walk.phase = PHASE_WALK;
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    n          = 0;
    lows       = 0;
    taken      = 0;
    while (!walk_done && n < 20000) begin
      if (req_ready) begin
        req_valid = 1'b1;
        req.port  = PORT_W'(n % NUM_PORTS);
        req.slot  = SLOT_W'(60 + (n / NUM_PORTS) % 4);
        req.line  = mk_line(6000, 3);
        req.write = 1'b0;
        req.part  = '0;
        taken++;
      end else begin
        lows++;
      end
      step();
      req_valid = 1'b0;
      n++;
    end
    settle();
    check(walk_done, "walk ends under saturated traffic");
    check(n <= NUM_SETS * 40, $sformatf("walk of 256 empty sets took %0d cycles", n));
    check(lows <= n / 32 + 2 && lows >= NUM_SETS, $sformatf("walker took %0d of %0d slots", lows, n
          ));
    check(hits[0] + hits[1] + hits[2] + hits[3] >= taken, "port requests all hit");
    walk.phase = PHASE_IDLE;
    walk.op    = WALK_NONE;
  endtask

  // Range invalidate of one set that saturated traffic keeps refilling with
  // lines of the range, half of them dirty: the walk ends on the lines it found
  task automatic t_walk_refill();
    localparam int SET = 70;
    localparam int LIMIT = 30000;
    logic [LINE_ADDR_W-1:0] first[NUM_WAYS];
    logic [LINE_ADDR_W-1:0] miss_line;
    mshr_cmd_t c;
    int way;
    int n;
    int refills;
    int tag;
    int miss_key;
    int unsigned fill_due;
    bit miss_out;
    bit fill_wait;
    $display("[%0d] walk: range invalidate of a set under constant refills", cycle);
    walk_reset();
    install_as(0, 0, mk_line(6000, 3), LINE_E, 1'b0, pattern(370), way);
    for (int k = 0; k < NUM_WAYS; k++) begin
      first[k] = mk_line(8000 + k, SET);
      install_as(0, 1 + k, first[k], (k % 2 == 1) ? LINE_M : LINE_S, 1'b0, pattern(371 + k), way);
    end
    srv_on  = 1'b1;
    srv_lat = 8;
    walk.op    = WALK_INVAL;
    walk.base  = mk_line(0, SET);
    walk.mask  = {{TAG_W{1'b0}}, {SET_W{1'b1}}, {BANK_W{1'b1}}};
    walk.phase = PHASE_WALK;
    walk.start = 1'b1;
    step();
    walk.start = 1'b0;
    n          = 0;
    refills    = 0;
    tag        = 8100;
    miss_out   = 1'b0;
    fill_wait  = 1'b0;
    miss_key   = 2 * SLOTS + 40;
    while (!walk_done && n < LIMIT) begin
      // Fill the miss a few cycles after its command, dirty for every other line
      if (fill_valid && fill_take_seen) begin
        fill_valid = 1'b0;
        miss_out   = 1'b0;
        refills++;
      end
      if (fill_wait && cycle >= fill_due && !fill_valid) begin
        fill_wait   = 1'b0;
        fill_valid  = 1'b1;
        fill.tag_only = 1'b0;
        fill.idx    = c.idx;
        fill.set    = line_set(miss_line);
        fill.tag    = line_tag(miss_line);
        fill.way    = c.way;
        fill.state  = (tag % 2 == 1) ? LINE_M : LINE_S;
        fill.device = 1'b0;
        fill_data   = pattern(tag);
      end
      if (miss_out && !fill_wait && !fill_valid && cmd_n[miss_key] > 0) begin
        c         = cmd_log[miss_key];
        fill_wait = 1'b1;
        fill_due  = cycle + 4;
      end else if (miss_out && !fill_wait && !fill_valid && res_n[miss_key] > 0) begin
        miss_out = 1'b0;
      end

      // A miss into the set whenever none is out, hits to another set otherwise
      req_valid = 1'b0;
      if (req_ready && !fill_valid) begin
        req_valid = 1'b1;
        req.write = 1'b0;
        req.part  = '0;
        req.mshr_grant = 1'b0;
        if (!miss_out) begin
          tag++;
          miss_line = mk_line(tag, SET);
          req.port = PORT_W'(miss_key / SLOTS);
          req.slot = SLOT_W'(miss_key % SLOTS);
          req.line = miss_line;
          res_n[miss_key] = 0;
          cmd_n[miss_key] = 0;
          grant_cyc[miss_key] = cycle;
          miss_out = 1'b1;
        end else begin
          req.port = PORT_W'(n % NUM_PORTS);
          req.slot = SLOT_W'(60 + (n / NUM_PORTS) % 4);
          req.line = mk_line(6000, 3);
        end
      end
      step();
      req_valid = 1'b0;
      n++;
    end
    while (fill_valid && !fill_take_seen) begin
      step();
    end
    fill_valid = 1'b0;
    settle();
    check(walk_done, $sformatf("refilled set: walk ends, %0d cycles and %0d refills", n, refills));
    check(refills > NUM_WAYS, $sformatf("refilled set: %0d refills during the walk", refills));
    check(walk_wbb_max <= walk_q, "refilled set: walker within its quota");
    step(40);
    srv_on = 1'b0;
    walk.phase = PHASE_IDLE;
    walk.op    = WALK_NONE;
    // Every line valid at the start has left: it misses, or parks for a buffer entry
    for (int k = 0; k < NUM_WAYS; k++) begin
      send(1, k, first[k]);
      settle();
      check(!(res_n[SLOTS+k] == 1 && res_log[SLOTS+k].kind == RES_READ),
            $sformatf("refilled set: line %0d of the set at the start misses", k));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic against a data model
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    K_IDLE,
    K_WAIT,
    K_FLIGHT,
    K_MSHR
  } key_state_e;

  typedef struct {
    int          idx;
    int unsigned due;
  } fill_job_t;

  localparam int RND_SLOT = 56;
  localparam int RND_SLOTS = 4;
  localparam int RND_TAGS = 6;
  localparam int RND_SETS = 3;
  // Under full load the walker issues an op at least every 36 cycles. Allow an
  // op per set and as many again for the lines in range and their retries.
  localparam int RND_WALK_LIMIT = 2 * NUM_SETS * 36;

  bit                            rnd_on;
  bit                            rnd_drain;
  bit                            fill_take_seen;
  bit                            snp_take_seen;
  bit                            req_take_seen;
  int                            rkey;
  int                            rnd_done;
  int                            rnd_checked;
  int                            snp_tracker;
  key_state_e                    kst            [  KEYS];
  int unsigned                   kdue           [  KEYS];
  logic        [LINE_ADDR_W-1:0] kline          [  KEYS];
  bit                            kwrite         [  KEYS];
  logic        [     DATA_W-1:0] kdata          [  KEYS];
  logic        [     STRB_W-1:0] kstrb          [  KEYS];
  int                            kpart          [  KEYS];
  bit                            kclaim         [  KEYS];
  bit                            kgrant         [  KEYS];
  int                            grants_open;
  int                            mreq           [ MSHRS]                     [$];
  logic        [     DATA_W-1:0] mwdata         [ MSHRS];
  logic        [     STRB_W-1:0] mstrb          [ MSHRS];
  bit                            mwrite         [ MSHRS];
  logic        [     DATA_W-1:0] mfill          [ MSHRS];
  fill_job_t                     fillq          [     $];
  logic        [LINE_ADDR_W-1:0] snp_line       [SNOOPS];
  logic        [BANK_LINE_W-1:0] wbb_line       [  WBBS];
  logic        [     DATA_W-1:0] latest         [logic    [BANK_LINE_W-1:0]];
  logic        [     DATA_W-1:0] host_mem       [logic    [BANK_LINE_W-1:0]];

  function automatic logic [DATA_W-1:0] latest_of(input logic [BANK_LINE_W-1:0] l);
    return latest.exists(l) ? latest[l] : pattern(int'(l[31:0]));
  endfunction

  function automatic logic [DATA_W-1:0] host_of(input logic [BANK_LINE_W-1:0] l);
    return host_mem.exists(l) ? host_mem[l] : pattern(int'(l[31:0]));
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] rnd_line();
    return mk_line(5000 + $urandom_range(RND_TAGS - 1), 20 + $urandom_range(RND_SETS - 1));
  endfunction

  always @(posedge clk) begin
    fill_take_seen = fill_valid && fill_ready;
    snp_take_seen  = snp_valid && snp_ready;
    req_take_seen  = req_valid && req_ready;
  end

  // Model updates in decide-stage order: results (C5) before fills (C4)
  always @(posedge clk) begin
    int key;
    logic [BANK_LINE_W-1:0] l;
    if (rst_n && (rnd_on || rnd_drain)) begin
      if (res_valid) begin
        key = int'({res.port, res.slot});
        l   = bank_line(kline[key]);
        check(kst[key] == K_FLIGHT && cycle == grant_cyc[key] + 4, "random: result in C5");
        if (res.kind == RES_READ) begin
          check(res_data == latest_of(l), $sformatf("random: read data of line %h", l));
          rnd_checked++;
          kst[key] = K_IDLE;
          rnd_done++;
        end else if (res.kind == RES_WRITE) begin
          latest[l] = merge(latest_of(l), kdata[key], kstrb[key]);
          kst[key]  = K_IDLE;
          rnd_done++;
        end else begin
          kst[key]  = K_WAIT;
          kdue[key] = cycle + ((res.wait_kind == WAIT_NOW) ? 1 : $urandom_range(2, 12));
        end
        // A port keeps an MSHR claim through its retries, as the ports do, and a
        // grant only through a retry at once
        if (res.kind == RES_PARK && res.wait_kind == WAIT_MSHR_ANY) begin
          kclaim[key] = 1'b1;
        end else if (!(res.kind == RES_PARK && res.wait_kind == WAIT_NOW)) begin
          kclaim[key] = 1'b0;
        end
        if (!(res.kind == RES_PARK && res.wait_kind == WAIT_NOW)) begin
          kgrant[key] = 1'b0;
        end
      end
      if (snp_res_valid && !snp_res.retry && snp_res.rsp == RSP_FWD_M) begin
        l = bank_line(snp_line[snp_res.tracker]);
        check(snp_res_data == latest_of(l), $sformatf("random: RspFwdM data of line %h", l));
        host_mem[l] = snp_res_data;
        rnd_checked++;
      end
      if (vict_valid) begin
        wbb_line[vict.idx] = vict.line;
      end
      if (vict_data_valid) begin
        l = wbb_line[vict_data_idx];
        check(vict_data == latest_of(l), $sformatf("random: victim data of line %h", l));
        rnd_checked++;
      end
      if (cmd_valid) begin
        key = int'({cmd.port, cmd.slot});
        kst[key] = K_MSHR;
        kclaim[key] = 1'b0;
        kgrant[key] = 1'b0;
        if (cmd.op == MCMD_ALLOC) begin
          mreq[cmd.idx].delete();
          mwrite[cmd.idx] = cmd.write;
          mwdata[cmd.idx] = cmd_wdata;
          mstrb[cmd.idx]  = cmd.strb;
          fillq.push_back('{idx: int'(cmd.idx), due: cycle + $urandom_range(3, 30)});
        end
        mreq[cmd.idx].push_back(key);
      end
      if (fill_done_valid) begin
        latest[mshr[fill_done_idx].line] = mfill[fill_done_idx];
        for (int i = 0; i < mreq[fill_done_idx].size(); i++) begin
          kst[mreq[fill_done_idx][i]] = K_IDLE;
          rnd_done++;
        end
        mreq[fill_done_idx].delete();
      end
    end
  end

  // Drivers of fills, snoops, buffer progress and port requests
  always begin
    int pick  [$];
    int key;
    bit clash;
    @(posedge clk);
    #1;
    if (rnd_on || rnd_drain) begin
      if (req_take_seen) begin
        kst[rkey]  = K_FLIGHT;
        wdata.data = kdata[rkey];
        wdata.strb = kwrite[rkey] ? kstrb[rkey] : ~kstrb[rkey];
      end
      req_valid = 1'b0;

      if (fill_take_seen) begin
        fill_valid = 1'b0;
      end
      if (!fill_valid && fillq.size() > 0 && fillq[0].due <= cycle) begin
        key = fillq[0].idx;
        fillq.pop_front();
        mfill[key] = mwrite[key] ? merge(host_of(mshr[key].line), mwdata[key], mstrb[key]) :
            host_of(mshr[key].line);
        fill_valid = 1'b1;
        fill.idx = MSHR_W'(key);
        fill.set = mshr[key].line[SET_W-1:0];
        fill.tag = mshr[key].line[BANK_LINE_W-1:SET_W];
        fill.way = mshr[key].way;
        fill.state = (mwrite[key] || mshr[key].upgrade) ?
            LINE_M : ($urandom_range(1) == 1) ? LINE_E : LINE_S;
        fill.device = 1'b0;
        fill.tag_only = 1'b0;
        fill_data = mfill[key];
      end

      if (snp_take_seen) begin
        snp_valid = 1'b0;
      end
      if (rnd_on && !snp_valid && $urandom_range(7) == 0) begin
        snp_tracker           = (snp_tracker + 1) % SNOOPS;
        snp_line[snp_tracker] = rnd_line();
        snp_valid             = 1'b1;
        snp.tracker           = SNOOP_W'(snp_tracker);
        snp.line              = snp_line[snp_tracker];
        snp.op                = snp_op_e'($urandom_range(2));
      end

      // Evicts are presented, then accepted; dirty data reaches host memory
      for (int i = 0; i < WBBS; i++) begin
        if (wbb[i].busy && (wbb[i].has_data || wbb[i].kind == VICT_CLEAN_EVICT)) begin
          if (wbb[i].presented && $urandom_range(3) == 0) begin
            if (wbb[i].kind == VICT_DIRTY_EVICT) begin
              host_mem[wbb[i].line] = wbb[i].data;
            end
            wbb[i].busy = 1'b0;
          end else if ($urandom_range(7) == 0) begin
            wbb[i].presented = 1'b1;
          end
        end
      end

      #1;
      if (req_ready) begin
        pick.delete();
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int s = RND_SLOT; s < RND_SLOT + RND_SLOTS; s++) begin
            key = p * SLOTS + s;
            if ((kst[key] == K_IDLE && rnd_on) ||
                (kst[key] == K_WAIT && kdue[key] <= cycle && (!kclaim[key] || kgrant[key]))) begin
              pick.push_back(key);
            end
          end
        end
        if (pick.size() > 0) begin
          rkey = pick[$urandom_range(pick.size()-1)];
          if (kst[rkey] == K_IDLE) begin
            // Same-line requests of one port stay in order
            kline[rkey] = rnd_line();
            clash = 1'b0;
            for (int s = RND_SLOT; s < RND_SLOT + RND_SLOTS; s++) begin
              key = (rkey / SLOTS) * SLOTS + s;
              if (key != rkey && kst[key] != K_IDLE && kline[key] == kline[rkey]) begin
                clash = 1'b1;
              end
            end
            kwrite[rkey] = $urandom_range(2) == 0;
            kdata[rkey]  = {16{$urandom()}} ^ pattern($urandom());
            kstrb[rkey]  = ($urandom_range(1) == 0) ? '1 : {2{$urandom()}};
            kpart[rkey]  = $urandom_range(2);
          end else begin
            clash = 1'b0;
          end
          if (!clash) begin
            req_valid = 1'b1;
            req.port = PORT_W'(rkey / SLOTS);
            req.slot = SLOT_W'(rkey % SLOTS);
            req.line = kline[rkey];
            req.write = kwrite[rkey];
            req.part = PART_W'(kpart[rkey]);
            req.mshr_grant = kgrant[rkey];
            grant_cyc[rkey] = cycle;
            if (kst[rkey] == K_IDLE) begin
              kst[rkey]  = K_WAIT;
              kdue[rkey] = cycle;
            end
          end
        end
      end
    end
  end

  // Registered flags of the MSHR claimants, as the ports drive them. A grant goes
  // to a parked claimant, or to the next one to park if it finds none.
  always @(posedge clk) begin
    bit any;
    bit parked;
    if (!rst_n) begin
      grants_open = 0;
    end else if (wake_mshr_grant) begin
      grants_open++;
      grants_seen++;
    end
    for (int k = 0; k < KEYS && grants_open > 0; k++) begin
      if (kclaim[k] && !kgrant[k] && kst[k] == K_WAIT) begin
        kgrant[k] = 1'b1;
        kdue[k] = cycle;
        grants_open--;
      end
    end
    any = 1'b0;
    parked = 1'b0;
    for (int k = 0; k < KEYS; k++) begin
      any |= kclaim[k];
      parked |= kclaim[k] && !kgrant[k] && kst[k] == K_WAIT;
    end
    mshr_waiting  <= (rnd_on || rnd_drain) ? any : dir_waiting;
    mshr_claimant <= (rnd_on || rnd_drain) ? parked : dir_claimant;
  end

  // Flushes and invalidates of ranges of the random lines, one after another
  bit          rnd_walk_on;
  int          rnd_walks;
  int unsigned rnd_walk_gap;
  int unsigned rnd_walk_begin;

  always begin
    int pick;
    @(posedge clk);
    #1;
    if (rnd_walk_on) begin
      if (walk.phase == PHASE_WALK && !walk.start && walk_done) begin
        check(cycle - rnd_walk_begin < RND_WALK_LIMIT, "random: walk ends");
        walk.phase = PHASE_IDLE;
        walk.op    = WALK_NONE;
        rnd_walks++;
        rnd_walk_gap = cycle + $urandom_range(2, 40);
      end else if (walk.phase == PHASE_IDLE && cycle >= rnd_walk_gap && !rnd_drain) begin
        pick = $urandom_range(3);
        walk.op = ($urandom_range(1) == 0) ? WALK_FLUSH : WALK_INVAL;
        walk.base = mk_line(5000, 20 + $urandom_range(2));
        unique case (pick)
          0: walk.mask = {{(TAG_W - 3) {1'b1}}, {(SET_W + BANK_W + 3) {1'b0}}};
          1: walk.mask = {{(TAG_W - 1) {1'b1}}, {(SET_W + BANK_W + 1) {1'b0}}};
          2: walk.mask = {{(TAG_W - 3) {1'b1}}, 3'b000, {SET_W{1'b1}}, {BANK_W{1'b1}}};
          default: begin
            walk.base = rnd_line();
            walk.mask = '1;
          end
        endcase
        walk_q         = $urandom_range(1, 4);
        walk.phase     = PHASE_WALK;
        walk.start     = 1'b1;
        rnd_walk_begin = cycle;
      end else begin
        walk.start = 1'b0;
      end
    end
  end

  task automatic t_random(input int cycles, input bit with_walks = 1'b0);
    int busy;
    $display("[%0d] random traffic for %0d cycles%s", cycle, cycles,
             with_walks ? " with range walks" : "");
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    while (!init_done) begin
      step();
    end
    way_mask    = '1;
    way_mask[1] = 16'h000f;
    way_mask[2] = 16'h0003;
    lag_free    = 1'b1;
    rnd_done    = 0;
    rnd_checked = 0;
    snp_tracker = 0;
    latest.delete();
    host_mem.delete();
    fillq.delete();
    for (int k = 0; k < KEYS; k++) begin
      kst[k]    = K_IDLE;
      kclaim[k] = 1'b0;
      kgrant[k] = 1'b0;
    end
    rnd_walks    = 0;
    rnd_walk_gap = cycle;
    walk_stale   = with_walks;
    rnd_walk_on  = with_walks;
    rnd_on = 1'b1;
    step(cycles);
    rnd_on    = 1'b0;
    rnd_drain = 1'b1;
    for (int t = 0; t < 2000; t++) begin
      busy = 0;
      for (int k = 0; k < KEYS; k++) begin
        busy += int'(kst[k] != K_IDLE);
      end
      if (busy == 0 && !snp_valid && !fill_valid && walk.phase == PHASE_IDLE) begin
        break;
      end
      step();
    end
    check(busy == 0, $sformatf("random: %0d requests never finished", busy));
    check(walk.phase == PHASE_IDLE, "random: last walk ended");
    step(8);
    rnd_drain   = 1'b0;
    rnd_walk_on = 1'b0;
    walk_stale  = 1'b0;
    walk_q      = 4;
    $display("[%0d] random: %0d requests finished, %0d data checks, %0d walks", cycle, rnd_done,
             rnd_checked, rnd_walks);
    if (with_walks) begin
      check(rnd_walks >= cycles / 8000, "random: too few walks");
    end
    check(rnd_done > cycles / 4 && rnd_checked > cycles / 20, "random: too little traffic");
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    lag_free      = 1'b0;
    mshr_hold     = '0;
    wbb_hold      = '0;
    way_mask      = '1;
    req_valid     = 1'b0;
    req           = '0;
    wdata         = '0;
    fill_valid    = 1'b0;
    fill          = '0;
    fill_data     = '0;
    snp_valid     = 1'b0;
    snp           = '0;
    vict_n        = 0;
    vict_data_n   = 0;
    rnd_on        = 1'b0;
    rnd_drain     = 1'b0;
    rnd_walk_on   = 1'b0;
    walk          = '0;
    walk_q        = 4;
    walk_stale    = 1'b0;
    wake_n        = 0;
    mshr_release  = '0;
    flip_on       = 1'b0;
    flip_region   = '0;
    flip_bias     = BIAS_HOST;
    srv_on        = 1'b0;
    srv_hold_mshr = 1'b0;
    srv_hold_wbb  = 1'b0;
    srv_filling   = 1'b0;
    walk_mshr_max = 0;
    walk_wbb_max  = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hits[p]   = 0;
      misses[p] = 0;
    end
    snp_pend_valid = '0;
    snp_pend_line  = '0;
    snp_new_valid  = 1'b0;
    snp_new_line   = '0;
    req_cancel     = 1'b0;
    step(3);
    rst_n = 1'b1;
    t_reset_walk();
    t_read_hit_after_fill();
    t_fill_bypass();
    t_victim_mask();
    t_invalid_first();
    t_reserved();
    t_free_lag();
    t_write_hits();
    t_upgrade();
    t_victims();
    t_wbb_full();
    t_snoops();
    t_snoop_upgrade();
    t_snoop_wbb();
    t_walk_flush();
    t_walk_inval();
    t_walk_quota();
    t_walk_to_host();
    t_walk_to_device();
    t_walk_snoop_pending();
    t_walk_rate();
    t_walk_bypass();
    t_victim_behind();
    t_cancel();
    t_walk_urgent_full();
    t_walk_refill();
    t_reserved_dirty();
    t_mshr_grant();
    t_random(4000);
    t_random(30000, 1'b1);
    step(5);
    if (errors == 0) begin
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

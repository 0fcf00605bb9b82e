// Miss tracker slice unit testbench

module rdc_mshr_slice_tb;
  import rdc_pkg::*;

  localparam logic [BANK_W-1:0] BANK = 2'd1;
  localparam int TIMEOUT = 200;
  localparam int FILL_DONE_DELAY = 3;

  typedef struct {
    dlv_t              dlv;
    logic [DATA_W-1:0] data;
    int                cycle;
  } dlv_rec_t;

  typedef struct {
    fill_t             fill;
    logic [DATA_W-1:0] data;
  } fill_rec_t;

  typedef struct {
    int idx;
    int due;
  } done_rec_t;

  typedef struct {
    req_rd_t rd;
    int      cycle;
  } rd_rec_t;

  // Tag-only fill due from a walker miss
  typedef struct {
    int                     idx;
    logic [BANK_LINE_W-1:0] line;
    int                     way;
  } tag_fill_t;

  logic                        i_clk;
  logic                        i_rst_n;

  // DUT connections
  logic      [BANK_LINE_W-1:0] cam_line;
  mshr_cam_t                   cam;
  logic      [      MSHRS-1:0] way_held;
  logic                        free_avail;
  logic      [     MSHR_W-1:0] free_idx;
  logic                        cmd_valid;
  mshr_cmd_t                   cmd;
  logic      [     DATA_W-1:0] cmd_wdata;
  logic                        fill_valid;
  fill_t                       fill;
  logic      [     DATA_W-1:0] fill_data;
  logic                        fill_ready;
  logic                        fill_done_valid;
  logic      [     MSHR_W-1:0] fill_done_idx;
  logic                        rd_valid;
  req_rd_t                     rd;
  logic                        rd_take;
  logic                        ev_valid;
  req_ev_t                     ev;
  logic                        ev_take;
  logic                        ev_done;
  logic                        go_valid;
  logic      [     MSHR_W-1:0] go_idx;
  go_kind_e                    go_kind;
  logic                        data_valid;
  logic      [     MSHR_W-1:0] data_idx;
  logic      [     DATA_W-1:0] data;
  logic      [     DATA_W-1:0] data_late;
  logic                        dm_rd_valid;
  dm_rd_t                      dm_rd;
  logic                        dm_rd_ready;
  logic                        dm_rdata_valid;
  logic                        dm_rdata_ready;
  logic      [     MSHR_W-1:0] dm_rdata_idx;
  logic      [     DATA_W-1:0] dm_rdata;
  logic                        dm_rdata_err;
  logic                        dlv_valid;
  dlv_t                        dlv;
  logic      [     DATA_W-1:0] dlv_data;
  logic                        dlv_ready;
  logic                        commit_valid;
  logic      [     MSHR_W-1:0] commit_idx;
  logic                        squash_valid;
  logic      [     MSHR_W-1:0] squash_idx;
  epoch_t    [      MSHRS-1:0] epoch;
  logic                        snp_chk_valid;
  logic      [BANK_LINE_W-1:0] snp_chk_line;
  snp_op_e                     snp_chk_op;
  snp_chk_t                    snp_chk;
  logic      [ MSHR_CNT_W-1:0] free_count;
  int                          idle_prev;
  logic      [      MSHRS-1:0] wake_mshr;
  logic                        proto_err;
  logic                        dm_rd_err;
  logic      [LINE_ADDR_W-1:0] dm_rd_err_line;
  logic                        retry_evt;
  walk_ctl_t                   walk;
  logic      [            2:0] walk_quota;
  logic                        walk_avail;
  logic                        snap_busy;
  logic                        match_busy;

  // Scoreboard state
  int                          cycle;
  int                          errors;
  int                          dlv_ready_pct;
  bit                          ev_take_en;
  int                          proto_errs;
  int                          retry_evts;
  int                          dm_rd_errs;
  int                          free_wakes;
  int                          walk_peak;
  int                          walk_frees_same_cycle;
  dlv_rec_t                    rec_dummy;
  dlv_rec_t                    dlv_q                 [$];
  fill_rec_t                   fill_q                [$];
  rd_rec_t                     rd_q                  [$];
  dm_rd_t                      dm_q                  [$];
  req_ev_t                     ev_q                  [$];
  int                          commit_q              [$];
  int                          squash_q              [$];
  done_rec_t                   fill_done_q           [$];
  int                          ev_done_due;
  int                          ev_done_delay;
  int                          ev_done_seen;

  rdc_mshr_slice #(
      .BANK(BANK)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cam_line       (cam_line),
      .o_cam            (cam),
      .o_way_held       (way_held),
      .o_free_avail     (free_avail),
      .o_free_idx       (free_idx),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .i_cmd_wdata      (cmd_wdata),
      .o_fill_valid     (fill_valid),
      .o_fill           (fill),
      .o_fill_data      (fill_data),
      .i_fill_ready     (fill_ready),
      .i_fill_done_valid(fill_done_valid),
      .i_fill_done_idx  (fill_done_idx),
      .o_rd_valid       (rd_valid),
      .o_rd             (rd),
      .i_rd_take        (rd_take),
      .o_ev_valid       (ev_valid),
      .o_ev             (ev),
      .i_ev_take        (ev_take),
      .i_ev_done        (ev_done),
      .i_go_valid       (go_valid),
      .i_go_idx         (go_idx),
      .i_go_kind        (go_kind),
      .i_data_valid     (data_valid),
      .i_data_idx       (data_idx),
      .i_data           (data_late),
      .o_dm_rd_valid    (dm_rd_valid),
      .o_dm_rd          (dm_rd),
      .i_dm_rd_ready    (dm_rd_ready),
      .i_dm_rdata_valid (dm_rdata_valid),
      .o_dm_rdata_ready (dm_rdata_ready),
      .i_dm_rdata_idx   (dm_rdata_idx),
      .i_dm_rdata       (dm_rdata),
      .i_dm_rdata_err   (dm_rdata_err),
      .o_dlv_valid      (dlv_valid),
      .o_dlv            (dlv),
      .o_dlv_data       (dlv_data),
      .i_dlv_ready      (dlv_ready),
      .o_commit_valid   (commit_valid),
      .o_commit_idx     (commit_idx),
      .o_squash_valid   (squash_valid),
      .o_squash_idx     (squash_idx),
      .o_epoch          (epoch),
      .i_snp_chk_valid  (snp_chk_valid),
      .i_snp_chk_line   (snp_chk_line),
      .i_snp_chk_op     (snp_chk_op),
      .o_snp_chk        (snp_chk),
      .o_free_count     (free_count),
      .o_wake_mshr      (wake_mshr),
      .o_proto_err      (proto_err),
      .o_dm_rd_err      (dm_rd_err),
      .o_dm_rd_err_line (dm_rd_err_line),
      .o_retry_evt      (retry_evt),
      .i_walk           (walk),
      .i_walk_quota     (walk_quota),
      .o_walk_avail     (walk_avail),
      .o_snap_busy      (snap_busy),
      .o_match_busy     (match_busy)
  );

  // Clock
  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // Line data patterns
  function automatic logic [DATA_W-1:0] pattern(input int seed);
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) begin
      value[w*32+:32] = 32'h9e37_79b9 * (seed + 1) + 32'h0101_0101 * w;
    end
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] host, input logic [DATA_W-1:0] wdata, input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] value;
    for (int b = 0; b < STRB_W; b++) begin
      value[b*8+:8] = strb[b] ? wdata[b*8+:8] : host[b*8+:8];
    end
    return value;
  endfunction

  function automatic logic [BANK_LINE_W-1:0] mkline(input int n);
    return BANK_LINE_W'(64'h5_0000_0000 + 64'(n) * 64'h1_0103);
  endfunction

  // Host data follows its tag by one cycle, as the response router delivers it
  always @(posedge i_clk) begin
    data_late <= data;
  end

  // Responders and monitors
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
      idle_prev = -1;
    end else begin
      cycle <= cycle + 1;
      if (dlv_valid && dlv_ready) begin
        dlv_q.push_back('{dlv: dlv, data: dlv_data, cycle: cycle});
      end
      if (fill_valid && fill_ready) begin
        fill_q.push_back('{fill: fill, data: fill_data});
        fill_done_q.push_back('{idx: int'(fill.idx), due: cycle + FILL_DONE_DELAY});
      end
      if (rd_valid && rd_take) begin
        rd_q.push_back('{rd: rd, cycle: cycle});
      end
      if (dm_rd_valid && dm_rd_ready) begin
        dm_q.push_back(dm_rd);
      end
      if (ev_done) begin
        ev_done_seen <= cycle;
      end
      if (ev_valid && ev_take) begin
        ev_q.push_back(ev);
        ev_done_due <= cycle + ev_done_delay;
      end
      if (commit_valid) begin
        commit_q.push_back(int'(commit_idx));
      end
      if (squash_valid) begin
        squash_q.push_back(int'(squash_idx));
      end
      if (proto_err) begin
        proto_errs <= proto_errs + 1;
      end
      if (retry_evt) begin
        retry_evts <= retry_evts + 1;
      end
      if (dm_rd_err) begin
        dm_rd_errs <= dm_rd_errs + 1;
      end
      // Check the free count against the idle MSHRs of the cycle before
      begin
        int idle_now;
        idle_now = 0;
        for (int i = 0; i < MSHRS; i++) begin
          idle_now += int'(dut.u_table.ctl_r[i].phase == 3'd0);
        end
        if (i_rst_n && idle_prev >= 0 && int'(free_count) != idle_prev) begin
          $error("free count %0d, expected %0d", free_count, idle_prev);
          errors++;
        end
        if (i_rst_n && idle_prev >= 0 && idle_now > idle_prev) begin
          free_wakes <= free_wakes + 1;
        end
        idle_prev = i_rst_n ? idle_now : -1;
      end
      // Count walker misses from the MSHR state, and walker frees that share a cycle
      begin
        int valid_walks;
        int walk_frees;
        valid_walks = 0;
        walk_frees  = 0;
        for (int i = 0; i < MSHRS; i++) begin
          if (dut.u_table.ctl_r[i].phase != 3'd0 && dut.u_table.info_r[i].walk) begin
            valid_walks++;
            if (dut.u_table.o_free_now[i]) begin
              walk_frees++;
            end
          end
        end
        if (valid_walks > walk_peak) begin
          walk_peak <= valid_walks;
        end
        if (walk_frees > 1) begin
          walk_frees_same_cycle <= walk_frees_same_cycle + 1;
        end
      end
      if (walk_avail && !free_avail) begin
        errors++;
        $error("walker offered an MSHR with none free at cycle %0d", cycle);
      end
    end
  end

  // Host lane, evict lane, delivery and fill handshakes
  always @(negedge i_clk) begin
    rd_take         <= rd_valid && ($urandom_range(0, 3) != 0);
    dlv_ready       <= ($urandom_range(0, 99) < dlv_ready_pct);
    fill_ready      <= ($urandom_range(0, 3) != 0);
    dm_rd_ready     <= ($urandom_range(0, 1) != 0);
    ev_take         <= ev_valid && ev_take_en && ($urandom_range(0, 1) != 0);
    ev_done         <= (cycle == ev_done_due);
    fill_done_valid <= 1'b0;
    if (fill_done_q.size() > 0 && fill_done_q[0].due <= cycle) begin
      fill_done_valid <= 1'b1;
      fill_done_idx   <= MSHR_W'(fill_done_q[0].idx);
      fill_done_q.pop_front();
    end
  end

  // Checks
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(negedge i_clk);
  endtask

  // Allocate an MSHR at the offered index
  task automatic alloc(output int idx, input logic [BANK_LINE_W-1:0] line, input int port,
                       input int slot, input bit write = 0, input logic [STRB_W-1:0] strb = '0,
                       input logic [DATA_W-1:0] wdata = '0, input bit device = 0,
                       input bit upgrade = 0, input int way = 3, input bit to_device = 0,
                       input bit own = 0);
    int n;
    n = 0;
    while (!free_avail) begin
      tick();
      n++;
      if (n > TIMEOUT) begin
        check(0, "no free MSHR offered");
        return;
      end
    end
    idx = int'(free_idx);
    tick();
    cmd_valid = 1'b1;
    cmd = '0;
    cmd.op = MCMD_ALLOC;
    cmd.idx = MSHR_W'(idx);
    cmd.line = line;
    cmd.way = WAY_W'(way);
    cmd.device = device;
    cmd.upgrade = upgrade;
    cmd.rd_op   = !write ? (own ? REQ_RD_OWN : REQ_RD_SHARED) :
        (&strb ? REQ_RD_OWN_NODATA : REQ_RD_OWN);
    cmd.to_device = to_device;
    cmd.port = PORT_W'(port);
    cmd.slot = SLOT_W'(slot);
    cmd.write = write;
    cmd.strb = strb;
    cmd_wdata = wdata;
    tick();
    cmd_valid = 1'b0;
  endtask

  task automatic merge_read(input int idx, input int port, input int slot);
    cmd_valid = 1'b1;
    cmd       = '0;
    cmd.op    = MCMD_MERGE;
    cmd.idx   = MSHR_W'(idx);
    cmd.port  = PORT_W'(port);
    cmd.slot  = SLOT_W'(slot);
    tick();
    cmd_valid = 1'b0;
  endtask

  // Host messages
  task automatic host_data(input int idx, input logic [DATA_W-1:0] value);
    data_valid = 1'b1;
    data_idx   = MSHR_W'(idx);
    data       = value;
    tick();
    data_valid = 1'b0;
  endtask

  task automatic host_go(input int idx, input go_kind_e kind);
    go_valid = 1'b1;
    go_idx   = MSHR_W'(idx);
    go_kind  = kind;
    tick();
    go_valid = 1'b0;
  endtask

  task automatic host_both(input int idx, input logic [DATA_W-1:0] value, input go_kind_e kind);
    data_valid = 1'b1;
    data_idx   = MSHR_W'(idx);
    data       = value;
    go_valid   = 1'b1;
    go_idx     = MSHR_W'(idx);
    go_kind    = kind;
    tick();
    data_valid = 1'b0;
    go_valid   = 1'b0;
  endtask

  // Snoop check: the line a cycle ahead, optionally with a GO applied in the check cycle
  task automatic snoop(input logic [BANK_LINE_W-1:0] line, input snp_op_e op, output snp_chk_t res,
                       input bit with_go = 0, input int go_to = 0, input go_kind_e kind = GO_E);
    snp_chk_line = line;
    if (with_go) begin
      go_valid = 1'b1;
      go_idx   = MSHR_W'(go_to);
      go_kind  = kind;
    end
    tick();
    go_valid      = 1'b0;
    snp_chk_valid = 1'b1;
    snp_chk_op    = op;
    #1;
    res = snp_chk;
    tick();
    snp_chk_valid = 1'b0;
  endtask

  task automatic dm_return(input int idx, input logic [DATA_W-1:0] value, input bit err);
    dm_rdata_valid = 1'b1;
    dm_rdata_idx   = MSHR_W'(idx);
    dm_rdata       = value;
    dm_rdata_err   = err;
    #1;
    while (!dm_rdata_ready) begin
      tick();
      #1;
    end
    tick();
    dm_rdata_valid = 1'b0;
  endtask

  // Wait for the read request of an MSHR on the host lane
  task automatic wait_rd(input int idx, input req_rd_e op, input logic [BANK_LINE_W-1:0] line,
                         output int at);
    int n;
    n  = 0;
    at = -1;
    while (n < TIMEOUT) begin
      for (int k = 0; k < rd_q.size(); k++) begin
        if (rd_q[k].rd.tag == {1'b0, BANK, MSHR_W'(idx)}) begin
          check(rd_q[k].rd.op == op, $sformatf("request opcode of MSHR %0d", idx));
          check(rd_q[k].rd.line == {line, BANK}, $sformatf("request line of MSHR %0d", idx));
          at = rd_q[k].cycle;
          rd_q.delete(k);
          return;
        end
      end
      tick();
      n++;
    end
    check(0, $sformatf("no request for MSHR %0d", idx));
  endtask

  task automatic wait_dlv(input int port, input int slot, output dlv_rec_t rec);
    int n;
    n = 0;
    while (n < TIMEOUT) begin
      for (int k = 0; k < dlv_q.size(); k++) begin
        if (dlv_q[k].dlv.port == PORT_W'(port) && dlv_q[k].dlv.slot == SLOT_W'(slot)) begin
          rec = dlv_q[k];
          dlv_q.delete(k);
          return;
        end
      end
      tick();
      n++;
    end
    check(0, $sformatf("no delivery for port %0d slot %0d", port, slot));
  endtask

  task automatic expect_read(input int port, input int slot, input logic [DATA_W-1:0] value,
                             input bit spec, input int idx, output dlv_rec_t rec);
    wait_dlv(port, slot, rec);
    check(rec.dlv.kind == RES_READ && rec.dlv.resp == AXI_RESP_OKAY, $sformatf(
          "read result kind of port %0d slot %0d", port, slot));
    check(rec.data == value, $sformatf("read data of port %0d slot %0d", port, slot));
    check(rec.dlv.spec == spec, $sformatf("speculative flag of port %0d slot %0d", port, slot));
    check(rec.dlv.mshr == MSHR_W'(idx), $sformatf("MSHR of port %0d slot %0d", port, slot));
    check(rec.dlv.epoch.go == !spec, $sformatf("epoch GO bit of port %0d slot %0d", port, slot));
  endtask

  task automatic expect_write(input int port, input int slot, input axi_resp_e resp);
    dlv_rec_t rec;
    wait_dlv(port, slot, rec);
    check(rec.dlv.kind == RES_WRITE && rec.dlv.resp == resp, $sformatf(
          "write result of port %0d slot %0d", port, slot));
  endtask

  task automatic expect_fill(input int idx, input line_state_e state,
                             input logic [DATA_W-1:0] value, input logic [BANK_LINE_W-1:0] line,
                             input bit device = 0);
    int n;
    n = 0;
    while (n < TIMEOUT) begin
      for (int k = 0; k < fill_q.size(); k++) begin
        if (fill_q[k].fill.idx == MSHR_W'(idx)) begin
          check(fill_q[k].fill.state == state, $sformatf("fill state of MSHR %0d", idx));
          check(fill_q[k].data == value, $sformatf("fill data of MSHR %0d", idx));
          check({fill_q[k].fill.tag, fill_q[k].fill.set} == line, $sformatf(
                "fill line of MSHR %0d", idx));
          check(fill_q[k].fill.device == device, $sformatf("fill bias of MSHR %0d", idx));
          fill_q.delete(k);
          return;
        end
      end
      tick();
      n++;
    end
    check(0, $sformatf("no fill for MSHR %0d", idx));
  endtask

  task automatic expect_event(ref int q[$], input int idx, input string what);
    int n;
    n = 0;
    while (n < TIMEOUT) begin
      for (int k = 0; k < q.size(); k++) begin
        if (q[k] == idx) begin
          q.delete(k);
          return;
        end
      end
      tick();
      n++;
    end
    check(0, $sformatf("no %s for MSHR %0d", what, idx));
  endtask

  // Wait until an MSHR is free again
  task automatic wait_idle(input int idx);
    int n;
    n = 0;
    while (dut.u_table.ctl_r[idx].phase != 3'd0 && n < TIMEOUT) begin
      tick();
      n++;
    end
    check(n < TIMEOUT, $sformatf("MSHR %0d did not free", idx));
  endtask

  task automatic expect_quiet(input string what);
    check(dlv_q.size() == 0, $sformatf("unexpected deliveries after %s", what));
    check(fill_q.size() == 0, $sformatf("unexpected fills after %s", what));
    check(rd_q.size() == 0, $sformatf("unexpected requests after %s", what));
    check(commit_q.size() == 0, $sformatf("unexpected commits after %s", what));
    check(squash_q.size() == 0, $sformatf("unexpected squashes after %s", what));
    dlv_q.delete();
    fill_q.delete();
    rd_q.delete();
    commit_q.delete();
    squash_q.delete();
  endtask

  // Read miss, data before GO, speculative first beat from the arriving data
  task automatic test_data_before_go();
    int idx;
    int at;
    int data_cycle;
    dlv_rec_t rec;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] value;
    $display("test: read miss, data before GO");
    line  = mkline(1);
    value = pattern(1);
    alloc(idx, line, 0, 5);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    data_cycle = cycle;
    host_data(idx, value);
    expect_read(0, 5, value, 1, idx, rec);
    check(rec.cycle == data_cycle + 2, $sformatf(
          "first beat %0d cycles after data", rec.cycle - data_cycle));
    tick(3);
    host_go(idx, GO_E);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_E, value, line);
    wait_idle(idx);
    expect_quiet("data before GO");
  endtask

  // Read miss, GO before data, non-speculative delivery
  task automatic test_go_before_data();
    int idx;
    int at;
    dlv_rec_t rec;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] value;
    snp_chk_t res;
    $display("test: read miss, GO before data");
    line  = mkline(2);
    value = pattern(2);
    alloc(idx, line, 1, 7);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    host_go(idx, GO_S);
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_WAIT_FILL && res.idx == MSHR_W'(idx), "snoop after GO waits");
    tick(2);
    host_data(idx, value);
    expect_read(1, 7, value, 0, idx, rec);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_S, value, line);
    wait_idle(idx);
    expect_quiet("GO before data");
  endtask

  // Reads from three ports merged on one miss
  task automatic test_merge();
    int idx;
    int at;
    dlv_rec_t rec;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] value;
    $display("test: merged reads from several ports");
    line  = mkline(3);
    value = pattern(3);
    alloc(idx, line, 0, 1);
    merge_read(idx, 1, 2);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    host_data(idx, value);
    tick(2);
    merge_read(idx, 2, 3);
    expect_read(0, 1, value, 1, idx, rec);
    expect_read(1, 2, value, 1, idx, rec);
    expect_read(2, 3, value, 1, idx, rec);
    merge_read(idx, 3, 4);
    expect_read(3, 4, value, 1, idx, rec);
    // GO-M does not answer RdShared: dropped, the miss goes on waiting
    proto_errs = 0;
    host_go(idx, GO_M);
    tick(2);
    check(proto_errs == 1, "GO-M for RdShared is dropped");
    check(commit_q.size() == 0 && fill_q.size() == 0, "dropped GO-M ends nothing");
    proto_errs = 0;
    host_go(idx, GO_E);
    tick();
    merge_read(idx, 0, 9);
    expect_read(0, 9, value, 0, idx, rec);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_E, value, line);
    wait_idle(idx);
    check(proto_errs == 0, "GO-E for RdShared accepted");
    expect_quiet("merge");
  endtask

  // SnpInv between data and GO on a partial write miss with a merged reader
  task automatic test_poison_write();
    int idx;
    int at;
    dlv_rec_t rec;
    snp_chk_t res;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] stale;
    logic [DATA_W-1:0] fresh;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] strb;
    $display("test: SnpInv poisons a write miss between data and GO");
    line  = mkline(4);
    stale = pattern(40);
    fresh = pattern(41);
    wdata = pattern(42);
    strb  = 64'h0000_ffff_0000_00f0;
    alloc(idx, line, 2, 11, 1, strb, wdata);
    merge_read(idx, 3, 12);
    wait_rd(idx, REQ_RD_OWN, line, at);
    host_data(idx, stale);
    expect_read(3, 12, merge(stale, wdata, strb), 1, idx, rec);
    check(rec.dlv.epoch.attempt == epoch[idx].attempt, "speculative delivery epoch");
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "SnpInv answered RspI");
    expect_event(squash_q, idx, "squash");
    check(epoch[idx].attempt == rec.dlv.epoch.attempt + 1'b1, "attempt advanced by poison");
    merge_read(idx, 0, 13);
    tick(3);
    host_go(idx, GO_E);
    // Poisoned GO-E: CleanEvict first, then the read is sent again
    begin
      int n;
      n = 0;
      while (ev_q.size() == 0 && n < TIMEOUT) begin
        tick();
        n++;
      end
      check(ev_q.size() == 1 && ev_q[0].op == REQ_CLEAN_EVICT && ev_q[0].line == {line, BANK},
            "CleanEvict after poisoned GO-E");
      ev_q.delete();
    end
    wait_rd(idx, REQ_RD_OWN, line, at);
    check(fill_q.size() == 0 && commit_q.size() == 0, "nothing installed from poisoned attempt");
    host_data(idx, fresh);
    expect_read(0, 13, merge(fresh, wdata, strb), 1, idx, rec);
    host_go(idx, GO_E);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_M, merge(fresh, wdata, strb), line);
    expect_write(2, 11, AXI_RESP_OKAY);
    wait_idle(idx);
    expect_quiet("poisoned write");
  endtask

  // GO-Retry: squash, back off, resend
  task automatic test_retry();
    int idx;
    int at;
    int retry_cycle;
    dlv_rec_t rec;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] first;
    logic [DATA_W-1:0] second;
    $display("test: GO-Retry with backoff");
    line   = mkline(5);
    first  = pattern(50);
    second = pattern(51);
    alloc(idx, line, 1, 20);
    merge_read(idx, 2, 21);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    host_data(idx, first);
    expect_read(1, 20, first, 1, idx, rec);
    expect_read(2, 21, first, 1, idx, rec);
    retry_cycle = cycle;
    host_go(idx, GO_RETRY);
    merge_read(idx, 3, 22);
    expect_event(squash_q, idx, "squash");
    wait_rd(idx, REQ_RD_SHARED, line, at);
    check(at - retry_cycle >= RETRY_BACKOFF, $sformatf(
          "resent %0d cycles after GO-Retry", at - retry_cycle));
    check(retry_evts == 1, "one retry event");
    check(dlv_q.size() == 0, "no delivery during backoff");
    host_both(idx, second, GO_S);
    expect_read(3, 22, second, 1, idx, rec);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_S, second, line);
    wait_idle(idx);
    retry_evts = 0;
    expect_quiet("retry");
  endtask

  // Snoop races on upgrades and GO in the same cycle
  task automatic test_snoop_cases();
    int idx;
    int at;
    dlv_rec_t rec;
    snp_chk_t res;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] wdata;
    $display("test: snoop checks on an upgrade and with GO in the same cycle");
    line  = mkline(6);
    wdata = pattern(60);
    alloc(idx, line, 0, 30, 1, '1, wdata, 0, 1, 9);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    snoop(line, SNP_DATA, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_S, "SnpData on upgrade answers RspS");
    snoop(line, SNP_INV, res, 1, idx, GO_E);
    check(res.action == SCHK_WAIT_FILL, "SnpInv with GO in the same cycle waits for the fill");
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_M, wdata, line);
    expect_write(0, 30, AXI_RESP_OKAY);
    wait_idle(idx);
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_LOOKUP, "snoop after free looks up the tags");

    // SnpInv on an upgrade in flight: poison and invalidate the S copy
    line = mkline(7);
    alloc(idx, line, 1, 31, 1, '1, wdata, 0, 1, 2);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_INV_TAGS && res.rsp == RSP_I, "SnpInv on upgrade invalidates tags");
    snoop(line, SNP_DATA, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "second snoop on poisoned miss");
    expect_event(squash_q, idx, "squash");
    host_go(idx, GO_S);
    check(proto_errs == 0, "no protocol error before GO-S");
    tick(2);
    check(proto_errs == 1, "GO-S for RdOwnNoData is dropped");
    host_go(idx, GO_M);
    begin
      int n;
      n = 0;
      while (ev_q.size() == 0 && n < TIMEOUT) begin
        tick();
        n++;
      end
      check(ev_q.size() == 1, "CleanEvict after poisoned GO-M");
      ev_q.delete();
    end
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_go(idx, GO_E);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_M, wdata, line);
    expect_write(1, 31, AXI_RESP_OKAY);
    wait_idle(idx);

    // Unexpected host messages
    proto_errs = 0;
    host_go(idx, GO_E);
    host_data(idx, wdata);
    tick(2);
    check(proto_errs == 2, "messages for an idle MSHR are dropped");
    proto_errs = 0;
    expect_quiet("snoop cases");
  endtask

  // Snoops against the CleanEvict of a poisoned GO-E before it is presented
  task automatic test_evict_cancel();
    int idx;
    int at;
    dlv_rec_t rec;
    snp_chk_t res;
    logic [BANK_LINE_W-1:0] line;
    $display("test: snoop cancels a CleanEvict that is not yet presented");
    line = mkline(12);
    alloc(idx, line, 3, 50);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    host_data(idx, pattern(120));
    expect_read(3, 50, pattern(120), 1, idx, rec);
    snoop(line, SNP_INV, res);
    expect_event(squash_q, idx, "squash");
    ev_take_en = 1'b0;
    merge_read(idx, 2, 51);
    host_go(idx, GO_E);
    tick(4);
    check(ev_valid, "CleanEvict waiting");
    snoop(line, SNP_CUR, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_S, "SnpCur keeps the CleanEvict");
    check(ev_valid, "CleanEvict kept");
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "SnpInv cancels the CleanEvict");
    tick();
    check(!ev_valid, "CleanEvict withdrawn");
    ev_take_en = 1'b1;
    wait_rd(idx, REQ_RD_SHARED, line, at);
    check(ev_q.size() == 0, "no CleanEvict sent");
    host_both(idx, pattern(121), GO_S);
    expect_read(2, 51, pattern(121), 1, idx, rec);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_S, pattern(121), line);
    wait_idle(idx);
    expect_quiet("evict cancel");
  endtask

  // Snoops after GO-E on a poisoned attempt: the owed CleanEvict answers like a clean E entry
  task automatic test_poisoned_go_snoops();
    int idx;
    int at;
    int n;
    snp_chk_t res;
    logic [BANK_LINE_W-1:0] line;
    $display("test: snoops on a poisoned attempt after GO-E");

    // SnpData while the data is still due takes the line: no CleanEvict, RdShared again
    line = mkline(13);
    alloc(idx, line, 0, 52);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "SnpInv poisons the read");
    host_go(idx, GO_E);
    snoop(line, SNP_DATA, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_S, "SnpData after poisoned GO-E: RspS");
    snoop(line, SNP_CUR, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "snoop after the evict was dropped");
    host_data(idx, pattern(130));
    wait_rd(idx, REQ_RD_SHARED, line, at);
    check(ev_q.size() == 0, "no CleanEvict after SnpData took the line");
    host_both(idx, pattern(131), GO_S);
    expect_read(0, 52, pattern(131), 1, idx, rec_dummy);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_S, pattern(131), line);
    wait_idle(idx);

    // SnpCur keeps the CleanEvict; a snoop while it is presented waits for its acceptance
    line = mkline(14);
    alloc(idx, line, 1, 53);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    snoop(line, SNP_INV, res, 1, idx, GO_E);
    check(res.action == SCHK_WAIT_FILL, "GO-E before SnpInv in one cycle");
    host_data(idx, pattern(139));
    expect_read(1, 53, pattern(139), 0, idx, rec_dummy);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_E, pattern(139), line);
    wait_idle(idx);
    alloc(idx, line, 1, 54);
    wait_rd(idx, REQ_RD_SHARED, line, at);
    snoop(line, SNP_INV, res);
    host_data(idx, pattern(140));
    snoop(line, SNP_CUR, res, 1, idx, GO_E);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_S, "SnpCur with poisoned GO-E: RspS");
    ev_done_delay = 30;
    n = 0;
    while (ev_q.size() == 0 && n < TIMEOUT) begin
      tick();
      n++;
    end
    check(ev_q.size() == 1 && ev_q[0].op == REQ_CLEAN_EVICT, "CleanEvict kept by SnpCur");
    ev_q.delete();
    tick(2);
    snoop(line, SNP_INV, res);
    ev_done_seen = -1;
    check(res.action == SCHK_WAIT_EVICT && res.idx == MSHR_W'(idx),
          "snoop on a presented CleanEvict waits for it");
    n = 0;
    while (!wake_mshr[idx] && n < TIMEOUT) begin
      tick();
      n++;
    end
    check(wake_mshr[idx] && ev_done_seen >= 0 && cycle > ev_done_seen,
          "accepted CleanEvict wakes the waiting snoop");
    ev_done_delay = 2;
    wait_rd(idx, REQ_RD_SHARED, line, at);
    host_both(idx, pattern(141), GO_E);
    expect_read(1, 54, pattern(141), 1, idx, rec_dummy);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_E, pattern(141), line);
    wait_idle(idx);
    squash_q.delete();
    expect_quiet("poisoned GO-E snoops");
  endtask

  // Host data for 32 misses on 32 consecutive cycles
  task automatic test_burst();
    int idx[MSHRS];
    int at;
    bit is_write[MSHRS];
    logic [STRB_W-1:0] strb[MSHRS];
    logic [BANK_LINE_W-1:0] line[MSHRS];
    dlv_rec_t rec;
    $display("test: 32 host data arrivals on consecutive cycles");
    for (int k = 0; k < MSHRS; k++) begin
      line[k] = mkline(100 + k);
      is_write[k] = (k % 3) == 1;
      strb[k] = {$urandom, $urandom} | 64'h1;
      if (is_write[k]) begin
        alloc(idx[k], line[k], k % NUM_PORTS, k, 1, strb[k], pattern(300 + k));
      end else begin
        alloc(idx[k], line[k], k % NUM_PORTS, k);
      end
      if ((k % 4) == 2) begin
        merge_read(idx[k], (k + 1) % NUM_PORTS, 32 + k);
      end
    end
    for (int k = 0; k < MSHRS; k++) begin
      wait_rd(idx[k], is_write[k] ? REQ_RD_OWN : REQ_RD_SHARED, line[k], at);
    end
    // Data back to back; GO three entries behind on the other lane
    for (int k = 0; k < MSHRS + 3; k++) begin
      data_valid = k < MSHRS;
      if (k < MSHRS) begin
        data_idx = MSHR_W'(idx[k]);
        data     = pattern(200 + k);
      end
      go_valid = k >= 3;
      if (k >= 3) begin
        go_idx  = MSHR_W'(idx[k-3]);
        go_kind = GO_E;
      end
      tick();
    end
    data_valid = 1'b0;
    go_valid   = 1'b0;
    for (int k = 0; k < MSHRS; k++) begin
      logic [DATA_W-1:0] final_line;
      final_line = is_write[k] ? merge(pattern(200 + k), pattern(300 + k), strb[k]) :
          pattern(200 + k);
      if (!is_write[k]) begin
        wait_dlv(k % NUM_PORTS, k, rec);
        check(rec.data == final_line, $sformatf("burst read data of MSHR %0d", idx[k]));
      end
      if ((k % 4) == 2) begin
        wait_dlv((k + 1) % NUM_PORTS, 32 + k, rec);
        check(rec.data == final_line, $sformatf("burst merged read data of MSHR %0d", idx[k]));
      end
      expect_fill(idx[k], is_write[k] ? LINE_M : LINE_E, final_line, line[k]);
      if (is_write[k]) begin
        expect_write(k % NUM_PORTS, k, AXI_RESP_OKAY);
      end
      expect_event(commit_q, idx[k], "commit");
    end
    for (int k = 0; k < MSHRS; k++) begin
      wait_idle(idx[k]);
    end
    check(proto_errs == 0, "no protocol error in burst");
    expect_quiet("burst");
  endtask

  // New write misses while host data holds the fill buffer every cycle
  task automatic test_write_during_stream();
    localparam int READS = 16;
    localparam int WRITES = 6;
    int ridx[READS];
    int widx[WRITES];
    int at;
    logic [STRB_W-1:0] strb[WRITES];
    dlv_rec_t rec;
    $display("test: write misses allocated during a host data stream");
    for (int k = 0; k < READS; k++) begin
      alloc(ridx[k], mkline(400 + k), k % NUM_PORTS, k);
    end
    for (int k = 0; k < READS; k++) begin
      wait_rd(ridx[k], REQ_RD_SHARED, mkline(400 + k), at);
    end
    for (int w = 0; w < WRITES; w++) begin
      strb[w] = (w == WRITES - 1) ? '1 : {$urandom, $urandom};
    end
    fork
      begin
        for (int k = 0; k < READS; k++) begin
          data_valid = 1'b1;
          data_idx   = MSHR_W'(ridx[k]);
          data       = pattern(500 + k);
          tick();
        end
        data_valid = 1'b0;
      end
      begin
        tick();
        for (int w = 0; w < WRITES; w++) begin
          alloc(widx[w], mkline(450 + w), w % NUM_PORTS, 40 + w, 1, strb[w], pattern(600 + w));
        end
      end
    join
    for (int k = 0; k < READS; k++) begin
      expect_read(k % NUM_PORTS, k, pattern(500 + k), 1, ridx[k], rec);
      host_go(ridx[k], GO_S);
      expect_fill(ridx[k], LINE_S, pattern(500 + k), mkline(400 + k));
    end
    for (int w = 0; w < WRITES; w++) begin
      if (&strb[w]) begin
        wait_rd(widx[w], REQ_RD_OWN_NODATA, mkline(450 + w), at);
        host_go(widx[w], GO_E);
        expect_fill(widx[w], LINE_M, pattern(600 + w), mkline(450 + w));
      end else begin
        wait_rd(widx[w], REQ_RD_OWN, mkline(450 + w), at);
        host_both(widx[w], pattern(700 + w), GO_M);
        expect_fill(widx[w], LINE_M, merge(pattern(700 + w), pattern(600 + w), strb[w]), mkline(
                    450 + w));
      end
      expect_write(w % NUM_PORTS, 40 + w, AXI_RESP_OKAY);
    end
    for (int k = 0; k < READS; k++) begin
      expect_event(commit_q, ridx[k], "commit");
      wait_idle(ridx[k]);
    end
    for (int w = 0; w < WRITES; w++) begin
      expect_event(commit_q, widx[w], "commit");
      wait_idle(widx[w]);
    end
    expect_quiet("write during stream");
  endtask

  // Device-memory reads, read error and a full-line device write
  task automatic test_device();
    int idx;
    int idx2;
    dlv_rec_t rec;
    logic [BANK_LINE_W-1:0] line;
    logic [DATA_W-1:0] value;
    logic [DATA_W-1:0] wdata;
    $display("test: device-memory read, read error and full-line write");
    line  = mkline(8);
    value = pattern(80);
    alloc(idx, line, 2, 40, 0, '0, '0, 1);
    merge_read(idx, 3, 41);
    for (int n = 0; n < TIMEOUT && dm_q.size() < 1; n++) begin
      tick();
    end
    check(dm_q.size() == 1 && dm_q[0].idx == MSHR_W'(idx) && dm_q[0].line == {line, BANK},
          "device-memory read issued");
    check(rd_q.size() == 0, "no host request for a device-bias miss");
    dm_q.delete();
    dm_return(idx, value, 0);
    expect_read(2, 40, value, 0, idx, rec);
    expect_read(3, 41, value, 0, idx, rec);
    expect_fill(idx, LINE_E, value, line, 1);
    wait_idle(idx);

    line  = mkline(9);
    wdata = pattern(90);
    alloc(idx, line, 0, 42, 0, '0, '0, 1);
    alloc(idx2, mkline(10), 1, 43, 1, 64'h00ff, wdata, 1);
    merge_read(idx, 1, 44);
    for (int n = 0; n < TIMEOUT && dm_q.size() < 2; n++) begin
      tick();
    end
    check(dm_q.size() == 2, "two device-memory reads issued");
    dm_q.delete();
    dm_return(idx, '0, 1);
    dm_return(idx2, value, 1);
    wait_dlv(0, 42, rec);
    check(rec.dlv.kind == RES_READ && rec.dlv.resp == AXI_RESP_SLVERR, "reader gets SLVERR");
    wait_dlv(1, 44, rec);
    check(rec.dlv.kind == RES_READ && rec.dlv.resp == AXI_RESP_SLVERR, "merged reader gets SLVERR");
    expect_write(1, 43, AXI_RESP_SLVERR);
    tick(2);
    check(dm_rd_errs == 2, "device-memory read errors reported");
    check(fill_q.size() == 0, "nothing installed after a read error");
    wait_idle(idx);
    wait_idle(idx2);

    line = mkline(11);
    alloc(idx, line, 2, 45, 1, '1, wdata, 1);
    merge_read(idx, 3, 46);
    expect_read(3, 46, wdata, 0, idx, rec);
    expect_fill(idx, LINE_M, wdata, line, 1);
    expect_write(2, 45, AXI_RESP_OKAY);
    wait_idle(idx);
    check(dm_q.size() == 0, "full-line device write reads nothing");
    dm_rd_errs = 0;
    expect_quiet("device");
  endtask

  // Walker miss as the bank walk issues it: a free MSHR and room in the walker quota
  task automatic alloc_walk(output int idx, input logic [BANK_LINE_W-1:0] line,
                            input bit upgrade = 0, input int way = 0);
    int n;
    n = 0;
    while (!(free_avail && walk_avail)) begin
      tick();
      n++;
      if (n > TIMEOUT) begin
        check(0, "no MSHR offered to the walker");
        return;
      end
    end
    idx = int'(free_idx);
    tick();
    cmd_valid   = 1'b1;
    cmd         = '0;
    cmd.op      = MCMD_ALLOC;
    cmd.idx     = MSHR_W'(idx);
    cmd.line    = line;
    cmd.way     = WAY_W'(way);
    cmd.upgrade = upgrade;
    cmd.rd_op   = REQ_RD_OWN_NODATA;
    cmd.walk    = 1'b1;
    tick();
    cmd_valid = 1'b0;
  endtask

  // Tag-only fill of an upgrade walker: device-bias E into the way of the S line
  task automatic expect_tag_fill(input int idx, input logic [BANK_LINE_W-1:0] line, input int way);
    int n;
    n = 0;
    while (n < TIMEOUT) begin
      for (int k = 0; k < fill_q.size(); k++) begin
        if (fill_q[k].fill.idx == MSHR_W'(idx)) begin
          check(fill_q[k].fill.tag_only, $sformatf("tag-only fill of MSHR %0d", idx));
          check(fill_q[k].fill.state == LINE_E, $sformatf("walker fill state of MSHR %0d", idx));
          check(fill_q[k].fill.device, $sformatf("walker fill bias of MSHR %0d", idx));
          check(fill_q[k].fill.way == WAY_W'(way), $sformatf("walker fill way of MSHR %0d", idx));
          check({fill_q[k].fill.tag, fill_q[k].fill.set} == line, $sformatf(
                "walker fill line of MSHR %0d", idx));
          fill_q.delete(k);
          return;
        end
      end
      tick();
      n++;
    end
    check(0, $sformatf("no tag-only fill for MSHR %0d", idx));
  endtask

  // Wait for the CleanEvict of a poisoned GO-E or GO-M
  task automatic expect_clean_evict(input logic [BANK_LINE_W-1:0] line, input string what);
    int n;
    n = 0;
    while (ev_q.size() == 0 && n < TIMEOUT) begin
      tick();
      n++;
    end
    check(ev_q.size() == 1 && ev_q[0].op == REQ_CLEAN_EVICT && ev_q[0].line == {line, BANK}, what);
    ev_q.delete();
  endtask

  // Check the lookup of a line against the MSHRs
  task automatic expect_cam(input logic [BANK_LINE_W-1:0] line, input int idx, input bit is_walk,
                            input string what);
    cam_line = line;
    #1;
    check(cam.hit && cam.idx == MSHR_W'(idx) && cam.walk == is_walk, what);
  endtask

  // Walker misses: no requester, RdOwnNoData, an upgrade installs the tag alone
  task automatic test_walk_miss();
    int idx;
    int at;
    logic [BANK_LINE_W-1:0] line;
    $display("test: walker misses with GO-E and GO-M, with and without an upgrade");
    proto_errs = 0;

    // Line not held, GO-E: nothing installed, the MSHR frees
    line = mkline(20);
    alloc_walk(idx, line);
    expect_cam(line, idx, 1, "lookup sees the walker miss");
    check(!way_held[idx], "a walker miss that is not an upgrade holds no way");
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_go(idx, GO_E);
    wait_idle(idx);
    tick(6);
    check(proto_errs == 0, "GO-E accepted by a walker miss");
    expect_quiet("walker miss, GO-E");

    // Line not held, GO-M; data for a walker miss is unexpected and dropped
    line = mkline(21);
    alloc_walk(idx, line);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_data(idx, pattern(21));
    tick(2);
    check(proto_errs == 1, "data for a walker miss is dropped");
    check(dut.u_table.ctl_r[idx].phase != 3'd0, "walker miss waits on after dropped data");
    proto_errs = 0;
    host_go(idx, GO_M);
    wait_idle(idx);
    tick(6);
    check(proto_errs == 0, "GO-M accepted by a walker miss");
    expect_quiet("walker miss, GO-M");

    // S upgrade, GO-M: tag-only device-bias E fill into the S way
    line = mkline(22);
    alloc_walk(idx, line, 1, 6);
    expect_cam(line, idx, 1, "lookup sees the upgrade walker miss");
    check(way_held[idx], "an upgrade walker miss holds the way of its S line");
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_go(idx, GO_M);
    expect_tag_fill(idx, line, 6);
    wait_idle(idx);
    expect_quiet("upgrade walker miss, GO-M");

    // S upgrade, GO-E
    line = mkline(23);
    alloc_walk(idx, line, 1, 11);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_go(idx, GO_E);
    expect_tag_fill(idx, line, 11);
    wait_idle(idx);
    check(proto_errs == 0, "no protocol error on upgrade walker misses");
    expect_quiet("upgrade walker miss, GO-E");
  endtask

  // Poisoned walker misses: CleanEvict, then the request is sent again
  task automatic test_walk_poison();
    int idx;
    int at;
    snp_chk_t res;
    logic [BANK_LINE_W-1:0] line;
    $display("test: walker misses poisoned by SnpInv before GO");

    // Line not held
    line = mkline(24);
    alloc_walk(idx, line);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    snoop(line, SNP_CUR, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "SnpCur on a walker miss: RspI");
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_I, "SnpInv on a walker miss: RspI");
    host_go(idx, GO_E);
    expect_clean_evict(line, "CleanEvict after a poisoned walker GO-E");
    ev_done_seen = -1;
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    check(ev_done_seen >= 0 && at > ev_done_seen, "walker miss resent after the CleanEvict");
    host_go(idx, GO_E);
    wait_idle(idx);
    tick(6);
    expect_quiet("poisoned walker miss");

    // S upgrade: the snoop takes the S line, so the resend installs nothing
    line = mkline(25);
    alloc_walk(idx, line, 1, 4);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    snoop(line, SNP_DATA, res);
    check(res.action == SCHK_ANSWERED && res.rsp == RSP_S, "SnpData on an upgrade walker: RspS");
    snoop(line, SNP_INV, res);
    check(res.action == SCHK_INV_TAGS && res.rsp == RSP_I,
          "SnpInv on an upgrade walker invalidates the S line");
    host_go(idx, GO_M);
    expect_clean_evict(line, "CleanEvict after a poisoned upgrade walker GO-M");
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_go(idx, GO_E);
    wait_idle(idx);
    tick(6);
    expect_quiet("poisoned upgrade walker miss");
  endtask

  // GO-Retry on walker misses: sent again after the backoff
  task automatic test_walk_retry();
    int idx;
    int at;
    int retry_cycle;
    logic [BANK_LINE_W-1:0] line;
    $display("test: GO-Retry on walker misses");
    retry_evts = 0;
    line = mkline(26);
    alloc_walk(idx, line, 1, 2);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    retry_cycle = cycle;
    host_go(idx, GO_RETRY);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    check(at - retry_cycle >= RETRY_BACKOFF, $sformatf(
          "walker miss resent %0d cycles after GO-Retry", at - retry_cycle));
    host_go(idx, GO_E);
    expect_tag_fill(idx, line, 2);
    wait_idle(idx);

    line = mkline(27);
    alloc_walk(idx, line);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    retry_cycle = cycle;
    host_go(idx, GO_RETRY);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    check(at - retry_cycle >= RETRY_BACKOFF, "second walker miss resent after the backoff");
    host_go(idx, GO_M);
    wait_idle(idx);
    tick(6);
    check(retry_evts == 2, "two retry events");
    retry_evts = 0;
    expect_quiet("walker GO-Retry");
  endtask

  // Walker quota: 0 is taken as 1, above 4 as 4; port misses do not count
  task automatic test_walk_quota();
    int w  [5];
    int p;
    int at;
    $display("test: walker quota and availability");
    walk_quota = 3'd2;
    tick(2);
    check(walk_avail, "quota 2 with no walker miss");
    alloc_walk(w[0], mkline(30));
    check(walk_avail, "quota 2 with one walker miss");
    alloc(p, mkline(31), 0, 60);
    check(walk_avail, "a port miss does not count against the quota");
    alloc_walk(w[1], mkline(32));
    check(!walk_avail, "quota 2 used up");
    tick(3);
    check(!walk_avail, "quota 2 stays used up");
    wait_rd(w[0], REQ_RD_OWN_NODATA, mkline(30), at);
    host_go(w[0], GO_E);
    wait_idle(w[0]);
    check(walk_avail, "a freed walker miss gives its place back at once");
    walk_quota = 3'd0;
    tick(2);
    check(!walk_avail, "quota 0 is taken as 1");
    walk_quota = 3'd1;
    tick(2);
    check(!walk_avail, "quota 1 used up");
    walk_quota = 3'd7;
    tick(2);
    check(walk_avail, "quota 7 is taken as 4");
    alloc_walk(w[2], mkline(33));
    alloc_walk(w[3], mkline(34));
    check(walk_avail, "three of four");
    alloc_walk(w[4], mkline(35));
    check(!walk_avail, "quota 7 stops at four walker misses");
    walk_quota = 3'd4;
    tick(2);
    check(!walk_avail, "quota 4 used up");
    walk_quota = 3'd5;
    tick(2);
    check(!walk_avail, "quota 5 is taken as 4");
    for (int k = 1; k < 5; k++) begin
      wait_rd(w[k], REQ_RD_OWN_NODATA, mkline(31 + k), at);
    end
    host_go(w[1], GO_E);
    host_go(w[2], GO_M);
    host_go(w[3], GO_E);
    host_go(w[4], GO_E);
    for (int k = 1; k < 5; k++) begin
      wait_idle(w[k]);
    end
    check(walk_avail, "every walker miss freed");
    wait_rd(p, REQ_RD_SHARED, mkline(31), at);
    host_both(p, pattern(31), GO_S);
    expect_read(0, 60, pattern(31), 1, p, rec_dummy);
    expect_event(commit_q, p, "commit");
    expect_fill(p, LINE_S, pattern(31), mkline(31));
    wait_idle(p);
    walk_quota = 3'd2;
    expect_quiet("walker quota");
  endtask

  // Many walker misses at once under the quota, with random GO kinds, GO-Retry and SnpInv
  task automatic test_walk_random(input int count, input logic [2:0] quota);
    logic      [BANK_LINE_W-1:0] w_line      [MSHRS];
    bit                          w_held      [MSHRS];
    int                          w_way       [MSHRS];
    tag_fill_t                   fills_due   [    $];
    int                          allocated;
    int                          finished;
    int                          evicts_due;
    int                          retries_due;
    int                          limit;
    $display("test: %0d random walker misses under quota %0d", count, quota);
    walk_quota  = quota;
    limit       = (quota == 0) ? 1 : (quota > 4 ? 4 : int'(quota));
    allocated   = 0;
    finished    = 0;
    evicts_due  = 0;
    retries_due = 0;
    retry_evts  = 0;
    walk_peak   = 0;
    tick(2);
    fork
      begin
        while (allocated < count) begin
          int idx;
          bit upgrade;
          int way;
          upgrade = $urandom_range(0, 1);
          way     = $urandom_range(0, NUM_WAYS - 1);
          tick($urandom_range(0, 2));
          alloc_walk(idx, mkline(800 + allocated), upgrade, way);
          w_line[idx] = mkline(800 + allocated);
          w_held[idx] = upgrade;
          w_way[idx]  = way;
          allocated++;
        end
      end
      begin
        int n;
        n = 0;
        while (finished < count && n < 100 * TIMEOUT) begin
          int k;
          int idx;
          int pick;
          go_kind_e kind;
          snp_chk_t res;
          if (rd_q.size() == 0) begin
            tick();
            n++;
            continue;
          end
          k   = $urandom_range(0, rd_q.size() - 1);
          idx = int'(rd_q[k].rd.tag[MSHR_W-1:0]);
          check(rd_q[k].rd.op == REQ_RD_OWN_NODATA && rd_q[k].rd.line == {w_line[idx], BANK},
                $sformatf("walker request of MSHR %0d", idx));
          rd_q.delete(k);
          tick($urandom_range(0, 3));
          pick = $urandom_range(0, 99);
          kind = ($urandom_range(0, 1) != 0) ? GO_E : GO_M;
          if (pick < 15) begin
            host_go(idx, GO_RETRY);
            retries_due++;
          end else if (pick < 35) begin
            snoop(w_line[idx], SNP_INV, res);
            check(
                res.rsp == RSP_I && res.idx == MSHR_W'(idx) &&
                  res.action == (w_held[idx] ? SCHK_INV_TAGS : SCHK_ANSWERED),
                $sformatf("SnpInv on walker MSHR %0d", idx));
            w_held[idx] = 1'b0;
            host_go(idx, kind);
            evicts_due++;
          end else begin
            host_go(idx, kind);
            if (w_held[idx]) begin
              fills_due.push_back('{idx: idx, line: w_line[idx], way: w_way[idx]});
            end
            finished++;
          end
        end
        check(finished == count, "every walker miss answered");
      end
    join
    for (int i = 0; i < MSHRS; i++) begin
      wait_idle(i);
    end
    tick(4);

    // Tag-only fills exactly for the upgrades whose S line was not snooped away
    foreach (fills_due[f]) begin
      expect_tag_fill(fills_due[f].idx, fills_due[f].line, fills_due[f].way);
    end
    check(ev_q.size() == evicts_due, $sformatf(
          "%0d CleanEvicts for %0d poisoned attempts", ev_q.size(), evicts_due));
    foreach (ev_q[e]) begin
      check(ev_q[e].op == REQ_CLEAN_EVICT, "poisoned walker attempt sends CleanEvict");
    end
    ev_q.delete();
    check(retry_evts == retries_due, "every GO-Retry counted");
    check(walk_peak <= limit, $sformatf("%0d walker misses at once, quota %0d", walk_peak, limit));
    check(walk_peak == limit, $sformatf("walker misses reached the quota of %0d", limit));
    retry_evts = 0;
    walk_quota = 3'd2;
    expect_quiet("random walker misses");
  endtask

  // Lines inside and outside one 2 MiB region of this bank
  function automatic logic [BANK_LINE_W-1:0] region_line(input int n, input bit in_region);
    return BANK_LINE_W'(64'h0_0123_4000_0000 + (in_region ? 0 : 64'h2000) + 64'(n) * 64'h41);
  endfunction

  // Snapshot marks and the operation match of the drain
  task automatic test_snapshot();
    int a;
    int b;
    int c;
    int d;
    int e;
    int at;
    logic [BANK_LINE_W-1:0] line;
    $display("test: snapshot marks and operation match");
    walk.op    = WALK_TO_DEVICE;
    walk.phase = PHASE_SNAP;
    walk.base  = {region_line(0, 1), BANK};
    walk.mask  = {{(LINE_ADDR_W - 15) {1'b1}}, 15'b0};
    tick(2);
    check(!snap_busy && !match_busy, "nothing marked or matching");

    alloc(a, region_line(1, 1), 0, 1);
    alloc(b, region_line(2, 0), 1, 2);
    check(match_busy, "a miss to the region matches");
    alloc_walk(c, region_line(3, 1));
    check(!snap_busy, "no mark before the snapshot");

    walk.snap = 1'b1;
    tick(4);
    walk.snap = 1'b0;
    tick();
    check(snap_busy, "misses to the region marked");
    alloc(d, region_line(4, 1), 2, 3);
    tick(2);

    // Free the region's marked misses one by one; the later miss keeps no mark
    wait_rd(a, REQ_RD_SHARED, region_line(1, 1), at);
    host_both(a, pattern(61), GO_E);
    expect_read(0, 1, pattern(61), 1, a, rec_dummy);
    expect_event(commit_q, a, "commit");
    expect_fill(a, LINE_E, pattern(61), region_line(1, 1));
    wait_idle(a);
    check(snap_busy, "one marked miss left");
    wait_rd(c, REQ_RD_OWN_NODATA, region_line(3, 1), at);
    host_go(c, GO_E);
    wait_idle(c);
    check(!snap_busy, "marks clear as their misses free");
    check(match_busy, "the later miss still matches");

    wait_rd(d, REQ_RD_SHARED, region_line(4, 1), at);
    host_both(d, pattern(62), GO_S);
    expect_read(2, 3, pattern(62), 1, d, rec_dummy);
    expect_event(commit_q, d, "commit");
    expect_fill(d, LINE_S, pattern(62), region_line(4, 1));
    wait_idle(d);
    check(!match_busy, "a miss outside the region does not match");
    wait_rd(b, REQ_RD_SHARED, region_line(2, 0), at);
    host_both(b, pattern(63), GO_S);
    expect_read(1, 2, pattern(63), 1, b, rec_dummy);
    expect_event(commit_q, b, "commit");
    expect_fill(b, LINE_S, pattern(63), region_line(2, 0));
    wait_idle(b);

    // A miss allocated while the snapshot is open is marked
    walk.snap = 1'b1;
    alloc(e, region_line(5, 1), 3, 4);
    walk.snap = 1'b0;
    tick();
    check(snap_busy, "miss allocated during the snapshot marked");

    // One-line range: the bank bits are compared too
    walk.op    = WALK_INVAL;
    walk.phase = PHASE_DRAIN;
    walk.base  = {region_line(5, 1), BANK};
    walk.mask  = '1;
    tick(2);
    check(match_busy, "one-line range matches its miss");
    walk.base = {region_line(5, 1), BANK + 2'd1};
    tick(2);
    check(!match_busy, "one-line range of another bank");
    walk.base = {region_line(6, 1), BANK};
    tick(2);
    check(!match_busy, "one-line range of another line");
    wait_rd(e, REQ_RD_SHARED, region_line(5, 1), at);
    host_both(e, pattern(64), GO_E);
    expect_read(3, 4, pattern(64), 1, e, rec_dummy);
    expect_event(commit_q, e, "commit");
    expect_fill(e, LINE_E, pattern(64), region_line(5, 1));
    wait_idle(e);
    check(!snap_busy, "no mark left");
    walk = '0;
    expect_quiet("snapshot");
  endtask

  // Miss turnaround: the request leaves the cycle after its allocation, GO and data together fill
  // straight from the data, the MSHR frees when its fill is done, and the last free MSHR is offered
  // in every cycle
  task automatic test_turnaround();
    int idx[MSHRS];
    int at;
    int n;
    dlv_rec_t rec;
    $display("test: miss turnaround");

    // Allocate every MSHR but one
    for (int k = 0; k < MSHRS - 1; k++) begin
      alloc(idx[k], mkline(300 + k), k % NUM_PORTS, 40 + k);
      if (k == 0) begin
        check(rd_valid && rd.tag == {1'b0, BANK, MSHR_W'(idx[0])},
              "request presented in the cycle after its allocation");
      end
    end

    // Check the last free MSHR is offered in every cycle
    for (int k = 0; k < 12; k++) begin
      check(free_avail, "last free MSHR offered in every cycle");
      tick();
    end
    alloc(idx[MSHRS-1], mkline(300 + MSHRS - 1), (MSHRS - 1) % NUM_PORTS, 40 + MSHRS - 1);
    for (int k = 0; k < 4; k++) begin
      check(!free_avail, "no MSHR offered while all are busy");
      tick();
    end
    for (int k = 0; k < MSHRS; k++) begin
      wait_rd(idx[k], REQ_RD_SHARED, mkline(300 + k), at);
    end

    // Check the fill leaves from the arriving data in the second cycle
    host_both(idx[0], pattern(300), GO_E);
    tick();
    check(fill_valid && fill.idx == MSHR_W'(idx[0]),
          "fill presented in the second cycle after GO and data");

    // Check the MSHR frees in the cycle its fill is reported done and is offered at once
    n = 0;
    while (!(fill_done_valid && fill_done_idx == MSHR_W'(idx[0])) && n < TIMEOUT) begin
      tick();
      n++;
    end
    tick();
    check(dut.u_table.ctl_r[idx[0]].phase == 3'd0, "MSHR free in the cycle after its fill done");
    check(free_avail && free_idx == MSHR_W'(idx[0]), "freed MSHR offered in the next cycle");

    // Finish the other misses
    for (int k = 1; k < MSHRS; k++) begin
      host_both(idx[k], pattern(300 + k), GO_E);
    end
    for (int k = 0; k < MSHRS; k++) begin
      wait_dlv(k % NUM_PORTS, 40 + k, rec);
      check(rec.dlv.kind == RES_READ && rec.data == pattern(300 + k
            ) && rec.dlv.mshr == MSHR_W'(idx[k]), $sformatf("read of MSHR %0d", idx[k]));
      expect_event(commit_q, idx[k], "commit");
      expect_fill(idx[k], LINE_E, pattern(300 + k), mkline(300 + k));
    end
    for (int k = 0; k < MSHRS; k++) begin
      wait_idle(idx[k]);
    end
    expect_quiet("miss turnaround");
  endtask

  // Port misses of a host-to-device flip install device-bias lines
  task automatic test_to_device();
    int idx;
    int at;
    dlv_rec_t rec;
    logic [BANK_LINE_W-1:0] line;
    $display("test: misses of a host-to-device flip fill device-bias lines");
    line = mkline(70);
    alloc(idx, line, 2, 62, 0, '0, '0, 0, 0, 3, 1, 1);
    expect_cam(line, idx, 0, "a port miss is not a walker miss");
    wait_rd(idx, REQ_RD_OWN, line, at);
    host_data(idx, pattern(70));
    expect_read(2, 62, pattern(70), 1, idx, rec);
    host_go(idx, GO_E);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_E, pattern(70), line, 1);
    wait_idle(idx);

    line = mkline(71);
    alloc(idx, line, 3, 63, 0, '0, '0, 0, 0, 3, 1, 1);
    wait_rd(idx, REQ_RD_OWN, line, at);
    host_both(idx, pattern(71), GO_M);
    expect_read(3, 63, pattern(71), 1, idx, rec);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_M, pattern(71), line, 1);
    wait_idle(idx);

    line = mkline(72);
    alloc(idx, line, 0, 62, 1, '1, pattern(72), 0, 0, 3, 1);
    wait_rd(idx, REQ_RD_OWN_NODATA, line, at);
    host_go(idx, GO_E);
    expect_event(commit_q, idx, "commit");
    expect_fill(idx, LINE_M, pattern(72), line, 1);
    expect_write(0, 62, AXI_RESP_OKAY);
    wait_idle(idx);
    expect_quiet("host-to-device misses");
  endtask

  initial begin
    snp_chk_t res;
    errors                = 0;
    dlv_ready_pct         = 100;
    ev_take_en            = 1'b1;
    proto_errs            = 0;
    retry_evts            = 0;
    dm_rd_errs            = 0;
    free_wakes            = 0;
    ev_done_due           = -1;
    ev_done_delay         = 2;
    cam_line              = '0;
    cmd_valid             = 1'b0;
    cmd                   = '0;
    cmd_wdata             = '0;
    fill_ready            = 1'b0;
    fill_done_valid       = 1'b0;
    fill_done_idx         = '0;
    rd_take               = 1'b0;
    ev_take               = 1'b0;
    ev_done               = 1'b0;
    go_valid              = 1'b0;
    go_idx                = '0;
    go_kind               = GO_S;
    data_valid            = 1'b0;
    data_idx              = '0;
    data                  = '0;
    dm_rd_ready           = 1'b0;
    dm_rdata_valid        = 1'b0;
    dm_rdata_idx          = '0;
    dm_rdata              = '0;
    dm_rdata_err          = 1'b0;
    dlv_ready             = 1'b1;
    snp_chk_valid         = 1'b0;
    snp_chk_line          = '0;
    snp_chk_op            = SNP_INV;
    walk                  = '0;
    walk_quota            = 3'd2;
    walk_peak             = 0;
    walk_frees_same_cycle = 0;
    i_rst_n               = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    tick(2);

    test_data_before_go();
    test_go_before_data();
    test_merge();
    test_poison_write();
    test_retry();
    test_snoop_cases();
    test_evict_cancel();
    test_poisoned_go_snoops();
    dlv_ready_pct = 60;
    test_burst();
    test_write_during_stream();
    test_device();
    dlv_ready_pct = 100;
    test_merge();
    test_walk_miss();
    test_walk_poison();
    test_walk_retry();
    test_walk_quota();
    test_snapshot();
    test_to_device();
    test_turnaround();
    test_walk_random(80, 3'd4);
    test_walk_random(40, 3'd1);
    test_walk_random(60, 3'd6);
    check(walk_frees_same_cycle > 0, "walker misses freed in the same cycle");

    check(free_wakes > 0, "free count rises seen");
    snoop(mkline(1), SNP_CUR, res);
    check(res.action == SCHK_LOOKUP, "idle slice looks up the tags");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $error("timeout");
    $display("FAIL: timeout");
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 1_000_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("FAIL watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

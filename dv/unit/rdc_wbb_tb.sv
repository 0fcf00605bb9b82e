// Writeback buffer unit testbench

module rdc_wbb_tb;
  import rdc_pkg::*;

  localparam logic [BANK_W-1:0] BANK = 2'd2;
  localparam int TIMEOUT = 200;

  logic                        i_clk;
  logic                        i_rst_n;

  // DUT connections
  logic      [BANK_LINE_W-1:0] cam_line;
  wbb_cam_t                    cam;
  logic                        free_avail;
  logic      [      WBB_W-1:0] free_idx;
  logic                        vict_valid;
  vict_t                       vict;
  logic                        vict_data_valid;
  logic      [      WBB_W-1:0] vict_data_idx;
  logic      [     DATA_W-1:0] vict_data;
  logic      [     DATA_W-1:0] snp_data;
  logic                        ev_valid;
  req_ev_t                     ev;
  logic      [     DATA_W-1:0] ev_data;
  logic                        ev_take;
  logic                        ev_done;
  logic                        dm_wr_valid;
  dm_wr_t                      dm_wr;
  logic      [     DATA_W-1:0] dm_wr_data;
  logic                        dm_wr_ready;
  logic                        dm_b_valid;
  logic      [      WBB_W-1:0] dm_b_idx;
  logic                        dm_b_err;
  logic                        wake_wbb_any;
  logic      [       WBBS-1:0] wake_wbb;
  logic                        dm_wr_err;
  logic      [LINE_ADDR_W-1:0] dm_wr_err_line;
  walk_ctl_t                   walk;
  logic      [            2:0] walk_quota;
  logic                        walk_avail;
  logic                        match_busy;
  logic                        walk_busy;

  // Scoreboard state
  int                          cycle;
  int                          errors;
  int                          wr_errs;
  logic      [LINE_ADDR_W-1:0] wr_err_line;
  dm_wr_t                      dm_q            [$];
  logic      [     DATA_W-1:0] dm_data_q       [$];
  req_ev_t                     ev_q            [$];

  rdc_wbb #(
      .BANK(BANK)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cam_line       (cam_line),
      .o_cam            (cam),
      .o_free_avail     (free_avail),
      .o_free_idx       (free_idx),
      .i_snp_op_valid   (1'b0),
      .i_snp_op_ready   (1'b0),
      .i_vict_valid     (vict_valid),
      .i_vict           (vict),
      .i_vict_data_valid(vict_data_valid),
      .i_vict_data_idx  (vict_data_idx),
      .i_vict_data      (vict_data),
      .i_snp_valid      (1'b0),
      .i_snp_idx        ('0),
      .i_snp_op         (SNP_INV),
      .o_snp_data       (snp_data),
      .o_ev_valid       (ev_valid),
      .o_ev             (ev),
      .o_ev_data        (ev_data),
      .i_ev_take        (ev_take),
      .i_ev_done        (ev_done),
      .o_dm_wr_valid    (dm_wr_valid),
      .o_dm_wr          (dm_wr),
      .o_dm_wr_data     (dm_wr_data),
      .i_dm_wr_ready    (dm_wr_ready),
      .i_dm_b_valid     (dm_b_valid),
      .i_dm_b_idx       (dm_b_idx),
      .i_dm_b_err       (dm_b_err),
      .o_wake_wbb_any   (wake_wbb_any),
      .o_wake_wbb       (wake_wbb),
      .o_dm_wr_err      (dm_wr_err),
      .o_dm_wr_err_line (dm_wr_err_line),
      .i_walk           (walk),
      .i_walk_quota     (walk_quota),
      .o_walk_avail     (walk_avail),
      .o_match_busy     (match_busy),
      .o_walk_busy      (walk_busy)
  );

  // Clock
  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  function automatic logic [DATA_W-1:0] pattern(input int seed);
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) begin
      value[w*32+:32] = 32'h7f4a_7c15 * (seed + 3) + 32'h0202_0202 * w;
    end
    return value;
  endfunction

  // Lines inside and outside one 2 MiB region of this bank
  function automatic logic [BANK_LINE_W-1:0] mkline(input int n, input bit in_region = 1);
    return BANK_LINE_W'(64'h0_0456_8000_0000 + (in_region ? 0 : 64'h2000) + 64'(n) * 64'h83);
  endfunction

  // Monitors
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (dm_wr_valid && dm_wr_ready) begin
        dm_q.push_back(dm_wr);
        dm_data_q.push_back(dm_wr_data);
      end
      if (ev_valid && ev_take) begin
        ev_q.push_back(ev);
      end
      if (dm_wr_err) begin
        wr_errs <= wr_errs + 1;
        wr_err_line <= dm_wr_err_line;
      end
      if (walk_avail && !free_avail) begin
        errors++;
        $error("walker offered an entry with none free at cycle %0d", cycle);
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(negedge i_clk);
  endtask

  // Victim hand-over as the tag bank does it: entry in C4, data one cycle later
  task automatic put(output int idx, input logic [BANK_LINE_W-1:0] line, input vict_kind_e kind,
                     input bit is_walk, input logic [DATA_W-1:0] value);
    int n;
    n = 0;
    while (!(free_avail && (walk_avail || !is_walk))) begin
      tick();
      n++;
      if (n > TIMEOUT) begin
        check(0, "no entry offered");
        return;
      end
    end
    idx        = int'(free_idx);
    vict_valid = 1'b1;
    vict.idx   = free_idx;
    vict.line  = line;
    vict.kind  = kind;
    vict.walk  = is_walk;
    tick();
    vict_valid = 1'b0;
    if (kind != VICT_CLEAN_EVICT) begin
      vict_data_valid = 1'b1;
      vict_data_idx   = WBB_W'(idx);
      vict_data       = value;
      tick();
      vict_data_valid = 1'b0;
    end
  endtask

  // Take the evict of a line and accept it a few cycles later
  task automatic send_evict(input logic [BANK_LINE_W-1:0] line, input req_ev_e op);
    int n;
    n = 0;
    while (!(ev_valid && ev.line == {line, BANK}) && n < TIMEOUT) begin
      tick();
      n++;
    end
    check(ev_valid && ev.line == {line, BANK} && ev.op == op, "evict offered");
    ev_take = 1'b1;
    tick();
    ev_take = 1'b0;
    tick(2);
    ev_done = 1'b1;
    tick();
    ev_done = 1'b0;
    ev_q.delete();
  endtask

  // Accept the next device-memory write and check its line and data
  task automatic take_write(input logic [BANK_LINE_W-1:0] line, input logic [DATA_W-1:0] value,
                            output int idx);
    int n;
    n   = 0;
    idx = -1;
    while (!dm_wr_valid && n < TIMEOUT) begin
      tick();
      n++;
    end
    check(dm_wr_valid, "device-memory write offered");
    dm_wr_ready = 1'b1;
    tick();
    dm_wr_ready = 1'b0;
    check(dm_q.size() == 1, "one device-memory write taken");
    if (dm_q.size() == 1) begin
      check(dm_q[0].line == {line, BANK}, "device-memory write line");
      check(dm_data_q[0] == value, "device-memory write data");
      idx = int'(dm_q[0].idx);
    end
    dm_q.delete();
    dm_data_q.delete();
  endtask

  task automatic write_resp(input int idx, input bit err);
    dm_b_valid = 1'b1;
    dm_b_idx   = WBB_W'(idx);
    dm_b_err   = err;
    tick();
    dm_b_valid = 1'b0;
  endtask

  // Is the line still held in an entry
  task automatic expect_held(input logic [BANK_LINE_W-1:0] line, input bit yes, input string what);
    cam_line = line;
    #1;
    check(cam.hit == yes, what);
  endtask

  // Walker entries against the quota, and the walk-busy flag
  task automatic test_quota();
    int idx[WBBS];
    $display("test: walker entries against the quota");
    walk_quota = 3'd2;
    tick(2);
    check(walk_avail && !walk_busy, "empty buffer");
    put(idx[0], mkline(1), VICT_DIRTY_EVICT, 1, pattern(1));
    check(walk_avail && walk_busy, "one walker entry of two");
    put(idx[1], mkline(2), VICT_DIRTY_EVICT, 0, pattern(2));
    check(walk_avail, "a victim entry does not count");
    walk_quota = 3'd0;
    tick(2);
    check(!walk_avail, "quota 0 is taken as 1");
    walk_quota = 3'd2;
    tick(2);
    check(walk_avail, "quota 2 with one walker entry");
    put(idx[2], mkline(3), VICT_CLEAN_EVICT, 1, '0);
    check(!walk_avail, "quota 2 used up");
    walk_quota = 3'd3;
    tick(2);
    check(walk_avail, "quota 3 with two walker entries");
    walk_quota = 3'd6;
    tick(2);
    check(walk_avail, "quota 6 is taken as 4");
    put(idx[3], mkline(4), VICT_DIRTY_EVICT, 1, pattern(4));
    check(!walk_avail && !free_avail, "no free entry left");

    // Drain in order of age; the walk-busy flag falls with the last walker entry
    send_evict(mkline(1), REQ_DIRTY_EVICT);
    check(walk_avail && walk_busy, "a walker entry freed");
    send_evict(mkline(2), REQ_DIRTY_EVICT);
    send_evict(mkline(3), REQ_CLEAN_EVICT);
    check(walk_busy, "one walker entry left");
    send_evict(mkline(4), REQ_DIRTY_EVICT);
    check(!walk_busy && walk_avail, "no walker entry left");
    walk_quota = 3'd2;
  endtask

  // Entries in the operation's range
  task automatic test_match();
    int a;
    int b;
    int w;
    $display("test: entries matching the operation range");
    walk.op    = WALK_TO_HOST;
    walk.phase = PHASE_DRAIN;
    walk.base  = {mkline(0), BANK};
    walk.mask  = {{(LINE_ADDR_W - 15) {1'b1}}, 15'b0};
    tick(2);
    check(!match_busy, "empty buffer matches nothing");
    put(a, mkline(10, 0), VICT_DIRTY_EVICT, 0, pattern(10));
    check(!match_busy, "entry outside the region");
    put(b, mkline(11), VICT_DM_WRITE, 1, pattern(11));
    check(match_busy && walk_busy, "entry inside the region");
    take_write(mkline(11), pattern(11), w);
    check(w == b, "write of the region's entry");
    tick(3);
    check(match_busy && walk_busy, "entry held until its write response");
    write_resp(w, 0);
    check(!match_busy && !walk_busy, "entry freed by its write response");
    expect_held(mkline(11), 0, "written line left the buffer");

    // One-line range compares the bank bits too
    walk.op   = WALK_FLUSH;
    walk.base = {mkline(10, 0), BANK};
    walk.mask = '1;
    tick(2);
    check(match_busy, "one-line range matches its entry");
    walk.base = {mkline(10, 0), BANK + 2'd1};
    tick(2);
    check(!match_busy, "one-line range of another bank");
    send_evict(mkline(10, 0), REQ_DIRTY_EVICT);

    // A device-to-host flip waits only for device-memory writes: a host evict
    // of a line brought in host-bias during the flip does not hold it
    walk.op   = WALK_TO_HOST;
    walk.base = {mkline(0), BANK};
    walk.mask = {{(LINE_ADDR_W - 15) {1'b1}}, 15'b0};
    put(b, mkline(12), VICT_DIRTY_EVICT, 0, pattern(12));
    tick(2);
    check(!match_busy, "device-to-host flip: host evict in the region not waited for");
    walk.op = WALK_TO_DEVICE;
    tick(2);
    check(match_busy, "host-to-device flip: every entry in the region waited for");
    send_evict(mkline(12), REQ_DIRTY_EVICT);
    tick(2);
    check(!match_busy, "host evict accepted");
    walk = '0;
  endtask

  // Device-memory write errors: four more tries, then the line is dropped and reported
  task automatic test_write_errors();
    int b;
    int w;
    int writes;
    $display("test: device-memory write retried and dropped");
    wr_errs = 0;
    put(b, mkline(20), VICT_DM_WRITE, 1, pattern(20));
    writes = 0;
    for (int t = 0; t < DM_WRITE_TRIES; t++) begin
      take_write(mkline(20), pattern(20), w);
      writes++;
      check(w == b, "write of the entry");
      tick(2);
      expect_held(mkline(20), 1, "entry held while its write is outstanding");
      write_resp(w, 1);
      tick();
      check(wr_errs == 0, "no error before the last try");
      expect_held(mkline(20), 1, "entry kept after a failed write");
      check(walk_busy, "walker entry kept after a failed write");
    end
    take_write(mkline(20), pattern(20), w);
    writes++;
    check(writes == DM_WRITE_TRIES + 1, "first write and four more tries");
    write_resp(w, 1);
    tick(2);
    check(wr_errs == 1, "dropped write reported once");
    check(wr_err_line == {mkline(20), BANK}, "dropped write reports its line");
    expect_held(mkline(20), 0, "dropped line left the buffer");
    check(!walk_busy, "dropped walker entry freed");
    tick(6);
    check(!dm_wr_valid, "no write after the drop");

    // Two failures, then success: nothing reported
    wr_errs = 0;
    put(b, mkline(21), VICT_DM_WRITE, 0, pattern(21));
    for (int t = 0; t < 2; t++) begin
      take_write(mkline(21), pattern(21), w);
      write_resp(w, 1);
    end
    take_write(mkline(21), pattern(21), w);
    expect_held(mkline(21), 1, "entry held until the successful response");
    write_resp(w, 0);
    tick(2);
    check(wr_errs == 0, "a write that succeeds on a retry reports nothing");
    expect_held(mkline(21), 0, "written line left the buffer");
  endtask

  initial begin
    errors          = 0;
    wr_errs         = 0;
    cam_line        = '0;
    vict_valid      = 1'b0;
    vict            = '0;
    vict_data_valid = 1'b0;
    vict_data_idx   = '0;
    vict_data       = '0;
    ev_take         = 1'b0;
    ev_done         = 1'b0;
    dm_wr_ready     = 1'b0;
    dm_b_valid      = 1'b0;
    dm_b_idx        = '0;
    dm_b_err        = 1'b0;
    walk            = '0;
    walk_quota      = 3'd2;
    i_rst_n         = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    tick(2);

    test_quota();
    test_match();
    test_write_errors();
    test_quota();

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 100_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("FAIL watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

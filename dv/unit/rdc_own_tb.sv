// Ownership unit testbench

module rdc_own_tb;
  import rdc_pkg::*;

  // Operation flow as specified
  localparam int SNAP_CYCLES = 4;
  localparam int REGION_LINE_BITS = 15;
  localparam int RANDOM_CYCLES = 20000;

  logic                                         clk;
  logic                                         rst_n;
  logic      [ HDM_BASE_W-1:0]                  hdm_base;
  logic                                         commit;
  bias_e     [    REGIONS-1:0]                  bias_shadow;
  logic      [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_line;
  bias_e     [  NUM_BANKS-1:0]                  bank_bias;
  logic      [LINE_ADDR_W-1:0]                  snp_line;
  bias_e                                        snp_bias;
  bias_e     [    REGIONS-1:0]                  bias_live;
  logic                                         busy;
  logic                                         op_start;
  op_cmd_t                                      op_cmd;
  logic      [  NUM_BANKS-1:0]                  walk_done;
  logic      [  NUM_BANKS-1:0]                  snap_busy;
  logic      [  NUM_BANKS-1:0]                  mshr_match_busy;
  logic      [  NUM_BANKS-1:0]                  wbb_match_busy;
  logic      [  NUM_BANKS-1:0]                  wbb_walk_busy;
  logic                                         dm_wr_err;
  walk_ctl_t                                    walk;
  logic                                         op_done;
  logic                                         op_fail;

  int                                           errors;
  int                                           cycle;

  rdc_own u_own (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hdm_base       (hdm_base),
      .i_commit         (commit),
      .i_bias_shadow    (bias_shadow),
      .i_bank_line      (bank_line),
      .o_bank_bias      (bank_bias),
      .i_snp_line       (snp_line),
      .o_snp_bias       (snp_bias),
      .o_bias_live      (bias_live),
      .o_busy           (busy),
      .i_op_start       (op_start),
      .i_op_cmd         (op_cmd),
      .i_walk_done      (walk_done),
      .i_snap_busy      (snap_busy),
      .i_mshr_match_busy(mshr_match_busy),
      .i_wbb_match_busy (wbb_match_busy),
      .i_wbb_walk_busy  (wbb_walk_busy),
      .i_dm_wr_err      (dm_wr_err),
      .o_walk           (walk),
      .o_op_done        (op_done),
      .o_op_fail        (op_fail)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Checks
  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s: got 0x%0h, expected 0x%0h", cycle, what, got, want);
    end
  endtask

  // Inputs change just after a rising edge and outputs are read there too
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    step(3);
    rst_n <= 1'b1;
    step();
  endtask

  // Expected compare fields
  function automatic logic [LINE_ADDR_W-1:0] flip_base(input logic [HDM_BASE_W-1:0] base,
                                                       input logic [REGION_W-1:0] region);
    return {base, region, REGION_LINE_BITS'(0)};
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] flip_mask();
    return ~((LINE_ADDR_W'(1) << REGION_LINE_BITS) - 1);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] range_mask(input int log2);
    if (log2 - LINE_OFFSET_W >= LINE_ADDR_W) begin
      return '0;
    end
    return ~((LINE_ADDR_W'(1) << (log2 - LINE_OFFSET_W)) - 1);
  endfunction

  function automatic op_cmd_t flip_cmd(input logic [HDM_BASE_W-1:0] base,
                                       input logic [REGION_W-1:0] region, input logic target);
    op_cmd_t cmd;
    cmd          = '0;
    cmd.flip     = 1'b1;
    cmd.region   = region;
    cmd.target   = target;
    cmd.base     = flip_base(base, region);
    cmd.log2     = 6'(LINE_OFFSET_W);
    cmd.range_op = 2'd0;
    return cmd;
  endfunction

  function automatic op_cmd_t range_cmd(input logic [LINE_ADDR_W-1:0] base, input int log2,
                                        input logic [1:0] range_op);
    op_cmd_t cmd;
    cmd          = '0;
    cmd.flip     = 1'b0;
    cmd.region   = 8'($urandom());
    cmd.target   = 1'($urandom());
    cmd.base     = base;
    cmd.log2     = 6'(log2);
    cmd.range_op = range_op;
    return cmd;
  endfunction

  task automatic check_walk(input walk_op_e op, input walk_phase_e phase, input logic snap,
                            input logic start, input string what);
    check_eq(64'(walk.op), 64'(op), $sformatf("%s: walk op", what));
    check_eq(64'(walk.phase), 64'(phase), $sformatf("%s: walk phase", what));
    check_eq(64'(walk.snap), 64'(snap), $sformatf("%s: snap", what));
    check_eq(64'(walk.start), 64'(start), $sformatf("%s: walk start", what));
  endtask

  task automatic check_idle(input string what);
    check_walk(WALK_NONE, PHASE_IDLE, 1'b0, 1'b0, what);
    check_eq(64'(busy), 64'h0, $sformatf("%s: busy", what));
    check_eq(64'(op_done), 64'h0, $sformatf("%s: done", what));
  endtask

  // Start an operation with its commit; returns in the cycle after the start
  // The command is driven a cycle ahead, as the register block holds it.
  task automatic start_op(input op_cmd_t cmd);
    op_cmd <= cmd;
    step();
    commit   <= 1'b1;
    op_start <= 1'b1;
    step();
    commit   <= 1'b0;
    op_start <= 1'b0;
    op_cmd   <= '0;
  endtask

  // Run through the snapshot phase with no mark left
  task automatic pass_snap(input walk_op_e op, input string what);
    for (int i = 0; i < SNAP_CYCLES; i++) begin
      check_walk(op, PHASE_SNAP, 1'b1, 1'b0, $sformatf("%s, snap cycle %0d", what, i));
      step();
    end
    check_walk(op, PHASE_SNAP, 1'b0, 1'b0, $sformatf("%s, after the snap window", what));
    step();
    check_walk(op, PHASE_WALK, 1'b0, 1'b1, $sformatf("%s, walk start", what));
  endtask

  // Banks clear their done level at the start and raise it one by one
  task automatic pass_walk(input walk_op_e op, input string what);
    walk_done <= '1;
    step();
    check_walk(op, PHASE_WALK, 1'b0, 1'b0, $sformatf("%s, stale done ignored", what));
    walk_done <= '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      step();
      check_walk(op, PHASE_WALK, 1'b0, 1'b0, $sformatf("%s, %0d banks done", what, b));
      walk_done[b] <= 1'b1;
    end
    step();
    check_walk(op, PHASE_DRAIN, 1'b0, 1'b0, $sformatf("%s, drain", what));
  endtask

  // End of an operation: done pulse in the cycle busy still shows
  task automatic check_end(input string what);
    check_walk(WALK_NONE, PHASE_IDLE, 1'b0, 1'b0, $sformatf("%s, end", what));
    check_eq(64'(op_done), 64'h1, $sformatf("%s, done pulse", what));
    check_eq(64'(busy), 64'h1, $sformatf("%s, busy in the done cycle", what));
    step();
    check_idle($sformatf("%s, after the end", what));
  endtask

  task automatic check_bias(input logic [REGION_W-1:0] region, input bias_e want,
                            input string what);
    check_eq(64'(bias_live[region]), 64'(want), $sformatf("%s, live entry %0d", what, region));
    bank_line[1] = {hdm_base, region, 15'($urandom())};
    snp_line     = {hdm_base, region, 15'($urandom())};
    #1;
    check_eq(64'(bank_bias[1]), 64'(want), $sformatf("%s, bank lookup of region %0d", what, region
             ));
    check_eq(64'(snp_bias), 64'(want), $sformatf("%s, snoop lookup of region %0d", what, region));
  endtask

  task automatic clear_status();
    walk_done       <= '1;
    snap_busy       <= '0;
    mshr_match_busy <= '0;
    wbb_match_busy  <= '0;
    wbb_walk_busy   <= '0;
    dm_wr_err       <= 1'b0;
  endtask

  // Reset values and plain commits of the bias table
  task automatic test_reset_commit();
    bias_e [REGIONS-1:0] table_value;
    $display("test: reset state and commits");
    check_idle("after reset");
    check_eq(64'(op_fail), 64'h0, "fail after reset");
    check(bias_live == {REGIONS{BIAS_HOST}}, "live table after reset");
    check_eq(64'(walk.base), 64'h0, "walk base after reset");
    check_eq(64'(walk.mask), 64'h0, "walk mask after reset");

    for (int r = 0; r < REGIONS; r++) begin
      table_value[r] = $urandom_range(1) ? BIAS_DEVICE : BIAS_HOST;
    end
    bias_shadow <= table_value;
    step(2);
    check(bias_live == {REGIONS{BIAS_HOST}}, "live table changed without a commit");
    commit <= 1'b1;
    step();
    commit <= 1'b0;
    check(bias_live == table_value, "live table after a commit");
    check_idle("commit without a start");

    // Lookups inside and outside the window
    for (int r = 0; r < REGIONS; r += 17) begin
      check_bias(REGION_W'(r), table_value[r], "after the commit");
      bank_line[2] = {hdm_base ^ 23'h1, REGION_W'(r), 15'h7FFF};
      #1;
      check_eq(64'(bank_bias[2]), 64'(BIAS_HOST), $sformatf("region %0d outside the window", r));
    end

    // Back to all host
    bias_shadow <= {REGIONS{BIAS_HOST}};
    commit      <= 1'b1;
    step();
    commit <= 1'b0;
    check(bias_live == {REGIONS{BIAS_HOST}}, "live table cleared by a commit");
  endtask

  // Host-to-device flip through every phase
  task automatic test_flip_to_device();
    logic [REGION_W-1:0] region;
    $display("test: host-to-device flip");
    region = 8'h5A;
    walk_done       <= '1;
    snap_busy       <= 4'b0100;
    mshr_match_busy <= 4'b0010;
    wbb_match_busy  <= 4'b1000;
    wbb_walk_busy   <= 4'b1111;
    start_op(flip_cmd(hdm_base, region, 1'b1));

    check_walk(WALK_TO_DEVICE, PHASE_SNAP, 1'b1, 1'b0, "flip to device, first cycle");
    check_eq(64'(walk.base), 64'(flip_base(hdm_base, region)), "flip base");
    check_eq(64'(walk.mask), 64'(flip_mask()), "flip mask");
    check_eq(64'(busy), 64'h1, "busy after the start");
    check_eq(64'(op_done), 64'h0, "done after the start");
    check_bias(region, BIAS_TO_DEVICE, "transitional state");
    check_bias(region + 8'h1, BIAS_HOST, "neighbour region");

    // Snapshot marks hold the phase after the window
    for (int i = 0; i < SNAP_CYCLES; i++) begin
      check_walk(WALK_TO_DEVICE, PHASE_SNAP, 1'b1, 1'b0, $sformatf("snap cycle %0d", i));
      step();
    end
    for (int i = 0; i < 5; i++) begin
      check_walk(WALK_TO_DEVICE, PHASE_SNAP, 1'b0, 1'b0, "snap marks outstanding");
      step();
    end
    snap_busy <= 4'b0001;
    step();
    check_walk(WALK_TO_DEVICE, PHASE_SNAP, 1'b0, 1'b0, "another bank with snap marks");
    snap_busy <= '0;
    step();
    check_walk(WALK_TO_DEVICE, PHASE_WALK, 1'b0, 1'b1, "walk start after the marks clear");
    check_eq(64'(walk.base), 64'(flip_base(hdm_base, region)), "flip base in the walk");
    check_eq(64'(walk.mask), 64'(flip_mask()), "flip mask in the walk");
    pass_walk(WALK_TO_DEVICE, "flip to device");

    // Drain waits for MSHR and writeback matches, not for walker entries
    step(3);
    check_walk(WALK_TO_DEVICE, PHASE_DRAIN, 1'b0, 1'b0, "drain with matches");
    mshr_match_busy <= '0;
    step(3);
    check_walk(WALK_TO_DEVICE, PHASE_DRAIN, 1'b0, 1'b0, "drain with a writeback match");
    check_bias(region, BIAS_TO_DEVICE, "transitional state in the drain");
    wbb_match_busy  <= '0;
    mshr_match_busy <= 4'b0001;
    step();
    check_walk(WALK_TO_DEVICE, PHASE_DRAIN, 1'b0, 1'b0, "drain with an MSHR match");
    mshr_match_busy <= '0;
    step();
    check_end("flip to device");
    check_bias(region, BIAS_DEVICE, "after the flip to device");
    check_eq(64'(op_fail), 64'h0, "fail after a clean flip");
    clear_status();
  endtask

  // Device-to-host flip: only writeback matches hold the drain
  task automatic test_flip_to_host();
    logic [REGION_W-1:0] region;
    $display("test: device-to-host flip");
    region = 8'h5A;

    // The shadow entry holds the region's device bias, as after the last flip
    bias_shadow[region] <= BIAS_DEVICE;
    mshr_match_busy     <= '1;
    wbb_walk_busy       <= '1;
    wbb_match_busy      <= 4'b0001;
    start_op(flip_cmd(hdm_base, region, 1'b0));
    check_walk(WALK_TO_HOST, PHASE_SNAP, 1'b1, 1'b0, "flip to host, first cycle");
    check_eq(64'(walk.base), 64'(flip_base(hdm_base, region)), "flip to host base");
    check_eq(64'(walk.mask), 64'(flip_mask()), "flip to host mask");
    check_bias(region, BIAS_TO_HOST, "transitional state");
    pass_snap(WALK_TO_HOST, "flip to host");
    pass_walk(WALK_TO_HOST, "flip to host");
    step(2);
    check_walk(WALK_TO_HOST, PHASE_DRAIN, 1'b0, 1'b0, "drain with a writeback match");
    wbb_match_busy <= '0;
    step();
    check_end("flip to host");
    check_bias(region, BIAS_HOST, "after the flip to host");
    bias_shadow[region] <= BIAS_HOST;
    clear_status();
  endtask

  // Range operations: only walker entries hold the drain, no bias change
  task automatic test_range();
    logic  [LINE_ADDR_W-1:0] base;
    int                      sizes       [          4] = '{6, 20, 37, 52};
    bias_e                   table_before[REGIONS-1:0];
    $display("test: range operations");
    foreach (sizes[i]) begin
      for (int op = 1; op <= 2; op++) begin
        walk_op_e want_op;
        string    what;
        want_op = (op == 1) ? WALK_FLUSH : WALK_INVAL;
        what = $sformatf("range %s of 2^%0d bytes", (op == 1) ? "flush" : "invalidate", sizes[i]);
        base = {$urandom(), $urandom()};
        foreach (table_before[r]) table_before[r] = bias_live[r];
        mshr_match_busy <= '1;
        wbb_match_busy  <= '1;
        wbb_walk_busy   <= 4'b0010;
        start_op(range_cmd(base, sizes[i], 2'(op)));
        check_walk(want_op, PHASE_SNAP, 1'b1, 1'b0, $sformatf("%s, first cycle", what));
        check_eq(64'(walk.mask), 64'(range_mask(sizes[i])), $sformatf("%s, mask", what));
        check_eq(64'(walk.base), 64'(base & range_mask(sizes[i])), $sformatf("%s, base", what));
        check_eq(64'(busy), 64'h1, $sformatf("%s, busy", what));
        pass_snap(want_op, what);
        pass_walk(want_op, what);
        step(2);
        check_walk(want_op, PHASE_DRAIN, 1'b0, 1'b0, $sformatf("%s, walker entries", what));
        wbb_walk_busy <= '0;
        step();
        check_end(what);
        foreach (table_before[r]) begin
          check_eq(64'(bias_live[r]), 64'(table_before[r]), $sformatf("%s, bias %0d", what, r));
        end
      end
    end
    clear_status();
  endtask

  // Operations with nothing to do end in the cycle after the start
  task automatic expect_immediate(input op_cmd_t cmd, input string what);
    start_op(cmd);
    check_end(what);
  endtask

  task automatic test_immediate();
    op_cmd_t cmd;
    $display("test: operations that end at once");
    mshr_match_busy <= '1;
    wbb_match_busy  <= '1;
    wbb_walk_busy   <= '1;
    snap_busy       <= '1;
    walk_done       <= '0;

    // Flip to the bias the region already has
    expect_immediate(flip_cmd(hdm_base, 8'h10, 1'b0), "flip of a host region to host");
    check_bias(8'h10, BIAS_HOST, "host region after a flip to host");
    bias_shadow[8'h11] <= BIAS_DEVICE;
    commit             <= 1'b1;
    step();
    commit <= 1'b0;
    expect_immediate(flip_cmd(hdm_base, 8'h11, 1'b1), "flip of a device region to device");
    check_bias(8'h11, BIAS_DEVICE, "device region after a flip to device");

    // The commit that starts a flip sets the bias it is compared with
    bias_shadow[8'h12] <= BIAS_DEVICE;
    step();
    expect_immediate(flip_cmd(hdm_base, 8'h12, 1'b1), "flip to device committed with it");
    check_bias(8'h12, BIAS_DEVICE, "region set by the same commit");
    bias_shadow[8'h11] <= BIAS_HOST;
    step();
    expect_immediate(flip_cmd(hdm_base, 8'h11, 1'b0), "flip to host committed with it");
    check_bias(8'h11, BIAS_HOST, "region cleared by the same commit");

    // Range operations 0 and 3
    cmd = range_cmd({$urandom(), $urandom()}, 30, 2'd0);
    expect_immediate(cmd, "range operation 0");
    cmd = range_cmd({$urandom(), $urandom()}, 30, 2'd3);
    expect_immediate(cmd, "range operation 3");
    clear_status();
  endtask

  // Device-memory write errors during an operation set the failure at its end
  task automatic test_fail();
    logic [REGION_W-1:0] region;
    $display("test: failure capture");
    region = 8'h77;

    // An error while idle does not count
    dm_wr_err <= 1'b1;
    step();
    dm_wr_err <= 1'b0;
    step();
    check_eq(64'(op_fail), 64'h0, "fail from an error while idle");

    // Error in the walk
    start_op(flip_cmd(hdm_base, region, 1'b1));
    pass_snap(WALK_TO_DEVICE, "flip with an error");
    walk_done       <= '0;
    mshr_match_busy <= '1;
    step();
    dm_wr_err <= 1'b1;
    step();
    dm_wr_err <= 1'b0;
    check_walk(WALK_TO_DEVICE, PHASE_WALK, 1'b0, 1'b0, "walk with an error");
    check_eq(64'(op_fail), 64'h0, "fail before the end");
    walk_done <= '1;
    step();
    check_walk(WALK_TO_DEVICE, PHASE_DRAIN, 1'b0, 1'b0, "drain after an error");
    check_eq(64'(op_fail), 64'h0, "fail in the drain");
    step(2);
    check_walk(WALK_TO_DEVICE, PHASE_DRAIN, 1'b0, 1'b0, "drain after an error");
    mshr_match_busy <= '0;
    step();
    check_eq(64'(op_done), 64'h1, "done of the failed operation");
    check_eq(64'(op_fail), 64'h1, "fail in the done cycle");
    step(5);
    check_eq(64'(op_fail), 64'h1, "fail held after the end");
    check_bias(region, BIAS_DEVICE, "failed flip still ends");
    bias_shadow[region] <= BIAS_DEVICE;

    // The next start clears it; an error in the end cycle counts
    start_op(range_cmd('0, 52, 2'd1));
    check_eq(64'(op_fail), 64'h0, "fail cleared by the next start");
    pass_snap(WALK_FLUSH, "flush with a late error");
    step();
    wbb_walk_busy <= 4'b1000;
    step();
    check_walk(WALK_FLUSH, PHASE_DRAIN, 1'b0, 1'b0, "drain before the late error");
    wbb_walk_busy <= '0;
    dm_wr_err     <= 1'b1;
    step();
    dm_wr_err <= 1'b0;
    check_eq(64'(op_done), 64'h1, "done with the late error");
    check_eq(64'(op_fail), 64'h1, "error in the end cycle");

    // Error in the done cycle does not count for the next operation
    dm_wr_err <= 1'b1;
    step();
    dm_wr_err <= 1'b0;
    start_op(range_cmd('0, 52, 2'd2));
    check_eq(64'(op_fail), 64'h0, "fail cleared by the next start");
    pass_snap(WALK_INVAL, "clean invalidate");
    step(3);
    check_eq(64'(op_done), 64'h1, "done of a clean invalidate");
    check_eq(64'(op_fail), 64'h0, "fail of a clean invalidate");

    // Error in the start cycle of an operation that ends at once
    step();
    dm_wr_err <= 1'b1;
    start_op(range_cmd('0, 52, 2'd0));
    dm_wr_err <= 1'b0;
    check_eq(64'(op_done), 64'h1, "done at once");
    check_eq(64'(op_fail), 64'h1, "error in the start cycle");
    step();
    start_op(flip_cmd(hdm_base, region, 1'b1));
    check_eq(64'(op_done), 64'h1, "done of a flip to the same bias");
    check_eq(64'(op_fail), 64'h0, "fail cleared by a start that ends at once");
    step();
    clear_status();
  endtask

  // Reset in the middle of a flip
  task automatic test_reset_mid_op();
    $display("test: reset during a flip");
    mshr_match_busy <= '1;
    start_op(flip_cmd(hdm_base, 8'h03, 1'b1));
    pass_snap(WALK_TO_DEVICE, "flip before reset");
    step();
    rst_n <= 1'b0;
    step();
    check_idle("in reset");
    check(bias_live == {REGIONS{BIAS_HOST}}, "live table in reset");
    check_eq(64'(op_fail), 64'h0, "fail in reset");

    // Start in the first cycle after reset
    clear_status();
    bias_shadow <= {REGIONS{BIAS_HOST}};
    rst_n       <= 1'b1;
    start_op(range_cmd('0, 12, 2'd1));
    check_walk(WALK_FLUSH, PHASE_SNAP, 1'b1, 1'b0, "start in the first cycle after reset");
    pass_snap(WALK_FLUSH, "flush after reset");
    step(3);
    check_end("flush after reset");
  endtask

  // Random status inputs against a cycle model of the operation flow
  typedef struct {
    walk_op_e               op;
    walk_phase_e            phase;
    int                     snap_left;
    logic                   start;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] mask;
    logic [REGION_W-1:0]    region;
    logic                   done;
    logic                   fail;
    logic                   fail_seen;
  } model_t;

  task automatic test_random();
    model_t               model;
    model_t               next;
    bias_e  [REGIONS-1:0] table_model;
    bias_e  [REGIONS-1:0] table_next;
    logic                 drain_ok;
    logic                 was_start;
    int                   ops;
    int                   ends;
    $display("test: random status inputs against the flow model (%0d cycles)", RANDOM_CYCLES);
    model = '{
        op: WALK_NONE,
        phase: PHASE_IDLE,
        snap_left: 0,
        start: 1'b0,
        base: walk.base,
        mask: walk.mask,
        region: '0,
        done: 1'b0,
        fail: op_fail,
        fail_seen: 1'b0
    };
    table_model = bias_live;
    ops = 0;
    ends = 0;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      // Drive this cycle's inputs
      snap_busy       = ($urandom_range(3) == 0) ? 4'($urandom()) : '0;
      mshr_match_busy = ($urandom_range(3) == 0) ? 4'($urandom()) : '0;
      wbb_match_busy  = ($urandom_range(3) == 0) ? 4'($urandom()) : '0;
      wbb_walk_busy   = ($urandom_range(3) == 0) ? 4'($urandom()) : '0;
      dm_wr_err       = ($urandom_range(40) == 0);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (walk.start) begin
          walk_done[b] = 1'b1;
        end else if ($urandom_range(5) == 0) begin
          walk_done[b] = 1'b1;
        end
      end
      // Start with the command and shadow table of the cycle before, and
      // draw new ones in every other cycle
      commit   = !busy && ($urandom_range(9) == 0);
      op_start = commit && ($urandom_range(3) != 0);
      if (!op_start) begin
        if (commit || ($urandom_range(9) == 0)) begin
          for (int i = 0; i < 8; i++) begin
            bias_shadow[$urandom_range(REGIONS-1)] = $urandom_range(1) ? BIAS_DEVICE : BIAS_HOST;
          end
        end
        if ($urandom_range(1)) begin
          op_cmd = flip_cmd(hdm_base, 8'($urandom_range(15)), 1'($urandom()));
        end else begin
          op_cmd = range_cmd({$urandom(), $urandom()}, $urandom_range(52, 6), 2'($urandom()));
        end
      end

      // Model the next state
      next           = model;
      next.start     = 1'b0;
      next.done      = 1'b0;
      next.fail_seen = model.fail_seen || dm_wr_err;
      table_next     = commit ? bias_shadow : table_model;
      unique case (model.op)
        WALK_TO_DEVICE: drain_ok = (mshr_match_busy == '0) && (wbb_match_busy == '0);
        WALK_TO_HOST:   drain_ok = (wbb_match_busy == '0);
        default:        drain_ok = (wbb_walk_busy == '0);
      endcase
      if (op_start) begin
        ops++;
        next.fail_seen = dm_wr_err;
        next.fail      = 1'b0;
        next.region    = op_cmd.region;
        if (op_cmd.flip) begin
          if (op_cmd.target != table_next[op_cmd.region][0]) begin
            next.op = op_cmd.target ? WALK_TO_DEVICE : WALK_TO_HOST;
            next.base = flip_base(hdm_base, op_cmd.region);
            next.mask = flip_mask();
            table_next[op_cmd.region] = op_cmd.target ? BIAS_TO_DEVICE : BIAS_TO_HOST;
          end
        end else if (op_cmd.range_op inside {2'd1, 2'd2}) begin
          next.op   = (op_cmd.range_op == 2'd1) ? WALK_FLUSH : WALK_INVAL;
          next.mask = range_mask(op_cmd.log2);
          next.base = op_cmd.base & next.mask;
        end
        if (next.op == WALK_NONE) begin
          next.done = 1'b1;
          next.fail = dm_wr_err;
        end else begin
          next.phase     = PHASE_SNAP;
          next.snap_left = SNAP_CYCLES;
        end
      end else if (model.phase == PHASE_SNAP) begin
        if (model.snap_left > 1) begin
          next.snap_left = model.snap_left - 1;
        end else if (model.snap_left == 1) begin
          next.snap_left = 0;
        end else if (snap_busy == '0) begin
          next.phase = PHASE_WALK;
          next.start = 1'b1;
        end
      end else if (model.phase == PHASE_WALK) begin
        if (!model.start && (walk_done == '1)) begin
          next.phase = PHASE_DRAIN;
        end
      end else if (model.phase == PHASE_DRAIN && drain_ok) begin
        if (model.op == WALK_TO_DEVICE) begin
          table_next[model.region] = BIAS_DEVICE;
        end else if (model.op == WALK_TO_HOST) begin
          table_next[model.region] = BIAS_HOST;
        end
        next.op    = WALK_NONE;
        next.phase = PHASE_IDLE;
        next.done  = 1'b1;
        next.fail  = model.fail_seen || dm_wr_err;
        ends++;
      end

      // Banks clear their done level at the end of the start cycle
      was_start = walk.start;
      step();
      if (was_start) begin
        walk_done = '0;
      end
      model       = next;
      table_model = table_next;
      check_walk(model.op, model.phase, model.snap_left != 0, model.start, "random");
      if (model.op != WALK_NONE) begin
        check_eq(64'(walk.base), 64'(model.base), "random: walk base");
        check_eq(64'(walk.mask), 64'(model.mask), "random: walk mask");
      end
      check_eq(64'(op_done), 64'(model.done), "random: done");
      check_eq(64'(op_fail), 64'(model.fail), "random: fail");
      check_eq(64'(busy), 64'((model.phase != PHASE_IDLE) || model.done), "random: busy");
      check(bias_live == table_model, "random: live table");
      if (errors > 20) begin
        break;
      end
    end
    commit   = 1'b0;
    op_start = 1'b0;
    $display("test: random run started %0d operations, %0d of them walked to the end", ops, ends);
    check(ends > 50, "too few operations walked to the end");
    clear_status();
  endtask

  initial begin
    errors          = 0;
    cycle           = 0;
    rst_n           = 1'b0;
    hdm_base        = 23'h2A_5C31;
    commit          = 1'b0;
    bias_shadow     = {REGIONS{BIAS_HOST}};
    bank_line       = '0;
    snp_line        = '0;
    op_start        = 1'b0;
    op_cmd          = '0;
    walk_done       = '1;
    snap_busy       = '0;
    mshr_match_busy = '0;
    wbb_match_busy  = '0;
    wbb_walk_busy   = '0;
    dm_wr_err       = 1'b0;
    reset_dut();

    test_reset_commit();
    test_flip_to_device();
    test_flip_to_host();
    test_range();
    test_immediate();
    test_fail();
    test_reset_mid_op();
    test_random();

    step(2);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 200_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

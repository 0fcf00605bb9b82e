// Reset, snoop timing and range command tests, included in rdc_tb

// Accesses queued for the first cycle after a reset
int first_access[NUM_PORTS];
bit first_access_write[NUM_PORTS];

// Device-memory address and data handshakes since the last reset
longint dm_aw_since_reset;
longint dm_w_since_reset;

always @(posedge clk) begin
  if (!rst_n) begin
    dm_aw_since_reset = 0;
    dm_w_since_reset  = 0;
  end else begin
    if (dm_awvalid && dm_awready) dm_aw_since_reset++;
    if (dm_wvalid && dm_wready) dm_w_since_reset++;
  end
end

function automatic bit in_window(tb_addr_t address);
  return address[ADDR_W-1:HDM_WINDOW_LSB] == hdm_base[ADDR_W-1:HDM_WINDOW_LSB];
endfunction

// Reset the block and every model with it, with an access on every port, a
// snoop and a register read queued for the first cycle after the reset. The
// accesses go to lines outside the device-memory window.
task automatic reset_with_accesses(int cycles, tb_addr_t pool[$], int owner[$], int salt);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  sb_clear();
  poison_cycle.delete();
  for (int region = 0; region < BIAS_ENTRIES; region++) begin
    bias_shadow[region] = 1'b0;
    device_bias[region] = 1'b0;
  end
  op_flip_region = -1;
  op_watch_region = -1;
  host.to_device_region = -1;
  walk_request.delete();

  // With the window aliased, the memories keep their base, because device
  // memory stays where it is and every region is HOST after the reset
  if (!hdm_alias) hdm_base = '0;

  // Queue the first accesses
  for (int port = 0; port < NUM_PORTS; port++) begin
    int index;
    do index = int'(trand(pool.size())); while (hdm_alias && in_window(pool[index]));
    first_access_write[port] = owner[index] == port;
    if (first_access_write[port]) begin
      first_access[port] =
          write_req(port, 2, pool[index], value_pattern(salt + port), random_strobe());
    end else begin
      first_access[port] = read_req(port, 1, pool[index]);
    end
  end
  void'(host.send_snoop(SNP_INV, line_of(pool[trand(pool.size())])));

  // Release the reset with everything presented
  @(negedge clk);
  reset_ending = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  fork
    reg_expect(REG_ID, ID_VALUE);
    begin
      @(negedge clk);
      reset_ending = 1'b0;
    end
  join
endtask

// Wait for the first accesses after a reset. The lookup models check a B
// response themselves, and a read's response is checked here.
task automatic wait_first_accesses();
  for (int port = 0; port < NUM_PORTS; port++) begin
    wait_txn(port, first_access[port]);
    if (!first_access_write[port] && txn_resp(port, first_access[port]) !== RESP_OKAY) begin
      tb_error($sformatf("read on port %0d in the first cycle after reset failed", port));
    end
  end
endtask

// The block as reset leaves it: every region HOST, no operation, no interrupt
task automatic expect_reset_state(string what);
  logic [31:0] value;
  reg_read(REG_STATUS, value);
  if (value[STATUS_BUSY] || value[STATUS_OP_FAIL]) begin
    tb_error($sformatf("%s: STATUS 0x%0h, expected no operation", what, value));
  end
  reg_expect(REG_IRQ_STATUS, 32'd0);
  reg_expect(REG_FLIP_CMD, 32'd0);
  reg_expect(REG_RANGE_CMD, 32'd0);
  for (int word = 0; word < BIAS_ENTRIES / 16; word++) begin
    reg_expect(REG_BIAS0 + 12'(4 * word), 32'd0);
  end
  if (irq !== 1'b0) tb_error($sformatf("%s: o_irq is set", what));
endtask

// Reset while a device-to-host flip, a host-to-device flip and a range flush run

task automatic test_reset_operation();
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  int region;
  logic [31:0] status;
  longint op_cycles;
  start(600000);
  region = 5;
  op_setup(2);
  build_pool(4, 16, 8, region, pool, owner, core_lines);
  host.gap_snoop_percent = 20;
  host.retry_percent = 5;
  set_host_latency(4, 40, 20, 50);
  set_backpressure(80);
  u_dmem.min_latency = 1;
  u_dmem.max_latency = 30;

  for (int round = 0; round < 3; round++) begin
    string what;
    what = pick(round == 0, "device-to-host flip",
                pick(round == 1, "host-to-device flip", "range flush"));

    // Dirty device-bias lines for the flip to host and the flush
    if (round != 1) set_region_bias(region, 1'b1);

    // Start the operation under traffic and cut it with a reset
    traffic_stop = 1'b0;
    fork
      port_traffic(0, 1000000, pool, owner, 40, 20, 0, 16);
      port_traffic(1, 1000000, pool, owner, 40, 20, 0, 16);
      port_traffic(2, 1000000, pool, owner, 40, 20, 0, 16);
      port_traffic(3, 1000000, pool, owner, 40, 20, 0, 16);
      begin
        repeat (1500) @(posedge clk);
        case (round)
          0: flip_start(region, 1'b0);
          1: flip_start(region, 1'b1);
          default: range_start('0, 52, OP_FLUSH_CODE);
        endcase
        repeat (20 + trand(80)) @(posedge clk);
        reg_read(REG_STATUS, status);
        if (!status[STATUS_BUSY]) tb_error($sformatf("the %s ended before the reset", what));
        traffic_stop = 1'b1;
      end
    join
    $display("%0d: reset while the %s runs", cycle, what);
    reset_with_accesses(6 + round, pool, owner, 500 + 10 * round);

    // Nothing of the operation is left
    expect_reset_state({"after a reset in a ", what});
    wait_init_done();
    expect_reset_state({"after the reset walk that followed a ", what});
    wait_first_accesses();
    wait_quiet();
    expect_count("device-memory W beats against AWs since the reset", int'(dm_w_since_reset),
                 int'(dm_aw_since_reset));
    op_setup(2);
  end

  // Traffic and an operation run normally after the last reset
  set_region_bias(region, 1'b1);
  traffic_stop = 1'b0;
  fork
    port_traffic(0, 300, pool, owner, 40, 20, 0, 16);
    port_traffic(1, 300, pool, owner, 40, 20, 0, 16);
    port_traffic(2, 300, pool, owner, 40, 20, 0, 16);
    port_traffic(3, 300, pool, owner, 40, 20, 0, 16);
    begin
      repeat (500) @(posedge clk);
      flip_start(region, 1'b0);
      op_wait(op_cycles);
    end
  join
  wait_quiet();
  reg_read(REG_STATUS, status);
  if (status[STATUS_OP_FAIL]) tb_error("the flip after the resets reported failure");
  foreach (pool[index]) void'(read_req(index % 4, 0, pool[index]));
  wait_quiet();
  expect_count("device-memory W beats against AWs", int'(dm_w_since_reset),
               int'(dm_aw_since_reset));
endtask

// Reset during the reset walk, with commits before and after the walk ends

task automatic test_reset_during_walk();
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  tb_addr_t line;
  int offset;
  start(100000);
  build_pool(2, 8, 0, 0, pool, owner, core_lines);
  set_host_latency(4, 30, 10, 50);
  set_backpressure(80);

  for (int round = 0; round < 3; round++) begin
    offset = (round == 0) ? 2 : ((round == 1) ? 120 : 250);

    // Traffic, then a reset
    traffic_stop = 1'b0;
    fork
      port_traffic(0, 1000000, pool, owner, 30, 20, 0, 16);
      port_traffic(1, 1000000, pool, owner, 30, 20, 0, 16);
      port_traffic(2, 1000000, pool, owner, 30, 20, 0, 16);
      port_traffic(3, 1000000, pool, owner, 30, 20, 0, 16);
      begin
        repeat (600) @(posedge clk);
        traffic_stop = 1'b1;
      end
    join
    reset_with_accesses(5, pool, owner, 700 + 10 * round);

    // A commit early in the walk is refused
    if (offset > 60) begin
      reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_00ff);
      commit();
      expect_error_flags(32'h2, "commit early in the reset walk");
      clear_error_flags();
    end

    // Cut the walk with a second reset
    while (cycles_since_reset < longint'(offset)) @(posedge clk);
    $display("%0d: reset %0d cycles into the reset walk", cycle, cycles_since_reset);
    reset_with_accesses(2 + round, pool, owner, 800 + 10 * round);

    // Commits are refused until the walk ends, and taken after it
    commit();
    expect_error_flags(32'h2, "commit in the walk after a reset during the walk");
    clear_error_flags();
    wait_init_done();
    reg_expect(REG_WAY_MASK0 + 12'd4, 32'h0000_ffff);
    setup_device_region(1);
    expect_error_flags(32'h0, "commits after the reset walk");

    // The committed bias routes a miss to device memory
    line = region_addr(1, 64 * round + 3);
    expect_line(round % 4, line, home_read(line_of(line)), "device-bias read after the walk");
    expect_count("device-memory reads of the device-bias line", count_dm(line, 1'b0), 1);
    expect_count("host requests of the device-bias line", count_requests(line), 0);
    wait_first_accesses();
    wait_quiet();
  end
endtask

// SnpInv placed in the cycle of the line's data, then anywhere in a data-to-GO
// gap that starts and ends in one cycle

task automatic test_snpinv_same_cycle_data();
  tb_addr_t line;
  tb_line_t expected;
  tb_strb_t strobe;
  int handles[NUM_PORTS];
  longint placed[4];
  start(120000);

  // Every attempt gets a SnpInv in the cycle of its data
  host.gap_snoop_percent = 100;
  host.gap_snoop_inv_percent = 100;
  host.same_cycle_snoop_percent = 0;
  host.gap_snoop_with_data_percent = 100;
  set_host_latency(20, 40, 12, 100, 4);
  for (int round = 0; round < 24; round++) begin
    int port;
    port = round % 4;
    line = make_addr(40 + round, 60 + round, round % 4);
    host.gap_snoop_budget = 1;
    case (round % 3)
      0: begin
        handles[0] = read_req(port, 1, line);
        wait_txn(port, handles[0]);
        if (txn_data(port, handles[0]) !== host_mem_read(line_of(line))) begin
          tb_error($sformatf(
                   "read of line 0x%0h poisoned with its data returned stale data", line_of(line)));
        end
      end
      1: begin
        for (int requester = 0; requester < NUM_PORTS; requester++) begin
          handles[requester] = read_req(requester, 2, line);
        end
        for (int requester = 0; requester < NUM_PORTS; requester++) begin
          wait_txn(requester, handles[requester]);
          if (txn_data(requester, handles[requester]) !== host_mem_read(line_of(line))) begin
            tb_error($sformatf(
                     "merged read on port %0d of a poisoned line returned stale data", requester));
          end
        end
      end
      default: begin
        strobe   = random_strobe();
        expected = merge_bytes(host_mem_read(line_of(line)), value_pattern(900 + round), strobe);
        write_line(port, line, value_pattern(900 + round), strobe);
        wait_quiet();
        expect_line((port + 1) % 4, line, expected, "partial write poisoned with its data");
      end
    endcase
    wait_quiet();
    expect_count("requests of a line poisoned with its data", count_requests(line), 2);
  end
  placed = host.gap_snoop_place;
  $display(
      "snpinv_same_cycle_data: %0d snoops with the data, %0d in the gap, %0d with GO, %0d after GO",
      placed[0], placed[1], placed[2], placed[3]);
  if (placed[0] == 0) tb_error("no SnpInv was accepted in the cycle of its line's data");
  host.gap_snoop_place = '{default: 0};

  // Data and GO due together, with the snoop anywhere in the gap
  host.gap_snoop_inv_percent = 60;
  host.same_cycle_snoop_percent = 50;
  host.gap_snoop_with_data_percent = 0;
  set_host_latency(10, 30, 0, 50);
  for (int round = 0; round < 32; round++) begin
    line = make_addr(140 + round, 90 + round, round % 4);
    host.gap_snoop_budget = 1;
    for (int requester = 0; requester < NUM_PORTS; requester++) begin
      handles[requester] = read_req(requester, 3, line);
    end
    for (int requester = 0; requester < NUM_PORTS; requester++) begin
      wait_txn(requester, handles[requester]);
    end
    wait_quiet();
  end
  placed = host.gap_snoop_place;
  $display(
      "snpinv_same_cycle_data: data with GO: %0d snoops with the data, %0d in the gap, %0d with GO, %0d after GO",
      placed[0], placed[1], placed[2], placed[3]);
  if (placed[0] + placed[2] == 0) tb_error("no gap snoop landed in the cycle of its data and GO");
endtask

// Snoops of a line whose request waits on a stalled read lane

task automatic test_snoop_presented_request();
  tb_addr_t line;
  tb_line_t expected;
  tb_strb_t strobe;
  int handle;
  longint snoops_before;
  int responses_before;
  int requests_expected;
  int response_expected;
  bit seen;
  bit upgrade;
  logic [1:0] opcode;
  start(80000);
  set_host_latency(10, 30, 10, 50);

  for (int round = 0; round < 12; round++) begin
    opcode = 2'(round % 3);
    upgrade = round >= 6;
    line = make_addr(300 + round, 40 + round, round % 4);
    expected = host_mem_read(line_of(line));

    // An S line for the upgrade rounds
    if (upgrade) begin
      host.core_shared[line_of(line)] = 1'b1;
      expect_line((round + 1) % 4, line, expected, "read of a shared line");
    end

    // Present the request on a stalled read lane
    host.rd_ready_percent = 0;
    if (upgrade) begin
      strobe   = random_strobe();
      expected = merge_bytes(expected, value_pattern(1000 + round), strobe);
      handle   = write_req(round % 4, 4, line, value_pattern(1000 + round), strobe);
    end else begin
      handle = read_req(round % 4, 4, line);
    end
    wait_rd_presented(line, 300, seen);
    if (!seen) begin
      tb_error($sformatf("request of line 0x%0h never presented", line_of(line)));
      host.rd_ready_percent = 100;
      return;
    end

    // Snoop the line while its request is still presented
    snoops_before = host.snoop_count;
    responses_before = count_snoop_responses(line);
    if (!host.send_snoop(opcode, line_of(line))) tb_error("snoop of the presented line not queued");
    wait_snoop_accepted(snoops_before, 200, seen);
    if (!seen) tb_error("snoop of the presented line never accepted");
    repeat (trand(20)) @(posedge clk);
    host.rd_ready_percent = 100;
    wait_snoop_answered(line, responses_before, 400, seen);
    if (!seen) tb_error("snoop of the presented line never answered");
    wait_txn(round % 4, handle);
    wait_quiet();

    // The request counts as sent before the snoop
    if (upgrade && opcode != SNP_INV) response_expected = int'(RSP_S);
    else response_expected = int'(RSP_I);
    if (last_snoop_response(line) != response_expected) begin
      tb_error($sformatf(
               "snoop %0d of a presented %s answered %0d, expected %0d",
               opcode,
               pick(
                   upgrade, "upgrade", "miss"
               ),
               last_snoop_response(
                   line
               ),
               response_expected
               ));
    end
    requests_expected = (opcode == SNP_INV) ? 2 : 1;
    expect_count("requests of the snooped line", count_requests(line),
                 requests_expected + (upgrade ? 1 : 0));
    if (!upgrade && txn_data(round % 4, handle) !== expected) begin
      tb_error("read snooped on the read lane returned the wrong data");
    end
    if (upgrade) expect_line((round + 2) % 4, line, expected, "write snooped on the read lane");
  end
endtask

// Range commands with no operation to run

task automatic test_range_nothing();
  tb_addr_t line;
  logic [31:0] value;
  int requests_before;
  int evicts_before;
  int dm_before;
  longint op_cycles;
  start(60000);
  op_setup(2);
  set_region_bias(3, 1'b1);

  // Dirty lines that a flush would write back
  for (int index = 0; index < 8; index++) begin
    write_line(index % 4, make_addr(20 + index, 30 + index, index % 4), value_pattern(1100 + index
               ));
    write_line(index % 4, region_addr(3, 5 * index), value_pattern(1200 + index));
  end
  wait_quiet();

  for (int round = 0; round < 4; round++) begin
    int op;
    op = (round % 2 == 0) ? 0 : 3;
    reg_write(REG_IRQ_EN, (round < 2) ? 32'h10 : 32'h0);
    requests_before = host.request_log.size();
    evicts_before = host.evict_log.size();
    dm_before = u_dmem.log_q.size();

    // The first access after the COMMIT write reads BUSY, and the operation has
    // ended by the next access
    line = (round < 2) ? make_addr(20 + round, 30 + round, round % 4) : region_addr(3, 5 * round);
    reg_write(REG_RANGE_BASE_LO, {line[31:6], 6'd0});
    reg_write(REG_RANGE_BASE_HI, {12'd0, line[51:32]});
    reg_write(REG_RANGE_CMD, {1'b1, 21'd0, 2'(op), 2'd0, 6'((round % 2 == 0) ? 52 : 21)});
    commit();
    reg_read(REG_STATUS, value);
    if (!value[STATUS_BUSY]) begin
      tb_error($sformatf("RANGE_CMD.OP %0d: STATUS.BUSY 0 on the first access after the commit", op
               ));
    end
    reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_OP_DONE]) begin
      tb_error($sformatf("RANGE_CMD.OP %0d: OP_DONE clear on the second access after the commit", op
               ));
    end
    reg_read(REG_STATUS, value);
    if (value[STATUS_BUSY] || value[STATUS_OP_FAIL]) begin
      tb_error($sformatf("RANGE_CMD.OP %0d: STATUS 0x%0h after OP_DONE", op, value));
    end
    reg_expect(REG_RANGE_CMD, {22'd0, 2'(op), 2'd0, 6'((round % 2 == 0) ? 52 : 21)});
    expect_error_flags(32'h0, "commit of a range command with no operation");
    if (irq !== (round < 2)) begin
      tb_error(
          $sformatf(
          "RANGE_CMD.OP %0d: o_irq %0b with IRQ_EN 0x%0h", op, irq, (round < 2) ? 32'h10 : 32'h0));
    end

    // Clear OP_DONE and the interrupt with it
    reg_write(REG_IRQ_STATUS, 32'h10);
    reg_expect(REG_IRQ_STATUS, 32'd0);
    @(posedge clk);
    if (irq !== 1'b0) tb_error("o_irq still set after OP_DONE was cleared");

    // The dirty lines stay in the cache and nothing was sent
    for (int index = 0; index < 8; index++) begin
      expect_line((index + round) % 4, make_addr(20 + index, 30 + index, index % 4), value_pattern(
                  1100 + index), "dirty line after a range command with nothing to do");
      expect_line((index + round) % 4, region_addr(3, 5 * index), value_pattern(1200 + index),
                  "dirty device-bias line after a range command with nothing to do");
    end
    expect_count("host requests", host.request_log.size() - requests_before, 0);
    expect_count("evicts", host.evict_log.size() - evicts_before, 0);
    expect_count("device-memory transfers", u_dmem.log_q.size() - dm_before, 0);
  end

  // A real flush afterwards still writes them back
  range_start('0, 52, OP_FLUSH_CODE);
  op_wait(op_cycles);
  wait_quiet();
  for (int index = 0; index < 8; index++) begin
    expect_count("DirtyEvicts after the flush", count_evicts(
                 make_addr(20 + index, 30 + index, index % 4), int'(EV_DIRTY)), 1);
    expect_count("device-memory writes after the flush", count_dm(region_addr(3, 5 * index), 1'b1),
                 1);
  end
endtask

// Random traffic into a flipping region, one request in eight, through flips
// in both directions, and the hit rate to other regions beside it

localparam int MIX_REGION_LINES = 512;
localparam int MIX_REGION_ID = 128;

int mix_depth;
longint mix_other_beats;

// Read beats of requests outside the region, which carry IDs below 128
always @(posedge clk) begin
  if (rst_n) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (axi_rvalid[port] && axi_rready[port] && !axi_rid[port][7]) mix_other_beats++;
    end
  end
end

function automatic tb_addr_t mix_region_line(int region, int index);
  return region_addr(region, 61 * index);
endfunction

task automatic mix_stream(int port, int region, int lines);
  int index;
  index = 0;
  while (!op_stream_stop) begin
    while (port_outstanding(port) >= mix_depth && !op_stream_stop) @(posedge clk);
    if (op_stream_stop) break;
    if (trand(8) == 0) begin
      int line_index;
      line_index = int'(trand(MIX_REGION_LINES));
      if (line_index % 4 == port && tchance(40)) begin
        void'(write_req(
            port,
            MIX_REGION_ID + index % 8,
            mix_region_line(
                region, line_index
            ),
            value_pattern(
                trand(32'hffff_ffff)
            ),
            tchance(
                50) ? '1 : random_strobe()
        ));
      end else begin
        void'(read_req(port, MIX_REGION_ID + index % 8, mix_region_line(region, line_index)));
      end
    end else begin
      void'(read_req(port, index % 128, tb_addr_t'(trand(lines)) * LINE_BYTES));
    end
    index++;
    if (mix_depth < 32 && tchance(50)) repeat (trand(8)) @(posedge clk);
  end
endtask

// Rate of other-region beats over a window, or until the running operation ends
task automatic mix_window(int window, bit during_flip, output real rate, output longint cycles);
  longint beats_start;
  longint cycle_start;
  logic [31:0] status;
  beats_start = mix_other_beats;
  cycle_start = cycle;
  if (!during_flip) begin
    repeat (window) @(posedge clk);
  end else begin
    for (int step = 0; step < window / 50; step++) begin
      repeat (50) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (!status[STATUS_BUSY]) break;
    end
  end
  cycles = cycle - cycle_start;
  rate   = real'(mix_other_beats - beats_start) / real'(cycles);
endtask

task automatic test_flip_region_traffic(bit dirty = 1'b0);
  int region;
  int window;
  real base_rate;
  real flip_rate;
  longint window_cycles;
  longint flip_cycles;
  string name;
  start(1500000);
  region = 9;
  window = 3000;
  op_setup(4);
  set_host_latency(2, 4, 1, 50);
  u_dmem.min_latency = 4;
  u_dmem.max_latency = 12;
  if (dirty) begin
    u_dmem.min_latency = 50;
    u_dmem.max_latency = 50;
  end

  // Preload 4,096 lines outside the window, four ways of every set
  for (int burst = 0; burst < 256; burst++) begin
    while (port_outstanding(burst % 4) >= 8) @(posedge clk);
    void'(read_req(burst % 4, burst % 16, tb_addr_t'(burst) * 16 * LINE_BYTES, 15));
  end
  wait_quiet();

  op_stream_stop = 1'b0;
  mix_depth = 4;
  fork
    mix_stream(0, region, 4096);
    mix_stream(1, region, 4096);
    mix_stream(2, region, 4096);
    mix_stream(3, region, 4096);
    begin
      for (int flip = 0; flip < 2; flip++) begin
        bit to_device;
        bit drop_required;
        to_device = flip == 0;

        // Require the host-to-device drops, because the README lists the other direction as missed
        drop_required = to_device;
        name = pick(to_device, "flip_region_traffic_to_device", "flip_region_traffic_to_host");
        if (dirty) name = {name, "_dirty"};
        repeat (1000) @(posedge clk);

        // Dirty every line the ports use in the region before it goes back to host
        if (dirty && !to_device) begin
          for (int index = 0; index < MIX_REGION_LINES; index++) begin
            while (port_outstanding(index % 4) >= 16) @(posedge clk);
            void'(write_req(
                index % 4,
                MIX_REGION_ID + 8,
                mix_region_line(
                    region, index
                ),
                value_pattern(
                    9000 + index)
            ));
          end
          repeat (500) @(posedge clk);
        end

        // Saturating mix without and with the flip
        mix_depth = 32;
        repeat (300) @(posedge clk);
        mix_window(window, 1'b0, base_rate, window_cycles);
        flip_start(region, to_device);
        repeat (50) @(posedge clk);
        mix_window(window, 1'b1, flip_rate, window_cycles);
        $display("%s: %0d cycles measured during the flip", name, window_cycles);
        if (window_cycles < 500) tb_error("the flip ended before 500 cycles could be measured");

        // Lighter mix until the flip ends
        mix_depth = 4;
        op_wait(flip_cycles, FLIP_TIMEOUT * 2);
        if (flip_cycles < 0) tb_error($sformatf("%s: the flip never ended", name));
        measure({name, "_base"}, base_rate, "lines/cycle", 2.6, 1'b0, 1'b0);
        measure({name, "_during"}, flip_rate, "lines/cycle", base_rate * 0.9, 1'b0,
                drop_required);
        measure(name, 100.0 * (1.0 - flip_rate / base_rate), "% drop", 10.0, 1'b1, drop_required);
      end
      repeat (1000) @(posedge clk);
      op_stream_stop = 1'b1;
    end
  join
  wait_quiet(200000);

  // Read the region back
  for (int index = 0; index < MIX_REGION_LINES; index++) begin
    while (port_outstanding(index % 4) >= 16) @(posedge clk);
    void'(read_req(index % 4, MIX_REGION_ID, mix_region_line(region, index)));
  end
  wait_quiet();
endtask

// Testbench tests, included in rdc_tb

`define RDC_ON_PORT(port, action) lookup[port].action;

`define RDC_FROM_PORT(port, result, expression) result = lookup[port].expression;

longint unsigned test_rng;
bit bias_shadow[BIAS_ENTRIES];
bit traffic_stop;

// Random numbers of the test sequence
function automatic int unsigned trand(int unsigned limit);
  if (limit == 0) return 0;
  test_rng = rng_next(test_rng);
  return int'(test_rng % longint'(limit));
endfunction

function automatic bit tchance(int percent);
  return trand(100) < percent;
endfunction

function automatic tb_strb_t random_strobe();
  return tb_strb_t'({trand(32'hffff_ffff), trand(32'hffff_ffff)});
endfunction

// Lookup port access
function automatic int read_req(int port, int id, tb_addr_t address, int len = 0,
                                logic [1:0] burst = BURST_INCR, logic [2:0] size = LINE_SIZE);
  int handle;
  `RDC_FROM_PORT(port, handle, push_read(AXI_ID_W'(id), address, 8'(len), burst, size))
  return handle;
endfunction

function automatic int write_req(int port, int id, tb_addr_t address, tb_line_t data,
                                 tb_strb_t strobe = '1);
  int handle;
  `RDC_FROM_PORT(port, handle, push_write_line(AXI_ID_W'(id), address, data, strobe))
  return handle;
endfunction

function automatic int write_burst_req(
    int port, int id, tb_addr_t address, int len, tb_line_t data[$], tb_strb_t strobe[$],
    logic [1:0] burst = BURST_INCR, logic [2:0] size = LINE_SIZE);
  int handle;
  `RDC_FROM_PORT(port, handle, push_write(AXI_ID_W'(id), address, 8'(len), data, strobe, burst, size
                 ))
  return handle;
endfunction

function automatic bit txn_done(int port, int handle);
  bit done;
  `RDC_FROM_PORT(port, done, is_done(handle))
  return done;
endfunction

function automatic tb_line_t txn_data(int port, int handle, int beat = 0);
  tb_line_t data;
  `RDC_FROM_PORT(port, data, data_of(handle, beat))
  return data;
endfunction

function automatic logic [1:0] txn_resp(int port, int handle, int beat = 0);
  logic [1:0] response;
  `RDC_FROM_PORT(port, response, resp_of(handle, beat))
  return response;
endfunction

function automatic bit txn_speculative(int port, int handle, int beat = 0);
  bit speculative;
  `RDC_FROM_PORT(port, speculative, was_speculative(handle, beat))
  return speculative;
endfunction

function automatic longint txn_ar_cycle(int port, int handle);
  longint value;
  `RDC_FROM_PORT(port, value, ar_cycle_of(handle))
  return value;
endfunction

function automatic longint txn_first_rvalid(int port, int handle);
  longint value;
  `RDC_FROM_PORT(port, value, first_rvalid_of(handle))
  return value;
endfunction

function automatic longint txn_done_cycle(int port, int handle);
  longint value;
  `RDC_FROM_PORT(port, value, done_cycle_of(handle))
  return value;
endfunction

function automatic void txn_expect(int port, int handle, expect_e expected);
  `RDC_ON_PORT(port, expect_response(handle, expected))
endfunction

function automatic int port_outstanding(int port);
  int value;
  `RDC_FROM_PORT(port, value, outstanding())
  return value;
endfunction

function automatic longint port_stat(int port, string name);
  longint value;
  value = 0;
  case (name)
    "squashes": `RDC_FROM_PORT(port, value, squashes)
    "replays": `RDC_FROM_PORT(port, value, replays)
    "spec_beats": `RDC_FROM_PORT(port, value, spec_beats)
    "beats": `RDC_FROM_PORT(port, value, beats_received)
    "lines": `RDC_FROM_PORT(port, value, lines_requested)
    "replay_max": `RDC_FROM_PORT(port, value, replay_max)
    "poison_replay_max": `RDC_FROM_PORT(port, value, poison_replay_max)
    default: tb_error($sformatf("unknown port statistic %s", name));
  endcase
  return value;
endfunction

function automatic bit ports_idle();
  bit port_idle;
  for (int port = 0; port < NUM_PORTS; port++) begin
    `RDC_FROM_PORT(port, port_idle, idle())
    if (!port_idle) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic wait_txn(int port, int handle);
  while (!txn_done(port, handle)) @(posedge clk);
endtask

// Wait until every model is idle
task automatic wait_quiet(int limit = 50000);
  int waited;
  waited = 0;
  while (!(ports_idle() && host.idle() && u_dmem.reads_q.size() == 0 &&
             u_dmem.writes_q.size() == 0)) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      for (int port = 0; port < NUM_PORTS; port++) `RDC_ON_PORT(port, dump())
      host.dump();
      $display("device memory: %0d reads and %0d writes outstanding", u_dmem.reads_q.size(),
               u_dmem.writes_q.size());
      tb_error($sformatf("traffic still in flight after %0d cycles", limit));
      return;
    end
  end
  repeat (20) @(posedge clk);
endtask

task automatic read_line(int port, tb_addr_t address, output tb_line_t data, input int id = 0);
  int handle;
  handle = read_req(port, id, address);
  wait_txn(port, handle);
  data = txn_data(port, handle);
endtask

task automatic write_line(int port, tb_addr_t address, tb_line_t data, tb_strb_t strobe = '1,
                          int id = 0);
  int handle;
  handle = write_req(port, id, address, data, strobe);
  wait_txn(port, handle);
endtask

task automatic expect_line(int port, tb_addr_t address, tb_line_t expected, string what);
  tb_line_t data;
  read_line(port, address, data);
  if (data !== expected) begin
    tb_error($sformatf(
             "%s: line 0x%0h read %0h, expected %0h", what, line_of(address), data, expected));
  end
endtask

// Host message counts
function automatic int count_requests(tb_addr_t address, int opcode = -1);
  int count;
  count = 0;
  foreach (host.request_log[index]) begin
    if (host.request_log[index].line == line_of(
            address
        ) && (opcode < 0 || host.request_log[index].opcode == 2'(opcode))) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int count_evicts(tb_addr_t address, int opcode = -1);
  int count;
  count = 0;
  foreach (host.evict_log[index]) begin
    if (host.evict_log[index].line == line_of(
            address
        ) && (opcode < 0 || host.evict_log[index].opcode == 1'(opcode))) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int count_dm(tb_addr_t address, bit write, bit errors_only = 1'b0);
  int count;
  count = 0;
  foreach (u_dmem.log_q[index]) begin
    if (u_dmem.log_q[index].line == line_of(
            address
        ) && u_dmem.log_q[index].write == write &&
            (!errors_only || u_dmem.log_q[index].error)) begin
      count++;
    end
  end
  return count;
endfunction

function automatic void expect_count(string what, int seen, int expected);
  if (seen != expected) tb_error($sformatf("%s: counted %0d, expected %0d", what, seen, expected));
endfunction

// Register access
task automatic reg_write(logic [11:0] address, logic [31:0] data);
  u_apb.write(address, data);
endtask

task automatic reg_read(logic [11:0] address, output logic [31:0] data);
  u_apb.read(address, data);
endtask

task automatic reg_expect(logic [11:0] address, logic [31:0] expected,
                          logic [31:0] mask = 32'hffff_ffff);
  u_apb.expect_value(address, expected, mask);
endtask

task automatic commit();
  reg_write(REG_COMMIT, 32'd1);
endtask

task automatic wait_init_done();
  logic [31:0] status;
  for (int poll = 0; poll < 200; poll++) begin
    reg_read(REG_STATUS, status);
    if (status[STATUS_INIT_DONE]) return;
    repeat (8) @(posedge clk);
  end
  tb_error("STATUS.INIT_DONE not set after the reset walk");
endtask

// Place the device-memory window, with every region host-bias
task automatic set_hdm_base(tb_addr_t base);
  reg_write(REG_HDM_BASE_LO, {base[31:29], 29'd0});
  reg_write(REG_HDM_BASE_HI, {12'd0, base[51:32]});
  commit();
  hdm_base = base;
endtask

// Set one region's bias directly; only for a region the cache holds nothing of
task automatic set_region_bias(int region, bit device);
  logic [31:0] word;
  int first;
  bias_shadow[region] = device;
  first = (region / 16) * 16;
  word = '0;
  for (int entry = 0; entry < 16; entry++) word[2*entry] = bias_shadow[first+entry];
  reg_write(REG_BIAS0 + 12'(4 * (region / 16)), word);
  commit();
  device_bias[region] = device;
endtask

function automatic tb_addr_t region_addr(int region, int line_index);
  return hdm_base + tb_addr_t'(region) * (tb_addr_t'(1) << REGION_LSB) +
        tb_addr_t'(line_index) * LINE_BYTES;
endfunction

task automatic expect_error_flags(logic [31:0] expected, string what);
  logic [31:0] flags;
  reg_read(REG_ERR_STATUS, flags);
  if (flags[3:0] !== expected[3:0]) begin
    tb_error($sformatf("%s: ERR_STATUS 0x%0h, expected 0x%0h", what, flags[3:0], expected[3:0]));
  end
endtask

task automatic clear_error_flags();
  reg_write(REG_ERR_STATUS, 32'h0000_000f);
endtask

// Reset the block and every model with it
task automatic reset_dut(int cycles = 8);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  sb_clear();
  poison_cycle.delete();
  for (int region = 0; region < BIAS_ENTRIES; region++) begin
    bias_shadow[region] = 1'b0;
    device_bias[region] = 1'b0;
  end
  hdm_base = '0;
  @(negedge clk);
  reset_ending = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  reset_ending = 1'b0;
endtask

// Start a test from reset
task automatic start(longint cycle_limit);
  longint cycles_arg;
  if (!$value$plusargs("MAX_CYCLES=%d", cycles_arg)) max_cycles = cycle_limit;
  test_rng = rng_seed(32'h7e57_0001);
  reset_dut();
  wait_init_done();
endtask

// Back-pressure on every channel into and out of the block
task automatic set_backpressure(int ready_percent);
  for (int port = 0; port < NUM_PORTS; port++) begin
    `RDC_ON_PORT(port, rready_percent = ready_percent)
    `RDC_ON_PORT(port, bready_percent = ready_percent)
  end
  host.rd_ready_percent = ready_percent;
  host.ev_ready_percent = ready_percent;
  host.snprsp_ready_percent = ready_percent;
  u_dmem.ready_percent = ready_percent;
  u_dmem.response_ready_percent = ready_percent;
endtask

task automatic set_host_latency(int minimum, int maximum, int gap, int data_first,
                                int gap_least = 0);
  host.go_latency_min = minimum;
  host.go_latency_max = maximum;
  host.gap_min = gap_least;
  host.gap_max = gap;
  host.data_first_percent = data_first;
endtask

// Push a line out of the cache by filling its set with other lines
task automatic evict_by_set(tb_addr_t address, int first_tag);
  tb_line_t data;
  for (int way = 0; way < 20; way++) begin
    read_line(0, make_addr(first_tag + way, set_of(line_of(address)), bank_of(line_of(address))),
              data);
  end
endtask

// Read hits and misses, single beats and bursts

task automatic test_read_hit_miss();
  tb_addr_t line_a;
  tb_addr_t line_b;
  tb_line_t data;
  int handle;
  start(40000);
  line_a = make_addr(5, 3, 1);

  // Miss, then hit
  expect_line(0, line_a, host_mem_read(line_of(line_a)), "read miss");
  expect_count("RdShared after the miss", count_requests(line_a, int'(REQ_RD_SHARED)), 1);
  expect_line(0, line_a, host_mem_read(line_of(line_a)), "read hit");
  expect_count("requests after the hit", count_requests(line_a), 1);
  reg_expect(REG_MISS_P0, 32'd1);
  reg_expect(REG_HIT_P0, 32'd1);

  // INCR burst of four, missed then hit
  line_b = make_addr(9, 17, 0);
  for (int pass = 0; pass < 2; pass++) begin
    handle = read_req(1, 3, line_b, 3);
    wait_txn(1, handle);
    for (int beat = 0; beat < 4; beat++) begin
      if (txn_data(1, handle, beat) !== host_mem_read(line_of(line_b) + tb_laddr_t'(beat))) begin
        tb_error($sformatf("INCR burst beat %0d returned the wrong line", beat));
      end
    end
  end
  expect_count("RdShared for the burst", count_requests(line_b + 3 * LINE_BYTES), 1);

  // WRAP burst of four starting on the third line
  handle = read_req(2, 4, make_addr(11, 40, 2), 3, BURST_WRAP);
  wait_txn(2, handle);
  for (int beat = 0; beat < 4; beat++) begin
    tb_laddr_t expected_line;
    expected_line = line_of(make_addr(11, 40, 0)) + tb_laddr_t'(unsigned'((2 + beat) % 4));
    if (txn_data(2, handle, beat) !== host_mem_read(expected_line)) begin
      tb_error($sformatf("WRAP burst beat %0d returned the wrong line", beat));
    end
  end

  // Misses and hits under back-pressure
  set_backpressure(40);
  for (int round = 0; round < 8; round++) begin
    handle = read_req(round % 4, round, make_addr(20 + round / 2, 60 + round, round % 4), 7);
    wait_txn(round % 4, handle);
  end
  for (int round = 0; round < 8; round++) begin
    handle = read_req(3 - round % 4, round, make_addr(20 + round / 2, 60 + round, round % 4), 7);
    wait_txn(3 - round % 4, handle);
  end
  wait_quiet();
endtask

// One line read by every port at once

task automatic test_merge_ports();
  tb_addr_t line;
  int handles[NUM_PORTS][6];
  int speculative;
  start(40000);
  set_host_latency(80, 80, 60, 100, 30);

  // Four ports, one line, one cycle
  line = make_addr(7, 9, 2);
  for (int port = 0; port < NUM_PORTS; port++) handles[port][0] = read_req(port, port, line);
  for (int port = 0; port < NUM_PORTS; port++) wait_txn(port, handles[port][0]);
  expect_count("requests for the merged line", count_requests(line), 1);
  speculative = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (txn_data(port, handles[port][0]) !== host_mem_read(line_of(line))) begin
      tb_error($sformatf("port %0d merged read returned the wrong data", port));
    end
    speculative += int'(txn_speculative(port, handles[port][0]));
  end
  if (speculative == 0) tb_error("no merged read was delivered before GO");

  // Six reads per port on one line, at most four speculative per port
  line = make_addr(8, 10, 3);
  for (int round = 0; round < 6; round++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      handles[port][round] = read_req(port, 8 + round, line);
    end
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    speculative = 0;
    for (int round = 0; round < 6; round++) begin
      wait_txn(port, handles[port][round]);
      speculative += int'(txn_speculative(port, handles[port][round]));
    end
    if (speculative > 4) begin
      tb_error($sformatf("port %0d had %0d speculative deliveries on one miss", port, speculative));
    end
  end
  expect_count("requests for the hot line", count_requests(line), 1);

  // Merges under back-pressure
  set_backpressure(50);
  set_host_latency(20, 60, 30, 50);
  for (int round = 0; round < 40; round++) begin
    line = make_addr(30 + round, 12 + round % 5, round % 4);
    for (int port = 0; port < NUM_PORTS; port++) begin
      handles[port][0] = read_req(port, round, line, round % 2);
    end
    for (int port = 0; port < NUM_PORTS; port++) wait_txn(port, handles[port][0]);
  end
  wait_quiet();
endtask

// Hits on a line still awaiting GO, squash and replay, GO-Retry

task automatic test_hit_pending_go();
  tb_addr_t line;
  tb_laddr_t core_lines[$];
  int first;
  int second;
  int requests_before;
  longint squashes_before;
  logic [31:0] counter;
  start(60000);
  set_host_latency(150, 150, 120, 100, 80);

  // A second read while the first one's data waits for GO
  line  = make_addr(3, 21, 0);
  first = read_req(0, 1, line);
  while (lookup[0].beats_received == 0) @(posedge clk);
  second = read_req(1, 1, line);
  wait_txn(0, first);
  wait_txn(1, second);
  if (!txn_speculative(0, first) || !txn_speculative(1, second)) begin
    tb_error("reads of a line awaiting GO were not delivered speculatively");
  end
  expect_count("requests for the pending line", count_requests(line), 1);

  // SnpInv with a host write inside the data-to-GO gap
  line = make_addr(4, 22, 1);
  core_lines.push_back(line_of(line));
  host.set_core_lines(core_lines);
  host.gap_snoop_percent = 100;
  host.gap_snoop_budget = 1;
  host.gap_snoop_inv_percent = 100;
  host.same_cycle_snoop_percent = 0;
  squashes_before = port_stat(0, "squashes") + port_stat(2, "squashes");
  first = read_req(0, 2, line);
  while (lookup[0].beats_received < 2) @(posedge clk);
  second = read_req(2, 2, line);
  wait_txn(0, first);
  wait_txn(2, second);
  host.gap_snoop_percent = 0;
  if (txn_data(
          0, first
      ) !== host_mem_read(
          line_of(line)
      ) || txn_data(
          2, second
      ) !== host_mem_read(
          line_of(line)
      )) begin
    tb_error("a read committed data that a SnpInv invalidated before its GO");
  end
  if (port_stat(0, "squashes") + port_stat(2, "squashes") < squashes_before + 1) begin
    tb_error("no squash after a SnpInv in the data-to-GO gap");
  end
  expect_count("resent requests after poison", count_requests(line), 2);
  measure("squash_to_replay", real'(port_stat(0, "poison_replay_max") > port_stat(
          2, "poison_replay_max") ? port_stat(0, "poison_replay_max") : port_stat(
          2, "poison_replay_max")), "cycles", real'(REPLAY_LIMIT), 1'b1, 1'b1, 1'b1);

  // SnpInv in the same cycle as GO applies to the granted line
  line = make_addr(5, 23, 2);
  core_lines.push_back(line_of(line));
  host.set_core_lines(core_lines);
  host.gap_snoop_percent = 100;
  host.gap_snoop_budget = 1;
  host.gap_snoop_inv_percent = 100;
  host.same_cycle_snoop_percent = 100;
  first = read_req(3, 3, line);
  wait_txn(3, first);
  host.gap_snoop_percent = 0;
  wait_quiet();
  expect_line(3, line, host_mem_read(line_of(line)), "read after a SnpInv with GO");

  // GO-Retry, with and without data, then a normal attempt
  set_host_latency(20, 20, 10, 100, 5);
  for (int round = 0; round < 2; round++) begin
    line = make_addr(6 + round, 24, 3);
    host.retry_percent = 100;
    host.retry_data_percent = round == 0 ? 100 : 0;
    requests_before = host.request_log.size();
    first = read_req(1, 4, line);
    while (host.request_log.size() == requests_before) @(posedge clk);
    host.retry_percent = 0;
    wait_txn(1, first);
    if (txn_data(1, first) !== host_mem_read(line_of(line))) begin
      tb_error("read after GO-Retry returned the wrong data");
    end
    expect_count("requests after GO-Retry", count_requests(line), 2);
  end
  reg_read(REG_RETRY, counter);
  expect_count("RETRY counter", int'(counter), 2);
  wait_quiet();
endtask

// Write hits, S upgrades, partial and full-line misses

task automatic test_writes();
  tb_addr_t line;
  tb_line_t value;
  tb_line_t expected;
  tb_strb_t strobe;
  tb_line_t burst_data[$];
  tb_strb_t burst_strobe[$];
  int handle;
  start(60000);

  // Hits on an E line, full and partial
  line = make_addr(12, 30, 0);
  expect_line(0, line, host_mem_read(line_of(line)), "read before write hit");
  value = value_pattern(1);
  write_line(0, line, value);
  expect_count("requests after a write hit", count_requests(line), 1);
  expect_line(1, line, value, "full write hit");
  strobe   = random_strobe();
  expected = merge_bytes(value, value_pattern(2), strobe);
  write_line(2, line, value_pattern(2), strobe);
  expect_line(3, line, expected, "partial write hit");
  expect_count("requests after the partial hit", count_requests(line), 1);

  // S upgrades, partial with RdOwn and full with RdOwnNoData
  for (int round = 0; round < 2; round++) begin
    line = make_addr(13 + round, 31, 1);
    host.core_shared[line_of(line)] = 1'b1;
    expect_line(0, line, host_mem_read(line_of(line)), "read of a shared line");
    strobe   = round == 0 ? random_strobe() : '1;
    expected = merge_bytes(host_mem_read(line_of(line)), value_pattern(3 + round), strobe);
    write_line(1, line, value_pattern(3 + round), strobe);
    expect_count(round == 0 ? "RdOwn for a partial S upgrade" : "RdOwnNoData for a full S upgrade",
                 count_requests(line, round == 0 ? int'(REQ_RD_OWN) : int'(REQ_RD_OWN_NO_DATA)), 1);
    expect_line(2, line, expected, "write after S upgrade");
  end

  // Write misses, partial with RdOwn and full with RdOwnNoData
  line = make_addr(15, 32, 2);
  strobe = random_strobe();
  expected = merge_bytes(host_mem_read(line_of(line)), value_pattern(5), strobe);
  write_line(3, line, value_pattern(5), strobe);
  expect_count("RdOwn for a partial write miss", count_requests(line, int'(REQ_RD_OWN)), 1);
  expect_line(0, line, expected, "partial write miss");
  line = make_addr(16, 33, 3);
  write_line(0, line, value_pattern(6));
  expect_count("RdOwnNoData for a full write miss", count_requests(line, int'(REQ_RD_OWN_NO_DATA)),
               1);
  expect_line(1, line, value_pattern(6), "full write miss");

  // Burst writes under back-pressure, read back as a burst
  set_backpressure(40);
  for (int round = 0; round < 6; round++) begin
    burst_data.delete();
    burst_strobe.delete();
    for (int beat = 0; beat < 4; beat++) begin
      burst_data.push_back(value_pattern(100 + round * 4 + beat));
      burst_strobe.push_back(tchance(50) ? '1 : random_strobe());
    end
    line   = make_addr(40 + round, 34 + round, 0);
    handle = write_burst_req(round % 4, round, line, 3, burst_data, burst_strobe);
    wait_txn(round % 4, handle);
    handle = read_req((round + 1) % 4, round, line, 3);
    wait_txn((round + 1) % 4, handle);
  end
  wait_quiet();
endtask

// Victims by state and bias

task automatic test_evictions();
  tb_addr_t line;
  tb_line_t value;
  start(80000);

  // Dirty victim leaves with DirtyEvict and its data
  line  = make_addr(50, 40, 1);
  value = value_pattern(7);
  write_line(0, line, value);
  evict_by_set(line, 200);
  wait_quiet();
  expect_count("DirtyEvict of a modified line", count_evicts(line, int'(EV_DIRTY)), 1);
  foreach (host.evict_log[index]) begin
    if (host.evict_log[index].line == line_of(line) && host.evict_log[index].data !== value) begin
      tb_error("DirtyEvict carried the wrong data");
    end
  end
  expect_line(1, line, value, "read after a dirty eviction");

  // Clean E victim leaves with CleanEvict
  line = make_addr(51, 41, 2);
  expect_line(0, line, host_mem_read(line_of(line)), "read of an E line");
  evict_by_set(line, 300);
  wait_quiet();
  expect_count("CleanEvict of an E line", count_evicts(line, int'(EV_CLEAN)), 1);

  // Clean S victim is dropped silently
  line = make_addr(52, 42, 3);
  host.core_shared[line_of(line)] = 1'b1;
  expect_line(0, line, host_mem_read(line_of(line)), "read of an S line");
  evict_by_set(line, 400);
  wait_quiet();
  expect_count("evicts of an S line", count_evicts(line), 0);
  expect_line(2, line, host_mem_read(line_of(line)), "read after an S eviction");
  expect_count("requests of the dropped S line", count_requests(line), 2);

  // Dirty victims under evict-lane back-pressure
  host.ev_ready_percent = 10;
  for (int round = 0; round < 4; round++) begin
    line = make_addr(60 + round, 43, round);
    write_line(round, line, value_pattern(8 + round));
    evict_by_set(line, 500 + 20 * round);
    expect_line((round + 1) % 4, line, value_pattern(8 + round), "read after a stalled evict");
  end
  wait_quiet();
endtask

// Snoops meeting a stalled evict lane

task automatic test_snoop_evict_race();
  tb_addr_t line_x;
  tb_addr_t line_y;
  tb_line_t data;
  bit presented;
  start(60000);
  line_x = make_addr(70, 90, 1);
  line_y = make_addr(71, 90, 1);
  write_line(0, line_x, value_pattern(80));
  write_line(0, line_y, value_pattern(81));

  // Fill the set until X leaves on the stalled evict lane
  host.ev_ready_percent = 0;
  presented = 1'b0;
  for (int way = 0; way < 24 && !presented; way++) begin
    read_line(1, make_addr(1000 + way, 90, 1), data);
    repeat (4) @(posedge clk);
    presented = req_ev_valid && req_ev_addr == line_of(line_x);
  end
  if (!presented) tb_error("the DirtyEvict of the victim was never presented");
  read_line(1, make_addr(1100, 90, 1), data);

  // Snoop the presented line and the one behind it
  if (!host.send_snoop(SNP_INV, line_of(line_x))) tb_error("snoop of X not queued");
  if (!host.send_snoop(SNP_INV, line_of(line_y))) tb_error("snoop of Y not queued");
  repeat (60) @(posedge clk);
  foreach (host.snoop_log[index]) begin
    if (host.snoop_log[index].line == line_of(line_x)) begin
      tb_error("SnpInv answered before the presented evict was accepted");
    end
  end

  // Open the lane; each dirty line reaches the host once
  host.ev_ready_percent = 100;
  wait_quiet();
  expect_count("DirtyEvicts of the presented line", count_evicts(line_x, int'(EV_DIRTY)), 1);
  expect_count("DirtyEvicts of the snooped queued line", count_evicts(line_y, int'(EV_DIRTY)), 0);
  foreach (host.snoop_log[index]) begin
    if (host.snoop_log[index].line == line_of(
            line_x
        ) && host.snoop_log[index].response != RSP_I) begin
      tb_error("SnpInv of a line with a presented evict not answered RspI");
    end
    if (host.snoop_log[index].line == line_of(
            line_y
        ) && host.snoop_log[index].response != RSP_FWD_M) begin
      tb_error("SnpInv of a dirty line not yet presented not answered RspFwdM");
    end
  end
  expect_line(2, line_x, value_pattern(80), "read of the evicted line");
  expect_line(3, line_y, value_pattern(81), "read of the snooped line");
endtask

// Device-bias reads, writes and writebacks

task automatic setup_device_region(int region);
  set_hdm_base(52'h0_4000_0000);
  set_region_bias(region, 1'b1);
endtask

task automatic test_device_bias();
  tb_addr_t line;
  tb_line_t value;
  tb_line_t expected;
  tb_strb_t strobe;
  longint reads_before;
  int handle;
  start(80000);
  setup_device_region(3);

  // Read miss from device memory, final on arrival
  line = region_addr(3, 5);
  reads_before = u_dmem.read_count;
  handle = read_req(0, 1, line);
  wait_txn(0, handle);
  if (txn_data(0, handle) !== device_mem_read(line_of(line))) begin
    tb_error("device-bias read returned the wrong data");
  end
  if (txn_speculative(0, handle)) tb_error("device-memory fill delivered speculatively");
  expect_count("device-memory reads", int'(u_dmem.read_count - reads_before), 1);
  expect_line(1, line, device_mem_read(line_of(line)), "device-bias hit");
  expect_count("device-memory reads after the hit", int'(u_dmem.read_count - reads_before), 1);

  // Partial write miss reads the line, full write miss does not
  line = region_addr(3, 9);
  strobe = random_strobe();
  expected = merge_bytes(device_mem_read(line_of(line)), value_pattern(20), strobe);
  write_line(2, line, value_pattern(20), strobe);
  expect_count("device-memory reads for a partial write", count_dm(line, 1'b0), 1);
  expect_line(3, line, expected, "device-bias partial write");
  line = region_addr(3, 10);
  write_line(2, line, value_pattern(21));
  expect_count("device-memory reads for a full write", count_dm(line, 1'b0), 0);
  expect_line(3, line, value_pattern(21), "device-bias full write");

  // Dirty victim goes to device memory, clean victim is dropped
  evict_by_set(line, 600);
  wait_quiet();
  expect_count("device-memory writes of the dirty victim", count_dm(line, 1'b1), 1);
  if (device_mem_read(line_of(line)) !== value_pattern(21)) begin
    tb_error("device memory does not hold the written-back line");
  end
  expect_line(0, line, value_pattern(21), "read after a device-bias writeback");
  line = region_addr(3, 5);
  evict_by_set(line, 700);
  wait_quiet();
  expect_count("device-memory writes of a clean victim", count_dm(line, 1'b1), 0);
  expect_count("host evicts of device-bias lines", count_evicts(line), 0);

  // A host-bias region inside the window goes to the host
  line = region_addr(4, 2);
  expect_line(1, line, host_mem_read(line_of(line)), "host-bias line inside the window");
  expect_count("host requests inside the window", count_requests(line), 1);

  // Device-bias traffic under back-pressure
  set_backpressure(40);
  u_dmem.min_latency = 1;
  u_dmem.max_latency = 60;
  for (int round = 0; round < 24; round++) begin
    line = region_addr(3, 64 + round);
    if (tchance(50)) write_line(round % 4, line, value_pattern(200 + round), random_strobe());
    handle = read_req((round + 1) % 4, round, line, 1);
    wait_txn((round + 1) % 4, handle);
  end
  wait_quiet();
endtask

// Device-memory read and write errors

task automatic test_dmem_errors();
  tb_addr_t line;
  int handles[2];
  logic [31:0] value;
  start(80000);
  setup_device_region(2);
  reg_write(REG_IRQ_EN, 32'h0000_000c);

  // Read error answers SLVERR to every merged requester
  line = region_addr(2, 7);
  u_dmem.read_errors_left[line_of(line)] = 1;
  handles[0] = read_req(0, 5, line);
  handles[1] = read_req(1, 5, line);
  txn_expect(0, handles[0], EXPECT_SLVERR);
  txn_expect(1, handles[1], EXPECT_SLVERR);
  wait_txn(0, handles[0]);
  wait_txn(1, handles[1]);
  expect_count("device-memory reads for the merged miss", count_dm(line, 1'b0), 1);
  repeat (4) @(posedge clk);
  expect_error_flags(32'h4, "after a device-memory read error");
  reg_expect(REG_ERR_ADDR_LO, {line[31:6], 6'd0});
  reg_expect(REG_ERR_ADDR_HI, {12'd0, line[51:32]});
  if (irq !== 1'b1) tb_error("o_irq not set by a device-memory read error");
  clear_error_flags();
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) tb_error("o_irq still set after clearing the error flags");
  expect_line(2, line, device_mem_read(line_of(line)), "read after a read error");

  // Write errors below the retry limit are retried
  line = region_addr(2, 20);
  write_line(0, line, value_pattern(30));
  u_dmem.write_errors_left[line_of(line)] = DM_WRITE_RETRIES;
  evict_by_set(line, 800);
  wait_quiet();
  expect_count("device-memory write tries", count_dm(line, 1'b1), DM_WRITE_RETRIES + 1);
  expect_error_flags(32'h0, "after retried write errors");
  expect_line(1, line, value_pattern(30), "read after retried writes");

  // One more error drops the line
  line = region_addr(2, 21);
  write_line(0, line, value_pattern(31));
  u_dmem.write_errors_left[line_of(line)] = DM_WRITE_RETRIES + 1;
  evict_by_set(line, 900);
  wait_quiet();
  expect_count("device-memory write tries", count_dm(line, 1'b1), DM_WRITE_RETRIES + 1);
  expect_error_flags(32'h8, "after a dropped write");
  reg_expect(REG_ERR_ADDR_LO, {line[31:6], 6'd0});
  if (irq !== 1'b1) tb_error("o_irq not set by a dropped device-memory write");
  reg_read(REG_IRQ_STATUS, value);
  if (value[3:0] !== 4'h8) tb_error($sformatf("IRQ_STATUS 0x%0h after a dropped write", value));
  sb_forget(line_of(line));
  clear_error_flags();
  wait_quiet();
endtask

// Unsupported bursts are answered SLVERR without touching the cache

task automatic test_unsupported_bursts();
  int handles[$];
  int requests_before;
  longint device_before;
  tb_line_t data[$];
  tb_strb_t strobe[$];
  start(40000);
  requests_before = host.request_log.size();
  device_before   = u_dmem.read_count + u_dmem.write_count;
  for (int beat = 0; beat < 5; beat++) begin
    data.push_back(value_pattern(40 + beat));
    strobe.push_back('1);
  end

  // Reads of each unsupported kind, between supported reads of one ID
  handles.push_back(read_req(0, 7, make_addr(70, 50, 0), 3, BURST_FIXED));
  handles.push_back(read_req(0, 7, make_addr(70, 51, 0), 0, BURST_INCR, 3'd5));
  handles.push_back(read_req(0, 7, make_addr(70, 52, 0), 2, BURST_WRAP));
  handles.push_back(read_req(0, 7, make_addr(70, 53, 0), 4, BURST_WRAP));
  handles.push_back(read_req(0, 7, make_addr(70, 54, 0), 1, BURST_INCR, 3'd7));
  foreach (handles[index]) wait_txn(0, handles[index]);

  // Writes of each unsupported kind
  handles.delete();
  handles.push_back(write_burst_req(1, 9, make_addr(71, 50, 1), 3, data, strobe, BURST_FIXED));
  handles.push_back(write_burst_req(1, 9, make_addr(71, 51, 1), 0, data, strobe, BURST_INCR, 3'd4));
  handles.push_back(write_burst_req(1, 9, make_addr(71, 52, 1), 2, data, strobe, BURST_WRAP));
  handles.push_back(write_burst_req(1, 9, make_addr(71, 53, 1), 4, data, strobe, BURST_WRAP));
  foreach (handles[index]) wait_txn(1, handles[index]);
  expect_count("host requests from unsupported bursts", host.request_log.size() - requests_before,
               0);
  expect_count("device-memory transfers from unsupported bursts",
               int'(u_dmem.read_count + u_dmem.write_count - device_before), 0);

  // Unsupported bursts keep their place in the per-ID order
  handles.delete();
  handles.push_back(read_req(2, 3, make_addr(72, 55, 2), 1));
  handles.push_back(read_req(2, 3, make_addr(72, 56, 2), 1, BURST_FIXED));
  handles.push_back(read_req(2, 3, make_addr(72, 57, 2), 1));
  handles.push_back(write_burst_req(3, 3, make_addr(73, 55, 3), 0, data, strobe));
  handles.push_back(write_burst_req(3, 3, make_addr(73, 56, 3), 1, data, strobe, BURST_FIXED));
  handles.push_back(write_burst_req(3, 3, make_addr(73, 57, 3), 0, data, strobe));
  for (int index = 0; index < 3; index++) wait_txn(2, handles[index]);
  for (int index = 3; index < 6; index++) wait_txn(3, handles[index]);
  wait_quiet();
endtask

// Host messages the block does not expect

task automatic wait_request(tb_addr_t line, output logic [HOST_TAG_W-1:0] tag);
  bit found;
  found = 1'b0;
  while (!found) begin
    @(posedge clk);
    foreach (host.request_log[index]) begin
      if (host.request_log[index].line == line_of(line)) begin
        tag   = host.request_log[index].tag;
        found = 1'b1;
      end
    end
  end
endtask

task automatic test_protocol_errors();
  tb_addr_t line;
  logic [HOST_TAG_W-1:0] tag;
  logic [31:0] value;
  logic slave_error;
  int handle;
  start(60000);

  // GO and data for idle tags
  host.inject_go(8'h05, GO_E);
  repeat (10) @(posedge clk);
  expect_error_flags(32'h1, "GO for an idle tag");
  clear_error_flags();
  expect_error_flags(32'h0, "after clearing");
  host.inject_data(8'h83, value_pattern(50));
  repeat (10) @(posedge clk);
  expect_error_flags(32'h1, "data for a tag with bit 7 set");
  clear_error_flags();

  // Data for RdOwnNoData is dropped and the write still completes
  set_host_latency(100, 100, 0, 100);
  line   = make_addr(80, 60, 1);
  handle = write_req(0, 2, line, value_pattern(51));
  wait_request(line, tag);
  host.inject_data(tag, value_pattern(52));
  wait_txn(0, handle);
  expect_error_flags(32'h1, "data for RdOwnNoData");
  clear_error_flags();
  expect_line(1, line, value_pattern(51), "write after dropped data");

  // GO-S for RdOwn is dropped and the miss waits for its real GO
  line   = make_addr(81, 61, 2);
  handle = write_req(2, 2, line, value_pattern(53), random_strobe());
  wait_request(line, tag);
  host.inject_go(tag, GO_S);
  wait_txn(2, handle);
  expect_error_flags(32'h1, "GO-S for RdOwn");
  clear_error_flags();

  // Snoop to a device-bias line
  setup_device_region(6);
  line = region_addr(6, 3);
  expect_line(3, line, device_mem_read(line_of(line)), "device-bias read");
  if (!host.send_snoop(SNP_INV, line_of(line))) tb_error("snoop could not be queued");
  wait_quiet();
  expect_error_flags(32'h1, "snoop to a device-bias line");
  expect_line(3, line, device_mem_read(line_of(line)), "device-bias hit after the snoop");
  clear_error_flags();

  // Register access outside the map, refused commit
  u_apb.transfer(1'b0, 12'hffc, '0, '0, value, slave_error);
  if (slave_error !== 1'b1 || value !== '0) tb_error("read outside the map not answered PSLVERR");
  reg_expect(REG_ID, ID_VALUE);
  reg_expect(REG_VERSION, VERSION_VALUE);
  reg_write(REG_WAY_MASK0 + 12'd12, 32'h0);
  commit();
  expect_error_flags(32'h2, "commit with an empty way mask");
  reg_write(REG_WAY_MASK0 + 12'd12, 32'hffff);
  clear_error_flags();
  commit();
  expect_error_flags(32'h0, "commit after restoring the way mask");
  wait_quiet();
endtask

// Host data for 32 misses of one bank on consecutive cycles

task automatic test_host_data_burst();
  tb_addr_t lines[$];
  int handles[$];
  int ports[$];
  tb_line_t expected[$];
  longint first_cycle;
  longint last_cycle;
  int requests_before;
  start(40000);
  set_host_latency(1, 1, 0, 100);
  host.hold_responses = 1'b1;
  requests_before = host.request_log.size();

  // Fill every miss slot of bank 0, a quarter of them partial writes
  for (int index = 0; index < 32; index++) begin
    tb_addr_t line;
    line = make_addr(90 + index, 70 + index, 0);
    lines.push_back(line);
    ports.push_back(index % 4);
    if (index % 4 == 3) begin
      tb_strb_t strobe;
      strobe = random_strobe();
      expected.push_back(merge_bytes(host_mem_read(line_of(line)), value_pattern(60 + index), strobe
                         ));
      handles.push_back(write_req(index % 4, index, line, value_pattern(60 + index), strobe));
    end else begin
      expected.push_back(host_mem_read(line_of(line)));
      handles.push_back(read_req(index % 4, index, line));
    end
  end
  while (host.request_log.size() < requests_before + 32) @(posedge clk);
  repeat (10) @(posedge clk);
  host.hold_responses = 1'b0;
  foreach (handles[index]) wait_txn(ports[index], handles[index]);

  // The data went out back to back
  first_cycle = -1;
  last_cycle  = -1;
  foreach (lines[index]) begin
    longint sent;
    sent = host.data_cycle_of[line_of(lines[index])];
    if (first_cycle < 0 || sent < first_cycle) first_cycle = sent;
    if (sent > last_cycle) last_cycle = sent;
  end
  expect_count("cycles spanned by the 32 data beats", int'(last_cycle - first_cycle) + 1, 32);
  foreach (lines[index]) begin
    expect_line((ports[index] + 1) % 4, lines[index], expected[index], "line after the burst");
  end
  wait_quiet();
endtask

// Background traffic for the reset and random tests

task automatic port_traffic(int port, int operations, tb_addr_t pool[$], int owner[$],
                            int write_percent, int burst_percent, int unsupported_percent,
                            int max_outstanding);
  for (int operation = 0; operation < operations && !traffic_stop; operation++) begin
    int index;
    int block_start;
    int id;
    int roll;
    tb_addr_t address;
    while (port_outstanding(port) >= max_outstanding && !traffic_stop) @(posedge clk);
    if (traffic_stop) break;
    index = int'(trand(pool.size()));
    block_start = index - index % 4;
    id = int'(trand(8));
    roll = int'(trand(100));
    address = pool[index];
    if (roll < unsupported_percent) begin
      if (tchance(50)) void'(read_req(port, id, address, 2, BURST_FIXED));
      else begin
        tb_line_t data  [$];
        tb_strb_t strobe[$];
        data.push_back(value_pattern(trand(32'hffff_ffff)));
        strobe.push_back('1);
        void'(write_burst_req(port, id, address, 0, data, strobe, BURST_INCR, 3'd5));
      end
    end else if (roll < unsupported_percent + write_percent && owner[index] == port) begin
      tb_line_t data[$];
      tb_strb_t strobe[$];
      int len;
      len = tchance(burst_percent) ? int'(trand(4 - index % 4)) : 0;
      for (int beat = 0; beat <= len; beat++) begin
        data.push_back(value_pattern(trand(32'hffff_ffff)));
        strobe.push_back(tchance(60) ? '1 : random_strobe());
      end
      void'(write_burst_req(port, id, address, len, data, strobe));
    end else if (tchance(burst_percent)) begin
      if (tchance(50)) void'(read_req(port, id, pool[block_start], 3, BURST_WRAP));
      else void'(read_req(port, id, address, int'(trand(4 - index % 4))));
    end else begin
      void'(read_req(port, id, address));
    end
    if (tchance(30)) @(posedge clk);
  end
endtask

// Build a pool of lines in four-line blocks and give each block one writer
task automatic build_pool(int sets, int host_tags, int device_tags, int device_region,
                          output tb_addr_t pool[$], output int owner[$],
                          output tb_laddr_t core_lines[$]);
  pool.delete();
  owner.delete();
  core_lines.delete();
  for (int set = 0; set < sets; set++) begin
    for (int tag = 0; tag < host_tags + device_tags; tag++) begin
      int block_owner;
      bit device;
      int tag_value;
      device = tag >= host_tags;
      tag_value = device ? int'(region_addr(device_region, 0) >> TAG_LSB) + tag - host_tags :
          16 + tag * 3;
      block_owner = int'(trand(100));
      if (block_owner < 60) block_owner = block_owner % 4;
      else if (block_owner < 80 && !device) block_owner = 4;
      else block_owner = 5;
      for (int bank = 0; bank < 4; bank++) begin
        tb_addr_t address;
        address = make_addr(tag_value, 100 + set * 7, bank);
        pool.push_back(address);
        owner.push_back(block_owner);
        if (block_owner == 4) core_lines.push_back(line_of(address));
      end
    end
  end
endtask

// Reset in mid-traffic, with accesses in the first cycle after reset

task automatic test_reset_mid_traffic();
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  int handles[2];
  logic [31:0] value;
  start(80000);
  setup_device_region(1);
  build_pool(4, 20, 4, 1, pool, owner, core_lines);
  host.set_core_lines(core_lines);
  host.core_per_mille = 20;
  host.gap_snoop_percent = 20;
  host.retry_percent = 5;
  set_host_latency(4, 40, 20, 50);
  set_backpressure(70);

  for (int round = 0; round < 2; round++) begin
    // Run traffic, then cut it with a reset
    traffic_stop = 1'b0;
    fork
      port_traffic(0, 100000, pool, owner, 30, 20, 3, 16);
      port_traffic(1, 100000, pool, owner, 30, 20, 3, 16);
      port_traffic(2, 100000, pool, owner, 30, 20, 3, 16);
      port_traffic(3, 100000, pool, owner, 30, 20, 3, 16);
      begin
        repeat (1500 + 1000 * round) @(posedge clk);
        traffic_stop = 1'b1;
      end
    join
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    sb_clear();
    poison_cycle.delete();
    for (int region = 0; region < BIAS_ENTRIES; region++) begin
      bias_shadow[region] = 1'b0;
      device_bias[region] = 1'b0;
    end
    hdm_base   = '0;

    // Queue a read, a write and a snoop for the first cycle after reset
    handles[0] = read_req(0, 1, pool[5]);
    handles[1] = write_req(1, 2, pool[9], value_pattern(70 + round), random_strobe());
    void'(host.send_snoop(SNP_INV, line_of(pool[13])));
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

    // A commit during the walk is refused
    commit();
    wait_init_done();
    expect_error_flags(32'h2, "commit during the reset walk");
    clear_error_flags();
    wait_txn(0, handles[0]);
    wait_txn(1, handles[1]);
    if (txn_resp(0, handles[0]) !== RESP_OKAY) tb_error("read after reset failed");
    wait_quiet();
    setup_device_region(1);
  end

  // Traffic runs normally after the last reset
  traffic_stop = 1'b0;
  fork
    port_traffic(0, 200, pool, owner, 30, 20, 3, 16);
    port_traffic(1, 200, pool, owner, 30, 20, 3, 16);
    port_traffic(2, 200, pool, owner, 30, 20, 3, 16);
    port_traffic(3, 200, pool, owner, 30, 20, 3, 16);
  join
  wait_quiet();
  reg_read(REG_STATUS, value);
endtask

// Hand the counters to the reference model
task automatic check_model_counters();
  int unsigned hits[NUM_PORTS];
  int unsigned misses[NUM_PORTS];
  logic [31:0] value;
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_read(REG_HIT_P0 + 12'(4 * port), value);
    hits[port] = value;
    reg_read(REG_MISS_P0 + 12'(4 * port), value);
    misses[port] = value;
  end
  reg_read(REG_SQUASH, value);
  begin
    int unsigned squashes;
    squashes = value;
    reg_read(REG_RETRY, value);
    ref_model.check_counters(hits, misses, squashes, value);
    ref_sync();
  end
endtask

// Random mixed traffic

task automatic test_random();
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  int operations;
  longint lines_before[NUM_PORTS];
  logic [31:0] hits;
  logic [31:0] misses;
  start(400000);
  if (!$value$plusargs("OPS=%d", operations)) operations = 1500;
  setup_device_region(1);
  build_pool(6, 20, 4, 1, pool, owner, core_lines);
  host.set_core_lines(core_lines);
  host.core_per_mille = 5 + int'(trand(30));
  host.gap_snoop_percent = int'(trand(40));
  host.gap_snoop_inv_percent = 40 + int'(trand(60));
  host.same_cycle_snoop_percent = int'(trand(40));
  host.retry_percent = int'(trand(10));
  host.shared_percent = int'(trand(30));
  set_host_latency(2 + int'(trand(10)), 20 + int'(trand(80)), int'(trand(40)), int'(trand(100)));
  set_backpressure(50 + int'(trand(50)));
  u_dmem.min_latency = 1;
  u_dmem.max_latency = 10 + int'(trand(60));
  $display("random: %0d operations per port, %0d lines, latency %0d to %0d, gap %0d", operations,
           pool.size(), host.go_latency_min, host.go_latency_max, host.gap_max);

  // Run all four ports
  reg_write(REG_CTRL, 32'h3);
  for (int port = 0; port < NUM_PORTS; port++) lines_before[port] = port_stat(port, "lines");
  fork
    port_traffic(0, operations, pool, owner, 35, 25, 2, 24);
    port_traffic(1, operations, pool, owner, 35, 25, 2, 24);
    port_traffic(2, operations, pool, owner, 35, 25, 2, 24);
    port_traffic(3, operations, pool, owner, 35, 25, 2, 24);
  join
  host.core_per_mille = 0;
  wait_quiet(100000);

  // Every line request counted once, as a hit or a miss
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_read(REG_HIT_P0 + 12'(4 * port), hits);
    reg_read(REG_MISS_P0 + 12'(4 * port), misses);
    expect_count($sformatf("port %0d hits and misses", port), int'(hits + misses), int'(port_stat(
                 port, "lines") - lines_before[port]));
  end
  check_model_counters();
  $display("random: %0d squashes, %0d host GO-Retry, %0d poisoned, %0d snoops, %0d evicts",
           port_stat(0, "squashes") + port_stat(1, "squashes") + port_stat(2, "squashes"
           ) + port_stat(3, "squashes"), host.go_count[GO_RETRY], host.poison_count,
           host.snoop_count, host.evict_log.size());

  // Read every line back
  set_backpressure(100);
  foreach (pool[index]) void'(read_req(index % 4, 0, pool[index]));
  wait_quiet();
endtask

// Measurements

task automatic test_measure_hit_latency();
  tb_addr_t line;
  int handle;
  longint worst;
  tb_line_t data;
  start(20000);
  worst = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int bank = 0; bank < 4; bank++) begin
      line = make_addr(120 + port, 80 + bank, bank);
      read_line(port, line, data);
      wait_quiet();
      handle = read_req(port, 1, line);
      wait_txn(port, handle);
      if (txn_first_rvalid(port, handle) - txn_ar_cycle(port, handle) > worst) begin
        worst = txn_first_rvalid(port, handle) - txn_ar_cycle(port, handle);
      end
    end
  end
  measure("hit_latency", real'(worst), "cycles", real'(HIT_LATENCY_LIMIT), 1'b1, 1'b1);
endtask

task automatic test_measure_miss_first_beat();
  tb_addr_t line;
  int handle;
  longint worst;
  longint latency;
  start(30000);
  worst = 0;
  for (int round = 0; round < 2; round++) begin
    set_host_latency(60, 60, round == 0 ? 40 : 0, round == 0 ? 100 : 0, round == 0 ? 20 : 0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      line   = make_addr(130 + port, 90 + round, port);
      handle = read_req(port, 1, line);
      wait_txn(port, handle);
      latency = txn_first_rvalid(port, handle) - host.data_cycle_of[line_of(line)];
      if (latency > worst) worst = latency;
      wait_quiet();
    end
  end
  measure("miss_first_beat", real'(worst), "cycles", real'(MISS_FIRST_BEAT_LIMIT), 1'b1, 1'b1);
endtask

// Fill the cache with 16,384 lines, clean (E) or dirty (M)
task automatic fill_cache(bit dirty);
  tb_line_t data  [$];
  tb_strb_t strobe[$];
  for (int beat = 0; beat < 16; beat++) begin
    data.push_back(value_pattern(1000 + beat));
    strobe.push_back('1);
  end
  for (int burst = 0; burst < 1024; burst++) begin
    int port;
    port = burst % 4;
    while (port_outstanding(port) >= 8) @(posedge clk);
    if (dirty)
      void'(write_burst_req(
          port, burst % 16, tb_addr_t'(burst) * 16 * LINE_BYTES, 15, data, strobe
      ));
    else void'(read_req(port, burst % 16, tb_addr_t'(burst) * 16 * LINE_BYTES, 15));
  end
  wait_quiet(200000);
endtask

task automatic test_measure_hit_throughput();
  int lines_per_port;
  longint first_cycle;
  longint last_cycle;
  longint beats_before;
  longint beats;
  start(200000);
  lines_per_port = 2000;
  set_host_latency(4, 8, 2, 50);

  // Preload 4,096 lines, four ways of every set
  for (int burst = 0; burst < 256; burst++) begin
    while (port_outstanding(burst % 4) >= 8) @(posedge clk);
    void'(read_req(burst % 4, burst % 16, tb_addr_t'(burst) * 16 * LINE_BYTES, 15));
  end
  wait_quiet();

  // Uniform random single-line reads of preloaded lines from four ports
  beats_before = 0;
  for (int port = 0; port < NUM_PORTS; port++) beats_before += port_stat(port, "beats");
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int index = 0; index < lines_per_port; index++) begin
      void'(read_req(port, index % 256, tb_addr_t'(trand(4096)) * LINE_BYTES));
    end
  end
  first_cycle = cycle;
  wait_quiet();
  last_cycle = cycle - 20;
  beats = -beats_before;
  for (int port = 0; port < NUM_PORTS; port++) beats += port_stat(port, "beats");
  expect_count("host requests while hitting", host.request_log.size(), 4096);
  measure("hit_throughput", real'(beats) / real'(last_cycle - first_cycle), "lines/cycle", 2.6,
          1'b0, 1'b1);
endtask

// Print a figure that has no target of its own
function automatic void report_figure(string name, real value, string unit);
  $display("MEASURE %s %0.3f %s", name, value, unit);
endfunction

// Read-lane occupancy as the host sees it. An attempt is open from its request handshake until
// the later of its GO and its data, and its tag is reused by the next request that carries it.
// Over the window from the 10th to the 90th percentile attempt end, report the mean number of
// open attempts and the cycles from an attempt's end to the reuse of its tag (mean and least).
function automatic void report_read_lane(int first_request, string suffix);
  longint request_cycle[$];
  longint end_cycle[$];
  longint ends[$];
  longint last_end[int];
  longint window_start;
  longint window_end;
  longint open_cycles;
  longint reuse_sum;
  longint reuse_least;
  int reuse_count;
  for (int index = first_request; index < host.request_log.size(); index++) begin
    tb_laddr_t line;
    line = host.request_log[index].line;
    if (!host.go_cycle_of.exists(line) || !host.data_cycle_of.exists(line)) begin
      tb_error($sformatf("measured miss to line 0x%0h has no GO or data", line));
      return;
    end
    request_cycle.push_back(host.request_log[index].cycle);
    end_cycle.push_back(
        host.go_cycle_of[line] > host.data_cycle_of[line] ?
                          host.go_cycle_of[line] : host.data_cycle_of[line]);
  end
  ends = end_cycle;
  ends.sort();
  window_start = ends[ends.size()/10];
  window_end   = ends[ends.size()*9/10];

  // Sum the open cycles inside the window
  open_cycles  = 0;
  foreach (request_cycle[index]) begin
    longint open_from;
    longint open_to;
    open_from = request_cycle[index] > window_start ? request_cycle[index] : window_start;
    open_to   = end_cycle[index] < window_end ? end_cycle[index] : window_end;
    if (open_to > open_from) open_cycles += open_to - open_from;
  end

  // Follow each tag from one attempt's end to its next request
  reuse_sum   = 0;
  reuse_count = 0;
  reuse_least = -1;
  foreach (request_cycle[index]) begin
    int tag;
    tag = int'(host.request_log[first_request+index].tag);
    if (last_end.exists(tag) && last_end[tag] >= window_start && last_end[tag] <= window_end) begin
      reuse_sum += request_cycle[index] - last_end[tag];
      reuse_count++;
      if (reuse_least < 0 || request_cycle[index] - last_end[tag] < reuse_least) begin
        reuse_least = request_cycle[index] - last_end[tag];
      end
    end
    last_end[tag] = end_cycle[index];
  end
  if (reuse_count == 0) begin
    tb_error("no host tag was reused inside the measurement window");
    return;
  end
  report_figure({"miss_outstanding_", suffix},
                real'(open_cycles) / real'(window_end - window_start), "requests");
  report_figure({"miss_tag_reuse_", suffix}, real'(reuse_sum) / real'(reuse_count), "cycles");
  report_figure({"miss_tag_reuse_least_", suffix}, real'(reuse_least), "cycles");
endfunction

task automatic measure_miss_bandwidth(bit dirty);
  int lines_per_port;
  int requests_before;
  longint first_cycle;
  longint last_cycle;
  longint beats_before;
  longint beats;
  int evicts_before;
  real lines_per_cycle;
  int handles[NUM_PORTS][$];
  longint done_cycles[$];
  start(400000);
  set_host_latency(4, 8, 2, 50);
  fill_cache(dirty);

  // Misses to fresh lines with 230 cycles from request to GO
  lines_per_port = 2500;
  set_host_latency(HOST_LATENCY_400NS, HOST_LATENCY_400NS, 0, 100);
  evicts_before = host.evict_log.size();
  requests_before = host.request_log.size();
  beats_before = 0;
  for (int port = 0; port < NUM_PORTS; port++) beats_before += port_stat(port, "beats");
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int index = 0; index < lines_per_port; index++) begin
      handles[port].push_back(read_req(
                              port,
                              index % 256,
                              make_addr(
                                  4096 + port * lines_per_port + index,
                                  int'(trand(
                                      256
                                  )),
                                  int'(trand(
                                      4)))
                              ));
    end
  end
  first_cycle = cycle;
  wait_quiet(200000);
  last_cycle = cycle - 20;
  beats = -beats_before;
  for (int port = 0; port < NUM_PORTS; port++) beats += port_stat(port, "beats");
  lines_per_cycle = real'(beats) / real'(last_cycle - first_cycle);
  $display("miss bandwidth: %0d lines in %0d cycles (%0.3f GB/s over the whole run), %0d evicts",
           beats, last_cycle - first_cycle, lines_per_cycle * LINE_BYTES * CLOCK_MHZ / 1000.0,
           host.evict_log.size() - evicts_before);
  if (host.evict_log.size() - evicts_before < lines_per_port * NUM_PORTS / 2) begin
    tb_error("the measured misses did not replace valid victims");
  end

  // Take the sustained rate between the 10th and 90th percentile completions
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int index = 0; index < handles[port].size(); index++)
    done_cycles.push_back(txn_done_cycle(port, handles[port][index]));
  end
  done_cycles.sort();
  lines_per_cycle = real'(done_cycles.size() * 8 / 10) /
        real'(done_cycles[done_cycles.size() * 9 / 10] - done_cycles[done_cycles.size() / 10]);
  measure(pick(dirty, "miss_bandwidth_dirty", "miss_bandwidth_clean"),
          lines_per_cycle * LINE_BYTES * CLOCK_MHZ / 1000.0, "GB/s", 18.0, 1'b0, 1'b1);
  report_read_lane(requests_before, pick(dirty, "dirty", "clean"));
endtask

// Host-lane helpers for the directed coherence tests

function automatic int count_snoop_responses(tb_addr_t address);
  int count;
  count = 0;
  foreach (host.snoop_log[index]) begin
    if (host.snoop_log[index].line == line_of(address)) count++;
  end
  return count;
endfunction

function automatic int last_snoop_response(tb_addr_t address);
  int response;
  response = -1;
  foreach (host.snoop_log[index]) begin
    if (host.snoop_log[index].line == line_of(address)) begin
      response = int'(host.snoop_log[index].response);
    end
  end
  return response;
endfunction

task automatic wait_rd_presented(tb_addr_t address, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = req_rd_valid && req_rd_addr == line_of(address);
  end
endtask

task automatic wait_ev_presented(tb_addr_t address, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = req_ev_valid && req_ev_addr == line_of(address);
  end
endtask

task automatic wait_snoop_answered(tb_addr_t address, int count_before, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = count_snoop_responses(address) > count_before;
  end
endtask

task automatic wait_snoop_accepted(longint count_before, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = host.snoop_count > count_before;
  end
endtask

task automatic wait_requests(tb_addr_t address, int count, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = count_requests(address) >= count;
  end
endtask

// Snoops meeting a request or an evict of their line that waits to be presented

task automatic test_snoop_interlock();
  tb_addr_t blocker;
  tb_addr_t line;
  tb_line_t expected;
  tb_line_t data;
  tb_strb_t strobe;
  int handles[2];
  longint snoops_before;
  bit seen;
  bit upgrade;
  logic [1:0] opcode;
  start(60000);
  set_host_latency(10, 30, 10, 50);

  // Requests held behind a read lane that a blocking request occupies
  for (int round = 0; round < 8; round++) begin
    blocker = make_addr(200 + round, 20 + round, round % 4);
    line = make_addr(220 + round, 30 + round, (round + 1) % 4);
    upgrade = round >= 4;
    opcode = (round % 2 == 0) ? SNP_INV : SNP_DATA;
    expected = host_mem_read(line_of(line));
    if (upgrade) begin
      host.core_shared[line_of(line)] = 1'b1;
      expect_line(2, line, expected, "read of a shared line");
    end
    host.rd_ready_percent = 0;
    handles[0] = read_req(0, 1, blocker);
    wait_rd_presented(blocker, 200, seen);
    if (!seen) tb_error("the blocking request was never presented");
    if (upgrade) begin
      strobe = random_strobe();
      expected = merge_bytes(expected, value_pattern(300 + round), strobe);
      handles[1] = write_req(1, 2, line, value_pattern(300 + round), strobe);
    end else begin
      handles[1] = read_req(1, 2, line);
    end

    // Snoop the waiting line, hold its response, then open the read lane
    repeat (2 * (round % 4)) @(posedge clk);
    host.snprsp_ready_percent = 0;
    snoops_before = host.snoop_count;
    if (!host.send_snoop(opcode, line_of(line))) tb_error("snoop of the waiting line not queued");
    wait_snoop_accepted(snoops_before, 200, seen);
    if (!seen) tb_error("snoop of the waiting line never accepted");
    host.rd_ready_percent = 100;
    for (int waited = 0; waited < 40; waited++) begin
      @(posedge clk);
      if (req_rd_valid && req_rd_addr == line_of(line)) begin
        tb_error($sformatf(
                 "request for line 0x%0h presented while its snoop response waits", line_of(line)));
        break;
      end
    end
    host.snprsp_ready_percent = 100;
    wait_txn(0, handles[0]);
    wait_txn(1, handles[1]);
    if (!upgrade && txn_data(1, handles[1]) !== expected) begin
      tb_error("read held behind a snoop returned the wrong data");
    end
    wait_quiet();
    if (upgrade) expect_line(3, line, expected, "write held behind a snoop");
  end

  // Evicts held behind an evict lane that another evict occupies. Port 3
  // fills way 0 only, so each of its misses replaces its previous line.
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_0001);
  reg_write(REG_PORT_PART, 32'h0000_1000);
  commit();
  for (int round = 0; round < 12; round++) begin
    tb_addr_t first;
    tb_addr_t victim;
    tb_addr_t next;
    bit dirty;
    int handle;
    int responses_before;
    int expected_response;
    opcode = 2'(round % 3);
    dirty  = round >= 6;
    first  = make_addr(400 + 3 * round, 150 + round, round % 4);
    victim = make_addr(401 + 3 * round, 150 + round, round % 4);
    next   = make_addr(402 + 3 * round, 150 + round, round % 4);
    read_line(3, first, data);
    host.ev_ready_percent = 0;
    if (dirty) write_line(3, victim, value_pattern(400 + round));
    else read_line(3, victim, data);
    wait_ev_presented(first, 200, seen);
    if (!seen) tb_error("the evict of the replaced line was never presented");

    // Replace the victim and snoop it around that moment
    handle = read_req(3, 5, next);
    while (txn_ar_cycle(3, handle) < 0) @(posedge clk);
    repeat (round % 6) @(posedge clk);
    responses_before = count_snoop_responses(victim);
    if (!host.send_snoop(opcode, line_of(victim))) tb_error("snoop of the victim not queued");
    wait_snoop_answered(victim, responses_before, 300, seen);
    if (!seen) begin
      tb_error($sformatf(
               "snoop %0d of line 0x%0h not answered while another line's evict held the lane",
               opcode,
               line_of(
                   victim
               )
               ));
    end
    host.ev_ready_percent = 100;

    // Stop at a deadlock, which nothing after it could undo
    if (!seen) wait_snoop_answered(victim, responses_before, 1000, seen);
    if (!seen) begin
      tb_error($sformatf(
               "snoop of line 0x%0h still unanswered after the evict lane opened", line_of(victim)
               ));
      return;
    end
    wait_txn(3, handle);
    wait_quiet();

    // Check the answer and what left on the evict lane
    if (dirty) expected_response = int'(RSP_FWD_M);
    else expected_response = (opcode == SNP_INV) ? int'(RSP_I) : int'(RSP_S);
    if (last_snoop_response(victim) != expected_response) begin
      tb_error($sformatf(
               "snoop %0d of a %s victim answered %0d, expected %0d",
               opcode,
               pick(
                   dirty, "dirty", "clean"
               ),
               last_snoop_response(
                   victim
               ),
               expected_response
               ));
    end
    expect_count("evicts of the first line", count_evicts(first), 1);
    expect_count("DirtyEvicts of the snooped victim", count_evicts(victim, int'(EV_DIRTY)), 0);
    expect_count("CleanEvicts of the snooped victim", count_evicts(victim, int'(EV_CLEAN)),
                 (opcode == SNP_CUR) ? 1 : 0);
    if (dirty) expect_line(0, victim, value_pattern(400 + round), "snooped dirty victim");
  end
endtask

// GO-Retry answered to several attempts in a row on one line

task automatic test_retry_repeat();
  tb_addr_t line;
  tb_line_t value;
  tb_strb_t strobe;
  tb_line_t expected;
  int handles[2];
  int retries;
  int total_retries;
  longint squashes_before;
  logic [31:0] retry_before;
  logic [31:0] retry_after;
  bit seen;
  start(40000);
  set_host_latency(20, 20, 10, 100, 5);
  reg_read(REG_RETRY, retry_before);
  total_retries = 0;

  for (int round = 0; round < 3; round++) begin
    line = make_addr(500 + round, 60 + round, round % 4);
    retries = 3 + round;
    total_retries += retries;
    host.retry_percent = 100;
    host.retry_data_percent = (round == 0) ? 100 : 50;
    squashes_before = port_stat(0, "squashes") + port_stat(1, "squashes");
    case (round)
      0: begin
        // Two merged reads, delivered speculatively and squashed each time
        expected   = host_mem_read(line_of(line));
        handles[0] = read_req(0, 1, line);
        handles[1] = read_req(1, 1, line);
      end
      1: begin
        // Partial write, its bytes kept over every retry
        strobe = random_strobe();
        value = value_pattern(500 + round);
        expected = merge_bytes(host_mem_read(line_of(line)), value, strobe);
        handles[0] = write_req(2, 1, line, value, strobe);
        handles[1] = -1;
      end
      default: begin
        // Full-line write with RdOwnNoData
        value = value_pattern(500 + round);
        expected = value;
        handles[0] = write_req(3, 1, line, value);
        handles[1] = -1;
      end
    endcase

    // Let the host retry the first attempts, then answer normally
    wait_requests(line, retries, 2000, seen);
    if (!seen) tb_error($sformatf("only %0d requests for the retried line", count_requests(line)));
    host.retry_percent = 0;
    case (round)
      0: begin
        wait_txn(0, handles[0]);
        wait_txn(1, handles[1]);
        if (txn_data(0, handles[0]) !== expected || txn_data(1, handles[1]) !== expected) begin
          tb_error("read after repeated GO-Retry returned the wrong data");
        end
        if (port_stat(0, "squashes") + port_stat(1, "squashes") == squashes_before) begin
          tb_error("no squash of the deliveries made before GO-Retry");
        end
      end
      1: wait_txn(2, handles[0]);
      default: wait_txn(3, handles[0]);
    endcase
    expect_count("requests for the retried line", count_requests(line), retries + 1);
    expect_count("GO-Retry sent for the line", host.retry_cycles[line_of(line)].size(), retries);

    // Each resend comes at least 16 cycles after its GO-Retry
    for (int retry = 0; retry < host.retry_cycles[line_of(line)].size(); retry++) begin
      int seen_requests;
      longint resend_cycle;
      seen_requests = 0;
      resend_cycle  = -1;
      foreach (host.request_log[index]) begin
        if (host.request_log[index].line == line_of(line)) begin
          if (seen_requests == retry + 1) resend_cycle = host.request_log[index].cycle;
          seen_requests++;
        end
      end
      $display("retry_repeat: line 0x%0h GO-Retry %0d at cycle %0d, resent at cycle %0d", line_of(
               line), retry, host.retry_cycles[line_of(line)][retry], resend_cycle);
      if (resend_cycle - host.retry_cycles[line_of(line)][retry] < 16) begin
        tb_error($sformatf(
                 "request resent %0d cycles after GO-Retry",
                 resend_cycle - host.retry_cycles[line_of(
                     line
                 )][retry]
                 ));
      end
    end
    wait_quiet();
    expect_line((round + 1) % 4, line, expected, "line after repeated GO-Retry");
  end
  reg_read(REG_RETRY, retry_after);
  expect_count("RETRY counter", int'(retry_after - retry_before), total_retries);
  wait_quiet();
endtask

// SnpInv one cycle before GO and in the cycle of GO, with speculative
// deliveries to two ports

task automatic test_snoop_at_go();
  tb_addr_t line;
  int handles[2];
  longint squashes_before;
  longint squashes;
  longint offset;
  bit same_cycle;
  bit shared;
  bit seen;
  start(40000);
  set_host_latency(400, 400, 380, 100, 380);

  for (int round = 0; round < 4; round++) begin
    same_cycle = round % 2 == 1;
    shared = round >= 2;
    line = make_addr(600 + round, 70 + round, round % 4);
    if (shared) host.core_shared[line_of(line)] = 1'b1;
    squashes_before = port_stat(0, "squashes") + port_stat(1, "squashes");
    handles[0] = read_req(0, 1, line);
    handles[1] = read_req(1, 1, line);

    // Wait for both speculative deliveries, then time the snoop against GO
    seen = 1'b0;
    for (int waited = 0; waited < 300 && !seen; waited++) begin
      @(posedge clk);
      seen = txn_speculative(0, handles[0]) && txn_speculative(1, handles[1]);
    end
    if (!seen) tb_error("the two reads were not delivered speculatively before GO");
    host.go_cycle_of.delete(line_of(line));
    host.snoop_accept_of.delete(line_of(line));
    if (!host.snoop_at_go(SNP_INV, line_of(line), same_cycle)) begin
      tb_error("snoop at GO could not be armed");
    end
    while (!host.go_cycle_of.exists(
        line_of(line)
    ) || !host.snoop_accept_of.exists(
        line_of(line)
    )) begin
      @(posedge clk);
    end
    offset = host.go_cycle_of[line_of(line)] - host.snoop_accept_of[line_of(line)];
    if (offset != (same_cycle ? 0 : 1)) begin
      tb_error($sformatf(
               "snoop accepted %0d cycles before GO, wanted %0d", offset, same_cycle ? 0 : 1));
    end
    wait_txn(0, handles[0]);
    wait_txn(1, handles[1]);
    wait_quiet();

    // Before GO the miss is poisoned; with GO the snoop finds the granted line
    squashes = port_stat(0, "squashes") + port_stat(1, "squashes") - squashes_before;
    if (last_snoop_response(line) != int'(RSP_I)) begin
      tb_error($sformatf("SnpInv at GO answered %0d", last_snoop_response(line)));
    end
    if (same_cycle) begin
      expect_count("squashes with a SnpInv in the cycle of GO", int'(squashes), 0);
      expect_count("requests with a SnpInv in the cycle of GO", count_requests(line), 1);
      expect_count("evicts with a SnpInv in the cycle of GO", count_evicts(line), 0);
    end else begin
      if (squashes < 2) begin
        tb_error($sformatf(
                 "%0d squashes with a SnpInv before GO, expected both deliveries", squashes));
      end
      expect_count("requests with a SnpInv before GO", count_requests(line), 2);
      expect_count("CleanEvicts with a SnpInv before GO", count_evicts(line, int'(EV_CLEAN)),
                   shared ? 0 : 1);
    end
    for (int port = 0; port < 2; port++) begin
      if (txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d read around a SnpInv at GO returned the wrong data", port));
      end
    end
    expect_line(2, line, host_mem_read(line_of(line)), "line after a SnpInv at GO");
  end
endtask

// Write misses poisoned by SnpInv between host data and GO keep their bytes

task automatic test_write_miss_poison();
  tb_addr_t line;
  tb_line_t value;
  tb_line_t expected;
  tb_strb_t strobe;
  int handle;
  int read_handle;
  bit full;
  bit with_read;
  bit seen;
  start(40000);
  set_host_latency(150, 150, 130, 100, 130);

  for (int round = 0; round < 4; round++) begin
    full = round % 2 == 1;
    with_read = round >= 2;
    line = make_addr(700 + round, 80 + round, round % 4);
    strobe = full ? '1 : random_strobe();
    value = value_pattern(700 + round);

    // The scoreboard orders writers by registration, but the host's write
    // lands before the resend that installs the port's bytes
    if (!full) sb_forget(line_of(line));
    handle = write_req(2, 3, line, value, strobe);
    wait_requests(line, 1, 500, seen);
    if (!seen) tb_error("no request for the write miss");

    // Merge a read, then poison the miss once its host data has come
    if (!full) begin
      seen = 1'b0;
      for (int waited = 0; waited < 200 && !seen; waited++) begin
        @(posedge clk);
        seen = host.data_went(line_of(line));
      end
      if (!seen) tb_error("no host data for the partial write miss");
    end
    read_handle = -1;
    if (with_read) begin
      read_handle = read_req(0, 4, line);
      repeat (30) @(posedge clk);
    end
    if (full) seen = host.send_snoop(SNP_INV, line_of(line));
    else seen = host.core_write(line_of(line), value_pattern(750 + round), random_strobe());
    if (!seen) tb_error("SnpInv for the write miss not queued");
    wait_txn(2, handle);
    if (read_handle >= 0) wait_txn(0, read_handle);
    wait_quiet();

    // The resend installs the write bytes over the host's newer line
    expected = merge_bytes(host_mem_read(line_of(line)), value, strobe);
    expect_count("requests of the poisoned write miss", count_requests(
                 line, full ? int'(REQ_RD_OWN_NO_DATA) : int'(REQ_RD_OWN)), 2);
    expect_count("CleanEvicts of the poisoned GO-M", count_evicts(line, int'(EV_CLEAN)), 1);
    if (host.poison_count == 0) tb_error("the SnpInv did not find the miss outstanding");
    expect_line(1, line, expected, "write bytes after a poisoned write miss");
  end
endtask

// Same-port writes to one line while every miss of its bank is busy

task automatic test_mshr_full_same_line();
  tb_addr_t line;
  tb_line_t values[2];
  tb_strb_t strobes[2];
  tb_line_t expected;
  int handles[3];
  int requests_before;
  int line_requests;
  bit shared;
  start(40000);
  set_host_latency(1, 1, 0, 100);

  for (int round = 0; round < 3; round++) begin
    shared = round == 1;
    line   = make_addr(800 + round, 90 + round, 0);
    if (shared) begin
      host.core_shared[line_of(line)] = 1'b1;
      expect_line(1, line, host_mem_read(line_of(line)), "read of a shared line");
    end
    line_requests = count_requests(line);

    // Occupy all 32 misses of bank 0 from ports 1 to 3
    host.hold_responses = 1'b1;
    requests_before = host.request_log.size();
    for (int index = 0; index < 32; index++) begin
      void'(read_req(1 + index % 3, index, make_addr(900 + 40 * round + index, 100 + index, 0)));
    end
    while (host.request_log.size() < requests_before + 32) @(posedge clk);

    // Older write, a read between, then a younger overlapping write
    values[0]  = value_pattern(800 + 2 * round);
    values[1]  = value_pattern(801 + 2 * round);
    strobes[0] = (round == 1) ? '1 : random_strobe();
    strobes[1] = (round == 2) ? '1 : random_strobe();
    handles[0] = write_req(0, 1, line, values[0], strobes[0]);
    handles[1] = read_req(0, 3, line);
    handles[2] = write_req(0, 2, line, values[1], strobes[1]);
    repeat (60) @(posedge clk);
    expect_count("requests for the line while its bank's misses are busy", count_requests(line
                 ) - line_requests, 0);
    host.hold_responses = 1'b0;
    wait_txn(0, handles[0]);
    wait_txn(0, handles[1]);
    wait_txn(0, handles[2]);
    wait_quiet();
    expected = merge_bytes(merge_bytes(host_mem_read(line_of(line)), values[0], strobes[0]),
                           values[1], strobes[1]);
    expect_line(2, line, expected, "same-port writes with the bank's misses busy");
  end
endtask

`include "rdc_tests_flip.svh"
`include "rdc_tests_race.svh"
`include "rdc_tests_reconf.svh"
`include "rdc_tests_cover.svh"
`include "rdc_tests_range.svh"
`include "rdc_tests_park.svh"
`include "rdc_tests_rsv.svh"

// Select a test by name
// Run each test in a fork of its own, so that Verilator compiles it into a separate C++
// function instead of one function too large for the compiler to optimise.
task automatic run_test(string name);
  case (name)
    "read_hit_miss":
    fork
      test_read_hit_miss();
    join
    "merge_ports":
    fork
      test_merge_ports();
    join
    "hit_pending_go":
    fork
      test_hit_pending_go();
    join
    "writes":
    fork
      test_writes();
    join
    "evictions":
    fork
      test_evictions();
    join
    "snoop_evict_race":
    fork
      test_snoop_evict_race();
    join
    "device_bias":
    fork
      test_device_bias();
    join
    "dmem_errors":
    fork
      test_dmem_errors();
    join
    "unsupported_bursts":
    fork
      test_unsupported_bursts();
    join
    "protocol_errors":
    fork
      test_protocol_errors();
    join
    "host_data_burst":
    fork
      test_host_data_burst();
    join
    "snoop_interlock":
    fork
      test_snoop_interlock();
    join
    "retry_repeat":
    fork
      test_retry_repeat();
    join
    "snoop_at_go":
    fork
      test_snoop_at_go();
    join
    "write_miss_poison":
    fork
      test_write_miss_poison();
    join
    "mshr_full_same_line":
    fork
      test_mshr_full_same_line();
    join
    "reset_mid_traffic":
    fork
      test_reset_mid_traffic();
    join
    "random":
    fork
      test_random();
    join
    "measure_hit_latency":
    fork
      test_measure_hit_latency();
    join
    "measure_miss_first_beat":
    fork
      test_measure_miss_first_beat();
    join
    "measure_hit_throughput":
    fork
      test_measure_hit_throughput();
    join
    "measure_miss_bw_clean":
    fork
      measure_miss_bandwidth(1'b0);
    join
    "measure_miss_bw_dirty":
    fork
      measure_miss_bandwidth(1'b1);
    join
    "flip_to_device":
    fork
      test_flip_to_device();
    join
    "flip_to_host":
    fork
      test_flip_to_host();
    join
    "flip_dm_write_error":
    fork
      test_flip_dm_write_error();
    join
    "flip_snoop_held":
    fork
      test_flip_snoop_held();
    join
    "range_flush":
    fork
      test_range_op(1'b0);
    join
    "range_invalidate":
    fork
      test_range_op(1'b1);
    join
    "range_flush_traffic":
    fork
      test_range_traffic(1'b0);
    join
    "range_flush_write_traffic":
    fork
      test_range_traffic(1'b0, 80);
    join
    "range_invalidate_traffic":
    fork
      test_range_traffic(1'b1);
    join
    "way_mask_change":
    fork
      test_way_mask_change();
    join
    "regs_all":
    fork
      test_regs_all();
    join
    "measure_flip_impact_to_device":
    fork
      measure_flip_impact(1'b1);
    join
    "measure_flip_impact_to_host":
    fork
      measure_flip_impact(1'b0);
    join
    "reconfig_random":
    fork
      test_reconfig_random();
    join
    "snpinv_same_cycle_go":
    fork
      race_snpinv_at_go(1'b1);
    join
    "snpinv_before_go":
    fork
      race_snpinv_at_go(1'b0);
    join
    "snoop_wbb_stalled":
    fork
      test_snoop_wbb_stalled();
    join
    "merged_first_committed":
    fork
      test_merged_first_committed();
    join
    "spec_hit_poisoned":
    fork
      test_spec_hit_poisoned();
    join
    "merge_offsets":
    fork
      test_merge_offsets();
    join
    "snpinv_victim_handoff":
    fork
      test_snpinv_victim_handoff();
    join
    "retry_after_spec":
    fork
      test_retry_after_spec();
    join
    "spec_ids_exhausted":
    fork
      test_spec_ids_exhausted();
    join
    "snoop_table":
    fork
      test_snoop_table();
    join
    "model_c2":
    fork
      test_model_c2();
    join
    "model_c3":
    fork
      test_model_c3();
    join
    "model_c4":
    fork
      test_model_c4();
    join
    "model_c5":
    fork
      test_model_c5();
    join
    "model_c6":
    fork
      test_model_c6();
    join
    "model_c7":
    fork
      test_model_c7();
    join
    "race_random":
    fork
      test_race_random();
    join
    "race_random_long":
    fork
      test_race_random(1'b1);
    join
    "measure_squash_replay_hot":
    fork
      test_measure_squash_replay_hot();
    join
    "measure_merged_first_beat":
    fork
      test_measure_merged_first_beat();
    join
    "snoop_around_go_data":
    fork
      test_snoop_around_go_data();
    join
    "spec_event_order":
    fork
      test_spec_event_order();
    join
    "snpinv_fill_upgrade":
    fork
      test_snpinv_fill_upgrade();
    join
    "reconf_random":
    fork
      test_reconf_random();
    join
    "reconf_case_1":
    fork
      test_reconf_case_1();
    join
    "reset_operation":
    fork
      test_reset_operation();
    join
    "reset_during_walk":
    fork
      test_reset_during_walk();
    join
    "snpinv_same_cycle_data":
    fork
      test_snpinv_same_cycle_data();
    join
    "snoop_presented_request":
    fork
      test_snoop_presented_request();
    join
    "range_nothing":
    fork
      test_range_nothing();
    join
    "flip_region_traffic":
    fork
      test_flip_region_traffic();
    join
    "flip_region_traffic_dirty":
    fork
      test_flip_region_traffic(1'b1);
    join
    "flip_req_absent":
    fork
      test_flip_req_absent();
    join
    "flip_req_clean":
    fork
      test_flip_req_clean();
    join
    "flip_req_dirty":
    fork
      test_flip_req_dirty();
    join
    "flip_req_victim":
    fork
      test_flip_req_victim();
    join
    "flip_req_dm_fill":
    fork
      test_flip_req_dm_fill();
    join
    "flip_req_wbb":
    fork
      test_flip_req_wbb();
    join
    "flip_hostbias_walked":
    fork
      test_flip_hostbias_walked();
    join
    "flip_req_phases":
    fork
      test_flip_req_phases();
    join
    "flip_commit_after_traffic":
    fork
      test_flip_commit_after_traffic();
    join
    "flip_walk_upgrade_go_m":
    fork
      test_flip_walk_upgrade_go_m();
    join
    "dm_r_stalled":
    fork
      test_dm_r_stalled();
    join
    "park_oldest_first":
    fork
      test_park_oldest_first();
    join
    "park_under_traffic":
    fork
      test_park_under_traffic();
    join
    "rsv_reuse_set":
    fork
      test_rsv_reuse_set();
    join
    "rsv_dirty_wait":
    fork
      test_rsv_dirty_wait();
    join
    "bank_slot_race":
    fork
      test_bank_slot_race();
    join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

// Report the result and stop
task automatic finish_test();
  repeat (10) @(posedge clk);
  $display("checked %0d read values", sb_reads_checked);
  if (ports_idle() && host.idle()) ref_model.check_end(1'b0);
  ref_sync();
  ref_model.report();
  if (error_count == 0) begin
    $display("PASS %s", test_name);
    $finish;
  end else begin
    $display("FAIL %s", test_name);
    $fatal(1, "%0d errors", error_count);
  end
endtask

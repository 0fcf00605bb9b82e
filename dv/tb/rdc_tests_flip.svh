// Reconfiguration tests, included in rdc_tb

localparam logic [51:0] OP_HDM_BASE = 52'h0_4000_0000;
localparam int REGION_LINES = 32768;
localparam int OP_FLUSH_CODE = 1;
localparam int OP_INVAL_CODE = 2;
localparam int FLIP_TIMEOUT = 200000;

// Region whose requests must never reach the host request channel
int   op_watch_region = -1;
int   op_flip_region = -1;
bit   op_flip_to_device;
logic op_watch_hit;

assign op_watch_hit = op_watch_region >= 0 && req_rd_valid &&
      req_rd_addr[LINE_ADDR_W-1:23] == hdm_base[ADDR_W-1:HDM_WINDOW_LSB] &&
      req_rd_addr[22:15] == 8'(op_watch_region);

a_no_host_request_device_region :
assert property (@(posedge clk) disable iff (!rst_n) !op_watch_hit)
else
  tb_error($sformatf(
           "request %0d for line 0x%0h of device-bias region %0d on the host channel",
           req_rd_opcode,
           req_rd_addr,
           op_watch_region
           ));

// Address helpers
function automatic tb_laddr_t region_line(int region, int index);
  return line_of(region_addr(region, index));
endfunction

function automatic int region_of_line(tb_laddr_t line);  /*verilator no_inline_task*/
  return int'(line[22:15]);
endfunction

// Log counts from a position on
function automatic int requests_since(tb_laddr_t line, int from, int opcode = -1);
  int count;
  count = 0;
  for (int index = from; index < host.request_log.size(); index++) begin
    if (host.request_log[index].line == line &&
          (opcode < 0 || host.request_log[index].opcode == 2'(opcode))) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int evicts_since(tb_laddr_t line, int from, int opcode = -1);
  int count;
  count = 0;
  for (int index = from; index < host.evict_log.size(); index++) begin
    if (host.evict_log[index].line == line &&
          (opcode < 0 || host.evict_log[index].opcode == 1'(opcode))) begin
      count++;
    end
  end
  return count;
endfunction

// Device-memory transfers of a line from a log position on; writes count once they succeed
function automatic int dm_since(tb_laddr_t line, int from, bit write, bit with_errors = 1'b0);
  int count;
  count = 0;
  for (int index = from; index < u_dmem.log_q.size(); index++) begin
    if (u_dmem.log_q[index].line == line && u_dmem.log_q[index].write == write &&
          (with_errors || !u_dmem.log_q[index].error)) begin
      count++;
    end
  end
  return count;
endfunction

// Set up the window, the walker quota and a clean interrupt state
task automatic op_setup(int quota);
  hdm_alias = 1'b1;
  set_hdm_base(OP_HDM_BASE);
  reg_write(REG_WALK_QUOTA, 32'(quota));
  commit();
  reg_write(REG_IRQ_STATUS, 32'h10);
endtask

// Check that the commit starting an operation was taken
task automatic expect_started(string what);
  logic [31:0] flags;
  reg_read(REG_ERR_STATUS, flags);
  if (flags[ERR_REFUSED]) begin
    tb_error($sformatf("the commit starting the %s was refused", what));
    reg_write(REG_ERR_STATUS, 32'h2);
  end
endtask

// First RdOwnNoData of every line of a running host-to-device flip. The walk
// steps through each bank by address, so the request of a line the device
// never held shows how far the walk of its bank had come.
longint walk_request[tb_laddr_t];

always @(posedge clk) begin
  if (rst_n && req_rd_valid && req_rd_ready && req_rd_opcode == REQ_RD_OWN_NO_DATA &&
      host.in_to_device_region(
          req_rd_addr
      ) && !walk_request.exists(
          req_rd_addr
      )) begin
    walk_request[req_rd_addr] = cycle;
  end
end

// Cycle the walk had passed a line by: the first request for the nearest line
// below it in its bank that is outside the pool, or -1 when none was seen
function automatic longint walk_passed(tb_laddr_t line, tb_addr_t pool[$]);
  bit in_pool[tb_laddr_t];
  tb_laddr_t below;
  foreach (pool[index]) in_pool[line_of(pool[index])] = 1'b1;
  below = line;
  while (below[14:2] != '0) begin
    below = below - tb_laddr_t'(4);
    if (!in_pool.exists(below)) begin
      return walk_request.exists(below) ? walk_request[below] : -1;
    end
  end
  return -1;
endfunction

// Start a flip and update the bias mirrors
task automatic flip_start(int region, bit to_device);
  reg_write(REG_FLIP_CMD, {1'b1, 22'd0, to_device, 8'(region)});
  commit();
  expect_started("flip");
  bias_shadow[region] = to_device;
  op_flip_region = region;
  op_flip_to_device = to_device;
  if (to_device) begin
    walk_request.delete();
    host.to_device_region = region;
  end
  if (!to_device) begin
    device_bias[region] = 1'b0;
    if (op_watch_region == region) op_watch_region = -1;
    host.forget_lines(region_line(region, 0), REGION_LINES);
  end
  $display("%0d: flip of region %0d to %s committed", cycle, region, pick(to_device, "device",
                                                                          "host"));
endtask

// Start a range operation
task automatic range_start(tb_addr_t base, int log2_bytes, int op);
  reg_write(REG_RANGE_BASE_LO, {base[31:6], 6'd0});
  reg_write(REG_RANGE_BASE_HI, {12'd0, base[51:32]});
  reg_write(REG_RANGE_CMD, {1'b1, 21'd0, 2'(op), 2'd0, 6'(log2_bytes)});
  commit();
  expect_started("range operation");
  op_flip_region = -1;
  $display("%0d: range %s of 2^%0d bytes at 0x%0h committed", cycle, pick(
           op == OP_FLUSH_CODE, "flush", "invalidate"), log2_bytes, base);
endtask

// Poll STATUS until the operation ends; a host-to-device flip then makes its region device-bias
task automatic op_wait(output longint cycles, input int limit = FLIP_TIMEOUT,
                       input bit quiet = 1'b0);
  logic [31:0] status;
  longint start_cycle;
  start_cycle = cycle;
  cycles = -1;
  while (cycle - start_cycle < longint'(limit)) begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_BUSY]) begin
      cycles = cycle - start_cycle;
      break;
    end
    repeat (4) @(posedge clk);
  end
  if (cycles < 0) begin
    tb_error($sformatf("operation still busy after %0d cycles", limit));
    return;
  end
  if (op_flip_region >= 0 && op_flip_to_device) begin
    device_bias[op_flip_region] = 1'b1;
    op_watch_region = op_flip_region;
    host.to_device_region = -1;
  end
  if (!quiet) $display("%0d: operation ended after %0d cycles", cycle, cycles);
endtask

// Saturating read traffic to preloaded lines; the per-port loop keeps 32 requests queued
bit op_stream_stop;

task automatic hit_stream(int port, int lines);
  int index;
  index = 0;
  while (!op_stream_stop) begin
    while (port_outstanding(port) >= 32 && !op_stream_stop) @(posedge clk);
    if (op_stream_stop) break;
    void'(read_req(port, index % 256, tb_addr_t'(trand(lines)) * LINE_BYTES));
    index++;
  end
endtask

function automatic longint beats_now();
  longint beats;
  beats = 0;
  for (int port = 0; port < NUM_PORTS; port++) beats += port_stat(port, "beats");
  return beats;
endfunction

// Host-to-device flip with host-held copies, misses outstanding at the
// commit, a stalled evict and traffic to the region and to other regions

task automatic test_flip_to_device();
  int region;
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  tb_addr_t e_lines[$];
  tb_addr_t m_lines[$];
  tb_addr_t s_lines[$];
  tb_addr_t host_only[$];
  tb_addr_t pending[$];
  tb_addr_t region_rw[$];
  tb_addr_t snooped[$];
  tb_line_t m_values[$];
  tb_addr_t victim;
  tb_line_t data;
  bit owned_at_commit[tb_laddr_t];
  bit open_at_commit[tb_laddr_t];
  bit asked[tb_laddr_t];
  int pending_handles[$];
  int pending_ports[$];
  int requests_before;
  int request_index;
  int evict_index;
  int dm_index;
  int missing;
  int copies;
  int not_owned;
  longint flip_cycles;
  bit presented;
  start(600000);
  region = 5;
  op_setup(4);
  set_host_latency(2, 6, 2, 50);
  u_dmem.min_latency = 2;
  u_dmem.max_latency = 12;

  // Lines of the region held E, M and S, and lines only the host holds
  for (int index = 0; index < 16; index++) begin
    e_lines.push_back(region_addr(region, 100 + 5 * index));
    m_lines.push_back(region_addr(region, 2000 + 7 * index));
    s_lines.push_back(region_addr(region, 4000 + 11 * index));
    host_only.push_back(region_addr(region, 6000 + 13 * index));
    m_values.push_back(value_pattern(3000 + index));
  end
  for (int index = 0; index < 4; index++) begin
    snooped.push_back(region_addr(region, 14000 + 5 * index));
  end
  foreach (e_lines[index]) read_line(index % 4, e_lines[index], data);
  foreach (m_lines[index]) begin
    if (index % 2 == 0) write_line(index % 4, m_lines[index], m_values[index]);
    else write_line(index % 4, m_lines[index], m_values[index], random_strobe());
  end
  foreach (s_lines[index]) begin
    host.give_host_copy(line_of(s_lines[index]));
    read_line(index % 4, s_lines[index], data);
  end
  foreach (host_only[index]) host.give_host_copy(line_of(host_only[index]));
  for (int index = 0; index < 64; index++) begin
    region_rw.push_back(region_addr(region, 10000 + index));
  end

  // A dirty line of the region leaves on a stalled evict lane
  victim = region_addr(region, 12000);
  write_line(0, victim, value_pattern(3100));
  host.ev_ready_percent = 0;
  presented = 1'b0;
  for (int way = 0; way < 24 && !presented; way++) begin
    read_line(1, make_addr(3000 + way, set_of(line_of(victim)), bank_of(line_of(victim))), data);
    repeat (4) @(posedge clk);
    presented = req_ev_valid && req_ev_addr == line_of(victim);
  end
  if (!presented) tb_error("the DirtyEvict of the region's victim was never presented");

  // Misses to the region outstanding at the commit
  host.hold_responses = 1'b1;
  requests_before = host.request_log.size();
  for (int index = 0; index < 12; index++) begin
    tb_addr_t line;
    line = region_addr(region, 8000 + 3 * index);
    pending.push_back(line);
    pending_ports.push_back(index % 4);
    if (index < 8) pending_handles.push_back(read_req(index % 4, 40 + index, line));
    else if (index < 10)
      pending_handles.push_back(write_req(index % 4, 40 + index, line, value_pattern(3200 + index)
                                ));
    else
      pending_handles.push_back(
          write_req(index % 4, 40 + index, line, value_pattern(3200 + index), random_strobe()));
  end
  while (host.request_log.size() < requests_before + 12) @(posedge clk);

  // Other-region traffic, then the flip
  build_pool(6, 12, 0, 0, pool, owner, core_lines);
  traffic_stop = 1'b0;
  fork
    port_traffic(0, 100000, pool, owner, 30, 20, 0, 12);
    port_traffic(1, 100000, pool, owner, 30, 20, 0, 12);
    port_traffic(2, 100000, pool, owner, 30, 20, 0, 12);
    port_traffic(3, 100000, pool, owner, 30, 20, 0, 12);
    begin
      repeat (40) @(posedge clk);
      for (int index = 0; index < REGION_LINES; index++) begin
        tb_laddr_t line;
        line = region_line(region, index);
        if (host.device_owns(line)) owned_at_commit[line] = 1'b1;
        if (host.attempt_open(line)) open_at_commit[line] = 1'b1;
      end
      request_index = host.request_log.size();
      evict_index = host.evict_log.size();
      dm_index = u_dmem.log_q.size();
      flip_start(region, 1'b1);

      // Release the held misses and the evict lane while the flip drains
      repeat (60) @(posedge clk);
      host.hold_responses = 1'b0;
      repeat (300) @(posedge clk);
      host.ev_ready_percent = 100;

      // Traffic to the region while it flips, one writer per line
      for (int round = 0; round < 4; round++) begin
        foreach (region_rw[index]) begin
          int port;
          port = index % 4;
          if (tchance(40)) begin
            void'(write_req(
                port,
                60 + index % 8,
                region_rw[index],
                value_pattern(
                    trand(32'hffff_ffff)
                ),
                tchance(
                    50) ? '1 : random_strobe()
            ));
          end else begin
            void'(read_req((port + round) % 4, 70 + index % 8, region_rw[index]));
          end
        end
        repeat (500) @(posedge clk);
      end

      // A host core shares lines the flip has filled; a port then writes them
      foreach (snooped[index]) begin
        tb_laddr_t line;
        line = line_of(snooped[index]);
        read_line(index % 4, snooped[index], data);
        if (!host.core_read(line, 1'b0)) tb_error("host core read of a region line not queued");
        while (host.core_pending(line)) @(posedge clk);
        write_line(index % 4, snooped[index], value_pattern(3300 + index));
        if (host.host_has_copy(line)) begin
          tb_error($sformatf("host still shares line 0x%0h after a write during the flip", line));
        end
      end
      op_wait(flip_cycles);
      traffic_stop = 1'b1;
    end
  join
  foreach (pending_handles[index]) wait_txn(pending_ports[index], pending_handles[index]);
  wait_quiet(100000);
  $display("flip_to_device: flip took %0d cycles, %0d host requests since the commit", flip_cycles,
           host.request_log.size() - request_index);

  // The host keeps no copy and sees every line it had not granted taken with an ownership
  // request; a miss open at the commit is drained first and its grant may need none
  for (int index = request_index; index < host.request_log.size(); index++) begin
    if (host.request_log[index].opcode != REQ_RD_SHARED) begin
      asked[host.request_log[index].line] = 1'b1;
    end
  end
  missing = 0;
  copies = 0;
  not_owned = 0;
  for (int index = 0; index < REGION_LINES; index++) begin
    tb_laddr_t line;
    line = region_line(region, index);
    if (!owned_at_commit.exists(line) && !open_at_commit.exists(line) && !asked.exists(line)) begin
      if (missing < 4) $display("flip_to_device: no ownership request for line 0x%0h", line);
      missing++;
    end
    if (host.host_has_copy(line)) copies++;
    if (!host.device_owns(line)) not_owned++;
  end
  expect_count("lines of the region taken without an ownership request", missing, 0);
  expect_count("lines of the region the host still holds", copies, 0);
  expect_count("lines of the region the host has not handed over", not_owned, 0);
  expect_count("DirtyEvicts of the stalled victim", evicts_since(
               line_of(victim), evict_index, int'(EV_DIRTY)), 1);
  foreach (e_lines[index]) begin
    if (asked.exists(line_of(e_lines[index])) && owned_at_commit.exists(line_of(e_lines[index])))
      tb_error($sformatf(
               "ownership request for line 0x%0h, held in E at the commit", line_of(e_lines[index])
               ));
  end

  // After the flip every miss to the region goes to device memory
  requests_before = host.request_log.size();
  dm_index = u_dmem.log_q.size();
  foreach (e_lines[index]) begin
    expect_line(index % 4, e_lines[index], sb_value(line_of(e_lines[index])),
                "E line after the flip");
  end
  foreach (m_lines[index]) begin
    expect_line(index % 4, m_lines[index], sb_value(line_of(m_lines[index])),
                "M line after the flip");
  end
  foreach (s_lines[index]) begin
    expect_line(index % 4, s_lines[index], sb_value(line_of(s_lines[index])),
                "S line after the flip");
  end
  foreach (host_only[index])
    expect_line(index % 4, host_only[index], sb_value(line_of(host_only[index])),
                "host-held line after the flip");
  foreach (pending[index]) begin
    expect_line(index % 4, pending[index], sb_value(line_of(pending[index])),
                "line missed across the commit");
  end
  expect_line(2, victim, value_pattern(3100), "victim evicted across the flip");
  foreach (region_rw[index]) void'(read_req(index % 4, 80, region_rw[index]));
  wait_quiet();
  expect_count("host requests after the flip", host.request_log.size() - requests_before, 0);
  if (dm_since(line_of(host_only[0]), dm_index, 1'b0) != 1) begin
    tb_error("a line the device did not hold was not read from device memory after the flip");
  end

  // Dirty lines of the region now leave to device memory
  evict_index = host.evict_log.size();
  dm_index = u_dmem.log_q.size();
  range_start(region_addr(region, 0), REGION_LSB, OP_FLUSH_CODE);
  op_wait(flip_cycles);
  wait_quiet();
  foreach (m_lines[index]) begin
    expect_count($sformatf("device-memory writes of M line %0d", index), dm_since(
                 line_of(m_lines[index]), dm_index, 1'b1), 1);
  end
  expect_count("host evicts of the device-bias region", host.evict_log.size() - evict_index, 0);
  foreach (m_lines[index]) begin
    if (device_mem_read(line_of(m_lines[index])) !== sb_value(line_of(m_lines[index]))) begin
      tb_error($sformatf("device memory does not hold M line %0d after the flush", index));
    end
  end
  foreach (m_lines[index])
    expect_line(1, m_lines[index], sb_value(line_of(m_lines[index])), "M line after the flush");
  wait_quiet();
endtask

// Device-to-host flip with dirty device-bias lines and held requests

task automatic test_flip_to_host();
  int region;
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  tb_addr_t dirty_lines[$];
  tb_addr_t clean_lines[$];
  tb_addr_t fresh_lines[$];
  tb_line_t data;
  int handles[$];
  int ports[$];
  int dm_index;
  int evict_index;
  int request_index;
  int commit_request_index;
  longint flip_cycles;
  longint commit_cycle;
  int held;
  start(400000);
  region = 6;
  op_setup(1);
  set_region_bias(region, 1'b1);
  set_host_latency(2, 8, 2, 50);
  u_dmem.min_latency = 40;
  u_dmem.max_latency = 80;

  // Dirty and clean device-bias lines
  for (int index = 0; index < 48; index++) begin
    dirty_lines.push_back(region_addr(region, 16 * index + 3));
    clean_lines.push_back(region_addr(region, 16 * index + 9));
    fresh_lines.push_back(region_addr(region, 16 * index + 12));
  end
  foreach (dirty_lines[index]) begin
    if (index % 3 == 0)
      write_line(index % 4, dirty_lines[index], value_pattern(4000 + index), random_strobe());
    else write_line(index % 4, dirty_lines[index], value_pattern(4000 + index));
    if (index % 5 == 0)
      write_line(index % 4, dirty_lines[index], value_pattern(4100 + index), random_strobe());
  end
  foreach (clean_lines[index]) read_line(index % 4, clean_lines[index], data);

  // Other-region traffic, the flip, and traffic to the region while it flips
  build_pool(6, 12, 0, 0, pool, owner, core_lines);
  traffic_stop = 1'b0;
  dm_index = u_dmem.log_q.size();
  evict_index = host.evict_log.size();
  fork
    port_traffic(0, 100000, pool, owner, 30, 20, 0, 12);
    port_traffic(1, 100000, pool, owner, 30, 20, 0, 12);
    port_traffic(2, 100000, pool, owner, 30, 20, 0, 12);
    port_traffic(3, 100000, pool, owner, 30, 20, 0, 12);
    begin
      repeat (40) @(posedge clk);
      flip_start(region, 1'b0);
      commit_cycle = cycle;
      commit_request_index = host.request_log.size();
      foreach (dirty_lines[index]) begin
        int port;
        port = index % 4;
        if (index % 4 == 1) begin
          handles.push_back(
              write_req(port, 90, dirty_lines[index], value_pattern(4200 + index), random_strobe()
              ));
        end else begin
          handles.push_back(read_req((port + 1) % 4, 91, dirty_lines[index]));
          port = (port + 1) % 4;
        end
        ports.push_back(port);
      end
      foreach (clean_lines[index]) begin
        handles.push_back(read_req(index % 4, 92, clean_lines[index]));
        ports.push_back(index % 4);
      end
      foreach (fresh_lines[index]) begin
        if (index % 2 == 0) begin
          handles.push_back(write_req(index % 4, 93, fresh_lines[index], value_pattern(4300 + index)
                            ));
        end else begin
          handles.push_back(read_req(index % 4, 94, fresh_lines[index]));
        end
        ports.push_back(index % 4);
      end
      op_wait(flip_cycles);
      traffic_stop = 1'b1;
    end
  join
  held = 0;
  foreach (handles[index]) begin
    wait_txn(ports[index], handles[index]);
    if (txn_done_cycle(ports[index], handles[index]) - commit_cycle > 200) held++;
  end
  wait_quiet(100000);
  $display("flip_to_host: flip took %0d cycles, %0d of %0d region requests finished late",
           flip_cycles, held, handles.size());

  // Each dirty line reached device memory exactly once, and nothing reached the host
  foreach (dirty_lines[index]) begin
    expect_count($sformatf("device-memory writes of dirty line %0d", index), dm_since(
                 line_of(dirty_lines[index]), dm_index, 1'b1), 1);
  end
  foreach (clean_lines[index]) begin
    expect_count($sformatf("device-memory writes of clean line %0d", index), dm_since(
                 line_of(clean_lines[index]), dm_index, 1'b1), 0);
  end
  for (int index = evict_index; index < host.evict_log.size(); index++) begin
    if (region_of_line(
            host.evict_log[index].line
        ) == region && in_hdm_window(
            host.evict_log[index].line
        )) begin
      tb_error($sformatf(
               "evict of line 0x%0h reached the host during the flip", host.evict_log[index].line));
    end
  end

  // Host-bias afterwards: misses go to the host and dirty lines leave with DirtyEvict
  request_index = host.request_log.size();
  dm_index = u_dmem.log_q.size();
  foreach (clean_lines[index]) begin
    expect_line((index + 2) % 4, clean_lines[index], sb_value(line_of(clean_lines[index])),
                "clean line after the flip");
  end
  foreach (dirty_lines[index]) begin
    expect_line((index + 2) % 4, dirty_lines[index], sb_value(line_of(dirty_lines[index])),
                "dirty line after the flip");
  end
  for (int index = 0; index < u_dmem.log_q.size() - dm_index; index++) begin
    if (region_of_line(u_dmem.log_q[dm_index+index].line) == region) begin
      tb_error($sformatf(
               "device-memory transfer of line 0x%0h after the flip to host",
               u_dmem.log_q[dm_index+index].line
               ));
    end
  end
  foreach (clean_lines[index]) begin
    expect_count("host requests for a clean line since the flip's commit", requests_since(
                 line_of(clean_lines[index]), commit_request_index), 1);
  end
  foreach (dirty_lines[index]) begin
    expect_count("host requests for a dirty line since the flip's commit", requests_since(
                 line_of(dirty_lines[index]), commit_request_index), 1);
  end
  evict_index = host.evict_log.size();
  write_line(0, fresh_lines[1], value_pattern(4400));
  range_start(fresh_lines[1], 6, OP_FLUSH_CODE);
  op_wait(flip_cycles);
  wait_quiet();
  expect_count("DirtyEvicts of a written line after the flip", evicts_since(
               line_of(fresh_lines[1]), evict_index, int'(EV_DIRTY)), 1);
  expect_line(3, fresh_lines[1], value_pattern(4400), "line flushed after the flip");
endtask

// Device-memory write errors while a device-to-host flip writes lines back

task automatic test_flip_dm_write_error();
  int region;
  tb_addr_t retried;
  tb_addr_t dropped;
  tb_addr_t others[$];
  tb_line_t data;
  logic [31:0] value;
  int dm_index;
  longint flip_cycles;
  start(200000);
  region = 7;
  op_setup(2);
  set_region_bias(region, 1'b1);
  u_dmem.min_latency = 4;
  u_dmem.max_latency = 20;
  reg_write(REG_IRQ_EN, 32'h0000_0018);

  // Dirty lines, two of them with write errors
  retried = region_addr(region, 33);
  dropped = region_addr(region, 70);
  write_line(0, retried, value_pattern(5000));
  write_line(1, dropped, value_pattern(5001));
  for (int index = 0; index < 8; index++) begin
    others.push_back(region_addr(region, 200 + 9 * index));
    write_line(index % 4, others[index], value_pattern(5010 + index), random_strobe());
  end
  u_dmem.write_errors_left[line_of(retried)] = DM_WRITE_RETRIES - 1;
  u_dmem.write_errors_left[line_of(dropped)] = DM_WRITE_RETRIES + 1;
  if (irq !== 1'b0) tb_error("o_irq set before the flip");

  // Flip to host; the dropped line fails the operation
  dm_index = u_dmem.log_q.size();
  flip_start(region, 1'b0);
  op_wait(flip_cycles);
  wait_quiet();
  expect_count("tries of the retried line", dm_since(line_of(retried), dm_index, 1'b1, 1'b1),
               DM_WRITE_RETRIES);
  expect_count("successful writes of the retried line", dm_since(line_of(retried), dm_index, 1'b1),
               1);
  expect_count("tries of the dropped line", dm_since(line_of(dropped), dm_index, 1'b1, 1'b1),
               DM_WRITE_RETRIES + 1);
  foreach (others[index]) begin
    expect_count("writes of the other dirty lines", dm_since(line_of(others[index]), dm_index, 1'b1
                 ), 1);
  end
  reg_read(REG_STATUS, value);
  if (value[2:0] !== 3'b101)
    tb_error($sformatf("STATUS 0x%0h after a failed flip, expected 0x5", value));
  expect_error_flags(32'h8, "after a write dropped during the flip");
  reg_expect(REG_ERR_ADDR_LO, {dropped[31:6], 6'd0});
  reg_expect(REG_ERR_ADDR_HI, {12'd0, dropped[51:32]});
  reg_read(REG_IRQ_STATUS, value);
  if (value[4:0] !== 5'h18) tb_error($sformatf("IRQ_STATUS 0x%0h after a failed flip", value));
  if (irq !== 1'b1) tb_error("o_irq clear after a failed flip");
  reg_read(REG_BIAS0 + 12'(4 * (region / 16)), value);
  if (value[2*(region%16)+:2] !== BIAS_CODE_HOST) tb_error("region not HOST after a failed flip");

  // The lost line reads its old value from the host side; the others their written ones
  sb_forget(line_of(dropped));
  expect_line(2, retried, value_pattern(5000), "retried line after the flip");
  read_line(3, dropped, data);
  if (data !== device_mem_read(line_of(dropped))) tb_error("dropped line does not read memory");
  foreach (others[index])
    expect_line(index % 4, others[index], sb_value(line_of(others[index])),
                "other line after the flip");

  // Clearing the flags drops the interrupt; the next operation clears OP_FAIL
  clear_error_flags();
  reg_write(REG_IRQ_STATUS, 32'h10);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) tb_error("o_irq still set after clearing the flags");
  range_start(retried, 6, OP_FLUSH_CODE);
  op_wait(flip_cycles);
  reg_read(REG_STATUS, value);
  if (value[STATUS_OP_FAIL] !== 1'b0) begin
    tb_error("STATUS.OP_FAIL not cleared by the next operation");
  end
  reg_write(REG_IRQ_STATUS, 32'h10);
  wait_quiet();
endtask

// Host-to-device flips while the RspFwdM of a line of the region is held

// One round: a line written in M is snooped before the flip and its response
// is held while the walk runs past it
task automatic flip_snoop_round(int round, int region, int index, logic [1:0] opcode,
                                bit hold_to_end);
  tb_addr_t line;
  tb_laddr_t next_line;
  tb_line_t data;
  logic [31:0] status;
  int handle;
  int responses_before;
  int polls;
  longint snoops_before;
  longint hold_start;
  longint walk_change;
  int walk_count;
  longint flip_cycles;
  bit seen;
  bit ended;
  line = region_addr(region, index);
  next_line = line_of(region_addr(region, index + 4));
  $display("%0d: round %0d, snoop %0d of line 0x%0h, response held %s", cycle, round, opcode,
           line_of(line), pick(hold_to_end, "past the whole walk", "1000 cycles past the line"));

  // Install the line in M with a full-line write
  handle = write_req(0, 1, line, value_pattern(5200 + round));
  txn_expect(0, handle, EXPECT_OKAY);
  wait_txn(0, handle);
  expect_count("RdOwnNoData of the written line", count_requests(line, int'(REQ_RD_OWN_NO_DATA)),
               1);
  expect_count("requests of the written line", count_requests(line), 1);

  // Snoop it and hold the response
  host.snprsp_ready_percent = 0;
  snoops_before = host.snoop_count;
  responses_before = count_snoop_responses(line);
  if (!host.send_snoop(opcode, line_of(line))) tb_error("snoop of the written line not queued");
  wait_snoop_accepted(snoops_before, 200, seen);
  if (!seen) tb_error("snoop of the written line never accepted");
  for (int waited = 0; waited < 200 && !snprsp_valid; waited++) @(posedge clk);
  if (snprsp_valid !== 1'b1 || snprsp_opcode !== RSP_FWD_M) begin
    tb_error($sformatf("snoop %0d of an M line not answered RspFwdM", opcode));
  end

  // Flip the region and wait for the walk to pass the line or to stop short of it
  flip_start(region, 1'b1);
  walk_count  = 0;
  walk_change = cycle;
  while (!walk_request.exists(
      next_line
  ) && cycle - walk_change < 1000) begin
    @(posedge clk);
    if (walk_request.size() != walk_count) begin
      walk_count  = walk_request.size();
      walk_change = cycle;
    end
  end
  $display("%0d: walk %s the snooped line after %0d requests", cycle, pick(
           walk_request.exists(next_line), "past", "stopped short of"), walk_request.size());

  // Push the line out of its set
  for (int way = 0; way < 24; way++) begin
    void'(read_req(
        1,
        way % 8,
        make_addr(
            4000 + 32 * round + way, set_of(line_of(line)), bank_of(line_of(line)))
    ));
  end

  // Poll STATUS while the response is held. The long rounds hold it until the
  // walk has sent no request for 1,000 cycles, because a flip that ignores the
  // pending snoop ends soon after its last walk request.
  ended = 1'b0;
  polls = 0;
  hold_start = cycle;
  while (!ended) begin
    if (walk_request.size() != walk_count) begin
      walk_count  = walk_request.size();
      walk_change = cycle;
    end
    if (hold_to_end && cycle - hold_start >= 1000 && cycle - walk_change >= 1000) break;
    if (!hold_to_end && cycle - hold_start >= 1000) break;
    if (cycle - hold_start >= FLIP_TIMEOUT) begin
      tb_error("the walk did not settle with the snoop response held");
      break;
    end
    reg_read(REG_STATUS, status);
    polls++;
    ended = !status[STATUS_BUSY];
    repeat (8) @(posedge clk);
  end
  $display("%0d: STATUS read %0d times over %0d cycles with the response held, %0d walk requests",
           cycle, polls, cycle - hold_start, walk_request.size());

  // A flip that ends here leaves the line's only current data in the held response
  if (ended) begin
    tb_error($sformatf(
             "flip of region %0d ended %0d cycles into the hold, with the RspFwdM of line 0x%0h held",
             region,
             cycle - hold_start,
             line_of(
                 line
             )
             ));
    read_line(2, line, data);
    if (data !== sb_value(line_of(line))) begin
      tb_error($sformatf(
               "line 0x%0h read stale data after the flip: %0h, expected %0h",
               line_of(
                   line
               ),
               data,
               sb_value(
                   line_of(line)
               )
               ));
    end
  end

  // Release the response; the host writes its data to device memory
  host.snprsp_ready_percent = 100;
  wait_snoop_answered(line, responses_before, 1000, seen);
  if (!seen) tb_error("held snoop response never accepted");
  if (last_snoop_response(line) != int'(RSP_FWD_M)) begin
    tb_error($sformatf("held snoop answered %0d, expected RspFwdM", last_snoop_response(line)));
  end
  if (device_mem_read(line_of(line)) !== sb_value(line_of(line))) begin
    tb_error("device memory does not hold the RspFwdM data after the response");
  end

  // The flip ends and the line reads its written value
  op_wait(flip_cycles);
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_OP_DONE]) tb_error("IRQ_STATUS.OP_DONE clear after the flip");
  reg_write(REG_IRQ_STATUS, 32'h10);
  wait_quiet();
  expect_line(2, line, sb_value(line_of(line)), "snooped line after the flip");
  wait_quiet();
endtask

task automatic test_flip_snoop_held();
  start(600000);
  op_setup(4);
  set_host_latency(2, 4, 1, 50);
  u_dmem.min_latency = 4;
  u_dmem.max_latency = 12;
  flip_snoop_round(0, 20, 97, SNP_CUR, 1'b1);
  flip_snoop_round(1, 21, 242, SNP_DATA, 1'b1);
  flip_snoop_round(2, 22, 51, SNP_CUR, 1'b0);
endtask

// Range flush and invalidate of one line, 4 KiB, 2 MiB and the whole space

// Wait for the round's own traffic; other ports may still be running
task automatic range_settle();
  if (traffic_stop) wait_quiet();
  else repeat (100) @(posedge clk);
endtask

task automatic range_round(int round, bit invalidate);
  tb_addr_t base;
  int log2_bytes;
  int region;
  tb_addr_t dirty_in[$];
  tb_addr_t clean_in[$];
  tb_addr_t shared_in[$];
  tb_addr_t dirty_out[$];
  tb_addr_t missing_in[$];
  tb_line_t data;
  int miss_handles[$];
  int evict_index;
  int dm_index;
  int request_index;
  int dm_reads_before;
  int requests_before;
  longint op_cycles;
  int op;
  op = invalidate ? OP_INVAL_CODE : OP_FLUSH_CODE;

  // Choose the range and its lines
  case (round)
    0: begin
      log2_bytes = 6;
      base = make_addr(2000, 50, 1);
      dirty_in.push_back(base);
      dirty_out.push_back(base - tb_addr_t'(LINE_BYTES));
      dirty_out.push_back(base + tb_addr_t'(LINE_BYTES));
    end
    1: begin
      log2_bytes = 12;
      region = 3;
      base = region_addr(region, 256);
      dirty_in.push_back(base);
      dirty_in.push_back(base + 5 * LINE_BYTES);
      dirty_in.push_back(base + 17 * LINE_BYTES);
      dirty_in.push_back(base + 63 * LINE_BYTES);
      clean_in.push_back(base + 2 * LINE_BYTES);
      clean_in.push_back(base + 30 * LINE_BYTES);
      missing_in.push_back(base + 40 * LINE_BYTES);
      missing_in.push_back(base + 41 * LINE_BYTES);
      dirty_out.push_back(base - tb_addr_t'(LINE_BYTES));
      dirty_out.push_back(base + 64 * LINE_BYTES);
    end
    2: begin
      log2_bytes = 21;
      region = 9;
      base = region_addr(region, 0);
      for (int index = 0; index < 6; index++) begin
        dirty_in.push_back(region_addr(region, 5 + 1301 * index));
        clean_in.push_back(region_addr(region, 9 + 1301 * index));
        shared_in.push_back(region_addr(region, 14 + 1301 * index));
      end
      dirty_in.push_back(region_addr(region, REGION_LINES - 1));
      missing_in.push_back(region_addr(region, 700));
      missing_in.push_back(region_addr(region, 701));
      missing_in.push_back(region_addr(region, 20000));
      dirty_out.push_back(region_addr(region - 1, REGION_LINES - 1));
      dirty_out.push_back(region_addr(region + 1, 0));
    end
    default: begin
      log2_bytes = 52;
      base = '0;
      dirty_in.push_back(make_addr(2100, 60, 2));
      dirty_in.push_back(make_addr(2101, 61, 3));
      dirty_in.push_back(region_addr(3, 1000));
      clean_in.push_back(make_addr(2102, 62, 0));
      clean_in.push_back(region_addr(3, 1001));
      shared_in.push_back(make_addr(2103, 63, 1));
      missing_in.push_back(make_addr(2104, 64, 1));
      missing_in.push_back(region_addr(3, 1002));
    end
  endcase
  $display("range %s round %0d: 2^%0d bytes at 0x%0h", pick(invalidate, "invalidate", "flush"),
           round, log2_bytes, base);

  // Load the lines
  foreach (dirty_in[index]) begin
    write_line(index % 4, dirty_in[index], value_pattern(6000 + 100 * round + index),
               (index % 2 != 0) ? random_strobe() : '1);
  end
  foreach (dirty_out[index])
    write_line(index % 4, dirty_out[index], value_pattern(6050 + 100 * round + index));
  foreach (clean_in[index]) read_line(index % 4, clean_in[index], data);
  foreach (shared_in[index]) begin
    host.give_host_copy(line_of(shared_in[index]));
    read_line(index % 4, shared_in[index], data);
  end
  range_settle();

  // Misses to the range outstanding at the commit
  evict_index = host.evict_log.size();
  dm_index = u_dmem.log_q.size();
  request_index = host.request_log.size();
  host.hold_responses = 1'b1;
  u_dmem.min_latency = 150;
  u_dmem.max_latency = 150;
  foreach (missing_in[index])
    miss_handles.push_back(read_req(index % 4, 20 + index, missing_in[index]));
  repeat (30) @(posedge clk);
  range_start(base, log2_bytes, op);
  repeat (40) @(posedge clk);
  host.hold_responses = 1'b0;
  op_wait(op_cycles);
  foreach (miss_handles[index]) wait_txn(index % 4, miss_handles[index]);
  u_dmem.min_latency = 4;
  u_dmem.max_latency = 20;
  range_settle();

  // Writebacks exactly once for dirty lines in the range, none outside
  foreach (dirty_in[index]) begin
    int writebacks;
    tb_laddr_t line;
    line = line_of(dirty_in[index]);
    writebacks = evicts_since(line, evict_index, int'(EV_DIRTY)) + dm_since(line, dm_index, 1'b1);
    expect_count($sformatf("writebacks of dirty line 0x%0h in the range", line), writebacks, 1);
    if (is_device_bias(line)) begin
      expect_count("DirtyEvicts of a device-bias line", evicts_since(line, evict_index), 0);
    end
  end
  foreach (dirty_out[index]) begin
    tb_laddr_t line;
    line = line_of(dirty_out[index]);
    expect_count($sformatf("writebacks of dirty line 0x%0h outside the range", line), evicts_since(
                 line, evict_index) + dm_since(line, dm_index, 1'b1), 0);
  end
  foreach (clean_in[index]) begin
    tb_laddr_t line;
    line = line_of(clean_in[index]);
    expect_count($sformatf("CleanEvicts of clean line 0x%0h", line), evicts_since(
                 line, evict_index, int'(EV_CLEAN)), (invalidate && !is_device_bias(line)) ? 1 : 0);
    expect_count("device-memory writes of a clean line", dm_since(line, dm_index, 1'b1), 0);
  end
  foreach (shared_in[index]) begin
    expect_count("evicts of an S line", evicts_since(line_of(shared_in[index]), evict_index), 0);
  end

  // Values afterwards; invalidated and written-back lines miss, kept lines hit
  foreach (dirty_in[index]) begin
    tb_laddr_t line;
    line = line_of(dirty_in[index]);
    requests_before = requests_since(line, 0);
    dm_reads_before = dm_since(line, 0, 1'b0);
    expect_line((index + 1) % 4, dirty_in[index], sb_value(line), "dirty line after the operation");
    expect_count($sformatf("fetches of written-back line 0x%0h", line), requests_since(line, 0
                 ) + dm_since(line, 0, 1'b0) - requests_before - dm_reads_before, 1);
  end
  foreach (clean_in[index]) begin
    tb_laddr_t line;
    line = line_of(clean_in[index]);
    requests_before = requests_since(line, 0);
    dm_reads_before = dm_since(line, 0, 1'b0);
    expect_line((index + 1) % 4, clean_in[index], sb_value(line), "clean line after the operation");
    expect_count($sformatf("fetches of clean line 0x%0h", line), requests_since(line, 0) + dm_since(
                 line, 0, 1'b0) - requests_before - dm_reads_before, invalidate ? 1 : 0);
  end
  foreach (shared_in[index]) begin
    tb_laddr_t line;
    line = line_of(shared_in[index]);
    requests_before = requests_since(line, 0);
    expect_line((index + 1) % 4, shared_in[index], sb_value(line), "S line after the operation");
    expect_count($sformatf("fetches of S line 0x%0h", line), requests_since(line, 0
                 ) - requests_before, invalidate ? 1 : 0);
  end
  foreach (missing_in[index]) begin
    expect_line((index + 1) % 4, missing_in[index], sb_value(line_of(missing_in[index])),
                "line missed across the commit");
  end
  foreach (dirty_out[index]) begin
    expect_line((index + 1) % 4, dirty_out[index], sb_value(line_of(dirty_out[index])),
                "dirty line outside the range");
  end
  range_settle();

  // After the whole space nothing is left dirty
  if (log2_bytes == 52) begin
    ref_model.check_end(1'b1);
    ref_sync();
  end
endtask

task automatic test_range_op(bit invalidate);
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  start(400000);
  op_setup(2);
  set_region_bias(3, 1'b1);
  set_host_latency(4, 20, 8, 50);

  // Traffic elsewhere runs through the three bounded rounds
  build_pool(4, 12, 0, 0, pool, owner, core_lines);
  for (int index = 0; index < pool.size(); index++)
    pool[index] = pool[index] + tb_addr_t'(52'h0_2000_0000);
  traffic_stop = 1'b0;
  fork
    port_traffic(0, 100000, pool, owner, 30, 20, 0, 8);
    port_traffic(1, 100000, pool, owner, 30, 20, 0, 8);
    begin
      for (int round = 0; round < 3; round++) range_round(round, invalidate);
      traffic_stop = 1'b1;
    end
  join
  wait_quiet();
  range_round(3, invalidate);
endtask

// Way masks shrinking under a pending fill, and partition changes under traffic

task automatic set_part(int port, int part);
  logic [31:0] value;
  reg_read(REG_PORT_PART, value);
  value[4*port+:3] = 3'(part);
  reg_write(REG_PORT_PART, value);
endtask

task automatic test_way_mask_change();
  tb_addr_t lines[$];
  tb_addr_t later[$];
  tb_addr_t pending_line;
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  tb_line_t data;
  int handle;
  int evict_index;
  int survivors;
  int evicted;
  int set;
  int bank;
  start(300000);
  set_host_latency(4, 12, 4, 50);
  set  = 77;
  bank = 2;

  // Port 1 fills ways 0 to 14 of one set through partition 1
  set_part(1, 1);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_7fff);
  commit();
  for (int index = 0; index < 15; index++) begin
    lines.push_back(make_addr(4000 + index, set, bank));
    read_line(1, lines[index], data);
  end

  // A miss reserves way 15, then the mask drops that way before the fill
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_8000);
  commit();
  evict_index = host.evict_log.size();
  host.hold_responses = 1'b1;
  pending_line = make_addr(4015, set, bank);
  handle = read_req(1, 5, pending_line);
  while (requests_since(line_of(pending_line), 0) == 0) @(posedge clk);
  repeat (10) @(posedge clk);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_00ff);
  commit();
  repeat (20) @(posedge clk);
  host.hold_responses = 1'b0;
  wait_txn(1, handle);
  wait_quiet();
  expect_count("evicts when the pending fill completes", host.evict_log.size() - evict_index, 0);
  lines.push_back(pending_line);

  // Lines in removed ways stay readable
  foreach (lines[index]) begin
    int previous;
    previous = requests_since(line_of(lines[index]), 0);
    expect_line(0, lines[index], host_mem_read(line_of(lines[index])), "line after the shrink");
    expect_count("requests for a line still cached", requests_since(line_of(lines[index]), 0
                 ) - previous, 0);
  end

  // New misses of partition 1 replace only ways 0 to 7
  for (int index = 0; index < 24; index++) begin
    later.push_back(make_addr(4100 + index, set, bank));
    read_line(1, later[index], data);
  end
  wait_quiet();
  survivors = 0;
  evicted   = 0;
  foreach (lines[index]) begin
    int evicts;
    evicts = evicts_since(line_of(lines[index]), evict_index);
    if (evicts == 0) survivors++;
    else evicted++;
    if (evicts > 1) tb_error("a line evicted twice");
  end
  expect_count("lines of ways 8 to 15 kept", survivors, 8);
  expect_count("lines of ways 0 to 7 replaced", evicted, 8);
  if (evicts_since(line_of(pending_line), evict_index) != 0) begin
    tb_error("the fill completed outside its reserved way 15");
  end

  // Partition and mask changes under traffic from every port
  reg_write(REG_WAY_MASK0 + 12'd4, 32'hffff);
  build_pool(6, 24, 0, 0, pool, owner, core_lines);
  traffic_stop = 1'b0;
  fork
    port_traffic(0, 100000, pool, owner, 35, 20, 0, 16);
    port_traffic(1, 100000, pool, owner, 35, 20, 0, 16);
    port_traffic(2, 100000, pool, owner, 35, 20, 0, 16);
    port_traffic(3, 100000, pool, owner, 35, 20, 0, 16);
    begin
      for (int round = 0; round < 12; round++) begin
        repeat (150 + trand(200)) @(posedge clk);
        reg_write(REG_PORT_PART, {16'd0, 4'(trand(8)), 4'(trand(8)), 4'(trand(8)), 4'(trand(8))});
        for (int part = 0; part < 8; part++) begin
          logic [15:0] mask;
          mask = 16'(trand(32'hffff)) | (16'd1 << trand(16));
          reg_write(REG_WAY_MASK0 + 12'(4 * part), {16'd0, mask});
        end
        commit();
        expect_error_flags(32'h0, "commit of new masks");
      end
      traffic_stop = 1'b1;
    end
  join
  wait_quiet(100000);

  // Read everything back through a one-way partition
  reg_write(REG_PORT_PART, 32'h0000_0000);
  reg_write(REG_WAY_MASK0, 32'h0000_0001);
  commit();
  foreach (pool[index]) void'(read_req(index % 4, 0, pool[index]));
  wait_quiet();
  for (int part = 0; part < 8; part++) reg_write(REG_WAY_MASK0 + 12'(4 * part), 32'hffff);
  commit();
endtask

// Registers at the top level

task automatic test_regs_all();
  logic [31:0] value;
  logic slave_error;
  logic [11:0] rw_addr[$];
  logic [31:0] rw_mask[$];
  logic [11:0] ro_addr[$];
  logic [11:0] unmapped[$];
  tb_line_t data;
  tb_addr_t line;
  longint op_cycles;
  int evict_index;
  int unsigned hits[NUM_PORTS];
  int unsigned misses[NUM_PORTS];
  longint commit_done;
  int timed[3];
  int early;
  int late;
  start(200000);

  // During the reset walk: identification, INIT_DONE clear, commits refused
  reset_dut();
  reg_expect(REG_ID, ID_VALUE);
  reg_read(REG_STATUS, value);
  if (value[STATUS_INIT_DONE] !== 1'b0) tb_error("STATUS.INIT_DONE set during the reset walk");
  reg_write(REG_WAY_MASK0, 32'h0000_00ff);
  commit();
  wait_init_done();
  expect_error_flags(32'h2, "commit during the reset walk");
  reg_expect(REG_WAY_MASK0, 32'h0000_00ff);
  reg_write(REG_WAY_MASK0, 32'h0000_ffff);
  clear_error_flags();

  // Reset values
  reg_expect(REG_ID, ID_VALUE);
  reg_expect(REG_VERSION, VERSION_VALUE);
  reg_expect(REG_CTRL, 32'h1);
  reg_expect(REG_STATUS, 32'h1);
  reg_expect(REG_HDM_BASE_LO, 32'h0);
  reg_expect(REG_HDM_BASE_HI, 32'h0);
  reg_expect(REG_PORT_PART, 32'h0);
  reg_expect(REG_WALK_QUOTA, 32'h2);
  for (int part = 0; part < 8; part++) reg_expect(REG_WAY_MASK0 + 12'(4 * part), 32'hffff);
  reg_expect(REG_FLIP_CMD, 32'h0);
  reg_expect(REG_RANGE_BASE_LO, 32'h0);
  reg_expect(REG_RANGE_BASE_HI, 32'h0);
  reg_expect(REG_RANGE_CMD, 32'h0);
  reg_expect(REG_COMMIT, 32'h0);
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_expect(REG_ERR_ADDR_LO, 32'h0);
  reg_expect(REG_ERR_ADDR_HI, 32'h0);
  reg_expect(REG_IRQ_EN, 32'h0);
  reg_expect(REG_IRQ_STATUS, 32'h0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_expect(REG_HIT_P0 + 12'(4 * port), 32'h0);
    reg_expect(REG_MISS_P0 + 12'(4 * port), 32'h0);
  end
  reg_expect(REG_SQUASH, 32'h0);
  reg_expect(REG_RETRY, 32'h0);
  for (int word = 0; word < 16; word++) reg_expect(REG_BIAS0 + 12'(4 * word), 32'h0);
  if (irq !== 1'b0) tb_error("o_irq set after reset");

  // Read-write fields: all ones, zeros, single bytes
  rw_addr = '{
      REG_CTRL,
      REG_HDM_BASE_LO,
      REG_HDM_BASE_HI,
      REG_PORT_PART,
      REG_WALK_QUOTA,
      REG_FLIP_CMD,
      REG_RANGE_BASE_LO,
      REG_RANGE_BASE_HI,
      REG_RANGE_CMD,
      REG_IRQ_EN
  };
  rw_mask = '{
      32'h1,
      32'he000_0000,
      32'h000f_ffff,
      32'h0000_7777,
      32'h7,
      32'h8000_01ff,
      32'hffff_ffc0,
      32'h000f_ffff,
      32'h8000_033f,
      32'h1f
  };
  for (int part = 0; part < 8; part++) begin
    rw_addr.push_back(REG_WAY_MASK0 + 12'(4 * part));
    rw_mask.push_back(32'hffff);
  end
  foreach (rw_addr[index]) begin
    logic [31:0] previous;
    reg_read(rw_addr[index], previous);
    reg_write(rw_addr[index], 32'hffff_ffff);
    reg_expect(rw_addr[index], rw_mask[index]);
    reg_write(rw_addr[index], 32'h0);
    reg_expect(rw_addr[index], 32'h0);
    for (int lane = 0; lane < 4; lane++) begin
      u_apb.write(rw_addr[index], 32'hffff_ffff, 4'(1 << lane));
      reg_expect(rw_addr[index], rw_mask[index] & (32'hff << (8 * lane)));
      reg_write(rw_addr[index], 32'h0);
    end
    reg_write(rw_addr[index], previous);
    reg_expect(rw_addr[index], previous);
  end

  // Read-only registers ignore writes, COMMIT reads 0, IRQ_EN and the shadow bias
  ro_addr = '{
      REG_ID,
      REG_VERSION,
      REG_STATUS,
      REG_ERR_ADDR_LO,
      REG_ERR_ADDR_HI,
      REG_SQUASH,
      REG_RETRY
  };
  for (int port = 0; port < NUM_PORTS; port++) begin
    ro_addr.push_back(REG_HIT_P0 + 12'(4 * port));
    ro_addr.push_back(REG_MISS_P0 + 12'(4 * port));
  end
  foreach (ro_addr[index]) begin
    logic [31:0] previous;
    reg_read(ro_addr[index], previous);
    reg_write(ro_addr[index], 32'hffff_ffff);
    reg_expect(ro_addr[index], previous);
  end
  reg_write(REG_COMMIT, 32'h0);
  reg_expect(REG_COMMIT, 32'h0);
  expect_error_flags(32'h0, "COMMIT written 0");

  // Unmapped and unaligned addresses read 0, ignore writes and answer PSLVERR
  unmapped = '{
      12'h054,
      12'h058,
      12'h05c,
      12'h06c,
      12'h078,
      12'h07c,
      12'h0a8,
      12'h0fc,
      12'h140,
      12'h200,
      12'h800,
      12'hffc,
      12'h001,
      12'h002,
      12'h103,
      12'h01b
  };
  foreach (unmapped[index]) begin
    u_apb.transfer(1'b1, unmapped[index], 32'hffff_ffff, 4'hf, value, slave_error);
    if (slave_error !== 1'b1)
      tb_error($sformatf("write to 0x%0h not answered PSLVERR", unmapped[index]));
    u_apb.transfer(1'b0, unmapped[index], '0, '0, value, slave_error);
    if (slave_error !== 1'b1 || value !== '0) begin
      tb_error($sformatf("read of 0x%0h gave 0x%0h PSLVERR %0b", unmapped[index], value, slave_error
               ));
    end
  end
  expect_error_flags(32'h0, "unmapped accesses");

  // Bias words: writes go to the shadow, reads show the live state
  set_hdm_base(OP_HDM_BASE);
  reg_write(REG_BIAS0 + 12'd4, 32'hffff_ffff);
  reg_expect(REG_BIAS0 + 12'd4, 32'h0);
  commit();
  reg_expect(REG_BIAS0 + 12'd4, 32'h5555_5555);
  reg_write(REG_HDM_BASE_LO, 32'h2000_0000);
  commit();
  expect_error_flags(32'h2, "HDM_BASE change with device regions live");
  clear_error_flags();
  reg_write(REG_HDM_BASE_LO, {OP_HDM_BASE[31:29], 29'd0});
  reg_write(REG_BIAS0 + 12'd4, 32'h0);
  commit();
  reg_expect(REG_BIAS0 + 12'd4, 32'h0);
  expect_error_flags(32'h0, "bias restored");

  // Shadow copies take effect only at the commit: port 3 to a one-way partition
  reg_write(REG_WAY_MASK0 + 12'd8, 32'h0000_0001);
  set_part(3, 2);
  evict_index = host.evict_log.size();
  for (int index = 0; index < 6; index++) read_line(3, make_addr(5000 + index, 30, 0), data);
  wait_quiet();
  expect_count("evicts before the commit", host.evict_log.size() - evict_index, 0);
  commit();
  evict_index = host.evict_log.size();
  for (int index = 0; index < 6; index++) read_line(3, make_addr(5100 + index, 31, 0), data);
  wait_quiet();
  expect_count("evicts after the commit", host.evict_log.size() - evict_index, 5);

  // Requests accepted in the cycle of the COMMIT write keep the old
  // partition; from the cycle after it they take the new one
  for (int index = 0; index < 3; index++) begin
    read_line(3, make_addr(5200 + index, 32 + index, 1), data);
  end
  set_part(3, 0);
  commit();
  set_part(3, 2);
  evict_index = host.evict_log.size();
  @(posedge clk);
  fork
    begin
      u_apb.write(REG_COMMIT, 32'd1);
      commit_done = cycle;
    end
    begin
      for (int index = 0; index < 3; index++) begin
        @(negedge clk);
        timed[index] = read_req(3, 1 + index, make_addr(5210 + index, 32 + index, 1));
      end
    end
  join
  for (int index = 0; index < 3; index++) wait_txn(3, timed[index]);
  wait_quiet();
  $display("regs_all: COMMIT completed at cycle %0d, ARs accepted at %0d, %0d and %0d", commit_done,
           txn_ar_cycle(3, timed[0]), txn_ar_cycle(3, timed[1]), txn_ar_cycle(3, timed[2]));
  for (int index = 0; index < 3; index++) begin
    if (txn_ar_cycle(3, timed[index]) != commit_done + longint'(index)) begin
      tb_error("testbench could not place the ARs in the cycles around the COMMIT write");
    end
    expect_count($sformatf("evicts of the way-0 line for the AR %0d cycles after the COMMIT", index
                 ), evicts_since(line_of(make_addr(5200 + index, 32 + index, 1)), evict_index),
                 index >= 1 ? 1 : 0);
  end
  set_part(3, 0);
  reg_write(REG_WAY_MASK0 + 12'd8, 32'h0000_ffff);
  commit();

  // Refusals: empty way mask, both START bits
  reg_write(REG_WAY_MASK0 + 12'd20, 32'h0);
  commit();
  expect_error_flags(32'h2, "commit with an empty way mask");
  reg_write(REG_WAY_MASK0 + 12'd20, 32'hffff);
  clear_error_flags();
  reg_write(REG_FLIP_CMD, 32'h8000_0002);
  reg_write(REG_RANGE_CMD, 32'h8000_0206);
  commit();
  expect_error_flags(32'h2, "commit with both START bits");
  reg_expect(REG_FLIP_CMD, 32'h8000_0002);
  reg_expect(REG_RANGE_CMD, 32'h8000_0206);
  reg_write(REG_FLIP_CMD, 32'h0);
  reg_write(REG_RANGE_CMD, 32'h0);
  clear_error_flags();

  // BUSY during an operation, refusal while busy, OP_DONE and the interrupt
  reg_write(REG_IRQ_EN, 32'h10);
  reg_write(REG_RANGE_BASE_LO, 32'h0);
  reg_write(REG_RANGE_BASE_HI, 32'h0);
  reg_write(REG_RANGE_CMD, 32'h8000_0234);
  commit();
  reg_read(REG_STATUS, value);
  if (value[STATUS_BUSY] !== 1'b1) tb_error("STATUS.BUSY clear right after the commit");
  reg_expect(REG_RANGE_CMD, 32'h0000_0234);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h00f0);
  commit();
  expect_error_flags(32'h2, "commit while busy");
  reg_read(REG_STATUS, value);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_OP_DONE] && irq !== 1'b1) tb_error("o_irq clear with OP_DONE set and enabled");
  op_flip_region = -1;
  op_wait(op_cycles);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_OP_DONE] !== 1'b1) tb_error("IRQ_STATUS.OP_DONE clear after the operation");
  if (irq !== 1'b1) tb_error("o_irq clear with OP_DONE set and enabled");
  reg_write(REG_IRQ_STATUS, 32'h10);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) tb_error("o_irq still set after OP_DONE was cleared");
  reg_expect(REG_IRQ_STATUS, 32'h2);
  clear_error_flags();
  reg_expect(REG_IRQ_STATUS, 32'h0);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'hffff);
  reg_write(REG_IRQ_EN, 32'h0);

  // A flip to the bias the region has ends at once and clears START
  reg_write(REG_FLIP_CMD, 32'h8000_0004);
  commit();
  reg_expect(REG_FLIP_CMD, 32'h0000_0004);
  op_wait(op_cycles, 2000);
  reg_write(REG_IRQ_STATUS, 32'h10);

  // Counters: per-port hits and misses, CNT_EN and CNT_CLR
  reg_write(REG_CTRL, 32'h3);
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int index = 0; index <= port; index++) begin
      line = make_addr(5300 + 8 * port + index, 40 + port, index % 4);
      read_line(port, line, data);
      read_line(port, line, data);
    end
    read_line(port, make_addr(5300 + 8 * port, 40 + port, 0), data);
    write_line(port, make_addr(5300 + 8 * port, 40 + port, 0), value_pattern(5400 + port));
    write_line(port, make_addr(5390 + port, 50 + port, 3), value_pattern(5500 + port),
               random_strobe());
    hits[port]   = port + 3;
    misses[port] = port + 2;
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_expect(REG_HIT_P0 + 12'(4 * port), hits[port]);
    reg_expect(REG_MISS_P0 + 12'(4 * port), misses[port]);
  end
  check_model_counters();
  reg_write(REG_CTRL, 32'h0);
  read_line(0, make_addr(5300, 40, 0), data);
  read_line(1, make_addr(5600, 41, 0), data);
  reg_expect(REG_HIT_P0, hits[0]);
  reg_expect(REG_MISS_P0 + 12'd4, misses[1]);
  reg_write(REG_CTRL, 32'h1);

  // Squashes and retries counted against the model
  set_host_latency(20, 20, 10, 100, 5);
  host.retry_percent = 100;
  host.retry_data_percent = 100;
  line = make_addr(5700, 60, 2);
  early = read_req(0, 3, line);
  late = read_req(1, 3, line);
  while (requests_since(line_of(line), 0) < 3) @(posedge clk);
  host.retry_percent = 0;
  wait_txn(0, early);
  wait_txn(1, late);
  wait_quiet();
  check_model_counters();
  reg_read(REG_RETRY, value);
  if (value < 3) tb_error($sformatf("RETRY counted %0d after three GO-Retry", value));
  reg_read(REG_SQUASH, value);
  if (value == 0) tb_error("SQUASH counted nothing after squashed deliveries");
  reg_write(REG_CTRL, 32'h3);
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_expect(REG_HIT_P0 + 12'(4 * port), 32'h0);
    reg_expect(REG_MISS_P0 + 12'(4 * port), 32'h0);
  end
  reg_expect(REG_SQUASH, 32'h0);
  reg_expect(REG_RETRY, 32'h0);
  reg_expect(REG_CTRL, 32'h1);
endtask

// Hit throughput to other regions with and without a flip running

task automatic measure_flip_impact(bit to_device);
  int region;
  int window;
  longint beats_start;
  longint cycle_start;
  real base_rate;
  real flip_rate;
  longint flip_cycles;
  logic [31:0] status;
  bit busy_through;
  longint flip_end_cycle;
  string name;
  tb_line_t burst_data[$];
  tb_strb_t burst_strobe[$];
  start(800000);
  region = 12;
  window = 3000;
  name   = to_device ? "flip_impact_to_device" : "flip_impact_to_host";
  op_setup(4);
  set_host_latency(2, 4, 1, 50);
  u_dmem.min_latency = 4;
  u_dmem.max_latency = 12;

  // Dirty device-bias lines give the device-to-host walk work to do
  if (!to_device) begin
    set_region_bias(region, 1'b1);
    for (int beat = 0; beat < 16; beat++) begin
      burst_data.push_back(value_pattern(7000 + beat));
      burst_strobe.push_back('1);
    end
    for (int burst = 0; burst < 256; burst++) begin
      while (port_outstanding(burst % 4) >= 8) @(posedge clk);
      void'(write_burst_req(
          burst % 4, burst % 16, region_addr(region, 16 * burst), 15, burst_data, burst_strobe
      ));
    end
    wait_quiet();
  end

  // Preload 4,096 lines outside the window, four ways of every set
  for (int burst = 0; burst < 256; burst++) begin
    while (port_outstanding(burst % 4) >= 8) @(posedge clk);
    void'(read_req(burst % 4, burst % 16, tb_addr_t'(burst) * 16 * LINE_BYTES, 15));
  end
  wait_quiet();

  // Uniform random hits without and with the flip
  op_stream_stop = 1'b0;
  fork
    hit_stream(0, 4096);
    hit_stream(1, 4096);
    hit_stream(2, 4096);
    hit_stream(3, 4096);
    begin
      repeat (300) @(posedge clk);
      beats_start = beats_now();
      cycle_start = cycle;
      repeat (window) @(posedge clk);
      base_rate = real'(beats_now() - beats_start) / real'(cycle - cycle_start);
      flip_start(region, to_device);
      repeat (50) @(posedge clk);
      beats_start  = beats_now();
      cycle_start  = cycle;
      busy_through = 1'b1;
      for (int step = 0; step < window / 50; step++) begin
        repeat (50) @(posedge clk);
        reg_read(REG_STATUS, status);
        if (!status[STATUS_BUSY]) begin
          busy_through   = 1'b0;
          flip_end_cycle = cycle;
          break;
        end
      end
      flip_rate = real'(beats_now() - beats_start) / real'(cycle - cycle_start);
      $display("%s: %0d cycles measured during the flip%s", name, cycle - cycle_start, pick(
               busy_through, "", ", the flip ended first"));
      op_stream_stop = 1'b1;
    end
  join
  wait_quiet();
  op_wait(flip_cycles);
  if (!busy_through && cycle_start + 500 > flip_end_cycle) begin
    tb_error("the flip ended before 500 cycles of traffic could be measured beside it");
  end
  measure({name, "_base"}, base_rate, "lines/cycle", 2.6, 1'b0, 1'b1);
  measure({name, "_during"}, flip_rate, "lines/cycle", base_rate * 0.9, 1'b0, 1'b1);
  measure(name, 100.0 * (1.0 - flip_rate / base_rate), "% drop", 10.0, 1'b1, 1'b1);
  if (flip_cycles < 0) tb_error("the flip never ended");
endtask

// After a flip to device the host keeps no copy of the region. A host core read
// of a line after the walk had passed it is the host's own access during the
// flip, so the copy it took may stay.
task automatic expect_no_host_copy(int region, tb_addr_t pool[$]);
  int copies;
  tb_laddr_t line;
  longint since;
  longint passed;
  copies = 0;
  for (int index = 0; index < REGION_LINES; index++) begin
    line = region_line(region, index);
    if (host.host_has_copy(line)) begin
      since  = host.core_copy_since(line);
      passed = walk_passed(line, pool);
      if (since >= 0 && passed >= 0 && since > passed) continue;
      if (copies < 4) begin
        $display("%0d: host still holds line 0x%0h after the flip of region %0d", cycle, line,
                 region);
      end
      copies++;
    end
  end
  expect_count($sformatf("lines of region %0d the host holds after its flip to device", region),
               copies, 0);
endtask

// Random flips, range operations and mask changes under random traffic

task automatic test_reconfig_random();
  int regions[4];
  bit device[4];
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  int operations;
  int to_device_flips;
  longint op_cycles;
  start(1500000);
  if (!$value$plusargs("OPS=%d", operations)) operations = 10;
  regions = '{1, 2, 3, 4};
  device  = '{1'b1, 1'b1, 1'b0, 1'b0};
  op_setup(2 + int'(trand(3)));
  set_region_bias(regions[0], 1'b1);
  set_region_bias(regions[1], 1'b1);

  // Four-line blocks in the four window regions and outside the window, 18 per set
  for (int set = 0; set < 6; set++) begin
    for (int tag = 0; tag < 18; tag++) begin
      int block_owner;
      bit outside;
      outside = tag >= 12;
      block_owner = int'(trand(100));
      if (block_owner < 70) block_owner = block_owner % 4;
      else if (block_owner < 85 && outside) block_owner = 4;
      else block_owner = 5;
      for (int bank = 0; bank < 4; bank++) begin
        tb_addr_t address;
        if (outside) address = make_addr(16 + 3 * (tag - 12), 40 + 9 * set, bank);
        else address = region_addr(regions[tag%4], 1024 * (tag / 4) + 4 * (40 + 9 * set) + bank);
        pool.push_back(address);
        owner.push_back(block_owner);
        if (block_owner == 4) core_lines.push_back(line_of(address));
      end
    end
  end
  host.set_core_lines(core_lines);
  host.core_per_mille = 5 + int'(trand(20));
  host.gap_snoop_percent = int'(trand(20));
  host.retry_percent = int'(trand(6));
  host.shared_percent = int'(trand(30));
  set_host_latency(2, 6 + int'(trand(14)), int'(trand(6)), int'(trand(100)));
  set_backpressure(70 + int'(trand(31)));
  u_dmem.min_latency = 2;
  u_dmem.max_latency = 10 + int'(trand(40));
  $display("reconfig_random: %0d operations, %0d lines", operations, pool.size());

  // Run the ports while the operations go by
  traffic_stop = 1'b0;
  to_device_flips = 0;
  fork
    port_traffic(0, 1000000, pool, owner, 35, 20, 2, 12);
    port_traffic(1, 1000000, pool, owner, 35, 20, 2, 12);
    port_traffic(2, 1000000, pool, owner, 35, 20, 2, 12);
    port_traffic(3, 1000000, pool, owner, 35, 20, 2, 12);
    begin
      for (int step = 0; step < operations; step++) begin
        int roll;
        int pick;
        pick = -1;
        repeat (200 + trand(600)) @(posedge clk);
        roll = int'(trand(100));
        if (roll < 35) begin
          pick = int'(trand(4));
          if (!device[pick] && to_device_flips >= 1) begin
            pick = device[0] ? 0 : (device[1] ? 1 : -1);
          end
        end
        if (roll < 35 && pick >= 0) begin
          if (!device[pick]) to_device_flips++;
          flip_start(regions[pick], !device[pick]);
          device[pick] = !device[pick];
          op_wait(op_cycles, 600000);
          if (device[pick]) expect_no_host_copy(regions[pick], pool);
        end else if (roll < 75) begin
          int sizes[5];
          int log2_bytes;
          tb_addr_t base;
          sizes = '{6, 12, 16, 21, 29};
          log2_bytes = sizes[trand(5)];
          base = pool[trand(pool.size())];
          base = base & ~((tb_addr_t'(1) << log2_bytes) - 1);
          range_start(base, log2_bytes, tchance(50) ? OP_FLUSH_CODE : OP_INVAL_CODE);
          op_wait(op_cycles);
        end else begin
          reg_write(REG_PORT_PART, {16'd0, 4'(trand(8)), 4'(trand(8)), 4'(trand(8)), 4'(trand(8))});
          for (int part = 0; part < 8; part++) begin
            reg_write(REG_WAY_MASK0 + 12'(4 * part), {
                      16'd0, 16'(trand(32'hffff)) | (16'd1 << trand(16))});
          end
          commit();
          expect_error_flags(32'h0, "commit of new masks");
        end
        reg_write(REG_IRQ_STATUS, 32'h10);
      end
      traffic_stop = 1'b1;
    end
  join
  host.core_per_mille = 0;
  wait_quiet(200000);

  // Flush everything; every dirty line has then reached its home exactly once
  reg_write(REG_PORT_PART, 32'h0);
  for (int part = 0; part < 8; part++) reg_write(REG_WAY_MASK0 + 12'(4 * part), 32'hffff);
  commit();
  range_start('0, 52, OP_FLUSH_CODE);
  op_wait(op_cycles);
  wait_quiet();
  ref_model.check_end(1'b1);
  ref_sync();
  check_model_counters();

  // Read every line back
  set_backpressure(100);
  foreach (pool[index]) void'(read_req(index % 4, 0, pool[index]));
  wait_quiet();
endtask

// Requests into a device-to-host flip, each waiting only for its own line

localparam int FLIP_WAIT_BOUND = 2000;
localparam int FLIP_END_BOUND = 20000;
localparam int FLIP_REQ_REGION = 14;
localparam int FLIP_SLOW_SET = 250;
localparam int FLIP_SLOW_BANK = 1;
localparam int FLIP_SLOW_DIRTY = 12;
localparam int FLIP_SLOW_WRITE = 250;

// Lookups this long after the COMMIT write may still see the old state
localparam int FLIP_SETTLE = 300;

longint flip_dm_aw_cycle[tb_laddr_t];
longint flip_wait_max;

always @(posedge clk) begin
  if (rst_n && dm_awvalid && dm_awready && !flip_dm_aw_cycle.exists(line_of(dm_awaddr))) begin
    flip_dm_aw_cycle[line_of(dm_awaddr)] = cycle;
  end
end

// Line of the flipping region in a set and bank; the region has 32 of each
function automatic tb_addr_t flip_line(int set, int bank, int slot);
  return region_addr(FLIP_REQ_REGION, 1024 * slot + 4 * set + bank);
endfunction

// First host request for a line from a cycle on, or -1
function automatic longint request_cycle_from(tb_laddr_t line, longint from);
  foreach (host.request_log[index]) begin
    if (host.request_log[index].line == line && host.request_log[index].cycle >= from) begin
      return host.request_log[index].cycle;
    end
  end
  return -1;
endfunction

// Last successful device-memory write response of a line, or -1
function automatic longint dm_write_done_cycle(tb_laddr_t line);
  longint found;
  found = -1;
  foreach (u_dmem.log_q[index]) begin
    if (u_dmem.log_q[index].line == line && u_dmem.log_q[index].write &&
        !u_dmem.log_q[index].error) begin
      found = u_dmem.log_q[index].cycle;
    end
  end
  return found;
endfunction

// A device-bias region with a set whose walk is slow: dirty lines in its
// first slots and clean lines after them
task automatic flip_req_setup(int dirty, int clean);
  tb_line_t data;
  op_setup(1);
  set_region_bias(FLIP_REQ_REGION, 1'b1);
  set_host_latency(2, 8, 2, 50);
  u_dmem.min_latency = 4;
  u_dmem.max_latency = 12;
  flip_dm_aw_cycle.delete();
  flip_wait_max = 0;
  for (int slot = 0; slot < dirty; slot++) begin
    write_line(slot % 4, flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, slot), value_pattern(8000 + slot
               ));
  end
  for (int slot = dirty; slot < dirty + clean; slot++) begin
    read_line(slot % 4, flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, slot), data);
  end
  wait_quiet();
endtask

// Wait for a request into the flip and check how long it waited, from AR or
// AW acceptance to its first R beat or its B
task automatic flip_txn_wait(string name, int port, int handle, tb_addr_t address, bit write,
                             output longint waited);
  longint accepted;
  longint finished;
  longint request;
  while (txn_ar_cycle(port, handle) < 0) @(posedge clk);
  accepted = txn_ar_cycle(port, handle);
  finished = -1;
  while (finished < 0 && cycle - accepted <= longint'(FLIP_WAIT_BOUND)) begin
    @(posedge clk);
    finished = write ? txn_done_cycle(port, handle) : txn_first_rvalid(port, handle);
  end
  waited  = finished < 0 ? cycle - accepted : finished - accepted;
  request = request_cycle_from(line_of(address), accepted);
  if (waited > flip_wait_max) flip_wait_max = waited;
  $display("%0d: %s: %s of line 0x%0h waited %0d cycles from %s, host request %s", cycle, name,
           pick(write, "write", "read"), line_of(address), waited, pick(write, "AW to B", "AR to R"
           ), request < 0 ? "none" : $sformatf("after %0d cycles", request - accepted));
  if (finished < 0 || waited > longint'(FLIP_WAIT_BOUND)) begin
    tb_error($sformatf(
             "%s: %s of line 0x%0h of the flipping region not answered within %0d cycles",
             name,
             pick(
                 write, "write", "read"
             ),
             line_of(
                 address
             ),
             FLIP_WAIT_BOUND
             ));
  end
endtask

// The line was flushed to device memory before its host request, exactly once
task automatic expect_flushed_first(string name, tb_addr_t address, int dm_index, longint accepted);
  longint written;
  longint request;
  written = dm_write_done_cycle(line_of(address));
  request = request_cycle_from(line_of(address), accepted);
  expect_count($sformatf("%s: device-memory writes of line 0x%0h", name, line_of(address)),
               dm_since(line_of(address), dm_index, 1'b1), 1);
  if (request < 0)
    tb_error($sformatf("%s: no host request for line 0x%0h", name, line_of(address)));
  else if (written < 0 || written > request) begin
    tb_error($sformatf(
             "%s: host request for line 0x%0h at %0d before its write response at %0d",
             name,
             line_of(
                 address
             ),
             request,
             written
             ));
  end
endtask

// End the flip and read every line back through the model
task automatic flip_req_finish(string name, tb_addr_t lines[$]);
  longint flip_cycles;
  op_wait(flip_cycles);
  wait_quiet();
  foreach (lines[index]) begin
    expect_line(index % 4, lines[index], sb_value(line_of(lines[index])), {name, " after the flip"
                });
  end
  measure({name, "_wait"}, real'(flip_wait_max), "cycles", real'(FLIP_WAIT_BOUND), 1'b1, 1'b1);
  wait_quiet();
endtask

task automatic test_flip_req_absent();
  tb_addr_t read_address;
  tb_addr_t write_address;
  tb_addr_t other_address;
  tb_addr_t lines[$];
  int handles[3];
  int dm_index;
  int request_index;
  longint waited;
  start(300000);
  flip_req_setup(FLIP_SLOW_DIRTY, 2);
  read_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 20);
  write_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 21);
  other_address = flip_line(FLIP_SLOW_SET - 1, FLIP_SLOW_BANK, 0);
  u_dmem.min_latency = FLIP_SLOW_WRITE;
  u_dmem.max_latency = FLIP_SLOW_WRITE;

  // Lines the bank does not hold, one of them in the slow set
  dm_index = u_dmem.log_q.size();
  request_index = host.request_log.size();
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (FLIP_SETTLE) @(posedge clk);
  handles[0] = read_req(0, 1, read_address);
  handles[1] = write_req(1, 2, write_address, value_pattern(8100));
  handles[2] = read_req(2, 3, other_address);
  flip_txn_wait("flip_req_absent", 0, handles[0], read_address, 1'b0, waited);
  flip_txn_wait("flip_req_absent", 1, handles[1], write_address, 1'b1, waited);
  flip_txn_wait("flip_req_absent", 2, handles[2], other_address, 1'b0, waited);

  // Each went to the host once, and never to device memory
  lines = '{read_address, write_address, other_address};
  foreach (lines[index]) begin
    expect_count("host requests of an absent line", requests_since(
                 line_of(lines[index]), request_index), 1);
    expect_count("device-memory transfers of an absent line", dm_since(
                 line_of(lines[index]), dm_index, 1'b0) + dm_since(
                 line_of(lines[index]), dm_index, 1'b1), 0);
  end
  flip_req_finish("flip_req_absent", lines);
endtask

task automatic test_flip_req_clean();
  tb_addr_t clean_address;
  tb_addr_t lines[$];
  int handle;
  int dm_index;
  int request_index;
  longint waited;
  start(300000);
  flip_req_setup(FLIP_SLOW_DIRTY, 2);
  clean_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY + 1);
  u_dmem.min_latency = FLIP_SLOW_WRITE;
  u_dmem.max_latency = FLIP_SLOW_WRITE;

  // A clean E copy is invalidated by its flush and fetched from the host
  dm_index = u_dmem.log_q.size();
  request_index = host.request_log.size();
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (FLIP_SETTLE) @(posedge clk);
  handle = read_req(0, 1, clean_address);
  flip_txn_wait("flip_req_clean", 0, handle, clean_address, 1'b0, waited);
  wait_txn(0, handle);
  if (txn_data(0, handle) !== device_mem_read(line_of(clean_address))) begin
    tb_error("flip_req_clean: the clean line did not read its device-memory value");
  end
  expect_count("host requests of the clean line", requests_since(
               line_of(clean_address), request_index), 1);
  expect_count("device-memory writes of the clean line", dm_since(
               line_of(clean_address), dm_index, 1'b1), 0);

  // A write to the other clean line takes ownership from the host
  handle = write_req(
      1,
      2,
      flip_line(
          FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY
      ),
      value_pattern(
          8200
      ),
      random_strobe()
  );
  flip_txn_wait("flip_req_clean", 1, handle, flip_line(
                FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY), 1'b1, waited);
  lines = '{clean_address, flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY)};
  flip_req_finish("flip_req_clean", lines);
endtask

task automatic test_flip_req_dirty();
  tb_addr_t read_address;
  tb_addr_t write_address;
  tb_addr_t lines[$];
  int handles[2];
  int dm_index;
  longint waited;
  start(300000);
  flip_req_setup(FLIP_SLOW_DIRTY, 2);
  read_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY - 1);
  write_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY - 2);
  u_dmem.min_latency = FLIP_SLOW_WRITE;
  u_dmem.max_latency = FLIP_SLOW_WRITE;

  // Dirty copies are written back before their lines go to the host
  dm_index = u_dmem.log_q.size();
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (FLIP_SETTLE) @(posedge clk);
  handles[0] = read_req(0, 1, read_address);
  handles[1] = write_req(1, 2, write_address, value_pattern(8300), random_strobe());
  flip_txn_wait("flip_req_dirty", 0, handles[0], read_address, 1'b0, waited);
  flip_txn_wait("flip_req_dirty", 1, handles[1], write_address, 1'b1, waited);
  wait_txn(0, handles[0]);
  if (txn_data(0, handles[0]) !== value_pattern(8000 + FLIP_SLOW_DIRTY - 1)) begin
    tb_error("flip_req_dirty: the dirty line did not read its written value");
  end
  expect_flushed_first("flip_req_dirty", read_address, dm_index, txn_ar_cycle(0, handles[0]));
  expect_flushed_first("flip_req_dirty", write_address, dm_index, txn_ar_cycle(1, handles[1]));
  lines = '{read_address, write_address};
  flip_req_finish("flip_req_dirty", lines);
endtask

// Way 15 of the slow set belongs to partition 1 alone, so a miss of port 3
// there takes that way's line as its victim
task automatic flip_victim_partitions();
  set_part(3, 1);
  reg_write(REG_WAY_MASK0, 32'h0000_7fff);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_8000);
  commit();
endtask

task automatic test_flip_req_victim();
  tb_addr_t victim;
  tb_addr_t intruder;
  tb_addr_t lines[$];
  int handles[2];
  int dm_index;
  longint waited;
  longint victim_aw;
  start(300000);
  flip_req_setup(0, 0);
  flip_victim_partitions();
  victim   = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 24);
  intruder = make_addr(900, FLIP_SLOW_SET, FLIP_SLOW_BANK);
  write_line(3, victim, value_pattern(8400), random_strobe());
  for (int slot = 0; slot < FLIP_SLOW_DIRTY; slot++) begin
    write_line(slot % 3, flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, slot), value_pattern(8000 + slot
               ));
  end
  wait_quiet();
  u_dmem.min_latency = FLIP_SLOW_WRITE;
  u_dmem.max_latency = FLIP_SLOW_WRITE;

  // The intruder's miss evicts the dirty victim just before the victim's own request
  dm_index = u_dmem.log_q.size();
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (20) @(posedge clk);
  handles[0] = read_req(3, 1, intruder);
  while (!flip_dm_aw_cycle.exists(
      line_of(victim)
  ) && txn_ar_cycle(
      3, handles[0]
  ) < 0) begin
    @(posedge clk);
  end
  @(posedge clk);
  handles[1] = read_req(0, 2, victim);
  flip_txn_wait("flip_req_victim", 0, handles[1], victim, 1'b0, waited);
  wait_txn(3, handles[0]);
  wait_txn(0, handles[1]);
  victim_aw = flip_dm_aw_cycle.exists(line_of(victim)) ? flip_dm_aw_cycle[line_of(victim)] : -1;
  $display("flip_req_victim: intruder AR at %0d, victim write presented at %0d, victim AR at %0d",
           txn_ar_cycle(3, handles[0]), victim_aw, txn_ar_cycle(0, handles[1]));
  if (victim_aw < 0 || victim_aw > txn_ar_cycle(0, handles[1]) + 40) begin
    tb_error("flip_req_victim: the victim did not leave with the intruder's miss");
  end
  if (txn_data(0, handles[1]) !== sb_value(line_of(victim))) begin
    tb_error("flip_req_victim: the victim did not read its written value");
  end
  expect_flushed_first("flip_req_victim", victim, dm_index, txn_ar_cycle(0, handles[1]));
  lines = '{victim, intruder};
  flip_req_finish("flip_req_victim", lines);
  set_part(3, 0);
  reg_write(REG_WAY_MASK0, 32'h0000_ffff);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_ffff);
  commit();
endtask

task automatic test_flip_req_dm_fill();
  tb_addr_t filled;
  tb_addr_t lines[$];
  int handles[2];
  int request_index;
  int dm_index;
  longint waited;
  longint fill_cycle;
  longint request;
  start(300000);
  flip_req_setup(FLIP_SLOW_DIRTY, 0);
  filled = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 25);
  u_dmem.min_latency = 2 * FLIP_SLOW_WRITE;
  u_dmem.max_latency = 2 * FLIP_SLOW_WRITE;

  // A device-memory fill outstanding at the commit, and a request behind it
  dm_index = u_dmem.log_q.size();
  request_index = host.request_log.size();
  handles[0] = read_req(0, 1, filled);
  repeat (20) @(posedge clk);
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (FLIP_SETTLE) @(posedge clk);
  if (txn_done(0, handles[0])) tb_error("flip_req_dm_fill: the fill returned before the request");
  handles[1] = read_req(1, 2, filled);
  flip_txn_wait("flip_req_dm_fill", 1, handles[1], filled, 1'b0, waited);
  wait_txn(0, handles[0]);
  wait_txn(1, handles[1]);

  // The request waited for the fill and then went to the host
  fill_cycle = -1;
  for (int index = dm_index; index < u_dmem.log_q.size(); index++) begin
    if (u_dmem.log_q[index].line == line_of(filled) && !u_dmem.log_q[index].write) begin
      fill_cycle = u_dmem.log_q[index].cycle;
    end
  end
  request = request_cycle_from(line_of(filled), txn_ar_cycle(1, handles[1]));
  $display("flip_req_dm_fill: fill returned at %0d, host request at %0d", fill_cycle, request);
  expect_count("device-memory reads of the filled line", dm_since(line_of(filled), dm_index, 1'b0),
               1);
  expect_count("host requests of the filled line", requests_since(line_of(filled), request_index),
               1);
  if (request < 0 || request < fill_cycle) begin
    tb_error("flip_req_dm_fill: the host request did not wait for the device-memory fill");
  end
  lines = '{filled};
  flip_req_finish("flip_req_dm_fill", lines);
endtask

task automatic test_flip_req_wbb();
  tb_addr_t held;
  tb_addr_t intruder;
  tb_addr_t lines[$];
  int handles[2];
  int dm_index;
  longint waited;
  start(300000);
  flip_req_setup(FLIP_SLOW_DIRTY, 0);
  flip_victim_partitions();
  held = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 26);
  intruder = make_addr(901, FLIP_SLOW_SET, FLIP_SLOW_BANK);
  write_line(3, held, value_pattern(8500));
  wait_quiet();
  u_dmem.min_latency = 3 * FLIP_SLOW_WRITE;
  u_dmem.max_latency = 3 * FLIP_SLOW_WRITE;

  // The line leaves as a victim before the commit and stays in the writeback buffer
  dm_index = u_dmem.log_q.size();
  handles[0] = read_req(3, 1, intruder);
  while (!flip_dm_aw_cycle.exists(line_of(held))) @(posedge clk);
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (FLIP_SETTLE) @(posedge clk);
  if (dm_since(line_of(held), dm_index, 1'b1) != 0) begin
    tb_error("flip_req_wbb: the write-back finished before the request");
  end
  handles[1] = read_req(0, 2, held);
  flip_txn_wait("flip_req_wbb", 0, handles[1], held, 1'b0, waited);
  wait_txn(0, handles[1]);
  if (txn_data(0, handles[1]) !== value_pattern(8500)) begin
    tb_error("flip_req_wbb: the line did not read its written value");
  end
  expect_flushed_first("flip_req_wbb", held, dm_index, txn_ar_cycle(0, handles[1]));
  lines = '{held, intruder};
  flip_req_finish("flip_req_wbb", lines);
  set_part(3, 0);
  reg_write(REG_WAY_MASK0, 32'h0000_ffff);
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_ffff);
  commit();
endtask

task automatic test_flip_hostbias_walked();
  tb_addr_t shared_address;
  tb_addr_t owned_address;
  tb_addr_t lines[$];
  int handles[2];
  int evict_index;
  int dm_index;
  int request_index;
  longint waited;
  longint filled;
  longint last_walk_write;
  longint flip_cycles;
  start(300000);
  flip_req_setup(FLIP_SLOW_DIRTY, 0);
  shared_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 27);
  owned_address = flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 28);
  u_dmem.min_latency = FLIP_SLOW_WRITE;
  u_dmem.max_latency = FLIP_SLOW_WRITE;

  // Fill a clean and a dirty host-bias line in the slow set while its walk runs
  dm_index = u_dmem.log_q.size();
  evict_index = host.evict_log.size();
  flip_start(FLIP_REQ_REGION, 1'b0);
  repeat (FLIP_SETTLE) @(posedge clk);
  handles[0] = read_req(0, 1, shared_address);
  handles[1] = write_req(1, 2, owned_address, value_pattern(8600));
  flip_txn_wait("flip_hostbias_walked", 0, handles[0], shared_address, 1'b0, waited);
  flip_txn_wait("flip_hostbias_walked", 1, handles[1], owned_address, 1'b1, waited);
  wait_txn(0, handles[0]);
  wait_txn(1, handles[1]);
  filled = txn_done_cycle(1, handles[1]);

  // The walk of the set was still writing lines back after both fills
  op_wait(flip_cycles);
  wait_quiet();
  last_walk_write = -1;
  for (int slot = 0; slot < FLIP_SLOW_DIRTY; slot++) begin
    tb_laddr_t line;
    line = line_of(flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, slot));
    if (flip_dm_aw_cycle.exists(line) && flip_dm_aw_cycle[line] > last_walk_write) begin
      last_walk_write = flip_dm_aw_cycle[line];
    end
  end
  $display(
      "flip_hostbias_walked: host-bias lines filled by %0d, last write-back of the set presented at %0d",
      filled, last_walk_write);
  if (last_walk_write < filled) begin
    tb_error("flip_hostbias_walked: the walk had passed the set before the host-bias fills");
  end

  // Both lines stayed cached, with no message and no device-memory write
  foreach (handles[index]) begin
    tb_addr_t address;
    address = index == 0 ? shared_address : owned_address;
    expect_count("evicts of a host-bias line during the flip", evicts_since(
                 line_of(address), evict_index), 0);
    expect_count("device-memory writes of a host-bias line", dm_since(
                 line_of(address), dm_index, 1'b1), 0);
  end
  request_index = host.request_log.size();
  expect_line(2, shared_address, sb_value(line_of(shared_address)), "clean host-bias line");
  expect_line(3, owned_address, value_pattern(8600), "dirty host-bias line");
  expect_count("host requests for the host-bias lines after the flip",
               host.request_log.size() - request_index, 0);

  // The dirty one leaves as any host-bias line does
  evict_index = host.evict_log.size();
  range_start(owned_address, 6, OP_FLUSH_CODE);
  op_wait(flip_cycles);
  wait_quiet();
  expect_count("DirtyEvicts of the dirty host-bias line", evicts_since(
               line_of(owned_address), evict_index, int'(EV_DIRTY)), 1);
  lines = '{shared_address, owned_address};
  foreach (lines[index]) begin
    expect_line(index % 4, lines[index], sb_value(line_of(lines[index])), "line after the flush");
  end
  measure("flip_hostbias_walked_wait", real'(flip_wait_max), "cycles", real'(FLIP_WAIT_BOUND), 1'b1,
          1'b1);
endtask

// Requests in the snapshot and drain phases and on every cycle around the end
// of the flip

int flip_stream_handles[NUM_PORTS][$];
bit flip_stream_write[NUM_PORTS][$];
tb_addr_t flip_stream_address[NUM_PORTS][$];
int flip_stream_fresh;
bit flip_presented[longint];
bit flip_stream_on;

// Note the cycles in which some port presents a request
always @(posedge clk) begin
  if (rst_n && flip_stream_on && (axi_arvalid != '0 || axi_awvalid != '0)) begin
    flip_presented[cycle] = 1'b1;
  end
end

// Keep the port busy with requests into the region, one new line in four
task automatic flip_stream(int port);
  int index;
  index = 0;
  while (!op_stream_stop) begin
    tb_addr_t address;
    bit write;
    if (port_outstanding(port) >= 256) begin
      @(posedge clk);
      continue;
    end
    if (trand(4) == 0) begin
      address = region_addr(FLIP_REQ_REGION, 16384 + 4 * flip_stream_fresh + port);
      flip_stream_fresh++;
    end else begin
      address = flip_line(trand(64), port, 29 + trand(2));
    end
    write = tchance(30);
    flip_stream_address[port].push_back(address);
    flip_stream_write[port].push_back(write);
    if (write) begin
      flip_stream_handles[port].push_back(
          write_req(
          port, 16 + index % 16, address, value_pattern(trand(32'hffff_ffff)), random_strobe()));
    end else begin
      flip_stream_handles[port].push_back(read_req(port, 16 + index % 16, address));
    end
    index++;
    @(posedge clk);
  end
endtask

task automatic test_flip_req_phases();
  tb_addr_t pending[$];
  tb_addr_t snapshot_lines[$];
  tb_addr_t drain_lines[$];
  tb_addr_t lines[$];
  int pending_handles[$];
  int handles[$];
  int dirty_total;
  int written;
  longint waited;
  longint end_seen;
  longint stream_start;
  logic [31:0] status;
  int around;
  longint around_max;
  bit accepted_in[longint];
  int idle_cycles;
  int refused_cycles;
  start(400000);
  flip_req_setup(FLIP_SLOW_DIRTY, 2);
  for (int set = 0; set < 8; set++) begin
    write_line(set % 4, flip_line(16 * set, set % 4, 3), value_pattern(8700 + set));
  end
  dirty_total = FLIP_SLOW_DIRTY + 8;
  wait_quiet();
  u_dmem.min_latency = FLIP_SLOW_WRITE;
  u_dmem.max_latency = FLIP_SLOW_WRITE;

  // Snapshot phase: device-memory fills outstanding at the commit, requests behind them
  for (int index = 0; index < 4; index++) begin
    pending.push_back(flip_line(100 + index, index, 5));
    pending_handles.push_back(read_req(index, 1, pending[index]));
  end
  repeat (20) @(posedge clk);
  flip_start(FLIP_REQ_REGION, 1'b0);
  snapshot_lines = '{
      pending[0],
      pending[1],
      flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 0),
      flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, FLIP_SLOW_DIRTY),
      flip_line(120, 2, 6)
  };
  foreach (snapshot_lines[index]) begin
    handles.push_back(read_req(index % 4, 2, snapshot_lines[index]));
  end
  foreach (snapshot_lines[index]) begin
    flip_txn_wait("flip_req_phases snapshot", index % 4, handles[index], snapshot_lines[index],
                  1'b0, waited);
  end
  foreach (pending_handles[index]) wait_txn(index, pending_handles[index]);

  // Drain phase: every dirty line has been presented and a write is still in flight
  written = 0;
  while (written < dirty_total && cycle < 400000) begin
    written = 0;
    for (int slot = 0; slot < FLIP_SLOW_DIRTY; slot++) begin
      if (flip_dm_aw_cycle.exists(line_of(flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, slot))))
        written++;
    end
    for (int set = 0; set < 8; set++) begin
      if (flip_dm_aw_cycle.exists(line_of(flip_line(16 * set, set % 4, 3)))) written++;
    end
    @(posedge clk);
  end
  $display("%0d: flip_req_phases: every dirty line presented to device memory", cycle);
  drain_lines = '{
      flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 1),
      flip_line(130, 3, 7),
      flip_line(FLIP_SLOW_SET, FLIP_SLOW_BANK, 2)
  };
  handles.delete();
  foreach (drain_lines[index]) begin
    handles.push_back(read_req((index + 1) % 4, 3, drain_lines[index]));
  end
  foreach (drain_lines[index]) begin
    flip_txn_wait("flip_req_phases drain", (index + 1) % 4, handles[index], drain_lines[index],
                  1'b0, waited);
  end

  // Around the end: a request accepted on every cycle until well after BUSY reads 0
  flip_presented.delete();
  flip_stream_on = 1'b1;
  op_stream_stop = 1'b0;
  flip_stream_fresh = 0;
  stream_start = cycle;
  end_seen = -1;
  fork
    flip_stream(0);
    flip_stream(1);
    flip_stream(2);
    flip_stream(3);
    begin
      while (end_seen < 0 && cycle - stream_start < longint'(FLIP_END_BOUND)) begin
        reg_read(REG_STATUS, status);
        if (!status[STATUS_BUSY]) end_seen = cycle;
      end
      if (end_seen < 0) begin
        tb_error(
            $sformatf(
            "flip_req_phases: flip still busy %0d cycles into the request stream", FLIP_END_BOUND));
      end
      repeat (300) @(posedge clk);
      op_stream_stop = 1'b1;
      flip_stream_on = 1'b0;
    end
  join
  $display("%0d: flip_req_phases: flip ended by %0d, %0d cycles into the stream", cycle, end_seen,
           end_seen - stream_start);
  wait_quiet(100000);

  // Every request of the stream was answered within the bound
  around = 0;
  around_max = 0;
  accepted_in.delete();
  foreach (flip_stream_handles[port, index]) begin
    int handle;
    longint accepted;
    longint finished;
    handle = flip_stream_handles[port][index];
    accepted = txn_ar_cycle(port, handle);
    finished = flip_stream_write[port][index] ? txn_done_cycle(port, handle) :
        txn_first_rvalid(port, handle);
    if (accepted < 0 || finished < 0) begin
      tb_error($sformatf(
               "flip_req_phases: request to line 0x%0h never answered",
               line_of(
                   flip_stream_address[port][index]
               )
               ));
      continue;
    end
    if (finished - accepted > flip_wait_max) flip_wait_max = finished - accepted;
    accepted_in[accepted] = 1'b1;
    if (end_seen >= 0 && accepted >= end_seen - 60 && accepted <= end_seen + 60) begin
      around++;
      if (finished - accepted > around_max) around_max = finished - accepted;
    end
  end
  $display("flip_req_phases: %0d requests accepted within 60 cycles of the end, longest wait %0d",
           around, around_max);
  // BUSY reads 0 a few cycles after the end, so look back from the read
  idle_cycles = 0;
  refused_cycles = 0;
  for (longint at = end_seen - 60; at <= end_seen + 20; at++) begin
    if (!flip_presented.exists(at)) idle_cycles++;
    else if (!accepted_in.exists(at)) refused_cycles++;
  end
  $display(
      "flip_req_phases: %0d of the 81 cycles around the end presented no request, %0d accepted none",
      idle_cycles, refused_cycles);
  if (end_seen >= 0 && idle_cycles > 0) begin
    tb_error(
        "flip_req_phases: the stream left cycles around the end of the flip without a request");
  end
  lines = '{pending[2], pending[3]};
  foreach (snapshot_lines[index]) lines.push_back(snapshot_lines[index]);
  foreach (drain_lines[index]) lines.push_back(drain_lines[index]);
  flip_req_finish("flip_req_phases", lines);
endtask

// A commit right after a flip that ran with traffic into its region

task automatic flip_region_load(int port);
  int index;
  index = 0;
  while (!op_stream_stop) begin
    while (port_outstanding(port) >= 8 && !op_stream_stop) @(posedge clk);
    if (op_stream_stop) break;
    if (trand(4) == 0) begin
      void'(read_req(port, 40 + index % 8, region_addr(FLIP_REQ_REGION, 20000 + 4 * index + port)));
    end else if (tchance(30)) begin
      void'(write_req(
          port,
          48 + index % 8,
          flip_line(
              trand(256), port, 30
          ),
          value_pattern(
              trand(32'hffff_ffff)
          ),
          random_strobe()
      ));
    end else begin
      void'(read_req(port, 56 + index % 8, flip_line(trand(256), trand(4), 31)));
    end
    index++;
    repeat (trand(6)) @(posedge clk);
  end
endtask

task automatic test_flip_commit_after_traffic();
  logic [31:0] status;
  logic [31:0] flags;
  longint flip_start_cycle;
  longint end_seen;
  longint flip_cycles;
  start(400000);
  flip_req_setup(FLIP_SLOW_DIRTY, 2);
  for (int index = 0; index < 64; index++) begin
    write_line(index % 4, flip_line(4 * index, index % 4, 8), value_pattern(8800 + index));
  end
  wait_quiet();
  set_host_latency(20, 60, 8, 50);
  u_dmem.min_latency = 20;
  u_dmem.max_latency = 60;

  // Traffic into the region through the whole flip; commit as soon as it ends
  op_stream_stop = 1'b0;
  end_seen = -1;
  fork
    flip_region_load(0);
    flip_region_load(1);
    flip_region_load(2);
    flip_region_load(3);
    begin
      repeat (200) @(posedge clk);
      flip_start(FLIP_REQ_REGION, 1'b0);
      flip_start_cycle = cycle;
      while (end_seen < 0 && cycle - flip_start_cycle < longint'(FLIP_END_BOUND)) begin
        reg_read(REG_STATUS, status);
        if (!status[STATUS_BUSY]) end_seen = cycle;
        else repeat (8) @(posedge clk);
      end
      if (end_seen >= 0) begin
        reg_write(REG_WAY_MASK0 + 12'd8, 32'h0000_0f0f);
        commit();
        reg_read(REG_ERR_STATUS, flags);
        $display("%0d: flip_commit_after_traffic: flip ended after %0d cycles, commit %s", cycle,
                 end_seen - flip_start_cycle, pick(flags[ERR_REFUSED], "refused", "accepted"));
        if (flags[ERR_REFUSED]) tb_error("commit right after the flip was refused");
        reg_expect(REG_WAY_MASK0 + 12'd8, 32'h0000_0f0f);
        repeat (500) @(posedge clk);
      end else begin
        tb_error($sformatf(
                 "flip_commit_after_traffic: flip still busy after %0d cycles of traffic into its region",
                 FLIP_END_BOUND
                 ));
      end
      op_stream_stop = 1'b1;
    end
  join
  wait_quiet(100000);
  if (end_seen < 0) begin
    op_wait(flip_cycles);
    clear_error_flags();
  end
  reg_write(REG_WAY_MASK0 + 12'd8, 32'h0000_ffff);
  commit();
  expect_error_flags(32'h0, "the commit after the flip");
  for (int index = 0; index < 64; index++) begin
    expect_line(index % 4, flip_line(4 * index, index % 4, 8), sb_value(
                line_of(flip_line(4 * index, index % 4, 8))), "dirty line after the flip");
  end
  wait_quiet();
endtask

// Range operations under traffic, included in rdc_tb

// Cycles from the range commit to STATUS.BUSY clear under the traffic below.
// The walk of a bank needs one op for each of its 256 sets and one for each of
// the at most 16 lines that its one busy set holds at the commit, 272 ops at
// the specified worst rate of one walk op in 36 cycles (9,792 cycles). A line
// op waits for a writeback entry while the 16 entries ahead of it leave on an
// evict lane ready in 30 % of cycles (about 53 cycles each, 850 for 16), and
// the drains before and after the walk add about 100 cycles. The bound is
// about twice that sum and holds however long the traffic runs.
localparam int RANGE_TRAFFIC_BOUND = 20000;
localparam int RANGE_TRAFFIC_COMMIT = 1500;
localparam int RANGE_TRAFFIC_LENGTH = RANGE_TRAFFIC_COMMIT + 2 * RANGE_TRAFFIC_BOUND;
localparam int RANGE_TRAFFIC_TAGS = 24;
localparam int RANGE_TRAFFIC_OUTSTANDING = 8;
localparam int RANGE_TRAFFIC_IDS = 4;

// One port: a single-line request in half of the cycles, 60 % reads of any
// line and 40 % writes of the port's own lines, full or partial
task automatic range_traffic_port(int port, tb_addr_t pool[$], int write_percent);
  int index;
  int id;
  tb_strb_t strobe;
  while (!traffic_stop) begin
    @(posedge clk);
    if (port_outstanding(port) >= RANGE_TRAFFIC_OUTSTANDING || !tchance(50)) continue;
    id = int'(trand(RANGE_TRAFFIC_IDS));
    if (tchance(write_percent)) begin
      index  = 4 * int'(trand(pool.size() / 4)) + port;
      strobe = tchance(50) ? '1 : random_strobe();
      void'(write_req(port, id, pool[index], value_pattern(trand(32'hffff_ffff)), strobe));
    end else begin
      void'(read_req(port, id, pool[trand(pool.size())]));
    end
  end
endtask

// Poll STATUS until BUSY clears, then expect OP_DONE; returns -1 past the limit
task automatic range_traffic_wait(string what, string since, longint from, int limit,
                                  output longint ended);
  logic [31:0] status;
  logic [31:0] irq_status;
  ended = -1;
  while (cycle - from < longint'(limit)) begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_BUSY]) begin
      ended = cycle - from;
      break;
    end
    repeat (16) @(posedge clk);
  end
  reg_read(REG_IRQ_STATUS, irq_status);
  if (ended < 0) begin
    $display("%0d: %s: STATUS 0x%0h, IRQ_STATUS 0x%0h %0d cycles after %s", cycle, what, status,
             irq_status, limit, since);
    return;
  end
  if (!irq_status[IRQ_OP_DONE]) begin
    tb_error($sformatf("%s: STATUS.BUSY clear but IRQ_STATUS.OP_DONE clear", what));
  end
  $display("%0d: %s: operation ended %0d cycles after %s", cycle, what, ended, since);
endtask

// Commit a range command with no operation; it must be taken and end at once
task automatic range_traffic_later_commit();
  logic [31:0] flags;
  logic [31:0] value;
  reg_write(REG_IRQ_STATUS, 32'h10);
  reg_write(REG_RANGE_CMD, {1'b1, 21'd0, 2'd0, 2'd0, 6'd52});
  commit();
  reg_read(REG_ERR_STATUS, flags);
  if (flags[ERR_REFUSED]) begin
    tb_error("a later commit under traffic was refused");
    reg_write(REG_ERR_STATUS, 32'h2);
    reg_write(REG_RANGE_CMD, 32'd0);
    return;
  end
  reg_read(REG_STATUS, value);
  if (value[STATUS_BUSY]) tb_error("STATUS.BUSY set two accesses after a commit with no operation");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_OP_DONE]) tb_error("IRQ_STATUS.OP_DONE clear after a commit with no operation");
  $display("%0d: later commit taken", cycle);
endtask

// Range flush or invalidate of the whole space while every set in use keeps
// missing and evicting lines of the range. The write share is 40 %, and a
// flush is also run with 80 %, so that the sets keep dirty lines of the range.
task automatic test_range_traffic(bit invalidate, int write_percent = 40);
  tb_addr_t pool[$];
  longint traffic_start;
  longint commit_cycle;
  longint stop_cycle;
  longint ended;
  string what;
  what = invalidate ? "range invalidate" : "range flush";
  what = $sformatf("%s under traffic with %0d %% writes", what, write_percent);
  start(longint'(RANGE_TRAFFIC_LENGTH) + 60000);

  // Build 24 tags in each of four sets, one set per bank
  for (int bank = 0; bank < 4; bank++) begin
    for (int tag = 0; tag < RANGE_TRAFFIC_TAGS; tag++) begin
      pool.push_back(make_addr(40 + tag, 37 * bank, bank));
    end
  end

  // Answer in 4 to 30 cycles, with no snoop and a slow evict lane
  set_host_latency(8, 26, 4, 50);
  host.ev_ready_percent = 30;
  $display("%s: %0d lines, commit at cycle %0d, traffic for %0d cycles, bound %0d cycles", what,
           pool.size(), RANGE_TRAFFIC_COMMIT, RANGE_TRAFFIC_LENGTH, RANGE_TRAFFIC_BOUND);

  // Run the traffic; the operation must end and a later commit be taken meanwhile
  traffic_stop = 1'b0;
  traffic_start = cycle;
  ended = -1;
  fork
    range_traffic_port(0, pool, write_percent);
    range_traffic_port(1, pool, write_percent);
    range_traffic_port(2, pool, write_percent);
    range_traffic_port(3, pool, write_percent);
    begin
      while (cycle - traffic_start < longint'(RANGE_TRAFFIC_COMMIT)) @(posedge clk);
      range_start('0, 52, invalidate ? OP_INVAL_CODE : OP_FLUSH_CODE);
      commit_cycle = cycle;
      range_traffic_wait(what, "the commit", commit_cycle, RANGE_TRAFFIC_BOUND, ended);
      if (ended < 0) begin
        tb_error($sformatf("%s: not ended %0d cycles after the commit", what, RANGE_TRAFFIC_BOUND));
      end
      while (cycle - commit_cycle < longint'(RANGE_TRAFFIC_BOUND + 500)) @(posedge clk);
      range_traffic_later_commit();
      while (cycle - traffic_start < longint'(RANGE_TRAFFIC_LENGTH)) @(posedge clk);
      traffic_stop = 1'b1;
    end
  join
  stop_cycle = cycle;
  $display("%0d: traffic stopped", cycle);
  wait_quiet();

  // Show when an operation held up by the traffic ends without it
  if (ended < 0) begin
    range_traffic_wait(what, "the traffic stopped", stop_cycle, 40000, ended);
    if (ended < 0) tb_error($sformatf("%s: still running after the traffic stopped", what));
  end
  check_model_counters();

  // Read every line back
  foreach (pool[index]) void'(read_req(index % 4, 0, pool[index]));
  wait_quiet();
endtask

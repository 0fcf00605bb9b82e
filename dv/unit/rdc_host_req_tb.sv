// Host request lanes unit testbench

module rdc_host_req_tb;
  import rdc_pkg::*;

  localparam int EV_SRCS = 2 * NUM_BANKS;
  localparam int BURST = 16;
  localparam int TIMEOUT = 2000;

  logic                                        i_clk;
  logic                                        i_rst_n;

  // DUT connections
  logic     [  NUM_BANKS-1:0]                  rd_valid;
  req_rd_t  [  NUM_BANKS-1:0]                  rd;
  logic     [  NUM_BANKS-1:0]                  rd_take;
  logic     [  NUM_BANKS-1:0]                  wbb_ev_valid;
  req_ev_t  [  NUM_BANKS-1:0]                  wbb_ev;
  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] wbb_ev_data;
  logic     [  NUM_BANKS-1:0]                  wbb_ev_take;
  logic     [  NUM_BANKS-1:0]                  wbb_ev_done;
  logic     [  NUM_BANKS-1:0]                  mshr_ev_valid;
  req_ev_t  [  NUM_BANKS-1:0]                  mshr_ev;
  logic     [  NUM_BANKS-1:0]                  mshr_ev_take;
  logic     [  NUM_BANKS-1:0]                  mshr_ev_done;
  logic     [     SNOOPS-1:0]                  snp_pend_valid;
  logic     [     SNOOPS-1:0][LINE_ADDR_W-1:0] snp_pend_line;
  logic                                        snp_new_valid;
  logic     [LINE_ADDR_W-1:0]                  snp_new_line;
  logic                                        req_rd_valid;
  logic                                        req_rd_ready;
  logic     [            1:0]                  req_rd_opcode;
  logic     [LINE_ADDR_W-1:0]                  req_rd_addr;
  logic     [ HOST_TAG_W-1:0]                  req_rd_tag;
  logic                                        req_ev_valid;
  logic                                        req_ev_ready;
  logic                                        req_ev_opcode;
  logic     [LINE_ADDR_W-1:0]                  req_ev_addr;
  logic     [     DATA_W-1:0]                  req_ev_data;
  logic     [  NUM_BANKS-1:0]                  go_valid;
  logic     [  NUM_BANKS-1:0][     MSHR_W-1:0] go_idx;
  go_kind_e [  NUM_BANKS-1:0]                  go_kind;
  logic     [  NUM_BANKS-1:0]                  data_valid;
  logic     [  NUM_BANKS-1:0][     MSHR_W-1:0] data_idx;
  logic     [     DATA_W-1:0]                  data;
  logic                                        proto_err;

  // Requests waiting at each source, and the cycles of the host handshakes
  req_rd_t                                     rd_q           [NUM_BANKS][$];
  req_ev_t                                     ev_q           [  EV_SRCS][$];
  req_rd_t                                     rd_expect      [NUM_BANKS][$];
  req_ev_t                                     ev_expect      [  EV_SRCS][$];
  int                                          rd_cycles      [NUM_BANKS][$];
  int                                          ev_cycles      [  EV_SRCS][$];
  int                                          ev_done_due    [  EV_SRCS][$];
  int                                          rd_ready_pct;
  int                                          ev_ready_pct;
  int                                          cycle;
  int                                          errors;

  rdc_host_req dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (rd_valid),
      .i_rd            (rd),
      .o_rd_take       (rd_take),
      .i_wbb_ev_valid  (wbb_ev_valid),
      .i_wbb_ev        (wbb_ev),
      .i_wbb_ev_data   (wbb_ev_data),
      .o_wbb_ev_take   (wbb_ev_take),
      .o_wbb_ev_done   (wbb_ev_done),
      .i_mshr_ev_valid (mshr_ev_valid),
      .i_mshr_ev       (mshr_ev),
      .o_mshr_ev_take  (mshr_ev_take),
      .o_mshr_ev_done  (mshr_ev_done),
      .i_snp_pend_valid(snp_pend_valid),
      .i_snp_pend_line (snp_pend_line),
      .i_snp_new_valid (snp_new_valid),
      .i_snp_new_line  (snp_new_line),
      .o_req_rd_valid  (req_rd_valid),
      .i_req_rd_ready  (req_rd_ready),
      .o_req_rd_opcode (req_rd_opcode),
      .o_req_rd_addr   (req_rd_addr),
      .o_req_rd_tag    (req_rd_tag),
      .o_req_ev_valid  (req_ev_valid),
      .i_req_ev_ready  (req_ev_ready),
      .o_req_ev_opcode (req_ev_opcode),
      .o_req_ev_addr   (req_ev_addr),
      .o_req_ev_data   (req_ev_data),
      .i_rsp_go_valid  (1'b0),
      .i_rsp_go_tag    ('0),
      .i_rsp_go_kind   ('0),
      .i_rsp_data_valid(1'b0),
      .i_rsp_data_tag  ('0),
      .i_rsp_data      ('0),
      .o_rsp_ready     (),
      .o_go_valid      (go_valid),
      .o_go_idx        (go_idx),
      .o_go_kind       (go_kind),
      .o_data_valid    (data_valid),
      .o_data_idx      (data_idx),
      .o_data          (data),
      .o_proto_err     (proto_err)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("%0d: ERROR %s", cycle, what);
    end
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(posedge i_clk);
  endtask

  // Evict data made from the line
  function automatic logic [DATA_W-1:0] line_data(input logic [LINE_ADDR_W-1:0] line);
    return DATA_W'({(DATA_W / LINE_ADDR_W + 1) {line}});
  endfunction

  // Sources: each presents its request from a register and moves to the next in the cycle after
  // its take, like a slice or a writeback buffer
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid      <= '0;
      wbb_ev_valid  <= '0;
      mshr_ev_valid <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!rd_valid[b] || rd_take[b]) begin
          rd_valid[b] <= rd_q[b].size() > 0;
          if (rd_q[b].size() > 0) rd[b] <= rd_q[b].pop_front();
        end
        if (!wbb_ev_valid[b] || wbb_ev_take[b]) begin
          wbb_ev_valid[b] <= ev_q[b].size() > 0;
          if (ev_q[b].size() > 0) begin
            wbb_ev[b]      <= ev_q[b][0];
            wbb_ev_data[b] <= line_data(ev_q[b][0].line);
            void'(ev_q[b].pop_front());
          end
        end
        if (!mshr_ev_valid[b] || mshr_ev_take[b]) begin
          mshr_ev_valid[b] <= ev_q[NUM_BANKS+b].size() > 0;
          if (ev_q[NUM_BANKS+b].size() > 0) mshr_ev[b] <= ev_q[NUM_BANKS+b].pop_front();
        end
      end
    end
  end

  // Host side: random ready, and every request checked against its source's order
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      req_rd_ready <= ($urandom_range(99) < rd_ready_pct);
      req_ev_ready <= ($urandom_range(99) < ev_ready_pct);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && req_rd_valid && req_rd_ready) begin
      int src;
      src = int'(req_rd_tag[MSHR_W+:BANK_W]);
      if (rd_expect[src].size() == 0) begin
        check(1'b0, $sformatf("read with tag 0x%0h presented but none expected", req_rd_tag));
      end else begin
        check({req_rd_opcode, req_rd_addr, req_rd_tag} == rd_expect[src][0], $sformatf(
              "read 0x%0h of slice %0d presented out of order", req_rd_addr, src));
        void'(rd_expect[src].pop_front());
        rd_cycles[src].push_back(cycle);
      end
    end
    if (i_rst_n && req_ev_valid && req_ev_ready) begin
      int src;
      src = int'(req_ev_addr[LINE_ADDR_W-1-:3]);
      if (ev_expect[src].size() == 0) begin
        check(1'b0, $sformatf("evict of line 0x%0h presented but none expected", req_ev_addr));
      end else begin
        check({req_ev_opcode, req_ev_addr} == ev_expect[src][0], $sformatf(
              "evict 0x%0h of source %0d presented out of order", req_ev_addr, src));
        check(src >= NUM_BANKS || req_ev_data == line_data(req_ev_addr), $sformatf(
              "evict 0x%0h presented with wrong data", req_ev_addr));
        void'(ev_expect[src].pop_front());
        ev_cycles[src].push_back(cycle);
        ev_done_due[src].push_back(cycle + 1);
      end
    end
  end

  // Every accepted evict is reported done to its source in the next cycle
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int s = 0; s < EV_SRCS; s++) begin
        logic done;
        done = (s < NUM_BANKS) ? wbb_ev_done[s] : mshr_ev_done[s-NUM_BANKS];
        if (ev_done_due[s].size() > 0 && ev_done_due[s][0] == cycle) begin
          check(done, $sformatf("no evict done for source %0d", s));
          void'(ev_done_due[s].pop_front());
        end else begin
          check(!done, $sformatf("evict done for source %0d without an accepted evict", s));
        end
      end
    end
  end

  // Queue requests: the source number sits in the top line bits, so that the host side can tell
  // it without a table
  task automatic queue_reads(input int src, input int count);
    for (int i = 0; i < count; i++) begin
      req_rd_t request;
      request.op = req_rd_e'(i % 3);
      request.line = {$urandom, $urandom};
      request.line[LINE_ADDR_W-1-:3] = 3'(src);
      request.tag = {1'b0, BANK_W'(src), MSHR_W'(i)};
      rd_q[src].push_back(request);
      rd_expect[src].push_back(request);
    end
  endtask

  task automatic queue_evicts(input int src, input int count);
    for (int i = 0; i < count; i++) begin
      req_ev_t request;
      request.op = (src < NUM_BANKS && i % 2 == 0) ? REQ_DIRTY_EVICT : REQ_CLEAN_EVICT;
      request.line = {$urandom, $urandom};
      request.line[LINE_ADDR_W-1-:3] = 3'(src);
      ev_q[src].push_back(request);
      ev_expect[src].push_back(request);
    end
  endtask

  function automatic bit all_sent();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rd_q[b].size() > 0 || rd_expect[b].size() > 0 || rd_valid[b]) return 1'b0;
    end
    for (int s = 0; s < EV_SRCS; s++) begin
      if (ev_q[s].size() > 0 || ev_expect[s].size() > 0 || ev_done_due[s].size() > 0) return 1'b0;
    end
    return !wbb_ev_valid && !mshr_ev_valid && !req_rd_valid && !req_ev_valid;
  endfunction

  task automatic drain(input string what);
    int waited;
    waited = 0;
    while (!all_sent() && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    check(all_sent(), $sformatf("%s: requests still waiting after %0d cycles", what, TIMEOUT));
    tick(2);
  endtask

  task automatic clear_cycles();
    for (int b = 0; b < NUM_BANKS; b++) rd_cycles[b].delete();
    for (int s = 0; s < EV_SRCS; s++) ev_cycles[s].delete();
  endtask

  // Largest gap between successive handshakes of one source
  function automatic int widest_gap(input int cycles[$]);
    int gap;
    gap = 0;
    for (int i = 1; i < cycles.size(); i++) begin
      if (cycles[i] - cycles[i-1] > gap) gap = cycles[i] - cycles[i-1];
    end
    return gap;
  endfunction

  // Cycles from the first to the last handshake of a set of sources
  function automatic int span(input int first[$], input int second[$]);
    int low;
    int high;
    low  = first[0] < second[0] ? first[0] : second[0];
    high = first[$] > second[$] ? first[$] : second[$];
    return high - low + 1;
  endfunction

  // One source alone is taken every other cycle on both lanes
  task automatic test_one_source();
    $display("test: one source alone on each lane");
    rd_ready_pct = 100;
    ev_ready_pct = 100;
    clear_cycles();
    queue_reads(1, BURST);
    queue_evicts(2, BURST);
    drain("one source");
    $display("  read lane, slice 1: %0d requests, widest gap %0d cycles", rd_cycles[1].size(),
             widest_gap(rd_cycles[1]));
    $display("  evict lane, writeback buffer 2: %0d evicts, widest gap %0d cycles",
             ev_cycles[2].size(), widest_gap(ev_cycles[2]));
    check(widest_gap(rd_cycles[1]) == 2, "one slice not taken every other cycle");
    check(widest_gap(ev_cycles[2]) == 2, "one writeback buffer not taken every other cycle");
  endtask

  // Two sources fill a lane in every cycle
  task automatic test_two_sources();
    $display("test: two sources on each lane");
    rd_ready_pct = 100;
    ev_ready_pct = 100;
    clear_cycles();
    queue_reads(0, BURST);
    queue_reads(3, BURST);
    queue_evicts(1, BURST);
    queue_evicts(NUM_BANKS + 2, BURST);
    drain("two sources");
    $display("  read lane: %0d requests in %0d cycles", 2 * BURST, span(rd_cycles[0], rd_cycles[3]
             ));
    $display("  evict lane: %0d evicts in %0d cycles", 2 * BURST, span(ev_cycles[1],
                                                                       ev_cycles[NUM_BANKS+2]));
    check(span(rd_cycles[0], rd_cycles[3]) == 2 * BURST, "read lane idle between two slices");
    check(span(ev_cycles[1], ev_cycles[NUM_BANKS+2]) == 2 * BURST,
          "evict lane idle between two sources");
  endtask

  // Every source with a random host ready: each request exactly once and in source order
  task automatic test_random();
    $display("test: every source under random host ready");
    rd_ready_pct = 60;
    ev_ready_pct = 40;
    for (int b = 0; b < NUM_BANKS; b++) queue_reads(b, 20 + b);
    for (int s = 0; s < EV_SRCS; s++) queue_evicts(s, 10 + s);
    drain("random ready");
  endtask

  // An offer whose line has a snoop pending or being accepted waits for it, and the others pass
  task automatic test_snoop_hold();
    req_rd_t held;
    int released;
    $display("test: offers held behind snoops of their lines");
    rd_ready_pct = 100;
    ev_ready_pct = 100;
    queue_reads(0, 1);
    held = rd_q[0][0];
    @(negedge i_clk);
    snp_pend_valid[5] = 1'b1;
    snp_pend_line[5]  = held.line;
    queue_reads(1, 4);
    tick(30);
    check(rd_expect[0].size() == 1, "read presented under a pending snoop of its line");
    check(rd_expect[1].size() == 0, "other reads held behind a snooped offer");
    @(negedge i_clk);
    snp_pend_valid[5] = 1'b0;
    snp_new_valid = 1'b1;
    snp_new_line = held.line;
    tick(1);
    @(negedge i_clk);
    snp_new_valid = 1'b0;
    released = cycle;
    drain("snoop hold");
    $display("  held read presented %0d cycles after the snoop cleared",
             rd_cycles[0][$] - released);
  endtask

  initial begin
    cycle          = 0;
    errors         = 0;
    rd_ready_pct   = 100;
    ev_ready_pct   = 100;
    req_rd_ready   = 1'b0;
    req_ev_ready   = 1'b0;
    snp_pend_valid = '0;
    snp_pend_line  = '0;
    snp_new_valid  = 1'b0;
    snp_new_line   = '0;
    rd             = '0;
    wbb_ev         = '0;
    wbb_ev_data    = '0;
    mshr_ev        = '0;
    i_rst_n        = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    tick(2);

    test_one_source();
    test_two_sources();
    test_random();
    test_snoop_hold();

    check(!proto_err, "protocol error without a host response");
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

// Device-memory master unit testbench

module rdc_dmem_master_tb;
  import rdc_pkg::*;

  localparam int BURST = 16;
  localparam int TIMEOUT = 2000;
  localparam int DM_IDX_W = DM_ID_W - BANK_W;

  logic                               i_clk;
  logic                               i_rst_n;

  // DUT connections
  logic   [NUM_BANKS-1:0]             rd_valid;
  dm_rd_t [NUM_BANKS-1:0]             rd;
  logic   [NUM_BANKS-1:0]             rd_ready;
  logic   [NUM_BANKS-1:0]             rdata_valid;
  logic   [NUM_BANKS-1:0]             rdata_ready;
  logic   [   MSHR_W-1:0]             rdata_idx;
  logic   [   DATA_W-1:0]             rdata;
  logic                               rdata_err;
  logic   [NUM_BANKS-1:0]             wr_valid;
  dm_wr_t [NUM_BANKS-1:0]             wr;
  logic   [NUM_BANKS-1:0][DATA_W-1:0] wr_data;
  logic   [NUM_BANKS-1:0]             wr_ready;
  logic   [NUM_BANKS-1:0]             b_valid;
  logic   [    WBB_W-1:0]             b_idx;
  logic                               b_err;
  logic                               dm_arvalid;
  logic                               dm_arready;
  logic   [  DM_ID_W-1:0]             dm_arid;
  logic   [   ADDR_W-1:0]             dm_araddr;
  logic                               dm_rvalid;
  logic                               dm_rready;
  logic   [  DM_ID_W-1:0]             dm_rid;
  logic   [   DATA_W-1:0]             dm_rdata;
  logic                               dm_awvalid;
  logic                               dm_awready;
  logic   [  DM_ID_W-1:0]             dm_awid;
  logic   [   ADDR_W-1:0]             dm_awaddr;
  logic                               dm_wvalid;
  logic                               dm_wready;
  logic   [   DATA_W-1:0]             dm_wdata;
  logic                               dm_wlast;
  logic                               dm_bvalid;
  logic                               dm_bready;
  logic   [  DM_ID_W-1:0]             dm_bid;

  // Requests waiting at each bank, what the memory side expects, and handshake cycles
  dm_rd_t                             rd_q        [NUM_BANKS] [$];
  dm_wr_t                             wr_q        [NUM_BANKS] [$];
  dm_rd_t                             rd_expect   [NUM_BANKS] [$];
  dm_wr_t                             wr_expect   [NUM_BANKS] [$];
  int                                 ar_cycles   [NUM_BANKS] [$];
  int                                 aw_cycles   [NUM_BANKS] [$];
  logic   [  DM_ID_W-1:0]             r_pending   [        $];
  logic   [  DM_ID_W-1:0]             b_pending   [        $];
  dm_wr_t                             w_pending   [        $];
  logic   [   DATA_W-1:0]             w_beats     [        $];
  int                                 rdata_count;
  int                                 b_count;
  int                                 ready_pct;
  int                                 cycle;
  int                                 errors;

  rdc_dmem_master dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (rd_valid),
      .i_rd         (rd),
      .o_rd_ready   (rd_ready),
      .o_rdata_valid(rdata_valid),
      .i_rdata_ready(rdata_ready),
      .o_rdata_idx  (rdata_idx),
      .o_rdata      (rdata),
      .o_rdata_err  (rdata_err),
      .i_wr_valid   (wr_valid),
      .i_wr         (wr),
      .i_wr_data    (wr_data),
      .o_wr_ready   (wr_ready),
      .o_b_valid    (b_valid),
      .o_b_idx      (b_idx),
      .o_b_err      (b_err),
      .o_dm_arvalid (dm_arvalid),
      .i_dm_arready (dm_arready),
      .o_dm_arid    (dm_arid),
      .o_dm_araddr  (dm_araddr),
      .o_dm_arlen   (),
      .o_dm_arsize  (),
      .o_dm_arburst (),
      .i_dm_rvalid  (dm_rvalid),
      .o_dm_rready  (dm_rready),
      .i_dm_rid     (dm_rid),
      .i_dm_rdata   (dm_rdata),
      .i_dm_rresp   (2'b00),
      .i_dm_rlast   (1'b1),
      .o_dm_awvalid (dm_awvalid),
      .i_dm_awready (dm_awready),
      .o_dm_awid    (dm_awid),
      .o_dm_awaddr  (dm_awaddr),
      .o_dm_awlen   (),
      .o_dm_awsize  (),
      .o_dm_awburst (),
      .o_dm_wvalid  (dm_wvalid),
      .i_dm_wready  (dm_wready),
      .o_dm_wdata   (dm_wdata),
      .o_dm_wstrb   (),
      .o_dm_wlast   (dm_wlast),
      .i_dm_bvalid  (dm_bvalid),
      .o_dm_bready  (dm_bready),
      .i_dm_bid     (dm_bid),
      .i_dm_bresp   (2'b00)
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

  function automatic logic [DATA_W-1:0] line_data(input logic [LINE_ADDR_W-1:0] line);
    return DATA_W'({(DATA_W / LINE_ADDR_W + 1) {line}});
  endfunction

  // Banks: each presents its request from a register and moves to the next in the cycle after
  // its ready, like a slice or a writeback buffer
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid <= '0;
      wr_valid <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!rd_valid[b] || rd_ready[b]) begin
          rd_valid[b] <= rd_q[b].size() > 0;
          if (rd_q[b].size() > 0) rd[b] <= rd_q[b].pop_front();
        end
        if (!wr_valid[b] || wr_ready[b]) begin
          wr_valid[b] <= wr_q[b].size() > 0;
          if (wr_q[b].size() > 0) begin
            wr[b]      <= wr_q[b][0];
            wr_data[b] <= line_data(wr_q[b][0].line);
            void'(wr_q[b].pop_front());
          end
        end
      end
    end
  end

  // Memory side: random readies, requests checked against their bank's order
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      dm_arready  <= ($urandom_range(99) < ready_pct);
      dm_awready  <= ($urandom_range(99) < ready_pct);
      dm_wready   <= ($urandom_range(99) < ready_pct);
      rdata_ready <= '1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && dm_arvalid && dm_arready) begin
      int bank;
      bank = int'(dm_arid[DM_IDX_W+:BANK_W]);
      if (rd_expect[bank].size() == 0) begin
        check(1'b0, $sformatf("read of 0x%0h presented but none expected", dm_araddr));
      end else begin
        check(
            dm_arid[MSHR_W-1:0] == rd_expect[bank][0].idx &&
              dm_araddr[ADDR_W-1:LINE_OFFSET_W] == rd_expect[bank][0].line,
            $sformatf("read 0x%0h of bank %0d presented out of order", dm_araddr, bank));
        void'(rd_expect[bank].pop_front());
        ar_cycles[bank].push_back(cycle);
        r_pending.push_back(dm_arid);
      end
    end
    if (i_rst_n && dm_awvalid && dm_awready) begin
      int bank;
      bank = int'(dm_awid[WBB_W+:BANK_W]);
      if (wr_expect[bank].size() == 0) begin
        check(1'b0, $sformatf("write of 0x%0h presented but none expected", dm_awaddr));
      end else begin
        check(
            dm_awid[WBB_W-1:0] == wr_expect[bank][0].idx &&
              dm_awaddr[ADDR_W-1:LINE_OFFSET_W] == wr_expect[bank][0].line,
            $sformatf("write 0x%0h of bank %0d presented out of order", dm_awaddr, bank));
        w_pending.push_back(wr_expect[bank][0]);
        void'(wr_expect[bank].pop_front());
        aw_cycles[bank].push_back(cycle);
        b_pending.push_back(dm_awid);
      end
    end
    if (i_rst_n && dm_wvalid && dm_wready) begin
      check(dm_wlast, "W beat without WLAST");
      w_beats.push_back(dm_wdata);
    end
  end

  // W may be accepted before or after its AW, in the same order
  always @(negedge i_clk) begin
    while (w_pending.size() > 0 && w_beats.size() > 0) begin
      check(w_beats[0] == line_data(w_pending[0].line), $sformatf(
            "wrong W beat for line 0x%0h", w_pending[0].line));
      void'(w_pending.pop_front());
      void'(w_beats.pop_front());
    end
  end

  // Answer every read and write in order, one beat or response at a time
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      dm_rvalid <= 1'b0;
      dm_bvalid <= 1'b0;
    end else begin
      if (!dm_rvalid || dm_rready) begin
        dm_rvalid <= r_pending.size() > 0;
        if (r_pending.size() > 0) begin
          dm_rid   <= r_pending[0];
          dm_rdata <= DATA_W'(r_pending[0]);
          void'(r_pending.pop_front());
        end
      end
      if (!dm_bvalid || dm_bready) begin
        dm_bvalid <= b_pending.size() > 0;
        if (b_pending.size() > 0) begin
          dm_bid <= b_pending[0];
          void'(b_pending.pop_front());
        end
      end
      if (|rdata_valid) begin
        rdata_count++;
        check(
            rdata_valid == NUM_BANKS'(1) << rdata[DM_IDX_W+:BANK_W] &&
              rdata[MSHR_W-1:0] == rdata_idx,
            "read data routed to the wrong bank or index");
      end
      if (|b_valid) begin
        b_count++;
      end
    end
  end

  task automatic queue_requests(input int bank, input int count);
    for (int i = 0; i < count; i++) begin
      dm_rd_t read;
      dm_wr_t write;
      read.idx   = MSHR_W'(i);
      read.line  = {$urandom, $urandom};
      write.idx  = WBB_W'(i);
      write.line = {$urandom, $urandom};
      rd_q[bank].push_back(read);
      rd_expect[bank].push_back(read);
      wr_q[bank].push_back(write);
      wr_expect[bank].push_back(write);
    end
  endtask

  function automatic bit all_sent();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rd_q[b].size() > 0 || rd_expect[b].size() > 0) return 1'b0;
      if (wr_q[b].size() > 0 || wr_expect[b].size() > 0) return 1'b0;
    end
    return !rd_valid && !wr_valid && !dm_arvalid && !dm_awvalid && !dm_wvalid &&
        r_pending.size() == 0 && b_pending.size() == 0 && !dm_rvalid && !dm_bvalid &&
        w_pending.size() == 0 && w_beats.size() == 0;
  endfunction

  task automatic drain(input string what);
    int waited;
    waited = 0;
    while (!all_sent() && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    check(all_sent(), $sformatf("%s: requests still waiting after %0d cycles", what, TIMEOUT));
    tick(4);
  endtask

  task automatic clear_cycles();
    for (int b = 0; b < NUM_BANKS; b++) begin
      ar_cycles[b].delete();
      aw_cycles[b].delete();
    end
  endtask

  function automatic int widest_gap(input int cycles[$]);
    int gap;
    gap = 0;
    for (int i = 1; i < cycles.size(); i++) begin
      if (cycles[i] - cycles[i-1] > gap) gap = cycles[i] - cycles[i-1];
    end
    return gap;
  endfunction

  function automatic int span(input int first[$], input int second[$]);
    int low;
    int high;
    low  = first[0] < second[0] ? first[0] : second[0];
    high = first[$] > second[$] ? first[$] : second[$];
    return high - low + 1;
  endfunction

  // One bank alone is taken every other cycle on AR and on AW and W
  task automatic test_one_bank();
    $display("test: one bank alone");
    ready_pct = 100;
    clear_cycles();
    queue_requests(2, BURST);
    drain("one bank");
    $display("  bank 2: %0d reads, widest gap %0d cycles, %0d writes, widest gap %0d cycles",
             ar_cycles[2].size(), widest_gap(ar_cycles[2]), aw_cycles[2].size(), widest_gap(
             aw_cycles[2]));
    check(widest_gap(ar_cycles[2]) == 2, "one bank's reads not taken every other cycle");
    check(widest_gap(aw_cycles[2]) == 2, "one bank's writes not taken every other cycle");
  endtask

  // Two banks fill AR and AW in every cycle
  task automatic test_two_banks();
    $display("test: two banks");
    ready_pct = 100;
    clear_cycles();
    queue_requests(0, BURST);
    queue_requests(3, BURST);
    drain("two banks");
    $display("  reads: %0d in %0d cycles, writes: %0d in %0d cycles", 2 * BURST, span(
             ar_cycles[0], ar_cycles[3]), 2 * BURST, span(aw_cycles[0], aw_cycles[3]));
    check(span(ar_cycles[0], ar_cycles[3]) == 2 * BURST, "AR idle between two banks");
    check(span(aw_cycles[0], aw_cycles[3]) == 2 * BURST, "AW idle between two banks");
  endtask

  // Every bank with random readies: each request exactly once and in bank order
  task automatic test_random();
    $display("test: every bank under random readies");
    ready_pct = 50;
    for (int b = 0; b < NUM_BANKS; b++) queue_requests(b, 20 + b);
    drain("random readies");
  endtask

  initial begin
    cycle       = 0;
    errors      = 0;
    rdata_count = 0;
    b_count     = 0;
    ready_pct   = 100;
    dm_arready  = 1'b0;
    dm_awready  = 1'b0;
    dm_wready   = 1'b0;
    rdata_ready = '0;
    dm_rid      = '0;
    dm_rdata    = '0;
    dm_bid      = '0;
    rd          = '0;
    wr          = '0;
    wr_data     = '0;
    i_rst_n     = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    tick(2);

    test_one_bank();
    test_two_banks();
    test_random();

    check(rdata_count == 3 * BURST + 86, $sformatf("%0d read beats returned", rdata_count));
    check(b_count == 3 * BURST + 86, $sformatf("%0d write responses returned", b_count));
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

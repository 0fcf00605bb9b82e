// Random stimulus for the lookup port property harness

module rdc_port_fv_tb;

  import rdc_pkg::*;

  localparam int CYCLES = 8000;
  localparam int BURSTS = 2;

  logic                  clk;
  logic                  rst_n;
  logic                  arvalid;
  logic                  arid;
  logic  [          1:0] arline;
  logic                  arlen;
  logic                  rready;
  logic                  awvalid;
  logic                  awid;
  logic  [          1:0] awline;
  logic                  awlen;
  logic                  wvalid;
  logic                  bready;
  logic  [NUM_BANKS-1:0] grant;
  logic                  to_mshr;
  logic                  park;
  wait_e                 wait_kind;
  logic  [   MSHR_W-1:0] wait_key;
  logic                  error;
  logic                  dlv_valid;
  logic  [   SLOT_W-1:0] dlv_slot;
  wake_t [NUM_BANKS-1:0] wake;
  logic  [   SLOT_W-1:0] watch;

  rdc_port_fv u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_arvalid  (arvalid),
      .i_arid     (arid),
      .i_arline   (arline),
      .i_arlen    (arlen),
      .i_rready   (rready),
      .i_awvalid  (awvalid),
      .i_awid     (awid),
      .i_awline   (awline),
      .i_awlen    (awlen),
      .i_wvalid   (wvalid),
      .i_bready   (bready),
      .i_grant    (grant),
      .i_to_mshr  (to_mshr),
      .i_park     (park),
      .i_wait_kind(wait_kind),
      .i_wait_key (wait_key),
      .i_error    (error),
      .i_dlv_valid(dlv_valid),
      .i_dlv_slot (dlv_slot),
      .i_wake     (wake),
      .i_watch    (watch)
  );

  int   rbeats = 0;
  int   bresps = 0;
  int   interleaves = 0;
  int   wakes = 0;
  int   longest = 0;
  int   cancels = 0;
  logic last_rid = 1'b0;

  // Count the responses, the ID changes between R beats, the wake-ups and the cancels seen
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.r_take) begin
        rbeats++;
        interleaves += int'(u_fv.rid != last_rid);
        last_rid = u_fv.rid;
      end
      bresps += int'(u_fv.b_take);
      cancels += int'(u_fv.cancel);
      wakes += int'(u_fv.parked_r && u_fv.watch_offered);
      if (int'(u_fv.wake_wait_r) > longest) begin
        longest = int'(u_fv.wake_wait_r);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Drive the masters, grants, results and wake events at the falling edge
  initial begin
    logic ar_taken;
    logic aw_taken;
    logic w_taken;
    int   pick;
    int   count;
    rst_n     = 1'b0;
    arvalid   = 1'b0;
    arid      = 1'b0;
    arline    = '0;
    arlen     = 1'b0;
    rready    = 1'b0;
    awvalid   = 1'b0;
    awid      = 1'b0;
    awline    = '0;
    awlen     = 1'b0;
    wvalid    = 1'b0;
    bready    = 1'b0;
    grant     = '0;
    to_mshr   = 1'b0;
    park      = 1'b0;
    wait_kind = WAIT_NOW;
    wait_key  = '0;
    error     = 1'b0;
    dlv_valid = 1'b0;
    dlv_slot  = '0;
    wake      = '0;
    watch     = SLOT_W'($urandom_range(3));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      ar_taken = arvalid && u_fv.arready;
      aw_taken = awvalid && u_fv.awready;
      w_taken  = wvalid && u_fv.wready;
      @(negedge clk);

      // Start new bursts where the last one was taken
      if (!arvalid || ar_taken) begin
        arid    = 1'($urandom_range(1));
        arline  = 2'($urandom_range(3));
        arlen   = 1'($urandom_range(1));
        arvalid = ($urandom_range(2) == 0) && (u_fv.rq_count_r[arid] != BURSTS);
      end
      if (!awvalid || aw_taken) begin
        awid = 1'($urandom_range(1));
        awline = 2'($urandom_range(3));
        awlen = 1'($urandom_range(1));
        awvalid = ($urandom_range(3) == 0) && (u_fv.bq_count_r[awid] != BURSTS) &&
            (u_fv.wq_count_r != BURSTS * 2);
      end
      if (!wvalid || w_taken) begin
        wvalid = (u_fv.wq_count_r != 0) && ($urandom_range(1) == 0);
      end
      rready = ($urandom_range(3) != 0);
      bready = ($urandom_range(3) != 0);

      // Grant one offered bank now and then
      grant  = '0;
      if ((u_fv.req_valid != '0) && ($urandom_range(3) != 0)) begin
        do begin
          pick = $urandom_range(NUM_BANKS - 1);
        end while (!u_fv.req_valid[pick]);
        grant[pick] = 1'b1;
      end

      // Choose the outcome of the request granted now, and a delivery
      to_mshr   = ($urandom_range(3) == 0);
      park      = ($urandom_range(3) == 0);
      wait_kind = wait_e'($urandom_range(5));
      if (u_fv.pipe_res && (u_fv.pipe_slot == watch) && ($urandom_range(1) == 0)) begin
        park      = 1'b1;
        wait_kind = WAIT_NOW;
      end
      wait_key  = MSHR_W'($urandom_range(3));
      error     = ($urandom_range(15) == 0);
      dlv_valid = 1'b0;
      count     = 0;
      for (int s = 0; s < SLOTS; s++) begin
        count += int'(u_fv.pending_r[s]);
      end
      if (!u_fv.pipe_res && (count != 0) && ($urandom_range(2) == 0)) begin
        pick = $urandom_range(count - 1);
        for (int s = 0; s < SLOTS; s++) begin
          if (u_fv.pending_r[s]) begin
            if (pick == 0) begin
              dlv_slot = SLOT_W'(s);
            end
            pick--;
          end
        end
        dlv_valid = 1'b1;
      end

      // Send wake events of every kind at random
      for (int b = 0; b < NUM_BANKS; b++) begin
        wake[b]          = '0;
        wake[b].mshr_grant = u_fv.report_r[b] && !u_fv.grant_r[b] && !u_fv.grant_rr[b]
                             && ($urandom_range(3) == 0);
        wake[b].mshr     = ($urandom_range(3) == 0) ? MSHRS'(1 << $urandom_range(3)) : '0;
        wake[b].wbb_any  = ($urandom_range(7) == 0);
        wake[b].wbb      = ($urandom_range(7) == 0) ? WBBS'(1 << $urandom_range(3)) : '0;
        wake[b].hold     = ($urandom_range(7) == 0);
      end

      if (cycle == CYCLES / 2) begin
        rst_n   = 1'b0;
        arvalid = 1'b0;
        awvalid = 1'b0;
        wvalid  = 1'b0;
        grant   = '0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display(
        "rdc_port_fv_tb: %0d R beats, %0d ID changes, %0d B, %0d wake-ups of the watched slot, longest wait %0d, %0d cancels",
        rbeats, interleaves, bresps, wakes, longest, cancels);
    if ((rbeats == 0) || (interleaves == 0) || (bresps == 0) || (wakes == 0) || (cancels == 0)) begin
      $display("FAIL rdc_port_fv_tb: an event never occurred");
    end else begin
      $display("PASS rdc_port_fv_tb: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule

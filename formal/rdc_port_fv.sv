// Lookup port ordering and wake-up properties

module rdc_port_fv
  import rdc_pkg::*;
#(
    parameter int BURSTS     = 2,
    parameter int WAKE_BOUND = 4,
    parameter bit READS      = 1'b1,
    parameter bit WRITES     = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI masters, two IDs and lines 0 to 3
    input logic       i_arvalid,
    input logic       i_arid,
    input logic [1:0] i_arline,
    input logic       i_arlen,
    input logic       i_rready,
    input logic       i_awvalid,
    input logic       i_awid,
    input logic [1:0] i_awline,
    input logic       i_awlen,
    input logic       i_wvalid,
    input logic       i_bready,

    // Banks and miss tracker
    input logic  [NUM_BANKS-1:0] i_grant,
    input logic                  i_to_mshr,
    input logic                  i_park,
    input wait_e                 i_wait_kind,
    input logic  [   MSHR_W-1:0] i_wait_key,
    input logic                  i_error,
    input logic                  i_dlv_valid,
    input logic  [   SLOT_W-1:0] i_dlv_slot,
    input wake_t [NUM_BANKS-1:0] i_wake,

    // Watched slot, held for the whole run
    input logic [SLOT_W-1:0] i_watch
);

  localparam int LINES = 5;
  localparam int LATENCY = 4;
  localparam int QUEUE_W = $clog2(BURSTS + 1);
  localparam int PTR_W = $clog2(BURSTS);

  // Fields of the result data
  localparam int DATA_SLOT = 0;
  localparam int DATA_LINE = SLOT_W;
  localparam int DATA_RESP = SLOT_W + 3;
  localparam int DATA_USED = SLOT_W + 5;

  logic                                        arready;
  logic                                        rvalid;
  logic                                        rid;
  logic      [   DATA_W-1:0]                   rdata;
  logic      [          1:0]                   rresp;
  logic                                        rlast;
  logic      [  RUSER_W-1:0]                   ruser;
  logic                                        awready;
  logic                                        wready;
  logic                                        bvalid;
  logic                                        bid;
  logic      [          1:0]                   bresp;
  logic      [NUM_BANKS-1:0]                   req_valid;
  bank_req_t [NUM_BANKS-1:0]                   req;
  logic                                        cancel;
  logic                                        wdata_valid;
  wdata_t                                      wdata;
  logic                                        res_valid;
  port_res_t                                   res;
  logic      [   DATA_W-1:0]                   res_data;
  logic                                        rbeat_valid;
  logic      [SPEC_ID_W-1:0]                   rbeat_id;
  logic      [NUM_BANKS-1:0]                   wait_any;
  logic      [NUM_BANKS-1:0]                   oldest_valid;
  claim_age_t [NUM_BANKS-1:0]                  oldest_age;

  // Claimant reports and grants of the cycles before
  logic      [NUM_BANKS-1:0]                   report_r;
  logic      [NUM_BANKS-1:0]                   grant_r;
  logic      [NUM_BANKS-1:0]                   grant_rr;

  // Slots that hold an MSHR claim
  logic      [    SLOTS-1:0]                   claim_r;

  logic                                        started_r = 1'b0;
  logic      [   SLOT_W-1:0]                   watch_r;
  logic                                        arvalid_r;
  logic                                        arid_r;
  logic      [          1:0]                   arline_r;
  logic                                        arlen_r;
  logic                                        awvalid_r;
  logic                                        awid_r;
  logic      [          1:0]                   awline_r;
  logic                                        awlen_r;
  logic                                        wvalid_r;
  logic                                        rhold_r;
  logic                                        rid_r;
  logic      [   DATA_W-1:0]                   rdata_r;
  logic                                        rlast_r;
  logic                                        bhold_r;
  logic                                        bid_r;

  // Outstanding bursts of each ID, oldest at the head
  logic      [          1:0][ BURSTS-1:0][2:0] rq_line_r;
  logic      [          1:0][ BURSTS-1:0]      rq_len_r;
  logic      [          1:0][  PTR_W-1:0]      rq_head_r;
  logic      [          1:0][QUEUE_W-1:0]      rq_count_r;
  logic      [          1:0]                   rq_beat_r;
  logic      [          1:0][ BURSTS-1:0][2:0] bq_line_r;
  logic      [          1:0][ BURSTS-1:0]      bq_len_r;
  logic      [          1:0][  PTR_W-1:0]      bq_head_r;
  logic      [          1:0][QUEUE_W-1:0]      bq_count_r;

  // W beats still owed, in AW order
  logic      [ BURSTS*2-1:0]                   wq_len_r;
  logic      [  PTR_W+1-1:0]                   wq_head_r;
  logic      [QUEUE_W+1-1:0]                   wq_count_r;
  logic                                        w_beat_r;

  // Line requests granted, in the pipeline and at the miss tracker
  logic      [  LATENCY-1:0]                   pipe_valid_r;
  logic      [  LATENCY-1:0][ SLOT_W-1:0]      pipe_slot_r;
  logic      [  LATENCY-1:0]                   pipe_mshr_r;
  logic      [    SLOTS-1:0]                   pending_r;
  logic      [    SLOTS-1:0][        2:0]      slot_line_r;
  logic      [    SLOTS-1:0]                   slot_write_r;
  logic      [    SLOTS-1:0][ BANK_W-1:0]      slot_bank_r;
  logic      [    SLOTS-1:0]                   granted_r;
  logic      [    SLOTS-1:0][        1:0]      read_done_r;
  logic      [    LINES-1:0][        3:0]      write_done_r;

  // Requests of each line in flight, and the request granted in the cycle before,
  // now in the bank's C2
  logic      [    LINES-1:0][        3:0]      line_flight_r;
  logic                                        c2_valid_r;
  logic      [          2:0]                   c2_line_r;
  logic                                        c2_line_busy;

  // Watched slot parked and not yet offered again
  logic                                        parked_r;
  logic      [          3:0]                   wake_wait_r;

  logic                                        ar_take;
  logic                                        aw_take;
  logic                                        w_take;
  logic                                        r_take;
  logic                                        b_take;
  logic                                        grant_any;
  logic      [   BANK_W-1:0]                   grant_bank;
  logic                                        pipe_res;
  logic      [   SLOT_W-1:0]                   pipe_slot;
  logic      [   SLOT_W-1:0]                   res_slot;
  logic      [          2:0]                   r_expect_line;
  logic                                        r_expect_last;
  logic      [   SLOT_W-1:0]                   r_slot;
  logic      [          2:0]                   b_first;
  logic                                        b_len;
  logic                                        b_lines_done;
  logic      [   BANK_W-1:0]                   watch_bank;
  logic                                        watch_offered;
  logic                                        watch_parks;
  logic                                        watch_counted;
  logic      [    SLOTS-1:0]                   buffered;

  rdc_port #(
      .AXI_ID_W(1)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (1'b1),
      .i_part       ('0),
      .i_axi_arvalid(READS && i_arvalid),
      .o_axi_arready(arready),
      .i_axi_arid   (i_arid),
      .i_axi_araddr (ADDR_W'({i_arline, 6'b0})),
      .i_axi_arlen  (8'(i_arlen)),
      .i_axi_arsize (AXI_SIZE_LINE),
      .i_axi_arburst(AXI_BURST_INCR),
      .o_axi_rvalid (rvalid),
      .i_axi_rready (i_rready),
      .o_axi_rid    (rid),
      .o_axi_rdata  (rdata),
      .o_axi_rresp  (rresp),
      .o_axi_rlast  (rlast),
      .o_axi_ruser  (ruser),
      .i_axi_awvalid(WRITES && i_awvalid),
      .o_axi_awready(awready),
      .i_axi_awid   (i_awid),
      .i_axi_awaddr (ADDR_W'({i_awline, 6'b0})),
      .i_axi_awlen  (8'(i_awlen)),
      .i_axi_awsize (AXI_SIZE_LINE),
      .i_axi_awburst(AXI_BURST_INCR),
      .i_axi_wvalid (WRITES && i_wvalid),
      .o_axi_wready (wready),
      .i_axi_wdata  ('0),
      .i_axi_wstrb  ('1),
      .i_axi_wlast  (w_beat_r == wq_len_r[wq_head_r]),
      .o_axi_bvalid (bvalid),
      .i_axi_bready (i_bready),
      .o_axi_bid    (bid),
      .o_axi_bresp  (bresp),
      .o_req_valid  (req_valid),
      .o_req        (req),
      .i_req_grant  (i_grant),
      .o_req_cancel (cancel),
      .o_wdata_valid(wdata_valid),
      .o_wdata      (wdata),
      .i_res_valid  (res_valid),
      .i_res        (res),
      .i_res_data   (res_data),
      .i_wake       (i_wake),
      .o_mshr_wait_any    (wait_any),
      .o_mshr_oldest_valid(oldest_valid),
      .o_mshr_oldest_age  (oldest_age),
      // The other ports report no claimant
      .i_mshr_oldest_valid({{(NUM_PORTS - 1) * NUM_BANKS{1'b0}}, oldest_valid}),
      .i_mshr_oldest_age  ({{(NUM_PORTS - 1) * NUM_BANKS * $bits(claim_age_t) {1'b0}}, oldest_age}),
      .o_rbeat_valid(rbeat_valid),
      .o_rbeat_id   (rbeat_id)
  );

  assign ar_take = READS && i_arvalid && arready;
  assign aw_take = WRITES && i_awvalid && awready;
  assign w_take  = WRITES && i_wvalid && wready;
  assign r_take  = rvalid && i_rready;
  assign b_take  = bvalid && i_bready;

  // Start in reset and keep the watched slot
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch_r   <= i_watch;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  am_watch_stable :
  assume property (@(posedge i_clk) !started_r || (i_watch == watch_r));

  // Hold each address and W beat until it is taken
  always_ff @(posedge i_clk) begin
    arvalid_r <= i_rst_n && i_arvalid && !arready;
    arid_r    <= i_arid;
    arline_r  <= i_arline;
    arlen_r   <= i_arlen;
    awvalid_r <= i_rst_n && i_awvalid && !awready;
    awid_r    <= i_awid;
    awline_r  <= i_awline;
    awlen_r   <= i_awlen;
    wvalid_r  <= i_rst_n && i_wvalid && !wready;
  end

  am_ar_hold :
  assume property (@(posedge i_clk)
    !i_rst_n || !arvalid_r
    || (i_arvalid && (i_arid == arid_r) && (i_arline == arline_r) && (i_arlen == arlen_r)));
  am_aw_hold :
  assume property (@(posedge i_clk)
    !i_rst_n || !awvalid_r
    || (i_awvalid && (i_awid == awid_r) && (i_awline == awline_r) && (i_awlen == awlen_r)));
  am_w_hold :
  assume property (@(posedge i_clk) !i_rst_n || !wvalid_r || i_wvalid);

  // Keep within the bursts the harness can follow, and send W only for an AW taken
  am_ar_room :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_arvalid || (rq_count_r[i_arid] != QUEUE_W'(BURSTS)));
  am_aw_room :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_awvalid || ((bq_count_r[i_awid] != QUEUE_W'(BURSTS))
                               && (wq_count_r != (QUEUE_W + 1)'(BURSTS * 2))));
  am_w_owed :
  assume property (@(posedge i_clk) !i_rst_n || !i_wvalid || (wq_count_r != '0));

  // Grant a free MSHR only to a claimant reported in the cycle before, at most
  // once in three cycles, as a tag bank does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= '0;
      grant_r  <= '0;
      grant_rr <= '0;
    end else begin
      report_r <= oldest_valid;
      for (int b = 0; b < NUM_BANKS; b++) begin
        grant_r[b] <= i_wake[b].mshr_grant;
      end
      grant_rr <= grant_r;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_grant
    am_grant_reported :
    assume property (@(posedge i_clk)
      !i_rst_n || !i_wake[b].mshr_grant || (report_r[b] && !grant_r[b] && !grant_rr[b]));
  end

  // Grant at most one offered bank a cycle
  am_grant_offered :
  assume property (@(posedge i_clk) !i_rst_n || ((i_grant & ~req_valid) == '0));
  am_grant_one :
  assume property (@(posedge i_clk) !i_rst_n || ((i_grant & (i_grant - 1'b1)) == '0));

  always_comb begin
    grant_bank = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_grant[b]) begin
        grant_bank = BANK_W'(b);
      end
    end
  end
  assign grant_any = |i_grant;

  // Return a pipeline result four cycles after the grant (C1 to C5), with
  // the bank that sent it as rdc_dispatch adds it, unless the
  // request went to the miss tracker, which delivers it later, or the port
  // cancelled it in C2
  assign pipe_res  = pipe_valid_r[LATENCY-1] && !pipe_mshr_r[LATENCY-1];
  assign pipe_slot = pipe_slot_r[LATENCY-1];

  am_dlv_pending :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_dlv_valid || (pending_r[i_dlv_slot] && !pipe_res));

  assign res_valid = pipe_res || i_dlv_valid;
  assign res_slot  = pipe_res ? pipe_slot : i_dlv_slot;

  always_comb begin
    res           = '0;
    res.bank      = slot_bank_r[res_slot];
    res.slot      = res_slot;
    res.resp      = AXI_RESP_OKAY;
    res.wait_kind = i_wait_kind;
    res.wait_key  = i_wait_key;
    if (pipe_res && i_park) begin
      res.kind = RES_PARK;
    end else if (slot_write_r[res_slot]) begin
      res.kind = RES_WRITE;
    end else begin
      res.kind = RES_READ;
      res.resp = i_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
    res_data                    = '0;
    res_data[DATA_SLOT+:SLOT_W] = res_slot;
    res_data[DATA_LINE+:3]      = slot_line_r[res_slot];
    res_data[DATA_RESP+:2]      = res.resp;
  end

  // Follow the granted requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
      pending_r    <= '0;
      granted_r    <= '0;
      read_done_r  <= '0;
      write_done_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[LATENCY-2:1], pipe_valid_r[0] && !cancel, grant_any};
      if (pipe_valid_r[LATENCY-1] && pipe_mshr_r[LATENCY-1]) begin
        pending_r[pipe_slot] <= 1'b1;
      end
      if (i_dlv_valid) begin
        pending_r[i_dlv_slot] <= 1'b0;
      end
      if (cancel) begin
        granted_r[pipe_slot_r[0]] <= 1'b0;
      end
      if (grant_any) begin
        granted_r[req[grant_bank].slot] <= 1'b1;
      end
      if (res_valid) begin
        granted_r[res_slot] <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        read_done_r[s] <= read_done_r[s]
            + 2'(res_valid && (res.kind == RES_READ) && (res_slot == SLOT_W'(s)))
            - 2'(r_take && (r_slot == SLOT_W'(s)));
      end
      for (int l = 0; l < LINES; l++) begin
        if ((res_valid && (res.kind == RES_WRITE) && (slot_line_r[res_slot] == 3'(l)))
            && !(b_take && ((3'(l) == b_first) || (b_len && (3'(l) == b_first + 3'd1))))) begin
          write_done_r[l] <= write_done_r[l] + 4'd1;
        end else if (!(res_valid && (res.kind == RES_WRITE) && (slot_line_r[res_slot] == 3'(l)))
                     && (b_take && ((3'(l) == b_first) || (b_len && (3'(l) == b_first + 3'd1))))) begin
          write_done_r[l] <= write_done_r[l] - 4'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_slot_r <= {pipe_slot_r[LATENCY-2:0], req[grant_bank].slot};
    pipe_mshr_r <= {pipe_mshr_r[LATENCY-2:0], i_to_mshr};
    if (grant_any) begin
      slot_line_r[req[grant_bank].slot]  <= 3'(req[grant_bank].line);
      slot_write_r[req[grant_bank].slot] <= req[grant_bank].write;
      slot_bank_r[req[grant_bank].slot]  <= grant_bank;
    end
  end

  // Count the requests of each line from the grant to the result, delivery or cancel,
  // and look in C2 for another request of the same line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r    <= 1'b0;
      line_flight_r <= '0;
    end else begin
      c2_valid_r <= grant_any;
      for (int l = 0; l < LINES; l++) begin
        line_flight_r[l] <= line_flight_r[l]
            + 4'(grant_any && (3'(req[grant_bank].line) == 3'(l)))
            - 4'(res_valid && (slot_line_r[res_slot] == 3'(l)))
            - 4'(cancel && (c2_line_r == 3'(l)));
      end
    end
    c2_line_r <= 3'(req[grant_bank].line);
  end

  assign c2_line_busy = line_flight_r[c2_line_r] > 4'd1;

  // Follow the bursts of each ID from the address handshake to the last response
  assign r_slot = rdata[DATA_SLOT+:SLOT_W];
  assign r_expect_line = rq_line_r[rid][rq_head_r[rid]] + 3'(rq_beat_r[rid]);
  assign r_expect_last = (rq_beat_r[rid] == rq_len_r[rid][rq_head_r[rid]]);
  assign b_first = bq_line_r[bid][bq_head_r[bid]];
  assign b_len = bq_len_r[bid][bq_head_r[bid]];
  assign b_lines_done = (write_done_r[b_first] != '0)
      && (!b_len || (write_done_r[b_first+3'd1] != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_head_r  <= '0;
      rq_count_r <= '0;
      rq_beat_r  <= '0;
      bq_head_r  <= '0;
      bq_count_r <= '0;
      wq_head_r  <= '0;
      wq_count_r <= '0;
      w_beat_r   <= 1'b0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        if (ar_take && (i_arid == 1'(id))) begin
          rq_line_r[id][PTR_W'((rq_head_r[id]+rq_count_r[id])%BURSTS)] <= {1'b0, i_arline};
          rq_len_r[id][PTR_W'((rq_head_r[id]+rq_count_r[id])%BURSTS)]  <= i_arlen;
        end
        if (r_take && (rid == 1'(id))) begin
          rq_beat_r[id] <= !r_expect_last;
          if (r_expect_last) begin
            rq_head_r[id] <= PTR_W'((rq_head_r[id] + 1) % BURSTS);
          end
        end
        rq_count_r[id] <= rq_count_r[id] + QUEUE_W'(ar_take && (i_arid == 1'(id)))
            - QUEUE_W'(r_take && (rid == 1'(id)) && r_expect_last);

        if (aw_take && (i_awid == 1'(id))) begin
          bq_line_r[id][PTR_W'((bq_head_r[id]+bq_count_r[id])%BURSTS)] <= {1'b0, i_awline};
          bq_len_r[id][PTR_W'((bq_head_r[id]+bq_count_r[id])%BURSTS)]  <= i_awlen;
        end
        if (b_take && (bid == 1'(id))) begin
          bq_head_r[id] <= PTR_W'((bq_head_r[id] + 1) % BURSTS);
        end
        bq_count_r[id] <= bq_count_r[id] + QUEUE_W'(aw_take && (i_awid == 1'(id)))
            - QUEUE_W'(b_take && (bid == 1'(id)));
      end

      if (aw_take) begin
        wq_len_r[(PTR_W+1)'((wq_head_r+wq_count_r)%(BURSTS*2))] <= i_awlen;
      end
      if (w_take) begin
        w_beat_r <= (w_beat_r != wq_len_r[wq_head_r]);
        if (w_beat_r == wq_len_r[wq_head_r]) begin
          wq_head_r <= (PTR_W + 1)'((wq_head_r + 1) % (BURSTS * 2));
        end
      end
      wq_count_r <= wq_count_r + (QUEUE_W + 1)'(aw_take)
          - (QUEUE_W + 1)'(w_take && (w_beat_r == wq_len_r[wq_head_r]));
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      buffered[s] = read_done_r[s] != '0;
    end
  end

  // Remember an R beat or B held by the master
  always_ff @(posedge i_clk) begin
    rhold_r <= i_rst_n && rvalid && !i_rready;
    rid_r   <= rid;
    rdata_r <= rdata;
    rlast_r <= rlast;
    bhold_r <= i_rst_n && bvalid && !i_bready;
    bid_r   <= bid;
  end

  // Follow the MSHR claim of every slot: a park for want of an MSHR gives it, a retry
  // at once keeps it, and every other result takes it away
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
    end else if (res_valid) begin
      claim_r[res_slot] <= (res.kind == RES_PARK)
          && ((i_wait_kind == WAIT_MSHR_ANY) || ((i_wait_kind == WAIT_NOW) && claim_r[res_slot]));
    end
  end

  // Count the cycles the watched slot waits to be offered again after a park
  // with WAIT_NOW, leaving out the cycles in which its bank is offered a
  // request and does not take it
  assign watch_bank = slot_bank_r[watch_r];
  assign watch_offered = req_valid[watch_bank] && (req[watch_bank].slot == watch_r);
  assign watch_parks = pipe_res && i_park && (pipe_slot == watch_r) && (i_wait_kind == WAIT_NOW);
  assign watch_counted = parked_r && !watch_offered
      && !(req_valid[watch_bank] && !i_grant[watch_bank]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r    <= 1'b0;
      wake_wait_r <= '0;
    end else if (watch_parks) begin
      parked_r    <= 1'b1;
      wake_wait_r <= '0;
    end else if (watch_offered) begin
      parked_r    <= 1'b0;
      wake_wait_r <= '0;
    end else if (watch_counted && (wake_wait_r != '1)) begin
      wake_wait_r <= wake_wait_r + 1'b1;
    end
  end

  // Check that every R beat is the next beat of the oldest read of its ID,
  // with the data and response of a result that arrived for it
  a_r_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rvalid || (rq_count_r[rid] != '0));
  a_r_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rvalid || ((rdata[DATA_LINE+:3] == r_expect_line) && (rlast == r_expect_last)));
  a_r_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rvalid || ((read_done_r[r_slot] != '0) && (rresp == rdata[DATA_RESP+:2])
                && (rdata[DATA_W-1:DATA_USED] == '0) && (ruser == '0)));

  // Check that every B is for the oldest write of its ID, once all its lines are done
  a_b_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bvalid || (bq_count_r[bid] != '0));
  a_b_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bvalid || (b_lines_done && (bresp == AXI_RESP_OKAY)));

  // Check that R and B hold until taken
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rhold_r || (rvalid && (rid == rid_r) && (rdata == rdata_r) && (rlast == rlast_r)));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bhold_r || (bvalid && (bid == bid_r)));

  // Check that a slot is granted only while it has no request in flight
  a_offer_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !grant_any || !granted_r[req[grant_bank].slot]);

  // Check that a request reaches C3 only while no other request of its line is in
  // flight, and that only a request granted in the cycle before is cancelled
  a_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !c2_valid_r || cancel || !c2_line_busy);
  a_cancel_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cancel || c2_valid_r);

  // Check that a request carries a grant exactly while its slot holds the claim, and
  // that the port reports a claimant only while it flags one
  a_grant_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !grant_any || (req[grant_bank].mshr_grant == claim_r[req[grant_bank].slot]));
  a_report_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (oldest_valid & ~wait_any) == '0);

  // Check that a parked request is offered again within the bound
  a_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_wait_r < 4'(WAKE_BOUND));

  // Reach a buffered result, two IDs in flight and a wake-up
  c_buffered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_take && (buffered & ~(SLOTS'(1) << r_slot)) != '0);
  c_two_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    r_take && (rq_count_r[!rid] != '0) && (rq_count_r[rid] == 2'd2));
  c_wake :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) parked_r && watch_offered);
  c_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cancel);
  c_claim_report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) oldest_valid != '0);

`ifndef SYNTHESIS
  // Reach a B of a burst of two lines
  c_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_take && b_len);

  // Check the same in implication form
  a_r_order_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rvalid |-> (rq_count_r[rid] != '0) && (rdata[DATA_LINE+:3] == r_expect_line)
               && (rlast == r_expect_last));
  a_r_result_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rvalid |-> (read_done_r[r_slot] != '0) && (rresp == rdata[DATA_RESP+:2]));
  a_b_order_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid |-> (bq_count_r[bid] != '0) && b_lines_done && (bresp == AXI_RESP_OKAY));
  a_r_stable_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rvalid && !i_rready |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rlast
  ));
  a_b_stable_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid && !i_bready |=> bvalid && $stable(
      bid
  ));
  a_offer_idle_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_any |-> !granted_r[req[grant_bank].slot]);
  a_line_alone_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_valid_r && !cancel |-> !c2_line_busy);
  a_cancel_granted_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |-> c2_valid_r);
  a_wake_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    parked_r && (wake_wait_r == 4'(WAKE_BOUND - 1)) |-> !watch_counted);
`endif

endmodule

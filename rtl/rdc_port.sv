// AXI4 lookup port

module rdc_port
  import rdc_pkg::*;
#(
    parameter int AXI_ID_W = 8,
    parameter int PORT     = 0
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_init_done,
    input logic [PART_W-1:0] i_part,

    // AXI4 read address and data
    input  logic                i_axi_arvalid,
    output logic                o_axi_arready,
    input  logic [AXI_ID_W-1:0] i_axi_arid,
    // Byte offset inside the line is ignored: every beat is a whole line
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ADDR_W-1:0] i_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         7:0] i_axi_arlen,
    input  logic [         2:0] i_axi_arsize,
    input  logic [         1:0] i_axi_arburst,
    output logic                o_axi_rvalid,
    input  logic                i_axi_rready,
    output logic [AXI_ID_W-1:0] o_axi_rid,
    output logic [  DATA_W-1:0] o_axi_rdata,
    output logic [         1:0] o_axi_rresp,
    output logic                o_axi_rlast,
    output logic [ RUSER_W-1:0] o_axi_ruser,

    // AXI4 write address, data and response
    input  logic                i_axi_awvalid,
    output logic                o_axi_awready,
    input  logic [AXI_ID_W-1:0] i_axi_awid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ADDR_W-1:0] i_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         7:0] i_axi_awlen,
    input  logic [         2:0] i_axi_awsize,
    input  logic [         1:0] i_axi_awburst,
    input  logic                i_axi_wvalid,
    output logic                o_axi_wready,
    input  logic [  DATA_W-1:0] i_axi_wdata,
    input  logic [  STRB_W-1:0] i_axi_wstrb,
    input  logic                i_axi_wlast,
    output logic                o_axi_bvalid,
    input  logic                i_axi_bready,
    output logic [AXI_ID_W-1:0] o_axi_bid,
    output logic [         1:0] o_axi_bresp,

    // Line requests, head of each bank queue
    output logic      [NUM_BANKS-1:0] o_req_valid,
    output bank_req_t [NUM_BANKS-1:0] o_req,
    input  logic      [NUM_BANKS-1:0] i_req_grant,

    // Drop the request granted in the cycle before, now in the bank's C2
    output logic o_req_cancel,

    // Write data, the cycle after a write is granted
    output logic   o_wdata_valid,
    output wdata_t o_wdata,

    // Slot results
    input logic                   i_res_valid,
    input port_res_t              i_res,
    input logic      [DATA_W-1:0] i_res_data,

    // Wake events of every bank
    input wake_t [NUM_BANKS-1:0] i_wake,

    // MSHR claimants of this port and the oldest parked one of every port
    output logic       [NUM_BANKS-1:0]                o_mshr_wait_any,
    output logic       [NUM_BANKS-1:0]                o_mshr_oldest_valid,
    output claim_age_t [NUM_BANKS-1:0]                o_mshr_oldest_age,
    input  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] i_mshr_oldest_valid,
    input  claim_age_t [NUM_PORTS-1:0][NUM_BANKS-1:0] i_mshr_oldest_age,

    // Speculative R beat transferred
    output logic                 o_rbeat_valid,
    output logic [SPEC_ID_W-1:0] o_rbeat_id
);

  localparam int LINE_KEY_W = WAKE_KEY_W;
  localparam int YIELD_LIMIT = 4;
  localparam int YIELD_W = $clog2(YIELD_LIMIT + 1);

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_WAIT   = 3'd1,
    SLOT_QUEUED = 3'd2,
    SLOT_BANK   = 3'd3,
    SLOT_PARKED = 3'd4,
    SLOT_DONE   = 3'd5
  } slot_state_e;

  // Response slot; the line and partition are kept in each bank queue's RAM
  typedef struct packed {
    slot_state_e           state;
    logic [LINE_KEY_W-1:0] line_key;
    logic [BANK_W-1:0]     bank;
    logic                  write;
    logic                  err;
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    logic                  wdata_ok;
    logic                  line_blocked;
    logic                  line_tail;
    logic [SLOT_W-1:0]     line_pred;
    logic                  id_head;
    logic                  id_tail;
    logic                  id_succ_valid;
    logic [SLOT_W-1:0]     id_pred;
    wait_e                 wait_kind;
    logic [MSHR_W-1:0]     wait_key;
    logic                  mshr_claim;
  } slot_t;

  slot_t     [      SLOTS-1:0]                 slot_r;
  slot_t     [      SLOTS-1:0]                 slot_nxt;
  logic      [      SLOTS-1:0]                 occupied;
  logic      [      SLOTS-1:0]                 unfinished;
  logic      [      SLOTS-1:0]                 parked;
  logic      [      SLOTS-1:0]                 slot_wake;
  logic      [      SLOTS-1:0][    BANK_W-1:0] slot_bank;
  wait_e     [      SLOTS-1:0]                 slot_wait_kind;
  logic      [      SLOTS-1:0][    MSHR_W-1:0] slot_wait_key;
  logic      [      SLOTS-1:0]                 slot_write;
  logic      [      SLOTS-1:0]                 line_tail;
  logic      [      SLOTS-1:0][LINE_KEY_W-1:0] slot_line_key;
  logic      [      SLOTS-1:0]                 id_tail;
  logic      [      SLOTS-1:0]                 slot_claim;
  claim_age_t [     SLOTS-1:0]                 slot_age_r;
  logic      [  NUM_BANKS-1:0]                 wait_any;
  logic      [  NUM_BANKS-1:0]                 wait_any_r;
  logic      [      AGE_W-1:0]                 age_r;

  // Allocation
  logic                                        free_avail_r;
  logic      [     SLOT_W-1:0]                 free_idx_r;
  logic      [      SLOTS-1:0]                 free_vec;
  logic                                        free_avail_nxt;
  logic      [     SLOT_W-1:0]                 free_idx_nxt;
  logic                                        alloc;
  logic      [      SLOTS-1:0]                 alloc_vec;
  logic      [     BANK_W-1:0]                 alloc_bank;
  logic      [      SLOTS-1:0]                 finish_vec;
  logic                                        id_live;
  logic                                        line_live;
  logic                                        line_found;
  slot_t                                       new_slot;

  // Line in the split register
  logic                                        beat_write;
  logic                                        beat_err;
  logic                                        beat_err_acc;
  logic      [   AXI_ID_W-1:0]                 beat_id;
  logic      [LINE_ADDR_W-1:0]                 beat_line;
  logic      [ LINE_KEY_W-1:0]                 beat_key;
  logic                                        beat_last;
  logic      [      AGE_W-1:0]                 beat_age;
  logic      [      SLOTS-1:0]                 line_hit;
  logic      [     SLOT_W-1:0]                 line_pred;
  logic      [      SLOTS-1:0]                 id_hit;
  logic      [     SLOT_W-1:0]                 id_pred;

  // Dispatch
  logic      [  NUM_BANKS-1:0]                 beat_offer;
  logic      [  NUM_BANKS-1:0]                 bypass_req;
  logic                                        bypass_grant;
  logic                                        cancel_r;
  logic      [  NUM_BANKS-1:0]                 head_valid;
  bank_req_t [  NUM_BANKS-1:0]                 head;
  logic      [  NUM_BANKS-1:0][     SLOTS-1:0] bank_ready;
  logic      [  NUM_BANKS-1:0][     SLOTS-1:0] take;
  logic      [  NUM_BANKS-1:0]                 new_valid;
  logic      [  NUM_BANKS-1:0]                 queue_empty;
  logic      [  NUM_BANKS-1:0]                 alloc_here;
  bank_req_t                                   new_req;
  logic      [  NUM_BANKS-1:0]                 req_offer;
  logic      [  NUM_BANKS-1:0]                 req_fresh;
  logic      [  NUM_BANKS-1:0]                 req_yield;
  logic      [  NUM_BANKS-1:0]                 bank_claimed;
  logic      [  NUM_BANKS-1:0]                 bank_parked;
  logic      [  NUM_BANKS-1:0][   YIELD_W-1:0] yield_wait_r;
  logic      [  NUM_BANKS-1:0][   YIELD_W-1:0] yield_wait_nxt;
  logic      [  NUM_BANKS-1:0]                 yield_armed_r;
  logic      [      SLOTS-1:0]                 take_vec;
  logic      [      SLOTS-1:0]                 grant_vec;

  // Write data
  logic                                        init_done_r;
  logic                                        w_done;
  logic      [      SLOTS-1:0]                 w_vec;
  logic      [     SLOT_W-1:0]                 w_slot;
  logic                                        wbuf_re;
  logic      [     SLOT_W-1:0]                 wbuf_raddr;
  logic                                        wbuf_taken;

  // Results and wakes
  logic                                        res_valid_r;
  port_res_t                                   res_r;
  logic      [     DATA_W-1:0]                 res_data_r;
  logic                                        res_final;
  logic                                        res_park;
  logic                                        res_read;
  logic      [      SLOTS-1:0]                 res_vec;
  logic      [      SLOTS-1:0]                 unblock_vec;
  logic                                        park_wake;
  logic      [     BANK_W-1:0]                 res_bank;
  logic                                        res_retry;
  logic      [  NUM_BANKS-1:0]                 claim_wake;
  logic      [  NUM_BANKS-1:0][    SLOT_W-1:0] claim_slot;
  logic      [      SLOTS-1:0]                 claim_vec;

  // Retirement
  logic      [      SLOTS-1:0]                 read_ready;
  logic      [      SLOTS-1:0]                 id_head;
  logic      [      SLOTS-1:0][    SLOT_W-1:0] id_pred_slot;
  logic      [      SLOTS-1:0][  AXI_ID_W-1:0] slot_id;
  logic      [      SLOTS-1:0][           1:0] slot_resp;
  logic      [      SLOTS-1:0]                 slot_err;
  logic      [      SLOTS-1:0]                 slot_last;
  logic      [      SLOTS-1:0]                 write_mid;
  logic      [      SLOTS-1:0]                 write_last;
  logic                                        read_land;
  logic      [     SLOT_W-1:0]                 read_land_slot;
  logic                                        read_bypass;
  logic                                        write_retire;
  logic      [     SLOT_W-1:0]                 write_retire_slot;
  logic      [      SLOTS-1:0]                 retire_vec;
  logic      [      SLOTS-1:0]                 read_pred_hit;
  logic      [      SLOTS-1:0]                 write_pred_hit;
  logic      [      SLOTS-1:0]                 head_vec;
  logic      [      SLOTS-1:0]                 inherit_vec;
  logic                                        write_orphan_err;
  logic                                        write_succ_valid;
  logic                                        write_last_line;
  logic      [            1:0]                 write_resp;

  function automatic logic [SLOTS-1:0] slot_onehot(input logic valid, input logic [SLOT_W-1:0] idx);
    return valid ? (SLOTS'(1) << idx) : '0;
  endfunction

  // Decode slot states
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      occupied[s] = slot_r[s].state != SLOT_FREE;
      unfinished[s] = !slot_r[s].err && (slot_r[s].state inside {SLOT_WAIT, SLOT_QUEUED, SLOT_BANK, SLOT_PARKED});
      parked[s] = slot_r[s].state == SLOT_PARKED;
      slot_bank[s] = slot_r[s].bank;
      slot_wait_kind[s] = slot_r[s].wait_kind;
      slot_wait_key[s] = slot_r[s].wait_key;
      slot_write[s] = slot_r[s].write;
      line_tail[s] = slot_r[s].line_tail;
      slot_line_key[s] = slot_r[s].line_key;
      id_tail[s] = slot_r[s].id_tail;
      slot_claim[s] = slot_r[s].mshr_claim;
      slot_id[s] = slot_r[s].id;
      slot_resp[s] = slot_r[s].resp;
      slot_err[s] = slot_r[s].err;
      slot_last[s] = slot_r[s].last;
      id_head[s] = slot_r[s].id_head;
      id_pred_slot[s] = slot_r[s].id_pred;
      read_ready[s] = slot_r[s].state == SLOT_DONE && !slot_r[s].write;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_ready[b][s] = slot_r[s].state == SLOT_WAIT && !slot_r[s].err && !slot_r[s].line_blocked
                           && (!slot_r[s].write || slot_r[s].wdata_ok)
                           && slot_r[s].bank == BANK_W'(b);
      end
    end
  end

  // Pick the free slot for the next cycle
  always_comb begin
    free_vec = ~occupied & ~alloc_vec;
    free_avail_nxt = |free_vec;
    free_idx_nxt = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (free_vec[s]) begin
        free_idx_nxt = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_avail_r <= 1'b0;
      free_idx_r   <= '0;
    end else begin
      free_avail_r <= free_avail_nxt;
      free_idx_r   <= free_idx_nxt;
    end
  end

  // Count cycles for the acceptance stamps; every port counts alike from reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      age_r <= age_r + 1'b1;
    end
  end

  // Register the end of the tag initialization before it reaches the AXI readies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
    end
  end

  // Split bursts into line requests
  rdc_port_split #(
      .AXI_ID_W  (AXI_ID_W),
      .LINE_KEY_W(LINE_KEY_W)
  ) u_split (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done_r),
      .i_age            (age_r),
      .i_axi_arvalid    (i_axi_arvalid),
      .o_axi_arready    (o_axi_arready),
      .i_axi_arid       (i_axi_arid),
      .i_axi_araddr     (i_axi_araddr),
      .i_axi_arlen      (i_axi_arlen),
      .i_axi_arsize     (i_axi_arsize),
      .i_axi_arburst    (i_axi_arburst),
      .i_axi_awvalid    (i_axi_awvalid),
      .o_axi_awready    (o_axi_awready),
      .i_axi_awid       (i_axi_awid),
      .i_axi_awaddr     (i_axi_awaddr),
      .i_axi_awlen      (i_axi_awlen),
      .i_axi_awsize     (i_axi_awsize),
      .i_axi_awburst    (i_axi_awburst),
      .i_free_avail     (free_avail_r),
      .i_free_avail_nxt (free_avail_nxt),
      .o_alloc          (alloc),
      .o_beat_offer     (beat_offer),
      .i_unfinished     (unfinished),
      .i_occupied       (occupied),
      .i_line_tail      (line_tail),
      .i_line_key       (slot_line_key),
      .i_id_tail        (id_tail),
      .i_write          (slot_write),
      .i_id             (slot_id),
      .i_orphan_err     (write_orphan_err),
      .o_beat_write     (beat_write),
      .o_beat_err       (beat_err),
      .o_beat_err_acc   (beat_err_acc),
      .o_beat_id        (beat_id),
      .o_beat_line      (beat_line),
      .o_beat_key       (beat_key),
      .o_beat_last      (beat_last),
      .o_beat_age       (beat_age),
      .o_line_hit       (line_hit),
      .o_line_pred      (line_pred),
      .o_id_hit         (id_hit),
      .o_id_pred        (id_pred)
  );

  // Keep the predecessors that do not finish or retire in this cycle
  assign alloc_vec = slot_onehot(alloc, free_idx_r);
  assign alloc_bank = line_bank(beat_line);
  assign finish_vec = res_final ? res_vec : '0;
  assign line_found = |line_hit;
  assign line_live = |(line_hit & ~finish_vec);
  assign id_live = |(id_hit & ~retire_vec);

  // Dispatch straight from the split register when the bank queue is empty
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bypass_req[b] = beat_offer[b] && queue_empty[b];
      new_valid[b] = alloc && !beat_err && !beat_write && !line_found
                     && (alloc_bank == BANK_W'(b));
      alloc_here[b] = alloc && !beat_err && (alloc_bank == BANK_W'(b));
    end
  end

  assign bypass_grant = |(bypass_req & i_req_grant);

  // Cancel a granted read that has an unfinished request of its line ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= 1'b0;
    end else begin
      cancel_r <= bypass_grant && line_found;
    end
  end

  assign o_req_cancel = cancel_r;

  always_comb begin
    new_req = '0;
    new_req.slot = free_idx_r;
    new_req.line = beat_line;
    new_req.write = beat_write;
    new_req.part = i_part;
  end

  always_comb begin
    new_slot = '0;
    new_slot.line_key = beat_key;
    new_slot.bank = alloc_bank;
    new_slot.write = beat_write;
    new_slot.err = beat_err;
    new_slot.last = beat_last;
    new_slot.id = beat_id;
    new_slot.resp = (beat_err || (beat_write && beat_err_acc)) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    new_slot.line_blocked = line_live;
    new_slot.line_tail = !beat_err;
    new_slot.line_pred = line_pred;
    new_slot.id_head = !id_live;
    new_slot.id_pred = id_pred;
    new_slot.id_tail = 1'b1;
    new_slot.wait_kind = WAIT_NOW;
    if (beat_err) begin
      new_slot.state = beat_write ? SLOT_WAIT : SLOT_DONE;
    end else if (bypass_grant && !line_found) begin
      new_slot.state = SLOT_BANK;
    end else if (beat_write || line_found) begin
      // Keep a read whose predecessor finishes in this cycle out of the queue; it waits
      // unblocked and dispatches from its slot, so queueing never waits for the result
      new_slot.state = SLOT_WAIT;
    end else begin
      new_slot.state = SLOT_QUEUED;
    end
  end

  // Queue requests per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    rdc_port_queue u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_ready       (bank_ready[b]),
        .i_alloc_valid (alloc_here[b]),
        .i_alloc_req   (new_req),
        .i_new_valid   (new_valid[b]),
        .i_new_req     (new_req),
        .i_bypass_grant(bypass_req[b] && i_req_grant[b]),
        .o_empty       (queue_empty[b]),
        .i_retry_valid (res_retry && (res_bank == BANK_W'(b))),
        .i_retry_slot  (res_r.slot),
        .i_claim_valid (claim_wake[b]),
        .i_claim_slot  (claim_slot[b]),
        .o_head_valid  (head_valid[b]),
        .o_head        (head[b]),
        .i_grant       (i_req_grant[b]),
        .o_take        (take[b])
    );
  end

  // Read the write data buffer whenever a write head is offered, so that its enable
  // comes from registers; the grant only selects the address and marks the data valid
  always_comb begin
    take_vec = '0;
    grant_vec = '0;
    wbuf_re = 1'b0;
    wbuf_raddr = '0;
    wbuf_taken = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      take_vec |= take[b];
      grant_vec |= slot_onehot(head_valid[b] && i_req_grant[b], head[b].slot);
      wbuf_re |= head_valid[b] && head[b].write;
      if (i_req_grant[b] && head[b].write) begin
        wbuf_raddr |= head[b].slot;
        wbuf_taken |= head_valid[b];
      end
      req_offer[b] = head_valid[b] || bypass_req[b];
      o_req[b] = head_valid[b] ? head[b] : new_req;
    end
  end

  // Let a bank with MSHR claimants parked in any port yield the port to the other
  // banks, since a new miss of that bank parks behind them. A request that has waited
  // YIELD_LIMIT cycles no longer yields, so that a claimant still takes its MSHR soon.
  // Take the reports of the other ports and the wait limit through registers, so that
  // the request valids pass only the offers and a few gates
  always_comb begin
    bank_claimed = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bank_claimed |= i_mshr_oldest_valid[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_parked <= '0;
    end else begin
      bank_parked <= bank_claimed;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_fresh[b] = req_offer[b] && !bank_parked[b];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_yield[b] = yield_armed_r[b] && (|(req_fresh & ~(NUM_BANKS'(1) << b)));
      o_req_valid[b] = req_offer[b] && !req_yield[b];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!req_offer[b] || i_req_grant[b]) begin
        yield_wait_nxt[b] = '0;
      end else if (yield_wait_r[b] != YIELD_W'(YIELD_LIMIT)) begin
        yield_wait_nxt[b] = yield_wait_r[b] + 1'b1;
      end else begin
        yield_wait_nxt[b] = yield_wait_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yield_wait_r  <= '0;
      yield_armed_r <= '0;
    end else begin
      yield_wait_r <= yield_wait_nxt;
      for (int b = 0; b < NUM_BANKS; b++) begin
        yield_armed_r[b] <= bank_claimed[b] && (yield_wait_nxt[b] != YIELD_W'(YIELD_LIMIT));
      end
    end
  end

  // Buffer write data
  rdc_port_wdata u_wdata (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done_r),
      .i_alloc      (alloc && beat_write),
      .i_alloc_slot (free_idx_r),
      .i_axi_wvalid (i_axi_wvalid),
      .o_axi_wready (o_axi_wready),
      .i_axi_wdata  (i_axi_wdata),
      .i_axi_wstrb  (i_axi_wstrb),
      .o_w_done     (w_done),
      .o_w_vec      (w_vec),
      .o_w_slot     (w_slot),
      .i_read       (wbuf_re),
      .i_read_slot  (wbuf_raddr),
      .i_read_taken (wbuf_taken),
      .o_wdata_valid(o_wdata_valid),
      .o_wdata      (o_wdata)
  );

  // Register the result before it reaches the slot table. The R path takes the
  // registered copy in the same cycle, which keeps the hit latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_r       <= '0;
    end else begin
      res_valid_r <= i_res_valid;
      res_r       <= i_res;
    end
  end

  // Load result data in every cycle (not reset). The valid arrives late and would
  // otherwise enable all 512 bits, and the data is read only with the registered valid.
  always_ff @(posedge i_clk) begin
    res_data_r <= i_res_data;
  end

  // Decode results
  assign res_final = res_valid_r && (res_r.kind != RES_PARK);
  assign res_park  = res_valid_r && (res_r.kind == RES_PARK);
  assign res_read  = res_valid_r && (res_r.kind == RES_READ);
  assign res_vec   = slot_onehot(res_valid_r, res_r.slot);
  assign res_bank  = res_r.bank;

  // Unblock the same-line successor; every blocked slot compares its predecessor with
  // the finishing slot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      unblock_vec[s] = res_final && slot_r[s].line_blocked && (slot_r[s].line_pred == res_r.slot);
    end
  end

  // Wake parked requests
  rdc_port_wake #(
      .PORT(PORT)
  ) u_wake (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wake         (i_wake),
      .i_parked       (parked),
      .i_bank         (slot_bank),
      .i_wait_kind    (slot_wait_kind),
      .i_wait_key     (slot_wait_key),
      .i_line_key     (slot_line_key),
      .i_claim        (slot_claim),
      .i_age          (slot_age_r),
      .i_park_valid   (res_park),
      .i_park_bank    (res_bank),
      .i_park_kind    (res_r.wait_kind),
      .i_park_key     (res_r.wait_key),
      .i_park_line_key(slot_line_key[res_r.slot]),
      .o_park_wake    (park_wake),
      .o_slot_wake    (slot_wake),
      .o_oldest_valid (o_mshr_oldest_valid),
      .o_oldest_age   (o_mshr_oldest_age),
      .i_oldest_valid (i_mshr_oldest_valid),
      .i_oldest_age   (i_mshr_oldest_age),
      .o_claim_wake   (claim_wake),
      .o_claim_slot   (claim_slot)
  );

  // Send a claimant that must look again at once back through the claimant queue,
  // so that it keeps its turn among the woken claimants
  assign res_retry = res_park && slot_r[res_r.slot].mshr_claim && (res_r.wait_kind == WAIT_NOW);

  always_comb begin
    claim_vec = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      claim_vec |= slot_onehot(claim_wake[b], claim_slot[b]);
    end
  end

  // Flag the banks with claimants that have not gone back to the bank yet
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wait_any[b] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        wait_any[b] |= slot_r[s].mshr_claim && (slot_r[s].bank == BANK_W'(b))
                       && (slot_r[s].state inside {SLOT_PARKED, SLOT_QUEUED});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_any_r <= '0;
    end else begin
      wait_any_r <= wait_any;
    end
  end

  assign o_mshr_wait_any = wait_any_r;

  // Offer ID heads for retirement
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      write_mid[s] = slot_r[s].state == SLOT_DONE && slot_r[s].write && slot_r[s].id_head && !slot_r[s].last
                     && (slot_r[s].id_succ_valid || !alloc);
      write_last[s] = slot_r[s].state == SLOT_DONE && slot_r[s].write && slot_r[s].id_head && slot_r[s].last;
    end
  end

  rdc_port_resp #(
      .AXI_ID_W(AXI_ID_W)
  ) u_resp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_read_ready       (read_ready),
      .i_id_head          (id_head),
      .i_id_pred          (id_pred_slot),
      .i_occupied         (occupied),
      .i_slot_id          (slot_id),
      .i_slot_resp        (slot_resp),
      .i_slot_err         (slot_err),
      .i_slot_last        (slot_last),
      .i_write_mid        (write_mid),
      .i_write_last       (write_last),
      .i_res_valid        (res_read),
      .i_res_slot         (res_r.slot),
      .i_res_resp         (res_r.resp),
      .i_res_ruser        (res_r.ruser),
      .i_res_data         (res_data_r),
      .o_read_land        (read_land),
      .o_read_land_slot   (read_land_slot),
      .o_read_bypass      (read_bypass),
      .o_write_retire     (write_retire),
      .o_write_retire_slot(write_retire_slot),
      .o_axi_rvalid       (o_axi_rvalid),
      .i_axi_rready       (i_axi_rready),
      .o_axi_rid          (o_axi_rid),
      .o_axi_rdata        (o_axi_rdata),
      .o_axi_rresp        (o_axi_rresp),
      .o_axi_rlast        (o_axi_rlast),
      .o_axi_ruser        (o_axi_ruser),
      .o_axi_bvalid       (o_axi_bvalid),
      .i_axi_bready       (i_axi_bready),
      .o_axi_bid          (o_axi_bid),
      .o_axi_bresp        (o_axi_bresp),
      .o_rbeat_valid      (o_rbeat_valid),
      .o_rbeat_id         (o_rbeat_id)
  );

  // Decode the retired slots
  assign write_succ_valid = slot_r[write_retire_slot].id_succ_valid;
  assign write_last_line = slot_r[write_retire_slot].last;
  assign write_resp = slot_r[write_retire_slot].resp;

  // Hand the error of a middle write line that retires before its successor has a
  // slot to the split register
  assign write_orphan_err = write_retire && !write_last_line && !write_succ_valid
                            && (write_resp != AXI_RESP_OKAY);

  // Pass the ID head on; every slot behind a head compares its predecessor with the
  // retiring slots
  always_comb begin
    retire_vec = slot_onehot(read_land, read_land_slot) | (read_bypass ? res_vec : '0) |
        slot_onehot(write_retire, write_retire_slot);
    for (int s = 0; s < SLOTS; s++) begin
      read_pred_hit[s] = occupied[s] && !slot_r[s].id_head
                         && ((read_land && (slot_r[s].id_pred == read_land_slot))
                             || (read_bypass && (slot_r[s].id_pred == res_r.slot)));
      write_pred_hit[s] = write_retire && occupied[s] && !slot_r[s].id_head
                          && (slot_r[s].id_pred == write_retire_slot);
    end
    head_vec = read_pred_hit | write_pred_hit;
    inherit_vec = write_last_line ? '0 : write_pred_hit;
  end

  // Update the slot table
  always_comb begin
    slot_nxt = slot_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc_vec[s]) begin
        slot_nxt[s] = new_slot;
      end else begin
        // Move through the dispatch states; a woken claimant is queued at once
        if (slot_wake[s]) begin
          slot_nxt[s].state = SLOT_WAIT;
        end
        if (claim_vec[s]) begin
          slot_nxt[s].state = SLOT_QUEUED;
        end
        if (take_vec[s]) begin
          slot_nxt[s].state = SLOT_QUEUED;
        end
        if (grant_vec[s]) begin
          slot_nxt[s].state = SLOT_BANK;
        end

        // Mark write data present
        if (w_vec[s]) begin
          slot_nxt[s].wdata_ok = 1'b1;
          if (slot_r[s].err) begin
            slot_nxt[s].state = SLOT_DONE;
          end
        end

        // Take the result
        // A park for want of an MSHR makes the slot a claimant, which it stays through
        // retries and further such parks
        if (res_vec[s]) begin
          if (res_retry) begin
            slot_nxt[s].state = SLOT_QUEUED;
          end else if (res_park) begin
            slot_nxt[s].state = park_wake ? SLOT_WAIT : SLOT_PARKED;
          end else begin
            slot_nxt[s].state = SLOT_DONE;
          end
          if (res_park) begin
            slot_nxt[s].wait_kind = res_r.wait_kind;
            slot_nxt[s].wait_key = res_r.wait_key;
          end
          slot_nxt[s].mshr_claim = res_park && ((res_r.wait_kind == WAIT_MSHR_ANY) || res_retry);
        end
        if (unblock_vec[s]) begin
          slot_nxt[s].line_blocked = 1'b0;
        end

        // Gather errors into the line that reports B
        slot_nxt[s].resp = slot_r[s].resp
                         | ((res_vec[s] && res_final) ? res_r.resp : AXI_RESP_OKAY)
                         | (inherit_vec[s] ? write_resp : AXI_RESP_OKAY);

        // Retire and pass the ID head on
        if (retire_vec[s]) begin
          slot_nxt[s].state = SLOT_FREE;
        end
        if (head_vec[s]) begin
          slot_nxt[s].id_head = 1'b1;
        end

        // Link the new slot behind its predecessors
        if (alloc && id_hit[s] && !retire_vec[s]) begin
          slot_nxt[s].id_tail = 1'b0;
          slot_nxt[s].id_succ_valid = 1'b1;
        end
        if (alloc && line_hit[s]) begin
          slot_nxt[s].line_tail = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_nxt;
    end
  end

  // Stamp each slot at allocation, and mark a stamp that nears half the stamp
  // range behind the count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_age_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_vec[s]) begin
          slot_age_r[s] <= '{old: 1'b0, stamp: beat_age};
        end else if (age_far(age_r, slot_age_r[s].stamp)) begin
          slot_age_r[s].old <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] head_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      head_ok[b] = line_bank(head[b].line) == BANK_W'(b) && !slot_r[head[b].slot].line_blocked &&
          slot_r[head[b].slot].state == SLOT_QUEUED && slot_r[head[b].slot].bank == BANK_W'(b) &&
          head[b].write == slot_r[head[b].slot].write;
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !occupied[free_idx_r]);
  a_res_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_valid_r |-> slot_r[res_r.slot].state == SLOT_BANK);
  a_res_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_valid_r |-> res_r.bank == slot_r[res_r.slot].bank);
  a_res_kind_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_final |-> ((res_r.kind == RES_WRITE) == slot_r[res_r.slot].write));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_grant & ~o_req_valid) == '0);
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_req_grant));
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_done |-> ($past(
      i_axi_wlast
  ) == slot_r[w_slot].last));
  a_w_after_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_done |-> slot_r[w_slot].write && !slot_r[w_slot].wdata_ok);
  a_yield_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (req_offer & ~o_req_valid & ~req_yield) == '0);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_yield_check
    a_yield_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_offer[b] && yield_wait_r[b] == YIELD_W'(YIELD_LIMIT) |-> o_req_valid[b]);
    a_yield_armed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      yield_armed_r[b] == (bank_parked[b] && (yield_wait_r[b] != YIELD_W'(YIELD_LIMIT))));
  end
  a_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_valid & ~head_ok) == '0);
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_bank_unblocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r[s].state == SLOT_BANK |-> !slot_r[s].line_blocked);
  end
`endif

endmodule

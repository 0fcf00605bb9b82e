// AXI4 lookup port

module rdc_port
  import rdc_pkg::*;
#(
    parameter int AXI_ID_W = 8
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

    // Write data, the cycle after a write is granted
    output logic   o_wdata_valid,
    output wdata_t o_wdata,

    // Slot results
    input logic                   i_res_valid,
    input port_res_t              i_res,
    input logic      [DATA_W-1:0] i_res_data,

    // Wake events of every bank
    input wake_t [NUM_BANKS-1:0] i_wake,

    // Speculative R beat transferred
    output logic                 o_rbeat_valid,
    output logic [SPEC_ID_W-1:0] o_rbeat_id
);

  localparam int LEN_W = 8;
  localparam int WRAP_W = 4;
  localparam int WAKE_HISTORY = 3;
  localparam int WQ_COUNT_W = $clog2(SLOTS + 1);
  localparam int LINE_KEY_W = 16;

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
    logic                  line_succ_valid;
    logic [SLOT_W-1:0]     line_succ;
    logic                  id_head;
    logic                  id_tail;
    logic                  id_succ_valid;
    logic [SLOT_W-1:0]     id_succ;
    wait_e                 wait_kind;
    logic [MSHR_W-1:0]     wait_key;
  } slot_t;

  // Next line request of the burst being split
  typedef struct packed {
    logic                   write;
    logic                   err;
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [LEN_W-1:0]       left;
    logic                   wrap;
    logic [WRAP_W-1:0]      wrap_mask;
    logic                   err_acc;
    logic                   line_pred_valid;
    logic [SLOT_W-1:0]      line_pred;
    logic                   id_pred_valid;
    logic [SLOT_W-1:0]      id_pred;
  } beat_t;

  slot_t     [        SLOTS-1:0]               slot_r;
  slot_t     [        SLOTS-1:0]               slot_nxt;
  logic      [        SLOTS-1:0]               occupied;
  logic      [        SLOTS-1:0]               unfinished;
  logic      [        SLOTS-1:0]               parked_wake;
  wake_t                                       slot_wake;
  logic                                        slot_woken;

  // Allocation
  logic                                        free_avail_r;
  logic      [       SLOT_W-1:0]               free_idx_r;
  logic      [        SLOTS-1:0]               free_vec;
  logic                                        free_avail_nxt;
  logic      [       SLOT_W-1:0]               free_idx_nxt;
  logic                                        beat_valid_r;
  beat_t                                       beat_r;
  beat_t                                       beat_nxt;
  logic                                        beat_valid_nxt;
  logic                                        beat_last;
  logic                                        alloc;
  logic      [        SLOTS-1:0]               alloc_vec;
  logic      [       BANK_W-1:0]               alloc_bank;
  logic                                        id_pred_live;
  logic                                        line_pred_live;
  logic                                        line_pred_found;
  slot_t                                       new_slot;

  // Address channels
  logic                                        prefer_write_r;
  logic                                        accept_ok;
  logic                                        take_write;
  logic                                        ar_fire;
  logic                                        aw_fire;
  logic                                        in_write;
  logic      [     AXI_ID_W-1:0]               in_id;
  logic      [  LINE_ADDR_W-1:0]               in_line;
  logic      [        LEN_W-1:0]               in_len;
  logic      [              2:0]               in_size;
  logic      [              1:0]               in_burst;
  logic                                        in_legal;
  logic      [  LINE_ADDR_W-1:0]               line_incr;
  logic      [  LINE_ADDR_W-1:0]               line_next;
  logic      [  LINE_ADDR_W-1:0]               wrap_mask_full;

  // Predecessor search
  logic      [  LINE_ADDR_W-1:0]               cam_line;
  logic      [   LINE_KEY_W-1:0]               cam_key;
  logic      [        SLOTS-1:0]               line_hit;
  logic      [        SLOTS-1:0]               id_hit;
  logic                                        line_hit_alloc;
  logic                                        id_hit_alloc;
  logic      [       SLOT_W-1:0]               line_hit_idx;
  logic      [       SLOT_W-1:0]               id_hit_idx;

  // Dispatch
  logic                                        bypass_ok;
  logic      [    NUM_BANKS-1:0]               bypass_req;
  logic                                        bypass_grant;
  logic      [    NUM_BANKS-1:0]               head_valid;
  bank_req_t [    NUM_BANKS-1:0]               head;
  logic      [    NUM_BANKS-1:0][   SLOTS-1:0] bank_ready;
  logic      [    NUM_BANKS-1:0][   SLOTS-1:0] take;
  logic      [    NUM_BANKS-1:0]               new_valid;
  logic      [    NUM_BANKS-1:0]               queue_empty;
  logic      [    NUM_BANKS-1:0]               alloc_here;
  bank_req_t                                   new_req;
  logic      [        SLOTS-1:0]               take_vec;
  logic      [        SLOTS-1:0]               grant_vec;

  // Write data
  logic                                        wq_empty;
  logic                                        wq_full;
  logic      [   WQ_COUNT_W-1:0]               wq_count;
  logic      [       SLOT_W-1:0]               wq_slot;
  logic                                        w_fire;
  logic      [        SLOTS-1:0]               w_vec;
  logic                                        wbuf_re;
  logic      [       SLOT_W-1:0]               wbuf_raddr;
  logic                                        wdata_valid_r;
  logic      [DATA_W+STRB_W-1:0]               wbuf_rdata;

  // Results and wakes
  logic                                        res_final;
  logic                                        res_park;
  logic                                        res_read;
  logic      [        SLOTS-1:0]               res_vec;
  logic      [        SLOTS-1:0]               unblock_vec;
  logic                                        park_wake;
  logic      [       BANK_W-1:0]               res_bank;
  logic                                        res_line_succ_valid;
  logic      [       SLOT_W-1:0]               res_line_succ;
  wake_t                                       park_window;
  wake_t     [    NUM_BANKS-1:0]               wake_hist_r         [WAKE_HISTORY];

  // Retirement
  logic      [        SLOTS-1:0]               read_ready;
  logic      [        SLOTS-1:0]               id_head;
  logic      [        SLOTS-1:0]               id_succ_valid;
  logic      [        SLOTS-1:0][  SLOT_W-1:0] id_succ;
  logic      [        SLOTS-1:0][AXI_ID_W-1:0] slot_id;
  logic      [        SLOTS-1:0][         1:0] slot_resp;
  logic      [        SLOTS-1:0]               slot_err;
  logic      [        SLOTS-1:0]               slot_last;
  logic      [        SLOTS-1:0]               write_mid;
  logic      [        SLOTS-1:0]               write_last;
  logic                                        read_retire;
  logic      [       SLOT_W-1:0]               read_retire_slot;
  logic                                        write_retire;
  logic      [       SLOT_W-1:0]               write_retire_slot;
  logic      [        SLOTS-1:0]               retire_vec;
  logic      [        SLOTS-1:0]               head_vec;
  logic      [        SLOTS-1:0]               inherit_vec;
  logic                                        write_orphan_err;
  logic                                        read_succ_valid;
  logic      [       SLOT_W-1:0]               read_succ;
  logic                                        write_succ_valid;
  logic      [       SLOT_W-1:0]               write_succ;
  logic                                        write_last_line;
  logic      [              1:0]               write_resp;

  function automatic logic wait_hit(input wait_e kind, input logic [MSHR_W-1:0] key,
                                    input wake_t wake);
    case (kind)
      WAIT_NOW:      return 1'b1;
      WAIT_MSHR_ANY: return wake.mshr_any;
      WAIT_MSHR:     return wake.mshr[key];
      WAIT_WBB_ANY:  return wake.wbb_any;
      WAIT_WBB:      return wake.wbb[key[WBB_W-1:0]];
      WAIT_HOLD:     return wake.hold;
      default:       return 1'b0;
    endcase
  endfunction

  // Fold the line into the key of the same-line search. Lines that share a key are
  // kept in order as if they were one line, which costs only a little overlap.
  function automatic logic [LINE_KEY_W-1:0] line_key(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_KEY_W-1:0] ^ line[2*LINE_KEY_W-1:LINE_KEY_W]
        ^ LINE_KEY_W'(line[LINE_ADDR_W-1:2*LINE_KEY_W]);
  endfunction

  function automatic logic [SLOTS-1:0] slot_onehot(input logic valid, input logic [SLOT_W-1:0] idx);
    return valid ? (SLOTS'(1) << idx) : '0;
  endfunction

  // Decode slot states
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_wake = wake_hist_r[0][slot_r[s].bank];
      slot_woken = wait_hit(slot_r[s].wait_kind, slot_r[s].wait_key, slot_wake);
      parked_wake[s] = slot_r[s].state == SLOT_PARKED && slot_woken;
      occupied[s] = slot_r[s].state != SLOT_FREE;
      unfinished[s] = !slot_r[s].err && (slot_r[s].state inside {SLOT_WAIT, SLOT_QUEUED, SLOT_BANK, SLOT_PARKED});
      slot_id[s] = slot_r[s].id;
      slot_resp[s] = slot_r[s].resp;
      slot_err[s] = slot_r[s].err;
      slot_last[s] = slot_r[s].last;
      id_head[s] = slot_r[s].id_head;
      id_succ_valid[s] = slot_r[s].id_succ_valid;
      id_succ[s] = slot_r[s].id_succ;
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

  // Accept AR or AW when the split register frees
  assign alloc = beat_valid_r && free_avail_r;
  assign alloc_vec = slot_onehot(alloc, free_idx_r);
  assign beat_last = beat_r.left == '0;
  assign accept_ok = i_init_done && free_avail_r && (!beat_valid_r || (alloc && beat_last));
  assign take_write = i_axi_awvalid && (!i_axi_arvalid || prefer_write_r);
  assign o_axi_arready = accept_ok && !take_write;
  assign o_axi_awready = accept_ok && take_write;
  assign ar_fire = i_axi_arvalid && o_axi_arready;
  assign aw_fire = i_axi_awvalid && o_axi_awready;

  assign in_write = take_write;
  assign in_id = take_write ? i_axi_awid : i_axi_arid;
  assign in_line  = take_write ? i_axi_awaddr[ADDR_W-1:LINE_OFFSET_W] : i_axi_araddr[ADDR_W-1:LINE_OFFSET_W];
  assign in_len = take_write ? i_axi_awlen : i_axi_arlen;
  assign in_size = take_write ? i_axi_awsize : i_axi_arsize;
  assign in_burst = take_write ? i_axi_awburst : i_axi_arburst;
  assign in_legal = (in_size == AXI_SIZE_LINE)
                    && ((in_burst == AXI_BURST_INCR)
                        || ((in_burst == AXI_BURST_WRAP) && (in_len inside {8'd1, 8'd3, 8'd7, 8'd15})));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_write_r <= 1'b0;
    end else if (ar_fire || aw_fire) begin
      prefer_write_r <= ar_fire;
    end
  end

  // Step to the next line of the burst
  assign wrap_mask_full = LINE_ADDR_W'(beat_r.wrap_mask);
  assign line_incr = beat_r.line + 1'b1;
  assign line_next = beat_r.wrap ? ((beat_r.line & ~wrap_mask_full) | (line_incr & wrap_mask_full)) : line_incr;

  // Find the youngest unfinished request to the same line and the ID tail
  always_comb begin
    if (ar_fire || aw_fire) begin
      cam_line = in_line;
    end else if (alloc) begin
      cam_line = line_next;
    end else begin
      cam_line = beat_r.line;
    end
  end
  assign cam_key = line_key(cam_line);
  assign line_hit_alloc = alloc && !beat_r.err && (line_key(beat_r.line) == cam_key);
  assign id_hit_alloc = alloc && (beat_r.write == in_write) && (beat_r.id == in_id);

  always_comb begin
    line_hit_idx = '0;
    id_hit_idx   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      line_hit[s] = unfinished[s] && slot_r[s].line_tail && (slot_r[s].line_key == cam_key);
      id_hit[s] = occupied[s] && slot_r[s].id_tail && (slot_r[s].write == in_write) && (slot_r[s].id == in_id);
      line_hit_idx |= line_hit[s] ? SLOT_W'(s) : '0;
      id_hit_idx |= id_hit[s] ? SLOT_W'(s) : '0;
    end
  end

  // Load or advance the split register
  always_comb begin
    beat_nxt = beat_r;
    beat_valid_nxt = beat_valid_r;
    if (ar_fire || aw_fire) begin
      beat_valid_nxt = 1'b1;
      beat_nxt.write = in_write;
      beat_nxt.err = !in_legal;
      beat_nxt.id = in_id;
      beat_nxt.line = in_line;
      beat_nxt.left = in_len;
      beat_nxt.wrap = in_burst == AXI_BURST_WRAP;
      beat_nxt.wrap_mask = in_len[WRAP_W-1:0];
      beat_nxt.err_acc = 1'b0;
      beat_nxt.id_pred_valid = id_hit_alloc || (|id_hit);
      beat_nxt.id_pred = id_hit_alloc ? free_idx_r : id_hit_idx;
    end else if (alloc) begin
      beat_valid_nxt = !beat_last;
      beat_nxt.line = line_next;
      beat_nxt.left = beat_r.left - 1'b1;
      beat_nxt.id_pred_valid = 1'b1;
      beat_nxt.id_pred = free_idx_r;
    end
    beat_nxt.line_pred_valid = line_hit_alloc || (|line_hit);
    beat_nxt.line_pred = line_hit_alloc ? free_idx_r : line_hit_idx;
    if (write_orphan_err) begin
      beat_nxt.err_acc = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_r       <= '0;
    end else begin
      beat_valid_r <= beat_valid_nxt;
      beat_r       <= beat_nxt;
    end
  end

  // Check that the predecessors are still live
  assign alloc_bank = line_bank(beat_r.line);
  assign id_pred_live = beat_r.id_pred_valid && occupied[beat_r.id_pred] && !retire_vec[beat_r.id_pred];
  assign line_pred_found = !beat_r.err && beat_r.line_pred_valid && unfinished[beat_r.line_pred];
  assign line_pred_live = line_pred_found && !(res_final && (i_res.slot == beat_r.line_pred));

  // Dispatch straight from the split register when the bank queue is empty
  assign bypass_ok = beat_valid_r && free_avail_r && !beat_r.err && !beat_r.write && !beat_r.line_pred_valid;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bypass_req[b] = bypass_ok && queue_empty[b] && (alloc_bank == BANK_W'(b));
      new_valid[b] = alloc && !beat_r.err && !beat_r.write && !line_pred_found
                     && (alloc_bank == BANK_W'(b));
      alloc_here[b] = alloc && !beat_r.err && (alloc_bank == BANK_W'(b));
    end
  end

  assign bypass_grant = |(bypass_req & i_req_grant);

  always_comb begin
    new_req = '0;
    new_req.slot = free_idx_r;
    new_req.line = beat_r.line;
    new_req.write = beat_r.write;
    new_req.part = i_part;
  end

  always_comb begin
    new_slot = '0;
    new_slot.line_key = line_key(beat_r.line);
    new_slot.bank = alloc_bank;
    new_slot.write = beat_r.write;
    new_slot.err = beat_r.err;
    new_slot.last = beat_last;
    new_slot.id = beat_r.id;
    new_slot.resp = (beat_r.err || (beat_r.write && beat_r.err_acc)) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    new_slot.line_blocked = line_pred_live;
    new_slot.line_tail = !beat_r.err;
    new_slot.id_head = !id_pred_live;
    new_slot.id_tail = 1'b1;
    new_slot.wait_kind = WAIT_NOW;
    if (beat_r.err) begin
      new_slot.state = beat_r.write ? SLOT_WAIT : SLOT_DONE;
    end else if (bypass_grant) begin
      new_slot.state = SLOT_BANK;
    end else if (beat_r.write || line_pred_found) begin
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
        .o_head_valid  (head_valid[b]),
        .o_head        (head[b]),
        .i_grant       (i_req_grant[b]),
        .o_take        (take[b])
    );
  end

  always_comb begin
    take_vec = '0;
    grant_vec = '0;
    wbuf_re = 1'b0;
    wbuf_raddr = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      take_vec |= take[b];
      grant_vec |= slot_onehot(head_valid[b] && i_req_grant[b], head[b].slot);
      if (head_valid[b] && i_req_grant[b] && head[b].write) begin
        wbuf_re = 1'b1;
        wbuf_raddr = head[b].slot;
      end
      o_req_valid[b] = head_valid[b] || bypass_req[b];
      o_req[b] = head_valid[b] ? head[b] : new_req;
    end
  end

  // Buffer write data, one row per slot
  assign o_axi_wready = i_init_done && !wq_empty;
  assign w_fire = i_axi_wvalid && o_axi_wready;
  assign w_vec = slot_onehot(w_fire, wq_slot);

  rdc_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_wslot_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (alloc && beat_r.write),
      .i_data (free_idx_r),
      .o_full (wq_full),
      .i_pop  (w_fire),
      .o_data (wq_slot),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  rdc_sram_1r1w #(
      .ROWS (SLOTS),
      .WIDTH(DATA_W + STRB_W)
  ) u_wdata_buf (
      .i_clk  (i_clk),
      .i_re   (wbuf_re),
      .i_raddr(wbuf_raddr),
      .o_rdata(wbuf_rdata),
      .i_we   (w_fire),
      .i_waddr(wq_slot),
      .i_wdata({i_axi_wdata, i_axi_wstrb})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_valid_r <= 1'b0;
    end else begin
      wdata_valid_r <= wbuf_re;
    end
  end

  assign o_wdata_valid = wdata_valid_r;
  assign o_wdata = wdata_t'(wbuf_rdata);

  // Decode results. A park is decided in C3 from state seen in C2, so a wake in
  // C2 to C5 of the request must still count: check three cycles of history.
  assign res_final = i_res_valid && (i_res.kind != RES_PARK);
  assign res_park = i_res_valid && (i_res.kind == RES_PARK);
  assign res_read = i_res_valid && (i_res.kind == RES_READ);
  assign res_vec = slot_onehot(i_res_valid, i_res.slot);
  assign res_bank = slot_r[i_res.slot].bank;
  assign res_line_succ_valid = slot_r[i_res.slot].line_succ_valid;
  assign res_line_succ = slot_r[i_res.slot].line_succ;
  assign unblock_vec = slot_onehot(res_final && res_line_succ_valid, res_line_succ);

  always_comb begin
    park_window = i_wake[res_bank];
    for (int h = 0; h < WAKE_HISTORY; h++) begin
      park_window = park_window | wake_hist_r[h][res_bank];
    end
    park_wake = wait_hit(i_res.wait_kind, i_res.wait_key, park_window);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < WAKE_HISTORY; h++) begin
        wake_hist_r[h] <= '0;
      end
    end else begin
      wake_hist_r[0] <= i_wake;
      for (int h = 1; h < WAKE_HISTORY; h++) begin
        wake_hist_r[h] <= wake_hist_r[h-1];
      end
    end
  end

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
      .i_id_succ_valid    (id_succ_valid),
      .i_id_succ          (id_succ),
      .i_slot_id          (slot_id),
      .i_slot_resp        (slot_resp),
      .i_slot_err         (slot_err),
      .i_slot_last        (slot_last),
      .i_write_mid        (write_mid),
      .i_write_last       (write_last),
      .i_res_valid        (res_read),
      .i_res_slot         (i_res.slot),
      .i_res_resp         (i_res.resp),
      .i_res_ruser        (i_res.ruser),
      .i_res_data         (i_res_data),
      .o_read_retire      (read_retire),
      .o_read_retire_slot (read_retire_slot),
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
  assign read_succ_valid = slot_r[read_retire_slot].id_succ_valid;
  assign read_succ = slot_r[read_retire_slot].id_succ;
  assign write_succ_valid = slot_r[write_retire_slot].id_succ_valid;
  assign write_succ = slot_r[write_retire_slot].id_succ;
  assign write_last_line = slot_r[write_retire_slot].last;
  assign write_resp = slot_r[write_retire_slot].resp;

  // Hand the error of a middle write line that retires before its successor has a
  // slot to the split register
  assign write_orphan_err = write_retire && !write_last_line && !write_succ_valid
                            && (write_resp != AXI_RESP_OKAY);

  always_comb begin
    retire_vec = slot_onehot(read_retire, read_retire_slot) |
        slot_onehot(write_retire, write_retire_slot);
    head_vec = slot_onehot(read_retire && read_succ_valid, read_succ) |
        slot_onehot(write_retire && write_succ_valid, write_succ);
    inherit_vec = slot_onehot(write_retire && !write_last_line && write_succ_valid, write_succ);
  end

  // Update the slot table
  always_comb begin
    slot_nxt = slot_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc_vec[s]) begin
        slot_nxt[s] = new_slot;
      end else begin
        // Move through the dispatch states
        if (parked_wake[s]) begin
          slot_nxt[s].state = SLOT_WAIT;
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
        if (res_vec[s]) begin
          if (res_park) begin
            slot_nxt[s].state = park_wake ? SLOT_WAIT : SLOT_PARKED;
            slot_nxt[s].wait_kind = i_res.wait_kind;
            slot_nxt[s].wait_key = i_res.wait_key;
          end else begin
            slot_nxt[s].state = SLOT_DONE;
          end
        end
        if (unblock_vec[s]) begin
          slot_nxt[s].line_blocked = 1'b0;
        end

        // Gather errors into the line that reports B
        slot_nxt[s].resp = slot_r[s].resp
                         | ((res_vec[s] && res_final) ? i_res.resp : AXI_RESP_OKAY)
                         | (inherit_vec[s] ? write_resp : AXI_RESP_OKAY);

        // Retire and pass the ID head on
        if (retire_vec[s]) begin
          slot_nxt[s].state = SLOT_FREE;
        end
        if (head_vec[s]) begin
          slot_nxt[s].id_head = 1'b1;
        end

        // Link the new slot behind its predecessors
        if (alloc && id_pred_live && (beat_r.id_pred == SLOT_W'(s))) begin
          slot_nxt[s].id_tail = 1'b0;
          slot_nxt[s].id_succ_valid = 1'b1;
          slot_nxt[s].id_succ = free_idx_r;
        end
        if (alloc && line_pred_live && (beat_r.line_pred == SLOT_W'(s))) begin
          slot_nxt[s].line_tail = 1'b0;
          slot_nxt[s].line_succ_valid = 1'b1;
          slot_nxt[s].line_succ = free_idx_r;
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

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] head_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      head_ok[b] = line_bank(head[b].line) == BANK_W'(b) && !slot_r[head[b].slot].line_blocked &&
          slot_r[head[b].slot].state == SLOT_QUEUED && slot_r[head[b].slot].bank == BANK_W'(b) &&
          head[b].write == slot_r[head[b].slot].write;
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid);
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid);
  a_not_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_init_done |-> !o_axi_arready && !o_axi_awready && !o_axi_wready);
  a_one_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_fire && aw_fire));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !occupied[free_idx_r]);
  a_res_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> slot_r[i_res.slot].state == SLOT_BANK);
  a_res_kind_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_final |-> ((i_res.kind == RES_WRITE) == slot_r[i_res.slot].write));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_grant & ~o_req_valid) == '0);
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_req_grant));
  a_line_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_hit));
  a_id_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(id_hit));
  a_wq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc && beat_r.write |-> !wq_full);
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> (i_axi_wlast == slot_r[wq_slot].last));
  a_w_after_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> slot_r[wq_slot].write && !slot_r[wq_slot].wdata_ok);
  a_wdata_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= WQ_COUNT_W'(SLOTS));
  a_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_valid & ~head_ok) == '0);
`endif

endmodule

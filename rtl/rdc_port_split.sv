// Port address channels and burst split

module rdc_port_split
  import rdc_pkg::*;
#(
    parameter int AXI_ID_W   = 8,
    parameter int LINE_KEY_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Cycle count that stamps each accepted address
    input logic [AGE_W-1:0] i_age,

    // AXI4 read and write address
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
    input  logic                i_axi_awvalid,
    output logic                o_axi_awready,
    input  logic [AXI_ID_W-1:0] i_axi_awid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ADDR_W-1:0] i_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         7:0] i_axi_awlen,
    input  logic [         2:0] i_axi_awsize,
    input  logic [         1:0] i_axi_awburst,

    // Free slot for the line in the split register, now and in the next cycle
    input  logic i_free_avail,
    input  logic i_free_avail_nxt,
    output logic o_alloc,

    // Line in the split register is a read that takes its slot, by bank
    output logic [NUM_BANKS-1:0] o_beat_offer,

    // Slot table view for the predecessor search
    input logic [SLOTS-1:0]                 i_unfinished,
    input logic [SLOTS-1:0]                 i_occupied,
    input logic [SLOTS-1:0]                 i_line_tail,
    input logic [SLOTS-1:0][LINE_KEY_W-1:0] i_line_key,
    input logic [SLOTS-1:0]                 i_id_tail,
    input logic [SLOTS-1:0]                 i_write,
    input logic [SLOTS-1:0][  AXI_ID_W-1:0] i_id,

    // Error of a middle write line that retired before its successor had a slot
    input logic i_orphan_err,

    // Line in the split register
    output logic                   o_beat_write,
    output logic                   o_beat_err,
    output logic                   o_beat_err_acc,
    output logic [   AXI_ID_W-1:0] o_beat_id,
    output logic [LINE_ADDR_W-1:0] o_beat_line,
    output logic [ LINE_KEY_W-1:0] o_beat_key,
    output logic                   o_beat_last,
    output logic [      AGE_W-1:0] o_beat_age,

    // Youngest unfinished request of the line and the ID tail, searched from the split register
    output logic [ SLOTS-1:0] o_line_hit,
    output logic [SLOT_W-1:0] o_line_pred,
    output logic [ SLOTS-1:0] o_id_hit,
    output logic [SLOT_W-1:0] o_id_pred
);

  localparam int LEN_W = 8;
  localparam int WRAP_W = 4;

  // Address request as taken from AR or AW
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [LEN_W-1:0]       len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic [AGE_W-1:0]       age;
  } addr_t;

  // Line request of the burst being split
  typedef struct packed {
    logic                   write;
    logic                   err;
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_KEY_W-1:0]  key;
    logic [LEN_W-1:0]       left;
    logic                   last;
    logic                   wrap;
    logic [WRAP_W-1:0]      wrap_mask;
    logic                   err_acc;
    logic [AGE_W-1:0]       age;
  } beat_t;

  logic                   beat_valid_r;
  beat_t                  beat_r;
  beat_t                  beat_nxt;
  logic                   beat_valid_nxt;
  logic                   alloc;
  logic [LINE_ADDR_W-1:0] step_line;
  logic [  NUM_BANKS-1:0] offer_r;

  // Address channels
  logic                   aw_valid_r;
  addr_t                  aw_r;
  logic                   ar_wait_r;
  logic                   split_free;
  logic                   ar_fire;
  logic                   aw_fire;
  logic                   aw_load;
  addr_t                  ar_in;
  addr_t                  in;
  logic                   in_legal;

  // Predecessor search
  logic [      SLOTS-1:0] line_cand;
  logic [      SLOTS-1:0] line_hit;
  logic [      SLOTS-1:0] id_hit;

  // Step to the next line of a burst
  function automatic logic [LINE_ADDR_W-1:0] line_step(
      input logic [LINE_ADDR_W-1:0] line, input logic wrap, input logic [WRAP_W-1:0] wrap_mask);
    logic [LINE_ADDR_W-1:0] incr;
    logic [LINE_ADDR_W-1:0] mask;
    incr = line + 1'b1;
    mask = LINE_ADDR_W'(wrap_mask);
    return wrap ? ((line & ~mask) | (incr & mask)) : incr;
  endfunction

  // Encode the single hit of a search
  function automatic logic [SLOT_W-1:0] hit_index(input logic [SLOTS-1:0] hit);
    logic [SLOT_W-1:0] idx;
    idx = '0;
    for (int h = 0; h < SLOTS; h++) begin
      idx |= hit[h] ? SLOT_W'(h) : '0;
    end
    return idx;
  endfunction

  // Derive both readies from registers. AR loads the split register straight from the
  // channel, and AW waits one cycle in its own register, so that neither valid reaches
  // the other channel's ready. An AR is not taken past a held AW, which keeps the lines
  // in handshake order. An AR that waits stops new AWs until it is taken.
  assign alloc = beat_valid_r && i_free_avail;
  assign split_free = i_init_done && i_free_avail && (!beat_valid_r || beat_r.last);
  assign o_axi_arready = split_free && !aw_valid_r;
  assign o_axi_awready = i_init_done && (!aw_valid_r || split_free) && !ar_wait_r;
  assign ar_fire = i_axi_arvalid && o_axi_arready;
  assign aw_fire = i_axi_awvalid && o_axi_awready;
  assign aw_load = aw_valid_r && split_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= 1'b0;
    end else begin
      ar_wait_r <= i_axi_arvalid && !o_axi_arready;
    end
  end

  // Hold the AW request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b1;
    end else if (aw_load) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_r.id    <= i_axi_awid;
      aw_r.line  <= i_axi_awaddr[ADDR_W-1:LINE_OFFSET_W];
      aw_r.len   <= i_axi_awlen;
      aw_r.size  <= i_axi_awsize;
      aw_r.burst <= i_axi_awburst;
      aw_r.age   <= i_age;
    end
  end

  // Choose the request that loads the split register
  always_comb begin
    ar_in.id = i_axi_arid;
    ar_in.line = i_axi_araddr[ADDR_W-1:LINE_OFFSET_W];
    ar_in.len = i_axi_arlen;
    ar_in.size = i_axi_arsize;
    ar_in.burst = i_axi_arburst;
    ar_in.age = i_age;
    in = ar_fire ? ar_in : aw_r;
  end

  assign in_legal = (in.size == AXI_SIZE_LINE)
                    && ((in.burst == AXI_BURST_INCR)
                        || ((in.burst == AXI_BURST_WRAP) && (in.len inside {8'd1, 8'd3, 8'd7, 8'd15})));

  // Load or advance the split register
  assign step_line = line_step(beat_r.line, beat_r.wrap, beat_r.wrap_mask);

  always_comb begin
    beat_nxt = beat_r;
    beat_valid_nxt = beat_valid_r;
    if (ar_fire || aw_load) begin
      beat_valid_nxt = 1'b1;
      beat_nxt.write = !ar_fire;
      beat_nxt.err = !in_legal;
      beat_nxt.id = in.id;
      beat_nxt.line = in.line;
      // Fold the line into the key that line wakes also carry. Lines that share
      // a key are kept in order as if they were one line, which costs only a
      // little overlap.
      beat_nxt.key = line_wake_key(in.line);
      beat_nxt.left = in.len;
      beat_nxt.last = in.len == '0;
      beat_nxt.wrap = in.burst == AXI_BURST_WRAP;
      beat_nxt.wrap_mask = in.len[WRAP_W-1:0];
      beat_nxt.err_acc = 1'b0;
      beat_nxt.age = in.age;
    end else if (alloc) begin
      beat_valid_nxt = !beat_r.last;
      beat_nxt.line = step_line;
      beat_nxt.key = line_wake_key(step_line);
      beat_nxt.left = beat_r.left - 1'b1;
      beat_nxt.last = beat_r.left == LEN_W'(1);
    end
    if (i_orphan_err) begin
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

  // Decode the bank of a read that will take its slot in the next cycle, so that the
  // port offers it to the bank from this register alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        offer_r[b] <= beat_valid_nxt && i_free_avail_nxt && !beat_nxt.write && !beat_nxt.err
                      && (line_bank(beat_nxt.line) == BANK_W'(b));
      end
    end
  end

  // Find the youngest unfinished request to the same line and the ID tail of the line in
  // the split register. Both run in the cycle the line takes its slot.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      line_cand[s] = i_unfinished[s] && i_line_tail[s];
      line_hit[s] = !beat_r.err && line_cand[s] && (i_line_key[s] == beat_r.key);
      id_hit[s] = i_occupied[s] && i_id_tail[s] && (i_write[s] == beat_r.write)
                  && (i_id[s] == beat_r.id);
    end
  end

  assign o_alloc        = alloc;
  assign o_beat_offer   = offer_r;
  assign o_beat_write   = beat_r.write;
  assign o_beat_err     = beat_r.err;
  assign o_beat_err_acc = beat_r.err_acc;
  assign o_beat_id      = beat_r.id;
  assign o_beat_line    = beat_r.line;
  assign o_beat_key     = beat_r.key;
  assign o_beat_last    = beat_r.last;
  assign o_beat_age     = beat_r.age;
  assign o_line_hit     = line_hit;
  assign o_line_pred    = hit_index(line_hit);
  assign o_id_hit       = id_hit;
  assign o_id_pred      = hit_index(id_hit);

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid);
  a_not_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_init_done |-> !o_axi_arready && !o_axi_awready);
  a_one_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_fire && aw_load));
  a_aw_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_valid_r && !aw_load |=> aw_valid_r);
  a_aw_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire && aw_valid_r |-> aw_load);
  a_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> beat_r.last == (beat_r.left == '0));
  a_line_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> $onehot0(line_hit));
  a_id_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> $onehot0(id_hit));
  a_offer_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_r == (alloc && !beat_r.write && !beat_r.err ? NUM_BANKS'(1) << line_bank(beat_r.line) : '0));
  a_split_burst_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc && !beat_r.last |=> beat_valid_r);
`endif

endmodule

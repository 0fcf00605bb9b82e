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

    // Free slot for the line in the split register
    input  logic              i_free_avail,
    input  logic [SLOT_W-1:0] i_free_idx,
    output logic              o_alloc,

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
    output logic                   o_line_pred_valid,
    output logic [     SLOT_W-1:0] o_line_pred,
    output logic                   o_id_pred_valid,
    output logic [     SLOT_W-1:0] o_id_pred
);

  localparam int LEN_W = 8;
  localparam int WRAP_W = 4;

  // Next line request of the burst being split
  typedef struct packed {
    logic                   write;
    logic                   err;
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] next_line;
    logic [LEN_W-1:0]       left;
    logic                   wrap;
    logic [WRAP_W-1:0]      wrap_mask;
    logic                   err_acc;
    logic                   line_pred_valid;
    logic [SLOT_W-1:0]      line_pred;
    logic                   id_pred_valid;
    logic [SLOT_W-1:0]      id_pred;
  } beat_t;

  logic                    beat_valid_r;
  beat_t                   beat_r;
  beat_t                   beat_nxt;
  logic                    beat_valid_nxt;
  logic                    beat_last;
  logic                    alloc;

  // Address channels
  logic                    prefer_write_r;
  logic                    accept_ok;
  logic                    take_write;
  logic                    ar_fire;
  logic                    aw_fire;
  logic                    in_write;
  logic  [   AXI_ID_W-1:0] in_id;
  logic  [LINE_ADDR_W-1:0] in_line;
  logic  [      LEN_W-1:0] in_len;
  logic  [            2:0] in_size;
  logic  [            1:0] in_burst;
  logic                    in_legal;

  // Predecessor search, one for each source of the next line
  logic  [LINE_ADDR_W-1:0] ar_line;
  logic  [LINE_ADDR_W-1:0] aw_line;
  logic  [LINE_ADDR_W-1:0] own_line;
  logic  [ LINE_KEY_W-1:0] beat_key;
  logic  [ LINE_KEY_W-1:0] ar_key;
  logic  [ LINE_KEY_W-1:0] aw_key;
  logic  [ LINE_KEY_W-1:0] own_key;
  logic  [      SLOTS-1:0] line_cand;
  logic  [      SLOTS-1:0] ar_line_hit;
  logic  [      SLOTS-1:0] aw_line_hit;
  logic  [      SLOTS-1:0] own_line_hit;
  logic  [      SLOTS-1:0] ar_id_hit;
  logic  [      SLOTS-1:0] aw_id_hit;
  logic                    ar_line_alloc;
  logic                    aw_line_alloc;
  logic                    own_line_alloc;
  logic                    ar_id_alloc;
  logic                    aw_id_alloc;
  logic                    line_found;
  logic                    line_hit_alloc;
  logic  [     SLOT_W-1:0] line_hit_idx;
  logic                    id_found;
  logic                    id_hit_alloc;
  logic  [     SLOT_W-1:0] id_hit_idx;

  // Fold the line into the key of the same-line search. Lines that share a key are
  // kept in order as if they were one line, which costs only a little overlap.
  function automatic logic [LINE_KEY_W-1:0] line_key(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_KEY_W-1:0] ^ line[2*LINE_KEY_W-1:LINE_KEY_W]
        ^ LINE_KEY_W'(line[LINE_ADDR_W-1:2*LINE_KEY_W]);
  endfunction

  // Accept AR or AW when the split register frees
  assign alloc = beat_valid_r && i_free_avail;
  assign beat_last = beat_r.left == '0;
  assign accept_ok = i_init_done && i_free_avail && (!beat_valid_r || (alloc && beat_last));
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

  // Step to the next line of the burst. The split register keeps the line after its own,
  // so that the same-line search of the next line does not wait for the add.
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

  // Find the youngest unfinished request to the same line and the ID tail. AR, AW and
  // the next line of the burst are each searched in full, and the address handshake
  // only picks the outcome, so that AXI inputs reach no more than the compare.
  assign ar_line = i_axi_araddr[ADDR_W-1:LINE_OFFSET_W];
  assign aw_line = i_axi_awaddr[ADDR_W-1:LINE_OFFSET_W];
  assign own_line = alloc ? beat_r.next_line : beat_r.line;
  assign beat_key = line_key(beat_r.line);
  assign ar_key = line_key(ar_line);
  assign aw_key = line_key(aw_line);
  assign own_key = line_key(own_line);
  assign ar_line_alloc = alloc && !beat_r.err && (beat_key == ar_key);
  assign aw_line_alloc = alloc && !beat_r.err && (beat_key == aw_key);
  assign own_line_alloc = alloc && !beat_r.err && (beat_key == own_key);
  assign ar_id_alloc = alloc && !beat_r.write && (beat_r.id == i_axi_arid);
  assign aw_id_alloc = alloc && beat_r.write && (beat_r.id == i_axi_awid);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      line_cand[s] = i_unfinished[s] && i_line_tail[s];
      ar_line_hit[s] = line_cand[s] && (i_line_key[s] == ar_key);
      aw_line_hit[s] = line_cand[s] && (i_line_key[s] == aw_key);
      own_line_hit[s] = line_cand[s] && (i_line_key[s] == own_key);
      ar_id_hit[s] = i_occupied[s] && i_id_tail[s] && !i_write[s] && (i_id[s] == i_axi_arid);
      aw_id_hit[s] = i_occupied[s] && i_id_tail[s] && i_write[s] && (i_id[s] == i_axi_awid);
    end
  end

  always_comb begin
    if (aw_fire) begin
      line_found = |aw_line_hit;
      line_hit_alloc = aw_line_alloc;
      line_hit_idx = hit_index(aw_line_hit);
    end else if (ar_fire) begin
      line_found = |ar_line_hit;
      line_hit_alloc = ar_line_alloc;
      line_hit_idx = hit_index(ar_line_hit);
    end else begin
      line_found = |own_line_hit;
      line_hit_alloc = own_line_alloc;
      line_hit_idx = hit_index(own_line_hit);
    end
    if (take_write) begin
      id_found = |aw_id_hit;
      id_hit_alloc = aw_id_alloc;
      id_hit_idx = hit_index(aw_id_hit);
    end else begin
      id_found = |ar_id_hit;
      id_hit_alloc = ar_id_alloc;
      id_hit_idx = hit_index(ar_id_hit);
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
      beat_nxt.next_line = line_step(in_line, in_burst == AXI_BURST_WRAP, in_len[WRAP_W-1:0]);
      beat_nxt.left = in_len;
      beat_nxt.wrap = in_burst == AXI_BURST_WRAP;
      beat_nxt.wrap_mask = in_len[WRAP_W-1:0];
      beat_nxt.err_acc = 1'b0;
      beat_nxt.id_pred_valid = id_hit_alloc || id_found;
      beat_nxt.id_pred = id_hit_alloc ? i_free_idx : id_hit_idx;
    end else if (alloc) begin
      beat_valid_nxt = !beat_last;
      beat_nxt.line = beat_r.next_line;
      beat_nxt.next_line = line_step(beat_r.next_line, beat_r.wrap, beat_r.wrap_mask);
      beat_nxt.left = beat_r.left - 1'b1;
      beat_nxt.id_pred_valid = 1'b1;
      beat_nxt.id_pred = i_free_idx;
    end
    beat_nxt.line_pred_valid = line_hit_alloc || line_found;
    beat_nxt.line_pred = line_hit_alloc ? i_free_idx : line_hit_idx;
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

  assign o_alloc           = alloc;
  assign o_beat_write      = beat_r.write;
  assign o_beat_err        = beat_r.err;
  assign o_beat_err_acc    = beat_r.err_acc;
  assign o_beat_id         = beat_r.id;
  assign o_beat_line       = beat_r.line;
  assign o_beat_key        = line_key(beat_r.line);
  assign o_beat_last       = beat_last;
  assign o_line_pred_valid = beat_r.line_pred_valid;
  assign o_line_pred       = beat_r.line_pred;
  assign o_id_pred_valid   = beat_r.id_pred_valid;
  assign o_id_pred         = beat_r.id_pred;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_fire && aw_fire));
  a_line_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(own_line_hit));
  a_ar_line_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_arvalid |-> $onehot0(ar_line_hit));
  a_aw_line_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_awvalid |-> $onehot0(aw_line_hit));
  a_ar_id_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_arvalid |-> $onehot0(ar_id_hit));
  a_aw_id_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_awvalid |-> $onehot0(aw_id_hit));
  a_split_burst_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc && !beat_last |=> beat_valid_r);
`endif

endmodule

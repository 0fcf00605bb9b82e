// Port response ordering and R/B outputs

module rdc_port_resp
  import rdc_pkg::*;
#(
    parameter int AXI_ID_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot table view
    input logic [SLOTS-1:0]               i_read_ready,
    input logic [SLOTS-1:0]               i_id_head,
    input logic [SLOTS-1:0][  SLOT_W-1:0] i_id_pred,
    input logic [SLOTS-1:0]               i_occupied,
    input logic [SLOTS-1:0][AXI_ID_W-1:0] i_slot_id,
    input logic [SLOTS-1:0][         1:0] i_slot_resp,
    input logic [SLOTS-1:0]               i_slot_err,
    input logic [SLOTS-1:0]               i_slot_last,
    input logic [SLOTS-1:0]               i_write_mid,
    input logic [SLOTS-1:0]               i_write_last,

    // Registered read result
    input logic               i_res_valid,
    input logic [ SLOT_W-1:0] i_res_slot,
    input logic [        1:0] i_res_resp,
    input logic [RUSER_W-1:0] i_res_ruser,
    input logic [ DATA_W-1:0] i_res_data,

    // Retired slots
    output logic              o_read_land,
    output logic [SLOT_W-1:0] o_read_land_slot,
    output logic              o_read_bypass,
    output logic              o_write_retire,
    output logic [SLOT_W-1:0] o_write_retire_slot,

    // AXI4 R and B
    output logic                o_axi_rvalid,
    input  logic                i_axi_rready,
    output logic [AXI_ID_W-1:0] o_axi_rid,
    output logic [  DATA_W-1:0] o_axi_rdata,
    output logic [         1:0] o_axi_rresp,
    output logic                o_axi_rlast,
    output logic [ RUSER_W-1:0] o_axi_ruser,
    output logic                o_axi_bvalid,
    input  logic                i_axi_bready,
    output logic [AXI_ID_W-1:0] o_axi_bid,
    output logic [         1:0] o_axi_bresp,

    // Speculative R beat transferred
    output logic                 o_rbeat_valid,
    output logic [SPEC_ID_W-1:0] o_rbeat_id
);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
    logic [RUSER_W-1:0]  ruser;
  } r_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_beat_t;

  localparam int RESP_ROW_W = DATA_W + 64;
  localparam int RESP_PAD_W = RESP_ROW_W - DATA_W - RUSER_W;

  // Response buffer address and read stages
  logic                     addr_valid_r;
  logic    [    SLOT_W-1:0] addr_r;
  logic    [     SLOTS-1:0] addr_vec_r;
  logic    [     SLOTS-1:0] addr_succ_vec_r;
  logic                     addr_follows_r;
  logic                     addr_head;
  logic                     inflight_valid_r;
  logic    [    SLOT_W-1:0] inflight_r;
  logic    [     SLOTS-1:0] inflight_vec_r;
  logic    [     SLOTS-1:0] succ_vec_r;
  logic                     inflight_head;
  logic                     read_hold;
  logic    [     SLOTS-1:0] pick_succ_vec;
  logic    [     SLOTS-1:0] read_cand;
  logic    [     SLOTS-1:0] read_pick;
  logic    [    SLOT_W-1:0] read_pick_idx;
  logic                     read_pick_valid;
  logic    [   RUSER_W-1:0] buf_ruser;
  // Pad bits of the last macro column are written as zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [RESP_PAD_W-1:0] buf_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [    DATA_W-1:0] buf_rdata;

  // R output register and its skid register
  logic                     rvalid_r;
  r_beat_t                  rbeat_r;
  logic                     rskid_valid_r;
  r_beat_t                  rskid_r;
  r_beat_t                  rbeat_in;
  r_beat_t                  res_beat;
  logic                     r_out_free;
  logic                     r_accept;
  logic                     land;
  logic                     bypass;
  logic                     direct;
  logic                     r_push;
  logic                     r_load;
  r_beat_t                  rout;

  // B output register and its skid register
  logic                     bvalid_r;
  b_beat_t                  bbeat_r;
  logic                     bskid_valid_r;
  b_beat_t                  bskid_r;
  b_beat_t                  bbeat_in;
  logic                     b_out_free;
  logic                     b_accept;
  logic                     b_push;
  logic    [     SLOTS-1:0] write_cand;
  logic    [     SLOTS-1:0] write_pick;
  logic    [    SLOT_W-1:0] write_pick_idx;
  logic                     write_pick_valid;

  // Pick the next read beat; the buffer reads it in the next cycle from a register. A
  // beat in flight that is a head, or that follows a head in flight, passes the head
  // on to its successor, so a burst streams one beat per cycle. Going no further
  // keeps a stalled R from filling the read stages with beats that cannot land.
  assign inflight_head = |(inflight_vec_r & i_id_head);
  assign addr_head = (|(addr_vec_r & i_id_head)) || (addr_follows_r && inflight_head);
  assign read_cand = ((i_read_ready & i_id_head)
                      | (inflight_head ? (succ_vec_r & i_read_ready) : '0)
                      | (addr_head ? (addr_succ_vec_r & i_read_ready) : '0))
                     & ~inflight_vec_r & ~addr_vec_r;

  assign read_pick_valid = |read_cand;

  rdc_rr_arb #(
      .N(SLOTS)
  ) u_read_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (read_cand),
      .i_advance  (!read_hold),
      .o_grant    (read_pick),
      .o_grant_idx(read_pick_idx)
  );

  // Hold both read stages while a head beat waits for room on R, so that it lands as
  // soon as there is room and the beats behind it follow without a gap
  assign read_hold = (|(inflight_vec_r & i_read_ready & i_id_head)) && !r_accept;

  // Buffer read data and RUSER, one row per slot
  rdc_sram_1r1w #(
      .ROWS (SLOTS),
      .WIDTH(RESP_ROW_W)
  ) u_resp_buf (
      .i_clk  (i_clk),
      .i_re   (addr_valid_r && !read_hold),
      .i_raddr(addr_r),
      .o_rdata({buf_pad, buf_ruser, buf_rdata}),
      .i_we   (i_res_valid),
      .i_waddr(i_res_slot),
      .i_wdata({RESP_PAD_W'(0), i_res_ruser, i_res_data})
  );

  // Find the successor of the picked slot; each slot behind a head compares its
  // predecessor with the pick
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pick_succ_vec[s] = read_pick_valid && i_occupied[s] && !i_id_head[s]
                         && (i_id_pred[s] == read_pick_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r     <= 1'b0;
      addr_r           <= '0;
      addr_vec_r       <= '0;
      addr_succ_vec_r  <= '0;
      addr_follows_r   <= 1'b0;
      inflight_valid_r <= 1'b0;
      inflight_r       <= '0;
      inflight_vec_r   <= '0;
      succ_vec_r       <= '0;
    end else if (!read_hold) begin
      addr_valid_r     <= read_pick_valid;
      addr_r           <= read_pick_idx;
      addr_vec_r       <= read_pick;
      addr_succ_vec_r  <= pick_succ_vec;
      addr_follows_r   <= |(read_pick & addr_succ_vec_r);
      inflight_valid_r <= addr_valid_r;
      inflight_r       <= addr_r;
      inflight_vec_r   <= addr_vec_r;
      succ_vec_r       <= addr_succ_vec_r;
    end
  end

  // Land the buffered beat, or bypass a fresh result of an ID head. Both go to the output
  // register while the skid register is empty, so RREADY only moves registers. A bypass
  // that finds R empty is shown on R in the same cycle from the result register, which
  // keeps the hit latency with the result registered at the port.
  assign r_accept = !rskid_valid_r;
  assign land = (|(inflight_vec_r & i_read_ready & i_id_head)) && r_accept;
  assign bypass = i_res_valid && i_id_head[i_res_slot] && r_accept && !land;
  assign direct = bypass && !rvalid_r;
  assign r_push = land || bypass;
  assign r_load = r_push && !(direct && i_axi_rready);

  assign o_read_land = land;
  assign o_read_land_slot = inflight_r;
  assign o_read_bypass = bypass;

  always_comb begin
    res_beat.id    = i_slot_id[i_res_slot];
    res_beat.data  = i_res_data;
    res_beat.resp  = i_res_resp;
    res_beat.last  = i_slot_last[i_res_slot];
    res_beat.ruser = i_res_ruser;
    if (land) begin
      rbeat_in.id    = i_slot_id[inflight_r];
      rbeat_in.data  = buf_rdata;
      rbeat_in.resp  = i_slot_resp[inflight_r];
      rbeat_in.last  = i_slot_last[inflight_r];
      rbeat_in.ruser = i_slot_err[inflight_r] ? '0 : buf_ruser;
    end else begin
      rbeat_in = res_beat;
    end
  end

  // Move R beats through the output and skid registers
  assign r_out_free = !rvalid_r || i_axi_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r      <= 1'b0;
      rskid_valid_r <= 1'b0;
    end else begin
      if (r_out_free) begin
        rvalid_r <= rskid_valid_r || r_load;
      end
      if (rskid_valid_r) begin
        rskid_valid_r <= !r_out_free;
      end else begin
        rskid_valid_r <= r_push && !r_out_free;
      end
    end
  end

  // Load R beats (not reset)
  always_ff @(posedge i_clk) begin
    if (r_out_free) begin
      rbeat_r <= rskid_valid_r ? rskid_r : rbeat_in;
    end
    if (!rskid_valid_r && !r_out_free) begin
      rskid_r <= rbeat_in;
    end
  end

  // Show the output register, or the direct beat while it is empty
  assign rout             = rvalid_r ? rbeat_r : res_beat;
  assign o_axi_rvalid     = rvalid_r || direct;
  assign o_axi_rid        = rout.id;
  assign o_axi_rdata      = rout.data;
  assign o_axi_rresp      = rout.resp;
  assign o_axi_rlast      = rout.last;
  assign o_axi_ruser      = rout.ruser;
  assign o_rbeat_valid    = o_axi_rvalid && i_axi_rready && rout.ruser[RUSER_W-1];
  assign o_rbeat_id       = rout.ruser[SPEC_ID_W-1:0];

  // Retire one write line per cycle; the last line of a burst needs room for its B
  assign b_accept         = !bskid_valid_r;
  assign write_cand       = i_write_mid | (b_accept ? i_write_last : '0);
  assign write_pick_valid = |write_cand;

  rdc_rr_arb #(
      .N(SLOTS)
  ) u_write_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (write_cand),
      .i_advance  (1'b1),
      .o_grant    (write_pick),
      .o_grant_idx(write_pick_idx)
  );

  assign o_write_retire      = write_pick_valid;
  assign o_write_retire_slot = write_pick_idx;
  assign b_push              = write_pick_valid && i_write_last[write_pick_idx];
  assign bbeat_in.id         = i_slot_id[write_pick_idx];
  assign bbeat_in.resp       = i_slot_resp[write_pick_idx];

  // Move B responses through the output and skid registers
  assign b_out_free          = !bvalid_r || i_axi_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r      <= 1'b0;
      bskid_valid_r <= 1'b0;
      bbeat_r       <= '0;
      bskid_r       <= '0;
    end else begin
      if (b_out_free) begin
        bvalid_r <= bskid_valid_r || b_push;
        bbeat_r  <= bskid_valid_r ? bskid_r : bbeat_in;
      end
      if (bskid_valid_r) begin
        bskid_valid_r <= !b_out_free;
      end else begin
        bskid_valid_r <= b_push && !b_out_free;
        bskid_r       <= bbeat_in;
      end
    end
  end

  assign o_axi_bvalid = bvalid_r;
  assign o_axi_bid    = bbeat_r.id;
  assign o_axi_bresp  = bbeat_r.resp;

`ifndef SYNTHESIS
  logic r_held;
  logic b_held;

  assign r_held = o_axi_rvalid && !i_axi_rready;
  assign b_held = o_axi_bvalid && !i_axi_bready;

  a_r_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_held |=> o_axi_rvalid);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_held |=> $stable(rout));
  a_b_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_held |=> o_axi_bvalid);
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_held |=> $stable(bbeat_r));
  a_addr_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    addr_vec_r == (addr_valid_r ? (SLOTS'(1) << addr_r) : '0));
  a_inflight_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inflight_vec_r == (inflight_valid_r ? (SLOTS'(1) << inflight_r) : '0));
  a_read_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_pick));
  a_write_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_pick));
  a_no_double_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_land && o_write_retire |-> o_read_land_slot != o_write_retire_slot);
  a_no_double_retire_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_bypass && o_write_retire |-> i_res_slot != o_write_retire_slot);
  a_r_skid_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rskid_valid_r |-> rvalid_r);
  a_b_skid_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bskid_valid_r |-> bvalid_r);
  a_r_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rskid_valid_r |-> !r_push);
  a_b_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bskid_valid_r |-> !b_push);
  a_write_classes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_write_mid & i_write_last) == '0);
`endif

endmodule

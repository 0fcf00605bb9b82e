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
    input logic [SLOTS-1:0]               i_id_succ_valid,
    input logic [SLOTS-1:0][  SLOT_W-1:0] i_id_succ,
    input logic [SLOTS-1:0][AXI_ID_W-1:0] i_slot_id,
    input logic [SLOTS-1:0][         1:0] i_slot_resp,
    input logic [SLOTS-1:0][ RUSER_W-1:0] i_slot_ruser,
    input logic [SLOTS-1:0]               i_slot_last,
    input logic [SLOTS-1:0]               i_write_mid,
    input logic [SLOTS-1:0]               i_write_last,

    // Read result of this cycle
    input logic               i_res_valid,
    input logic [ SLOT_W-1:0] i_res_slot,
    input logic [        1:0] i_res_resp,
    input logic [RUSER_W-1:0] i_res_ruser,
    input logic [ DATA_W-1:0] i_res_data,

    // Retired slots
    output logic              o_read_retire,
    output logic [SLOT_W-1:0] o_read_retire_slot,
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

  // Response buffer read stage
  logic                inflight_valid_r;
  logic [  SLOT_W-1:0] inflight_r;
  logic [   SLOTS-1:0] read_cand;
  logic [   SLOTS-1:0] read_pick;
  logic [  SLOT_W-1:0] read_pick_idx;
  logic                read_pick_valid;
  logic [  DATA_W-1:0] buf_rdata;

  // R output register
  logic                rvalid_r;
  logic [AXI_ID_W-1:0] rid_r;
  logic [  DATA_W-1:0] rdata_r;
  logic [         1:0] rresp_r;
  logic                rlast_r;
  logic [ RUSER_W-1:0] ruser_r;
  logic                r_free;
  logic                land;
  logic                bypass;

  // B output register
  logic                bvalid_r;
  logic [AXI_ID_W-1:0] bid_r;
  logic [         1:0] bresp_r;
  logic                b_free;
  logic [   SLOTS-1:0] write_cand;
  logic [   SLOTS-1:0] write_pick;
  logic [  SLOT_W-1:0] write_pick_idx;
  logic                write_pick_valid;

  // Pick the next read beat. The successor of a head in flight counts as head, so a
  // burst streams one beat per cycle; going no further keeps a stalled R from
  // filling the read stage with beats that cannot land.
  always_comb begin
    read_cand = i_read_ready & i_id_head;
    if (inflight_valid_r && i_id_head[inflight_r] && i_id_succ_valid[inflight_r]) begin
      read_cand[i_id_succ[inflight_r]] = i_read_ready[i_id_succ[inflight_r]];
    end
    if (inflight_valid_r) begin
      read_cand[inflight_r] = 1'b0;
    end
  end

  assign read_pick_valid = |read_cand;

  rdc_rr_arb #(
      .N(SLOTS)
  ) u_read_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (read_cand),
      .i_advance  (1'b1),
      .o_grant    (read_pick),
      .o_grant_idx(read_pick_idx)
  );

  // Buffer read data, one row per slot
  rdc_sram_1r1w #(
      .ROWS (SLOTS),
      .WIDTH(DATA_W)
  ) u_resp_buf (
      .i_clk  (i_clk),
      .i_re   (read_pick_valid),
      .i_raddr(read_pick_idx),
      .o_rdata(buf_rdata),
      .i_we   (i_res_valid),
      .i_waddr(i_res_slot),
      .i_wdata(i_res_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_valid_r <= 1'b0;
      inflight_r       <= '0;
    end else begin
      inflight_valid_r <= read_pick_valid;
      inflight_r       <= read_pick_idx;
    end
  end

  // Land the buffered beat, or bypass a fresh result of an ID head
  assign r_free = !rvalid_r || i_axi_rready;
  assign land = inflight_valid_r && i_read_ready[inflight_r] && i_id_head[inflight_r] && r_free;
  assign bypass = i_res_valid && i_id_head[i_res_slot] && r_free && !land;

  assign o_read_retire = land || bypass;
  assign o_read_retire_slot = land ? inflight_r : i_res_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rid_r    <= '0;
      rresp_r  <= '0;
      rlast_r  <= 1'b0;
      ruser_r  <= '0;
    end else if (r_free) begin
      rvalid_r <= land || bypass;
      if (land) begin
        rid_r   <= i_slot_id[inflight_r];
        rresp_r <= i_slot_resp[inflight_r];
        rlast_r <= i_slot_last[inflight_r];
        ruser_r <= i_slot_ruser[inflight_r];
      end else if (bypass) begin
        rid_r   <= i_slot_id[i_res_slot];
        rresp_r <= i_res_resp;
        rlast_r <= i_slot_last[i_res_slot];
        ruser_r <= i_res_ruser;
      end
    end
  end

  // Load read data (not reset)
  always_ff @(posedge i_clk) begin
    if (r_free && land) begin
      rdata_r <= buf_rdata;
    end else if (r_free && bypass) begin
      rdata_r <= i_res_data;
    end
  end

  assign o_axi_rvalid     = rvalid_r;
  assign o_axi_rid        = rid_r;
  assign o_axi_rdata      = rdata_r;
  assign o_axi_rresp      = rresp_r;
  assign o_axi_rlast      = rlast_r;
  assign o_axi_ruser      = ruser_r;
  assign o_rbeat_valid    = rvalid_r && i_axi_rready && ruser_r[RUSER_W-1];
  assign o_rbeat_id       = ruser_r[SPEC_ID_W-1:0];

  // Retire one write line per cycle; the last line of a burst needs B free
  assign b_free           = !bvalid_r || i_axi_bready;
  assign write_cand       = i_write_mid | (b_free ? i_write_last : '0);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bid_r    <= '0;
      bresp_r  <= '0;
    end else if (b_free) begin
      bvalid_r <= write_pick_valid && i_write_last[write_pick_idx];
      bid_r    <= i_slot_id[write_pick_idx];
      bresp_r  <= i_slot_resp[write_pick_idx];
    end
  end

  assign o_axi_bvalid = bvalid_r;
  assign o_axi_bid    = bid_r;
  assign o_axi_bresp  = bresp_r;

`ifndef SYNTHESIS
  logic [AXI_ID_W+DATA_W+RUSER_W+2:0] r_payload;
  logic [AXI_ID_W+1:0] b_payload;
  logic r_held;
  logic b_held;

  assign r_payload = {rid_r, rdata_r, rresp_r, rlast_r, ruser_r};
  assign b_payload = {bid_r, bresp_r};
  assign r_held = o_axi_rvalid && !i_axi_rready;
  assign b_held = o_axi_bvalid && !i_axi_bready;

  a_r_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_held |=> o_axi_rvalid);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_held |=> $stable(r_payload));
  a_b_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_held |=> o_axi_bvalid);
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_held |=> $stable(b_payload));
  a_read_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_pick));
  a_write_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_pick));
  a_no_double_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_retire && o_write_retire |-> o_read_retire_slot != o_write_retire_slot);
  a_write_classes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_write_mid & i_write_last) == '0);
`endif

endmodule

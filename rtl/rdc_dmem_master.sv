// Device-memory AXI4 master

module rdc_dmem_master
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Line reads of every bank
    input  logic   [NUM_BANKS-1:0] i_rd_valid,
    input  dm_rd_t [NUM_BANKS-1:0] i_rd,
    output logic   [NUM_BANKS-1:0] o_rd_ready,
    output logic   [NUM_BANKS-1:0] o_rdata_valid,
    input  logic   [NUM_BANKS-1:0] i_rdata_ready,
    output logic   [   MSHR_W-1:0] o_rdata_idx,
    output logic   [   DATA_W-1:0] o_rdata,
    output logic                   o_rdata_err,

    // Line writes of every bank
    input  logic   [NUM_BANKS-1:0]             i_wr_valid,
    input  dm_wr_t [NUM_BANKS-1:0]             i_wr,
    input  logic   [NUM_BANKS-1:0][DATA_W-1:0] i_wr_data,
    output logic   [NUM_BANKS-1:0]             o_wr_ready,
    output logic   [NUM_BANKS-1:0]             o_b_valid,
    output logic   [    WBB_W-1:0]             o_b_idx,
    output logic                               o_b_err,

    // AXI4 master
    output logic               o_dm_arvalid,
    input  logic               i_dm_arready,
    output logic [DM_ID_W-1:0] o_dm_arid,
    output logic [ ADDR_W-1:0] o_dm_araddr,
    output logic [        7:0] o_dm_arlen,
    output logic [        2:0] o_dm_arsize,
    output logic [        1:0] o_dm_arburst,
    input  logic               i_dm_rvalid,
    output logic               o_dm_rready,
    input  logic [DM_ID_W-1:0] i_dm_rid,
    input  logic [ DATA_W-1:0] i_dm_rdata,
    input  logic [        1:0] i_dm_rresp,
    input  logic               i_dm_rlast,
    output logic               o_dm_awvalid,
    input  logic               i_dm_awready,
    output logic [DM_ID_W-1:0] o_dm_awid,
    output logic [ ADDR_W-1:0] o_dm_awaddr,
    output logic [        7:0] o_dm_awlen,
    output logic [        2:0] o_dm_awsize,
    output logic [        1:0] o_dm_awburst,
    output logic               o_dm_wvalid,
    input  logic               i_dm_wready,
    output logic [ DATA_W-1:0] o_dm_wdata,
    output logic [ STRB_W-1:0] o_dm_wstrb,
    output logic               o_dm_wlast,
    input  logic               i_dm_bvalid,
    output logic               o_dm_bready,
    input  logic [DM_ID_W-1:0] i_dm_bid,
    input  logic [        1:0] i_dm_bresp
);

  localparam int DM_IDX_W = DM_ID_W - BANK_W;
  localparam logic [DM_ID_W-WBB_W-BANK_W-1:0] WR_ID_TAG = 3'b100;

  // Read address lane
  logic [  NUM_BANKS-1:0] ar_seen;
  logic [  NUM_BANKS-1:0] ar_req_r;
  logic [  NUM_BANKS-1:0] ar_take_r;
  logic                   ar_free;
  logic [  NUM_BANKS-1:0] ar_grant;
  logic [     BANK_W-1:0] ar_pick;
  logic                   ar_load;
  logic                   ar_valid_r;
  logic [    DM_ID_W-1:0] ar_id_r;
  logic [LINE_ADDR_W-1:0] ar_line_r;

  // Read data register and its skid
  logic                   r_valid_r;
  logic [    DM_ID_W-1:0] r_id_r;
  logic [     DATA_W-1:0] r_data_r;
  logic                   r_err_r;
  logic                   skid_valid_r;
  logic [    DM_ID_W-1:0] skid_id_r;
  logic [     DATA_W-1:0] skid_data_r;
  logic                   skid_err_r;
  logic [     BANK_W-1:0] r_bank;
  logic                   r_pop;
  logic                   r_take;
  logic                   r_open_r;

  // Write address and data lanes
  logic [  NUM_BANKS-1:0] wr_seen;
  logic [  NUM_BANKS-1:0] wr_req_r;
  logic [  NUM_BANKS-1:0] wr_take_r;
  logic                   wr_free;
  logic [  NUM_BANKS-1:0] wr_grant;
  logic [     BANK_W-1:0] wr_pick;
  logic                   wr_load;
  logic                   aw_valid_r;
  logic                   w_valid_r;
  logic [    DM_ID_W-1:0] aw_id_r;
  logic [LINE_ADDR_W-1:0] aw_line_r;
  logic [     DATA_W-1:0] w_data_r;
  logic                   aw_free;
  logic                   w_free;

  // Write response register
  logic                   b_ready_r;
  logic                   b_valid_r;
  logic [    DM_ID_W-1:0] b_id_r;
  logic                   b_err_r;

  // Register the requests so that the arbiters start at a flop. A request loaded now, or taken
  // now and so still up, is left out.
  assign ar_seen = i_rd_valid & ~ar_take_r & ~(ar_free ? ar_grant : '0);
  assign wr_seen = i_wr_valid & ~wr_take_r & ~(wr_free ? wr_grant : '0);

  // A bank that sees its ready now presents its next request in the next cycle. Enter it there
  // when no other request was seen, so that one bank can be loaded every other cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_req_r <= '0;
      wr_req_r <= '0;
    end else begin
      ar_req_r <= (|ar_seen) ? ar_seen : ar_take_r;
      wr_req_r <= (|wr_seen) ? wr_seen : wr_take_r;
    end
  end

  // Round-robin over the banks' reads
  rdc_rr_arb #(
      .N(NUM_BANKS)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ar_req_r),
      .i_advance  (ar_free),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_pick)
  );

  // Load the request in this cycle and give the bank its ready in the next, while the request
  // is still held
  assign ar_free = (!ar_valid_r || i_dm_arready) && (|ar_req_r);
  assign ar_load = ar_free && (|(ar_grant & i_rd_valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_take_r  <= '0;
    end else begin
      ar_take_r <= ar_load ? ar_grant : '0;
      if (ar_load) begin
        ar_valid_r <= 1'b1;
      end else if (i_dm_arready) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  assign o_rd_ready = ar_take_r;

  // A request that is not loaded may be copied too, since the valid stays low
  always_ff @(posedge i_clk) begin
    if (!ar_valid_r || i_dm_arready) begin
      ar_id_r   <= {ar_pick, i_rd[ar_pick].idx};
      ar_line_r <= i_rd[ar_pick].line;
    end
  end

  assign o_dm_arvalid = ar_valid_r;
  assign o_dm_arid = ar_id_r;
  assign o_dm_araddr = {ar_line_r, LINE_OFFSET_W'(0)};
  assign o_dm_arlen = '0;
  assign o_dm_arsize = AXI_SIZE_LINE;
  assign o_dm_arburst = AXI_BURST_INCR;

  // Take R into a register, held until the bank takes it. A skid register behind it lets RREADY
  // come from a flop.
  assign r_bank = r_id_r[DM_IDX_W+:BANK_W];
  assign r_pop = r_valid_r && i_rdata_ready[r_bank];
  assign r_take = i_dm_rvalid && o_dm_rready;
  assign o_dm_rready = r_open_r && !skid_valid_r;

  // R stays closed while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_open_r <= 1'b0;
    end else begin
      r_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r    <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!r_valid_r || r_pop) begin
        r_valid_r    <= skid_valid_r || r_take;
        skid_valid_r <= 1'b0;
      end else if (r_take) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!r_valid_r || r_pop) begin
      if (skid_valid_r) begin
        r_id_r   <= skid_id_r;
        r_data_r <= skid_data_r;
        r_err_r  <= skid_err_r;
      end else if (r_take) begin
        r_id_r   <= i_dm_rid;
        r_data_r <= i_dm_rdata;
        // SLVERR and DECERR are errors, OKAY and EXOKAY are not
        r_err_r  <= i_dm_rresp[1];
      end
    end
    if (r_take) begin
      skid_id_r   <= i_dm_rid;
      skid_data_r <= i_dm_rdata;
      skid_err_r  <= i_dm_rresp[1];
    end
  end

  always_comb begin
    o_rdata_valid = '0;
    o_rdata_valid[r_bank] = r_valid_r;
  end

  assign o_rdata_idx = r_id_r[MSHR_W-1:0];
  assign o_rdata = r_data_r;
  assign o_rdata_err = r_err_r;

  // Round-robin over the banks' writes, AW and W presented together
  rdc_rr_arb #(
      .N(NUM_BANKS)
  ) u_wr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wr_req_r),
      .i_advance  (wr_free),
      .o_grant    (wr_grant),
      .o_grant_idx(wr_pick)
  );

  assign aw_free = !aw_valid_r || i_dm_awready;
  assign w_free  = !w_valid_r || i_dm_wready;
  assign wr_free = aw_free && w_free && (|wr_req_r);
  assign wr_load = wr_free && (|(wr_grant & i_wr_valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_take_r <= '0;
    end else begin
      wr_take_r <= wr_load ? wr_grant : '0;
    end
  end

  assign o_wr_ready = wr_take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (wr_load) begin
        aw_valid_r <= 1'b1;
      end else if (i_dm_awready) begin
        aw_valid_r <= 1'b0;
      end
      if (wr_load) begin
        w_valid_r <= 1'b1;
      end else if (i_dm_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_free && w_free) begin
      aw_id_r   <= {WR_ID_TAG, wr_pick, i_wr[wr_pick].idx};
      aw_line_r <= i_wr[wr_pick].line;
      w_data_r  <= i_wr_data[wr_pick];
    end
  end

  assign o_dm_awvalid = aw_valid_r;
  assign o_dm_awid = aw_id_r;
  assign o_dm_awaddr = {aw_line_r, LINE_OFFSET_W'(0)};
  assign o_dm_awlen = '0;
  assign o_dm_awsize = AXI_SIZE_LINE;
  assign o_dm_awburst = AXI_BURST_INCR;
  assign o_dm_wvalid = w_valid_r;
  assign o_dm_wdata = w_data_r;
  assign o_dm_wstrb = '1;
  assign o_dm_wlast = 1'b1;

  // Register B and route it by ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_ready_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      b_ready_r <= 1'b1;
      b_valid_r <= i_dm_bvalid && b_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r  <= i_dm_bid;
    b_err_r <= i_dm_bresp[1];
  end

  assign o_dm_bready = b_ready_r;

  always_comb begin
    o_b_valid = '0;
    o_b_valid[b_id_r[WBB_W+:BANK_W]] = b_valid_r;
  end

  assign o_b_idx = b_id_r[WBB_W-1:0];
  assign o_b_err = b_err_r;

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = ^{i_dm_rlast, i_dm_rresp[0], i_dm_bresp[0], b_id_r[DM_ID_W-1:WBB_W+BANK_W]};

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dm_arvalid && !i_dm_arready |=> o_dm_arvalid && $stable(
      {o_dm_arid, o_dm_araddr}
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dm_awvalid && !i_dm_awready |=> o_dm_awvalid && $stable(
      {o_dm_awid, o_dm_awaddr}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dm_wvalid && !i_dm_wready |=> o_dm_wvalid && $stable(
      o_dm_wdata
  ));
  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dm_rvalid && o_dm_rready |-> i_dm_rlast);
  a_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dm_bvalid && o_dm_bready |-> i_dm_bid[DM_ID_W-1-:3] == WR_ID_TAG);
  a_rd_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready & ~i_rd_valid) == '0);
  a_wr_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_ready & ~i_wr_valid) == '0);
  a_r_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> !skid_valid_r);
  a_one_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));
  a_one_wr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_ready));

  // A bank replaces its request in the cycle after its ready
  logic   [NUM_BANKS-1:0] rd_ready_past;
  logic   [NUM_BANKS-1:0] wr_ready_past;
  dm_rd_t [NUM_BANKS-1:0] rd_past;
  dm_wr_t [NUM_BANKS-1:0] wr_past;
  logic   [NUM_BANKS-1:0] rd_same;
  logic   [NUM_BANKS-1:0] wr_same;

  // Readies and requests of the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_past <= '0;
      wr_ready_past <= '0;
    end else begin
      rd_ready_past <= o_rd_ready;
      wr_ready_past <= o_wr_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_past <= i_rd;
    wr_past <= i_wr;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_same[b] = i_rd[b].idx == rd_past[b].idx;
      wr_same[b] = i_wr[b].idx == wr_past[b].idx;
    end
  end

  a_rd_next_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_ready_past & i_rd_valid & rd_same) == '0);
  a_wr_next_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_ready_past & i_wr_valid & wr_same) == '0);
`endif

endmodule

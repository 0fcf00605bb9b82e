// Host request lanes and response routing

module rdc_host_req
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read-type requests of every bank
    input  logic    [NUM_BANKS-1:0] i_rd_valid,
    input  req_rd_t [NUM_BANKS-1:0] i_rd,
    output logic    [NUM_BANKS-1:0] o_rd_take,

    // Evicts of every writeback buffer and every miss tracker slice
    input  logic    [NUM_BANKS-1:0]             i_wbb_ev_valid,
    input  req_ev_t [NUM_BANKS-1:0]             i_wbb_ev,
    input  logic    [NUM_BANKS-1:0][DATA_W-1:0] i_wbb_ev_data,
    output logic    [NUM_BANKS-1:0]             o_wbb_ev_take,
    output logic    [NUM_BANKS-1:0]             o_wbb_ev_done,
    input  logic    [NUM_BANKS-1:0]             i_mshr_ev_valid,
    input  req_ev_t [NUM_BANKS-1:0]             i_mshr_ev,
    output logic    [NUM_BANKS-1:0]             o_mshr_ev_take,
    output logic    [NUM_BANKS-1:0]             o_mshr_ev_done,

    // Lines of snoops whose responses are not yet accepted, and a snoop accepted now
    input logic [     SNOOPS-1:0]                  i_snp_pend_valid,
    input logic [     SNOOPS-1:0][LINE_ADDR_W-1:0] i_snp_pend_line,
    input logic                                    i_snp_new_valid,
    input logic [LINE_ADDR_W-1:0]                  i_snp_new_line,

    // Device request channel
    output logic                   o_req_rd_valid,
    input  logic                   i_req_rd_ready,
    output logic [            1:0] o_req_rd_opcode,
    output logic [LINE_ADDR_W-1:0] o_req_rd_addr,
    output logic [ HOST_TAG_W-1:0] o_req_rd_tag,
    output logic                   o_req_ev_valid,
    input  logic                   i_req_ev_ready,
    output logic                   o_req_ev_opcode,
    output logic [LINE_ADDR_W-1:0] o_req_ev_addr,
    output logic [     DATA_W-1:0] o_req_ev_data,

    // Host response channel
    input  logic                  i_rsp_go_valid,
    input  logic [HOST_TAG_W-1:0] i_rsp_go_tag,
    input  logic [           1:0] i_rsp_go_kind,
    input  logic                  i_rsp_data_valid,
    input  logic [HOST_TAG_W-1:0] i_rsp_data_tag,
    input  logic [    DATA_W-1:0] i_rsp_data,
    output logic                  o_rsp_ready,

    // Responses routed to the banks, the data one cycle after its tag
    output logic     [NUM_BANKS-1:0]             o_go_valid,
    output logic     [NUM_BANKS-1:0][MSHR_W-1:0] o_go_idx,
    output go_kind_e [NUM_BANKS-1:0]             o_go_kind,
    output logic     [NUM_BANKS-1:0]             o_data_valid,
    output logic     [NUM_BANKS-1:0][MSHR_W-1:0] o_data_idx,
    output logic     [   DATA_W-1:0]             o_data,

    output logic o_proto_err
);

  localparam int EV_SRCS = 2 * NUM_BANKS;
  localparam int EV_SRC_W = $clog2(EV_SRCS);
  localparam int TAG_IDX_W = MSHR_W;

  // Read lane
  logic     [ NUM_BANKS-1:0] rd_seen;
  logic     [ NUM_BANKS-1:0] rd_req_r;
  logic     [ NUM_BANKS-1:0] rd_grant;
  logic     [    BANK_W-1:0] rd_pick;
  logic     [ NUM_BANKS-1:0] rd_snooped;
  logic                      rd_free;
  logic                      rd_block;
  logic                      rd_load;
  logic     [ NUM_BANKS-1:0] rd_take_r;
  logic                      rd_valid_r;
  req_rd_t                   rd_r;

  // Evict lane: WBB sources first, then slices
  logic     [   EV_SRCS-1:0] ev_offer;
  logic     [   EV_SRCS-1:0] ev_seen;
  logic     [   EV_SRCS-1:0] ev_req_r;
  logic     [   EV_SRCS-1:0] ev_grant;
  logic     [  EV_SRC_W-1:0] ev_pick;
  logic     [   EV_SRCS-1:0] ev_snooped;
  req_ev_t                   ev_cand;
  logic     [    DATA_W-1:0] ev_cand_data;
  logic                      ev_free;
  logic                      ev_block;
  logic                      ev_load;
  logic     [   EV_SRCS-1:0] ev_take_r;
  logic     [   EV_SRCS-1:0] ev_done_r;
  logic                      ev_valid_r;
  logic     [  EV_SRC_W-1:0] ev_src_r;
  req_ev_t                   ev_r;
  logic     [    DATA_W-1:0] ev_data_r;
  logic                      ev_done;

  // Host response input registers
  logic                      rsp_ready_r;
  logic                      go_valid_r;
  logic     [HOST_TAG_W-1:0] go_tag_r;
  go_kind_e                  go_kind_r;
  logic                      data_valid_r;
  logic     [HOST_TAG_W-1:0] data_tag_r;
  logic     [    DATA_W-1:0] data_r;
  logic     [    DATA_W-1:0] data_late_r;
  logic                      proto_err_r;

  // Line of a snoop accepted now or not yet answered
  function automatic logic snooped(input logic [LINE_ADDR_W-1:0] line,
                                   input logic [SNOOPS-1:0] pend_valid,
                                   input logic [SNOOPS-1:0][LINE_ADDR_W-1:0] pend_line,
                                   input logic new_valid, input logic [LINE_ADDR_W-1:0] new_line);
    logic hit;
    hit = new_valid && (new_line == line);
    for (int i = 0; i < SNOOPS; i++) begin
      hit = hit || (pend_valid[i] && (pend_line[i] == line));
    end
    return hit;
  endfunction

  // Register the offers so that the arbiters start at a flop. An offer loaded now, or taken now
  // and so still up, is left out, and so is a blocked one for a cycle.
  assign rd_seen = i_rd_valid & ~rd_take_r & ~(rd_free ? rd_grant : '0);
  assign ev_seen = ev_offer & ~ev_take_r & ~(ev_free ? ev_grant : '0);

  // A source that sees its take now presents its next request in the next cycle. Enter it there
  // ahead of seeing it, so that one source can be loaded every other cycle, but only when no
  // offer was seen, because the source may have nothing more. The load checks the live offer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r <= '0;
      ev_req_r <= '0;
    end else begin
      rd_req_r <= (|rd_seen) ? rd_seen : rd_take_r;
      ev_req_r <= (|ev_seen) ? ev_seen : ev_take_r;
    end
  end

  // Round-robin over the slices
  rdc_rr_arb #(
      .N(NUM_BANKS)
  ) u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rd_req_r),
      .i_advance  (rd_free),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_pick)
  );

  // Hold back a request whose line is being snooped; the pointer still moves on
  assign rd_free = (!rd_valid_r || i_req_rd_ready) && (|rd_req_r);
  // Compare every offer, not the picked one, to keep the pick's multiplexer off the check
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_snooped[b] =
          snooped(i_rd[b].line, i_snp_pend_valid, i_snp_pend_line, i_snp_new_valid, i_snp_new_line);
      ev_snooped[b] = snooped(i_wbb_ev[b].line, i_snp_pend_valid, i_snp_pend_line, i_snp_new_valid,
                              i_snp_new_line);
      ev_snooped[NUM_BANKS+b] = snooped(i_mshr_ev[b].line, i_snp_pend_valid, i_snp_pend_line,
                                        i_snp_new_valid, i_snp_new_line);
    end
  end

  assign rd_block = |(rd_grant & rd_snooped);
  assign rd_load  = rd_free && (|(rd_grant & i_rd_valid)) && !rd_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_take_r  <= '0;
    end else begin
      rd_take_r <= rd_load ? rd_grant : '0;
      if (rd_load) begin
        rd_valid_r <= 1'b1;
      end else if (i_req_rd_ready) begin
        rd_valid_r <= 1'b0;
      end
    end
  end

  assign o_rd_take = rd_take_r;

  // A blocked candidate may be copied too, since the valid stays low
  always_ff @(posedge i_clk) begin
    if (rd_free) begin
      rd_r <= i_rd[rd_pick];
    end
  end

  assign o_req_rd_valid = rd_valid_r;
  assign o_req_rd_opcode = rd_r.op;
  assign o_req_rd_addr = rd_r.line;
  assign o_req_rd_tag = rd_r.tag;

  // Round-robin over writeback buffers and slices
  assign ev_offer = {i_mshr_ev_valid, i_wbb_ev_valid};

  rdc_rr_arb #(
      .N(EV_SRCS)
  ) u_ev_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ev_req_r),
      .i_advance  (ev_free),
      .o_grant    (ev_grant),
      .o_grant_idx(ev_pick)
  );

  always_comb begin
    if (ev_pick < EV_SRC_W'(NUM_BANKS)) begin
      ev_cand      = i_wbb_ev[ev_pick[BANK_W-1:0]];
      ev_cand_data = i_wbb_ev_data[ev_pick[BANK_W-1:0]];
    end else begin
      ev_cand      = i_mshr_ev[ev_pick[BANK_W-1:0]];
      ev_cand_data = '0;
    end
  end

  // A slice withdraws an evict that a snoop cancels, so the offer is checked again at the load
  assign ev_done  = ev_valid_r && i_req_ev_ready;
  assign ev_free  = (!ev_valid_r || i_req_ev_ready) && (|ev_req_r);
  assign ev_block = |(ev_grant & ev_snooped);
  assign ev_load  = ev_free && (|(ev_grant & ev_offer)) && !ev_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
      ev_src_r   <= '0;
      ev_take_r  <= '0;
      ev_done_r  <= '0;
    end else begin
      ev_take_r <= ev_load ? ev_grant : '0;
      ev_done_r <= ev_done ? (EV_SRCS'(1) << ev_src_r) : '0;
      if (ev_load) begin
        ev_valid_r <= 1'b1;
        ev_src_r   <= ev_pick;
      end else if (i_req_ev_ready) begin
        ev_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_free) begin
      ev_r      <= ev_cand;
      ev_data_r <= ev_cand_data;
    end
  end

  assign o_req_ev_valid = ev_valid_r;
  assign o_req_ev_opcode = ev_r.op;
  assign o_req_ev_addr = ev_r.line;
  assign o_req_ev_data = ev_data_r;

  // Takes and dones leave from registers, a cycle after the load and the handshake
  assign {o_mshr_ev_take, o_wbb_ev_take} = ev_take_r;
  assign {o_mshr_ev_done, o_wbb_ev_done} = ev_done_r;

  // Register the host responses once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_ready_r  <= 1'b0;
      go_valid_r   <= 1'b0;
      data_valid_r <= 1'b0;
    end else begin
      rsp_ready_r  <= 1'b1;
      go_valid_r   <= i_rsp_go_valid && rsp_ready_r;
      data_valid_r <= i_rsp_data_valid && rsp_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    go_tag_r   <= i_rsp_go_tag;
    go_kind_r  <= go_kind_e'(i_rsp_go_kind);
    data_tag_r <= i_rsp_data_tag;
    data_r     <= i_rsp_data;
  end

  assign o_rsp_ready = rsp_ready_r;

  // Route by tag {0, bank, mshr}; a set top bit is not a tag of ours
  always_comb begin
    o_go_valid   = '0;
    o_data_valid = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_go_idx[b]   = go_tag_r[TAG_IDX_W-1:0];
      o_go_kind[b]  = go_kind_r;
      o_data_idx[b] = data_tag_r[TAG_IDX_W-1:0];
    end
    if (go_valid_r && !go_tag_r[HOST_TAG_W-1]) begin
      o_go_valid[go_tag_r[TAG_IDX_W+:BANK_W]] = 1'b1;
    end
    if (data_valid_r && !data_tag_r[HOST_TAG_W-1]) begin
      o_data_valid[data_tag_r[TAG_IDX_W+:BANK_W]] = 1'b1;
    end
  end

  // The slices register the tag once more, so the data is held one cycle longer
  always_ff @(posedge i_clk) begin
    data_late_r <= data_r;
  end

  assign o_data = data_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_err_r <= 1'b0;
    end else begin
      proto_err_r <= (go_valid_r && go_tag_r[HOST_TAG_W-1])
                  || (data_valid_r && data_tag_r[HOST_TAG_W-1]);
    end
  end

  assign o_proto_err = proto_err_r;

`ifndef SYNTHESIS
  logic    [NUM_BANKS-1:0] rd_take_past;
  logic    [  EV_SRCS-1:0] ev_take_past;
  req_rd_t [NUM_BANKS-1:0] rd_past;
  req_ev_t [NUM_BANKS-1:0] wbb_ev_past;
  req_ev_t [NUM_BANKS-1:0] mshr_ev_past;
  logic    [NUM_BANKS-1:0] rd_same;
  logic    [  EV_SRCS-1:0] ev_same;

  // Takes and offers of the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_take_past <= '0;
      ev_take_past <= '0;
    end else begin
      rd_take_past <= o_rd_take;
      ev_take_past <= ev_take_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_past      <= i_rd;
    wbb_ev_past  <= i_wbb_ev;
    mshr_ev_past <= i_mshr_ev;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_same[b] = i_rd[b].tag == rd_past[b].tag;
      ev_same[b] = i_wbb_ev[b].line == wbb_ev_past[b].line;
      ev_same[NUM_BANKS+b] = i_mshr_ev[b].line == mshr_ev_past[b].line;
    end
  end

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_rd_valid && !i_req_rd_ready |=> o_req_rd_valid && $stable(
      {o_req_rd_opcode, o_req_rd_addr, o_req_rd_tag}
  ));
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_ev_valid && !i_req_ev_ready |=> o_req_ev_valid && $stable(
      {o_req_ev_opcode, o_req_ev_addr, o_req_ev_data}
  ));
  a_one_rd_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_take));
  a_rd_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_take & ~i_rd_valid) == '0);
  a_take_not_snooped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rd_load && rd_block) && !(ev_load && ev_block));
  a_ev_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({o_mshr_ev_take, o_wbb_ev_take} & ~ev_offer) == '0);

  // A source replaces its request in the cycle after its take
  a_rd_next_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_take_past & i_rd_valid & rd_same) == '0);
  a_ev_next_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_take_past & ev_offer & ev_same) == '0);

  // An offer is loaded once, and not again in the cycle its take is seen
  a_rd_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((rd_load ? rd_grant : '0) & rd_take_r) == '0);
  a_ev_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((ev_load ? ev_grant : '0) & ev_take_r) == '0);
  a_one_ev_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ev_take_r));
`endif

endmodule

// Port dispatch queue of one bank

module rdc_port_queue
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot table view
    input logic [SLOTS-1:0]                  i_ready,
    input logic [SLOTS-1:0][LINE_ADDR_W-1:0] i_slot_line,
    input logic [SLOTS-1:0]                  i_slot_write,
    input logic [SLOTS-1:0][     PART_W-1:0] i_slot_part,

    // New request that missed the dispatch bypass
    input logic      i_new_valid,
    input bank_req_t i_new_req,

    // Head towards the crossbar
    output logic                  o_head_valid,
    output bank_req_t             o_head,
    input  logic                  i_grant,
    output logic      [SLOTS-1:0] o_take
);

  localparam int COUNT_W = $clog2(SLOTS + 1);

  logic                    head_valid_r;
  bank_req_t               head_r;
  logic                    head_free;
  logic      [  SLOTS-1:0] pick;
  logic      [ SLOT_W-1:0] pick_idx;
  logic                    take_pick;
  logic                    take_fifo;
  logic                    take_new;
  logic                    push;
  logic      [ SLOT_W-1:0] fifo_slot;
  logic                    fifo_full;
  logic                    fifo_empty;
  logic      [COUNT_W-1:0] fifo_count;
  logic      [ SLOT_W-1:0] load_slot;

  assign o_head_valid = head_valid_r;
  assign o_head       = head_r;

  // Refill the head: woken and late slots first, then the FIFO, then the new request
  assign head_free    = !head_valid_r || i_grant;
  assign take_pick    = head_free && (|i_ready);
  assign take_fifo    = head_free && !(|i_ready) && !fifo_empty;
  assign take_new     = head_free && !(|i_ready) && fifo_empty && i_new_valid;
  assign push         = i_new_valid && !take_new;
  assign o_take       = take_pick ? pick : '0;
  assign load_slot    = take_pick ? pick_idx : fifo_slot;

  rdc_rr_arb #(
      .N(SLOTS)
  ) u_ready_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ready),
      .i_advance  (take_pick),
      .o_grant    (pick),
      .o_grant_idx(pick_idx)
  );

  rdc_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (i_new_req.slot),
      .o_full (fifo_full),
      .i_pop  (take_fifo),
      .o_data (fifo_slot),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Load the head register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_r       <= '0;
    end else if (head_free) begin
      head_valid_r <= take_pick || take_fifo || take_new;
      if (take_new) begin
        head_r <= i_new_req;
      end else begin
        head_r.port  <= '0;
        head_r.slot  <= load_slot;
        head_r.line  <= i_slot_line[load_slot];
        head_r.write <= i_slot_write[load_slot];
        head_r.part  <= i_slot_part[load_slot];
      end
    end
  end

`ifndef SYNTHESIS
  logic head_held;

  assign head_held = head_valid_r && !i_grant;

  a_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_held |=> head_valid_r);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_held |=> $stable(head_r));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full);
  a_fifo_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_empty |-> head_valid_r);
  a_grant_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant && !head_valid_r |-> !i_new_valid);
  a_new_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> !i_ready[i_new_req.slot]);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= COUNT_W'(SLOTS));
`endif

endmodule

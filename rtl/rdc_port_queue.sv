// Port dispatch queue of one bank

module rdc_port_queue
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slots of this bank ready to dispatch
    input logic [SLOTS-1:0] i_ready,

    // Request of every slot allocated to this bank
    input logic      i_alloc_valid,
    input bank_req_t i_alloc_req,

    // New read that may queue, and whether the bank took it straight from the split register;
    // a read granted that way and then cancelled does not queue
    input  logic      i_new_valid,
    input  bank_req_t i_new_req,
    input  logic      i_bypass_grant,
    output logic      o_empty,

    // Woken MSHR claimants, which dispatch first and in the order they were woken:
    // a claimant retried at once goes ahead of one that a freed MSHR woke
    input logic              i_retry_valid,
    input logic [SLOT_W-1:0] i_retry_slot,
    input logic              i_claim_valid,
    input logic [SLOT_W-1:0] i_claim_slot,

    // Head towards the crossbar
    output logic                  o_head_valid,
    output bank_req_t             o_head,
    input  logic                  i_grant,
    output logic      [SLOTS-1:0] o_take
);

  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int REQ_ROW_W = 64;
  localparam int REQ_PAD_W = REQ_ROW_W - $bits(bank_req_t);

  logic                      head_valid_r;
  logic                      head_valid_nxt;
  logic                      empty_r;
  logic                      fifo_empty_nxt;
  logic      [  COUNT_W-1:0] claim_count_nxt;
  logic                      head_new_r;
  logic      [   SLOT_W-1:0] head_slot_r;
  bank_req_t                 new_req_r;
  logic                      load;
  logic                      any_ready;
  logic                      any_ready_r;
  logic      [    SLOTS-1:0] pick;
  logic      [   SLOT_W-1:0] pick_idx;
  logic                      take_pick;
  logic                      take_fifo;
  logic                      take_new;
  logic                      push;
  logic      [   SLOT_W-1:0] fifo_slot;
  logic                      fifo_full;
  logic                      fifo_empty;
  logic      [  COUNT_W-1:0] fifo_count;
  logic      [   SLOT_W-1:0] load_slot;

  // Claimants woken and not yet at the head
  logic      [   SLOT_W-1:0] claim_mem_r   [SLOTS];
  logic      [   SLOT_W-1:0] claim_wr_r;
  logic      [   SLOT_W-1:0] claim_rd_r;
  logic      [  COUNT_W-1:0] claim_count_r;
  logic                      claim_empty;
  logic                      take_claim;
  logic                      take_woken;
  logic                      head_claim_r;
  logic                      req_re;
  bank_req_t                 req_rdata;
  // Pad bits of the macro row are written as zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [REQ_PAD_W-1:0] req_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  // Refill the head only while it is empty, so that the grant, which arrives late in
  // the cycle, clears the head valid and nothing else. A queue dispatches at most every
  // other cycle; new reads to an idle bank take the bypass instead.
  assign load = !head_valid_r;
  assign any_ready = |i_ready;

  // Offer the bypass on registered state only. A slot that became ready in this cycle
  // waits behind the new read for one cycle, and after that the bypass is no longer
  // offered, so it cannot starve.
  assign claim_empty = claim_count_r == '0;
  assign o_empty = empty_r;
  assign take_claim = load && !claim_empty;
  assign take_new = load && fifo_empty && claim_empty && i_new_valid
                    && (!any_ready_r || !any_ready);

  // Load a claimant woken now straight into an empty head, unless a retried one goes
  // ahead of it or the new read has already been offered
  assign take_woken = load && claim_empty && i_claim_valid && !i_retry_valid && !take_new;
  assign take_pick = load && claim_empty && any_ready && !take_new && !take_woken;
  assign take_fifo = load && claim_empty && !any_ready && !fifo_empty && !take_woken;
  assign push = i_new_valid && !take_new;
  assign o_take = take_pick ? pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_ready_r <= 1'b0;
    end else begin
      any_ready_r <= any_ready;
    end
  end

  // Register the empty queue for the next cycle, so that the port's offer to the bank
  // passes no count compare
  assign fifo_empty_nxt = fifo_empty ? !push : (fifo_count == COUNT_W'(1)) && take_fifo && !push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r <= 1'b1;
    end else begin
      empty_r <= !head_valid_nxt && fifo_empty_nxt && (claim_count_nxt == '0) && !any_ready;
    end
  end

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

  // Queue woken claimants, two a cycle at most
  assign claim_count_nxt = claim_count_r + COUNT_W'(i_retry_valid)
                           + COUNT_W'(i_claim_valid && !take_woken) - COUNT_W'(take_claim);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_wr_r    <= '0;
      claim_rd_r    <= '0;
      claim_count_r <= '0;
    end else begin
      claim_wr_r <= claim_wr_r + SLOT_W'(i_retry_valid) + SLOT_W'(i_claim_valid && !take_woken);
      claim_rd_r <= claim_rd_r + SLOT_W'(take_claim);
      claim_count_r <= claim_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_retry_valid) begin
      claim_mem_r[claim_wr_r] <= i_retry_slot;
    end
    if (i_claim_valid && !take_woken) begin
      claim_mem_r[claim_wr_r+SLOT_W'(i_retry_valid)] <= i_claim_slot;
    end
  end

  // Keep the request of each slot; the read data stays on the output while the head waits.
  // Read whenever the head is empty, also when the new read wins, so that the address does
  // not wait for the new read.
  assign req_re = load && (!claim_empty || take_woken || any_ready || !fifo_empty);
  assign load_slot = !claim_empty ? claim_mem_r[claim_rd_r] : take_woken ? i_claim_slot
                   : any_ready ? pick_idx : fifo_slot;

  rdc_sram_1r1w #(
      .ROWS (SLOTS),
      .WIDTH(REQ_ROW_W)
  ) u_req_ram (
      .i_clk  (i_clk),
      .i_re   (req_re),
      .i_raddr(load_slot),
      .o_rdata({req_pad, req_rdata}),
      .i_we   (i_alloc_valid),
      .i_waddr(i_alloc_req.slot),
      .i_wdata({REQ_PAD_W'(0), i_alloc_req})
  );

  // Load the head
  always_comb begin
    if (load) begin
      head_valid_nxt = take_claim || take_woken || take_pick || take_fifo
                       || (take_new && !i_bypass_grant);
    end else begin
      head_valid_nxt = !i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_new_r   <= 1'b0;
      head_claim_r <= 1'b0;
      head_slot_r  <= '0;
    end else if (load) begin
      head_new_r <= take_new;
      head_claim_r <= take_claim || take_woken;
      head_slot_r <= take_new ? i_new_req.slot : load_slot;
    end
  end

  // Hold the new request that went to the head (not reset)
  always_ff @(posedge i_clk) begin
    if (take_new) begin
      new_req_r <= i_new_req;
    end
  end

  always_comb begin
    o_head            = head_new_r ? new_req_r : req_rdata;
    o_head.port       = '0;
    o_head.slot       = head_slot_r;
    o_head.mshr_grant = head_claim_r;
  end

  assign o_head_valid = head_valid_r;

`ifndef SYNTHESIS
  logic head_held;

  assign head_held = head_valid_r && !i_grant;

  a_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_held |=> head_valid_r);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_held |=> $stable(o_head));
  a_empty_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    empty_r == (load && fifo_empty && claim_empty && !any_ready_r));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full);
  a_grant_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> head_valid_r || i_bypass_grant);
  a_bypass_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bypass_grant |-> o_empty);
  a_new_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> !i_ready[i_new_req.slot]);
  a_read_after_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take_claim || take_woken || take_pick || take_fifo) && i_alloc_valid
    |-> i_alloc_req.slot != load_slot);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= COUNT_W'(SLOTS));
  a_claim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_count_r + COUNT_W'(i_retry_valid) + COUNT_W'(i_claim_valid) <= COUNT_W'(SLOTS));
  a_claim_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_retry_valid && i_ready[i_retry_slot]) == 1'b0 && (i_claim_valid && i_ready[i_claim_slot]) == 1'b0);
`endif

endmodule

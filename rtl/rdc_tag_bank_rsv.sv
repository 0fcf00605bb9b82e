// Reserved ways of the tag pipeline

module rdc_tag_bank_rsv
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and fill done of the ops in C4
    input logic                i_alloc,
    input logic                i_alloc_rsv,
    input logic [  MSHR_W-1:0] i_alloc_idx,
    input logic [   SET_W-1:0] i_alloc_set,
    input logic [NUM_WAYS-1:0] i_alloc_way_en,
    input logic                i_fill_done,
    input logic [  MSHR_W-1:0] i_fill_done_idx,

    // MSHRs that still hold the way they reserved, from the miss tracker slice
    input logic [MSHRS-1:0] i_way_held,

    // Ways of the C2 set reserved by pending fills
    input  logic [   SET_W-1:0] i_set,
    output logic [NUM_WAYS-1:0] o_ways
);

  logic [MSHRS-1:0][   SET_W-1:0] set_r;
  logic [MSHRS-1:0][NUM_WAYS-1:0] way_en_r;
  logic [MSHRS-1:0]               alloc_sel;
  logic [MSHRS-1:0]               young_r;
  logic [MSHRS-1:0]               live_r;

  // Record every allocation. A fill ends its reservation at its tag write,
  // which reaches C2 through the bypass of the op in C4.
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      alloc_sel[i] = i_alloc && (i_alloc_idx == MSHR_W'(i));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_en_r <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (alloc_sel[i]) begin
          way_en_r[i] <= i_alloc_rsv ? i_alloc_way_en : '0;
        end else if (i_fill_done && (i_fill_done_idx == MSHR_W'(i))) begin
          way_en_r[i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MSHRS; i++) begin
      if (alloc_sel[i]) begin
        set_r[i] <= i_alloc_set;
      end
    end
  end

  // The slice shows an allocation from the cycle after its command, and the
  // held bits are registered here, so an entry counts as live for the two
  // cycles after it is written whatever the held bit says. A held bit left
  // over from an earlier allocation of the MSHR is 0 by the time it is
  // offered again, so it never ends a new reservation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      young_r <= '0;
      live_r  <= '0;
    end else begin
      young_r <= alloc_sel;
      live_r  <= i_way_held | alloc_sel | young_r;
    end
  end

  always_comb begin
    o_ways = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (live_r[i] && (set_r[i] == i_set)) begin
        o_ways = o_ways | way_en_r[i];
      end
    end
  end

`ifndef SYNTHESIS
  // A fill never meets the allocation of its own MSHR
  a_fill_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && i_fill_done |-> i_alloc_idx != i_fill_done_idx);
  a_alloc_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && i_alloc_rsv |-> $onehot(i_alloc_way_en));
`endif

endmodule

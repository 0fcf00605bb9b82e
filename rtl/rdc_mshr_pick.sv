// Registered round-robin pick of one MSHR

module rdc_mshr_pick
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registered requests, and the consumer taking the pick now
    input logic [MSHRS-1:0] i_req,
    input logic             i_take,

    // Pick, from registers
    output logic              o_valid,
    output logic [MSHR_W-1:0] o_idx
);

  logic              valid_r;
  logic [MSHR_W-1:0] idx_r;
  logic [ MSHRS-1:0] grant;
  logic [MSHR_W-1:0] grant_idx;
  logic              load;

  // The arbiter moves past each pick, so the MSHR just taken, which stays in the registered
  // requests for a cycle, comes up again only when it is the last requester. It is then dropped
  // as stale.
  assign load = (!valid_r || i_take) && (|i_req);

  rdc_rr_arb #(
      .N(MSHRS),
      .ADVANCE_ONLY_ON_GRANT(1'b1)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (load),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      idx_r   <= '0;
    end else if (!valid_r || i_take) begin
      valid_r <= |i_req;
      idx_r   <= grant_idx;
    end
  end

  assign o_valid = valid_r;
  assign o_idx   = idx_r;

`ifndef SYNTHESIS
  a_pick_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> grant[grant_idx]);
  a_pick_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!valid_r || i_take) && (|i_req) |=> valid_r);
  a_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && !i_take |=> valid_r && $stable(
      idx_r
  ));
`endif

endmodule

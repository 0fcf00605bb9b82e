// Round-robin arbiter

module rdc_rr_arb #(
    parameter  int N                     = 4,
    parameter  bit ADVANCE_ONLY_ON_GRANT = 1'b0,
    localparam int IDX_W                 = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] below_masked;
  logic [N-1:0] below_any;
  logic [N-1:0] first_masked;
  logic [N-1:0] first_any;

  // Set where any lower bit is set, in log2(N) levels instead of a chain of N
  function automatic logic [N-1:0] any_below(input logic [N-1:0] value);
    logic [N-1:0] acc;
    acc = value << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  // Lowest requester above the last grant, else lowest overall
  assign masked_req   = i_req & mask_r;
  assign below_masked = any_below(masked_req);
  assign below_any    = any_below(i_req);
  assign first_masked = masked_req & ~below_masked;
  assign first_any    = i_req & ~below_any;
  assign o_grant      = (|masked_req) ? first_masked : first_any;

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_W'(i);
      end
    end
  end

  // Priority moves past the granted requester. The bits above the grant are
  // the bits above the lowest request of the chosen vector, which are already
  // at hand, so the mask does not wait for the grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (|i_req)) begin
      mask_r <= (|masked_req) ? below_masked : below_any;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_grant));
  if (ADVANCE_ONLY_ON_GRANT) begin : g_advance_check
    a_advance_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> (|o_grant));
  end
`endif

endmodule

// Round-robin arbiter

module rdc_rr_arb #(
  parameter int N = 4,
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_advance,
  output logic [N-1:0]     o_grant,
  output logic [IDX_W-1:0] o_grant_idx
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  assign masked_req = i_req & mask_r;

  // Lowest requester above the last grant, else lowest overall
  always_comb begin
    pick = '0;
    o_grant_idx = '0;
    if (|masked_req) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (masked_req[i]) begin
          pick = N'(1) << i;
          o_grant_idx = IDX_W'(i);
        end
      end
    end else begin
      for (int i = N - 1; i >= 0; i--) begin
        if (i_req[i]) begin
          pick = N'(1) << i;
          o_grant_idx = IDX_W'(i);
        end
      end
    end
  end

  assign o_grant = pick;

  // Priority moves past the granted requester
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (|pick)) begin
      mask_r <= ~(((pick << 1) - N'(1)));
    end
  end

  a_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested: assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

endmodule

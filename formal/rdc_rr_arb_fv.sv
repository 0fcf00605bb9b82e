// Round-robin arbiter properties

module rdc_rr_arb_fv #(
    parameter int N                     = 4,
    parameter bit ADVANCE_ONLY_ON_GRANT = 1'b0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1);

  logic [    N-1:0]             grant;
  logic [IDX_W-1:0]             grant_idx;
  logic                         started_r = 1'b0;
  logic [    N-1:0][WAIT_W-1:0] wait_r;

  rdc_rr_arb #(
      .N                    (N),
      .ADVANCE_ONLY_ON_GRANT(ADVANCE_ONLY_ON_GRANT)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (i_advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Keep the contract of an arbiter that advances only on a grant
  if (ADVANCE_ONLY_ON_GRANT) begin : g_advance_contract
    am_advance_granted :
    assume property (@(posedge i_clk) !i_rst_n || !i_advance || (|i_req));
  end

  // Count the advances that pass over a waiting requester
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!i_req[i] || (grant[i] && i_advance)) begin
          wait_r[i] <= '0;
        end else if (i_advance && (wait_r[i] != '1)) begin
          wait_r[i] <= wait_r[i] + 1'b1;
        end
      end
    end
  end

  // Check the grant vector and its index
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & (grant - 1'b1)) == '0);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);
  a_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) == (|grant));
  a_grant_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|grant) || grant[grant_idx]);

  // Check that a held request is taken within N advances
  for (genvar i = 0; i < N; i++) begin : g_progress
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[i] < WAIT_W'(N));
  end

`ifndef SYNTHESIS
  // Check the same bound as a sequence: once N advances have passed over a
  // held request, the request has been taken
  for (genvar i = 0; i < N; i++) begin : g_progress_seq
    a_taken_within_n :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req[i] && !(grant[i] && i_advance) && (wait_r[i] == WAIT_W'(N - 1)))
      |-> !i_advance || grant[i]);
  end
`endif

endmodule

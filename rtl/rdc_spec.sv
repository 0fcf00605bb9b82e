// Speculation tracker

module rdc_spec
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Spec-ID pools
    output logic   [NUM_PORTS-1:0]                o_id_avail,
    output logic   [NUM_PORTS-1:0][SPEC_ID_W-1:0] o_id,
    input  logic   [NUM_PORTS-1:0]                i_alloc_valid,
    input  logic   [NUM_PORTS-1:0][  GMSHR_W-1:0] i_alloc_mshr,
    input  epoch_t [NUM_PORTS-1:0]                i_alloc_epoch,

    // Speculative R beats transferred
    input logic [NUM_PORTS-1:0]                i_rbeat_valid,
    input logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] i_rbeat_id,

    // Attempt outcomes of every bank
    input logic   [NUM_BANKS-1:0]             i_commit_valid,
    input logic   [NUM_BANKS-1:0][MSHR_W-1:0] i_commit_idx,
    input logic   [NUM_BANKS-1:0]             i_squash_valid,
    input logic   [NUM_BANKS-1:0][MSHR_W-1:0] i_squash_idx,
    input epoch_t [NUM_BANKS-1:0][ MSHRS-1:0] i_epoch,

    // Commit and squash sideband
    output logic [NUM_PORTS-1:0]                o_spec_valid,
    output logic [NUM_PORTS-1:0]                o_spec_squash,
    output logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] o_spec_id,

    output logic [NUM_PORTS-1:0] o_squash_evt
);

  logic   [NUM_BANKS-1:0]             commit_prev_valid;
  logic   [NUM_BANKS-1:0][MSHR_W-1:0] commit_prev_idx;
  logic   [NUM_BANKS-1:0]             squash_prev_valid;
  logic   [NUM_BANKS-1:0][MSHR_W-1:0] squash_prev_idx;
  epoch_t [NUM_BANKS-1:0][ MSHRS-1:0] epoch_prev;

  // Register the outcomes and epochs before the ID tables compare them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_prev_valid <= '0;
      squash_prev_valid <= '0;
    end else begin
      commit_prev_valid <= i_commit_valid;
      squash_prev_valid <= i_squash_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_prev_idx <= i_commit_idx;
    squash_prev_idx <= i_squash_idx;
    epoch_prev      <= i_epoch;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    rdc_spec_port u_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .o_id_avail         (o_id_avail[p]),
        .o_id               (o_id[p]),
        .i_alloc_valid      (i_alloc_valid[p]),
        .i_alloc_mshr       (i_alloc_mshr[p]),
        .i_alloc_epoch      (i_alloc_epoch[p]),
        .i_rbeat_valid      (i_rbeat_valid[p]),
        .i_rbeat_id         (i_rbeat_id[p]),
        .i_commit_prev_valid(commit_prev_valid),
        .i_commit_prev_idx  (commit_prev_idx),
        .i_squash_prev_valid(squash_prev_valid),
        .i_squash_prev_idx  (squash_prev_idx),
        .i_epoch_prev       (epoch_prev),
        .o_spec_valid       (o_spec_valid[p]),
        .o_spec_squash      (o_spec_squash[p]),
        .o_spec_id          (o_spec_id[p])
    );
  end

  assign o_squash_evt = o_spec_valid & o_spec_squash;

`ifndef SYNTHESIS
  // Commit and squash of one MSHR never meet in a cycle
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_chk
    a_sweep_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid[b] && i_squash_valid[b] |-> i_commit_idx[b] != i_squash_idx[b]);
  end
`endif

endmodule

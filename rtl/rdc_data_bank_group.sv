// Read select of one group of data bank ways

// The ways of a group face each other across the channel of one quad of
// macros. Synthesis keeps this module whole, so that each read bit is gated
// and ORed right at the macro pins and only the group's result crosses the
// die. Flattened, half of the first gates took ways of two quads and paid a
// long wire ahead of the gate.
(* keep_hierarchy *)
module rdc_data_bank_group #(
    parameter int WAYS   = 4,
    parameter int SLICES = 8,
    parameter int WIDTH  = 512
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_rd,
    input  logic [WAYS-1:0]            i_way_en,
    input  logic [WAYS-1:0][WIDTH-1:0] i_rdata,
    output logic [WIDTH-1:0]           o_rdata
);

  localparam int SLICE_W = WIDTH / SLICES;

  logic [WAYS-1:0][SLICES-1:0] sel_r;

  // Hold the one-hot way of the last read, one copy per slice of a way to
  // keep the loads of each copy low. A macro that was not read keeps its old
  // output, so every way other than the one read is gated off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= '0;
    end else if (i_rd) begin
      for (int w = 0; w < WAYS; w++) begin
        sel_r[w] <= {SLICES{i_way_en[w]}};
      end
    end
  end

  // Gate and OR the ways
  always_comb begin
    o_rdata = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int s = 0; s < SLICES; s++) begin
        o_rdata[s*SLICE_W+:SLICE_W] = o_rdata[s*SLICE_W+:SLICE_W] |
            ({SLICE_W{sel_r[w][s]}} & i_rdata[w][s*SLICE_W+:SLICE_W]);
      end
    end
  end

endmodule

// Data array of one bank

module rdc_data_bank
  import rdc_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_en,
    input  logic                i_we,
    input  logic [NUM_WAYS-1:0] i_way_en,
    input  logic [   SET_W-1:0] i_set,
    input  logic [  DATA_W-1:0] i_wdata,
    output logic [  DATA_W-1:0] o_rdata
);

  localparam int GROUP_WAYS = 4;
  localparam int NUM_GROUPS = NUM_WAYS / GROUP_WAYS;
  localparam int SLICE_W = 64;
  localparam int NUM_SLICES = DATA_W / SLICE_W;

  logic [NUM_WAYS-1:0][DATA_W-1:0] way_rdata;
  logic [NUM_WAYS-1:0][NUM_SLICES-1:0] rd_sel_r;
  logic [NUM_GROUPS-1:0][DATA_W-1:0] group_rdata;

  // One macro pair per way, row = set
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    rdc_sram_sp #(
        .ROWS (NUM_SETS),
        .WIDTH(DATA_W)
    ) u_way (
        .i_clk  (i_clk),
        .i_ce   (i_way_en[w]),
        .i_we   (i_we),
        .i_addr (i_set),
        .i_wdata(i_wdata),
        .o_rdata(way_rdata[w])
    );
  end

  // Hold the one-hot way of the last read, one copy per 64 bits of a way to
  // keep the loads of each copy low. A macro that was not read keeps its old
  // output, so every way other than the one read is gated off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_sel_r <= '0;
    end else if (i_en && !i_we) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        rd_sel_r[w] <= {NUM_SLICES{i_way_en[w]}};
      end
    end
  end

  // Select within each group of ways, then across the groups
  always_comb begin
    group_rdata = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < GROUP_WAYS; i++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          group_rdata[g][s*SLICE_W+:SLICE_W] = group_rdata[g][s*SLICE_W+:SLICE_W] |
              ({SLICE_W{rd_sel_r[g*GROUP_WAYS+i][s]}} &
               way_rdata[g*GROUP_WAYS+i][s*SLICE_W+:SLICE_W]);
        end
      end
    end
  end

  always_comb begin
    o_rdata = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      o_rdata = o_rdata | group_rdata[g];
    end
  end

`ifndef SYNTHESIS
  // The macros see one way per access
  a_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_way_en));
  a_en_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_way_en) == i_en);
`endif

endmodule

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

  localparam int GROUP_WAYS = 2;
  localparam int NUM_GROUPS = NUM_WAYS / GROUP_WAYS;
  localparam int NUM_SLICES = DATA_W / 64;

  logic [NUM_WAYS-1:0][DATA_W-1:0] way_rdata;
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

  // Hold the way of the last read and select it, group by group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    rdc_data_bank_group #(
        .WAYS  (GROUP_WAYS),
        .SLICES(NUM_SLICES),
        .WIDTH (DATA_W)
    ) u_group (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_rd    (i_en && !i_we),
        .i_way_en(i_way_en[g*GROUP_WAYS+:GROUP_WAYS]),
        .i_rdata (way_rdata[g*GROUP_WAYS+:GROUP_WAYS]),
        .o_rdata (group_rdata[g])
    );
  end

  // Join the groups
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

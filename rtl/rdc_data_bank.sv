// Data array of one bank

module rdc_data_bank
  import rdc_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ SET_W-1:0] i_set,
    input  logic [ WAY_W-1:0] i_way,
    input  logic [DATA_W-1:0] i_wdata,
    output logic [DATA_W-1:0] o_rdata
);

  logic [NUM_WAYS-1:0][DATA_W-1:0] way_rdata;
  logic [   WAY_W-1:0]             rd_way_r;

  // One macro pair per way, row = set
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    rdc_sram_sp #(
        .ROWS (NUM_SETS),
        .WIDTH(DATA_W)
    ) u_way (
        .i_clk  (i_clk),
        .i_ce   (i_en && (i_way == WAY_W'(w))),
        .i_we   (i_we),
        .i_addr (i_set),
        .i_wdata(i_wdata),
        .o_rdata(way_rdata[w])
    );
  end

  // Select the way read in the previous cycle
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      rd_way_r <= i_way;
    end
  end

  assign o_rdata = way_rdata[rd_way_r];

endmodule

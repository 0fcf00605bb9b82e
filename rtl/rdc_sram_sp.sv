// One-port RAM wrapper

module rdc_sram_sp #(
  parameter int ROWS  = 256,
  parameter int WIDTH = 512,
  localparam int ADDR_W = $clog2(ROWS)
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  localparam int MACRO_W = 256;
  localparam int TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

  logic [TILES*MACRO_W-1:0] wdata_padded;
  logic [TILES*MACRO_W-1:0] rdata_padded;

  assign wdata_padded = (TILES * MACRO_W)'(i_wdata);
  assign o_rdata = rdata_padded[WIDTH-1:0];

  // Macro tiles side by side
  for (genvar t = 0; t < TILES; t++) begin : g_tile
    if (ROWS == 256) begin : g_256
      fakeram7_256x256 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (i_addr),
        .wd_in   (wdata_padded[t*MACRO_W+:MACRO_W]),
        .rd_out  (rdata_padded[t*MACRO_W+:MACRO_W])
      );
    end else if (ROWS == 64) begin : g_64
      fakeram7_64x256 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (i_addr),
        .wd_in   (wdata_padded[t*MACRO_W+:MACRO_W]),
        .rd_out  (rdata_padded[t*MACRO_W+:MACRO_W])
      );
    end else begin : g_unsupported
      $error("rdc_sram_sp: no macro with %0d rows", ROWS);
    end
  end

endmodule

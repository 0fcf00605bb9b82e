// One-read one-write RAM wrapper

module rdc_sram_1r1w #(
  parameter int ROWS  = 64,
  parameter int WIDTH = 512,
  localparam int ADDR_W = $clog2(ROWS)
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  localparam int MACRO_W = 64;
  localparam int TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

  logic [TILES*MACRO_W-1:0] wdata_padded;
  logic [TILES*MACRO_W-1:0] rdata_padded;

  assign wdata_padded = (TILES * MACRO_W)'(i_wdata);
  assign o_rdata = rdata_padded[WIDTH-1:0];

  // Register-file tiles side by side
  for (genvar t = 0; t < TILES; t++) begin : g_tile
    if (ROWS == 64) begin : g_64
      fakeregfile_64x64 u_macro (
        .rclk      (i_clk),
        .ren_in    (i_re),
        .raddr_in  (i_raddr),
        .rdata_out (rdata_padded[t*MACRO_W+:MACRO_W]),
        .wclk      (i_clk),
        .wen_in    (i_we),
        .waddr_in  (i_waddr),
        .wdata_in  (wdata_padded[t*MACRO_W+:MACRO_W]),
        .wmask_in  ({MACRO_W{1'b1}})
      );
    end else begin : g_unsupported
      $error("rdc_sram_1r1w: no macro with %0d rows", ROWS);
    end
  end

endmodule

// Flop FIFO

module rdc_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_full,
  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,
  output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;

  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // Read port; a pointer past the last entry cannot occur, so it reads zero
  if ((1 << PTR_W) == DEPTH) begin : g_read_pow2
    assign o_data = mem_r[rd_ptr_r];
  end else begin : g_read_guarded
    assign o_data = (rd_ptr_r < PTR_W'(DEPTH)) ? mem_r[rd_ptr_r] : '0;
  end

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

endmodule

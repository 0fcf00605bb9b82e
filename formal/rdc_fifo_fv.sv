// FIFO properties

module rdc_fifo_fv #(
    parameter  int WIDTH = 4,
    parameter  int DEPTH = 4,
    localparam int SEQ_W = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic [SEQ_W-1:0] i_watch
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] data;
  logic [CNT_W-1:0] count;

  logic             started_r = 1'b0;
  logic [SEQ_W-1:0] watch_r;
  logic [SEQ_W-1:0] push_seq_r;
  logic [SEQ_W-1:0] pop_seq_r;
  logic [SEQ_W-1:0] fill;
  logic [WIDTH-1:0] watch_data_r;
  logic             watch_pop;

  rdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_count(count)
  );

  // Start in reset and keep the watched position
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch_r   <= i_watch;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  am_watch_stable :
  assume property (@(posedge i_clk) !started_r || (i_watch == watch_r));

  // Number every push and pop; the watched position keeps its pushed data
  assign fill = push_seq_r - pop_seq_r;
  assign watch_pop = i_pop && (pop_seq_r == i_watch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r <= '0;
      pop_seq_r  <= '0;
    end else begin
      push_seq_r <= push_seq_r + SEQ_W'(i_push);
      pop_seq_r  <= pop_seq_r + SEQ_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push && (push_seq_r == i_watch)) begin
      watch_data_r <= i_data;
    end
  end

  // Follow the contract: no push into a full FIFO without a pop, no pop when empty
  am_no_overflow :
  assume property (@(posedge i_clk) !i_rst_n || !i_push || i_pop || (fill != SEQ_W'(DEPTH)));
  am_no_underflow :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || (fill != '0));

  // Check the level outputs against the numbering
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SEQ_W'(count) == fill);
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (fill == SEQ_W'(DEPTH)));
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (fill == '0));

  // Check that the watched pop returns the watched push
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_pop || (data == watch_data_r));

`ifndef SYNTHESIS
  // Check the same in implication form
  a_order_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_pop |-> data == watch_data_r);
  a_full_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fill == SEQ_W'(DEPTH)) |-> full && !empty);
  a_empty_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill == '0) |-> empty && !full);
  a_level_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && !i_pop |=> SEQ_W'(count) == $past(
      SEQ_W'(count)
  ) + 1'b1);
`endif

endmodule

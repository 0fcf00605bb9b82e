// Port write data buffer

module rdc_port_wdata
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Write line given a slot, in AW order
    input logic              i_alloc,
    input logic [SLOT_W-1:0] i_alloc_slot,

    // AXI4 write data
    input  logic              i_axi_wvalid,
    output logic              o_axi_wready,
    input  logic [DATA_W-1:0] i_axi_wdata,
    input  logic [STRB_W-1:0] i_axi_wstrb,

    // Slot that takes the W beat of this cycle
    output logic              o_w_fire,
    output logic [ SLOTS-1:0] o_w_vec,
    output logic [SLOT_W-1:0] o_w_slot,

    // Read for a granted write, data in the next cycle
    input  logic                i_read,
    input  logic   [SLOT_W-1:0] i_read_slot,
    output logic                o_wdata_valid,
    output wdata_t              o_wdata
);

  localparam int COUNT_W = $clog2(SLOTS + 1);

  // Slots waiting for W data: the oldest in registers, decoded, the rest in a FIFO
  logic                     head_valid_r;
  logic [       SLOT_W-1:0] head_slot_r;
  logic [        SLOTS-1:0] head_vec_r;
  logic                     head_free;
  logic                     head_load;
  logic [       SLOT_W-1:0] head_next;
  logic                     w_fire;
  logic                     fifo_push;
  logic                     fifo_pop;
  logic                     fifo_full;
  logic                     fifo_empty;
  logic [       SLOT_W-1:0] fifo_slot;
  logic [      COUNT_W-1:0] fifo_count;
  logic                     wdata_valid_r;
  logic [DATA_W+STRB_W-1:0] buf_rdata;

  assign o_axi_wready = i_init_done && head_valid_r;
  assign w_fire = i_axi_wvalid && o_axi_wready;

  // Refill the head from the FIFO, or straight from the allocation when the FIFO is empty
  assign head_free = !head_valid_r || w_fire;
  assign fifo_pop = head_free && !fifo_empty;
  assign fifo_push = i_alloc && !(head_free && fifo_empty);
  assign head_load = head_free && (!fifo_empty || i_alloc);
  assign head_next = fifo_empty ? i_alloc_slot : fifo_slot;

  rdc_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_wslot_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (i_alloc_slot),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_slot),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_slot_r  <= '0;
      head_vec_r   <= '0;
    end else if (head_free) begin
      head_valid_r <= head_load;
      head_slot_r  <= head_next;
      head_vec_r   <= head_load ? (SLOTS'(1) << head_next) : '0;
    end
  end

  assign o_w_fire = w_fire;
  assign o_w_vec  = (i_axi_wvalid && i_init_done) ? head_vec_r : '0;
  assign o_w_slot = head_slot_r;

  // Buffer write data, one row per slot
  rdc_sram_1r1w #(
      .ROWS (SLOTS),
      .WIDTH(DATA_W + STRB_W)
  ) u_wdata_buf (
      .i_clk  (i_clk),
      .i_re   (i_read),
      .i_raddr(i_read_slot),
      .o_rdata(buf_rdata),
      .i_we   (w_fire),
      .i_waddr(head_slot_r),
      .i_wdata({i_axi_wdata, i_axi_wstrb})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_valid_r <= 1'b0;
    end else begin
      wdata_valid_r <= i_read;
    end
  end

  assign o_wdata_valid = wdata_valid_r;
  assign o_wdata = wdata_t'(buf_rdata);

`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid);
  a_not_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_axi_wready);
  a_wq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full);
  a_wq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= COUNT_W'(SLOTS - 1));
  a_head_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_vec_r == (head_valid_r ? (SLOTS'(1) << head_slot_r) : '0));
  a_head_before_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_empty |-> head_valid_r);
`endif

endmodule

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

    // Slot that took a W beat in the cycle before
    output logic              o_w_done,
    output logic [ SLOTS-1:0] o_w_vec,
    output logic [SLOT_W-1:0] o_w_slot,

    // Buffer read while a write is offered, and its grant; data in the next cycle
    input  logic                i_read,
    input  logic   [SLOT_W-1:0] i_read_slot,
    input  logic                i_read_taken,
    output logic                o_wdata_valid,
    output wdata_t              o_wdata
);

  // Slots waiting for W data: the two oldest in a pair of registers that take turns, the
  // rest in a FIFO. Refills look at registers only, so W reaches no more than the turn,
  // the valid bits and the buffer write. The FIFO holds at most SLOTS - 2 slots, so
  // equal pointers always mean empty.
  logic                     sel_r;
  logic [              1:0] ent_valid_r;
  logic [       SLOT_W-1:0] ent_slot_r    [    2];
  logic                     cur_valid;
  logic [       SLOT_W-1:0] cur_slot;
  logic                     refill;
  logic                     refill_ent;
  logic                     w_fire;
  logic [       SLOT_W-1:0] order_r       [SLOTS];
  logic [       SLOT_W-1:0] wr_ptr_r;
  logic [       SLOT_W-1:0] rd_ptr_r;
  logic                     fifo_empty;
  logic                     fifo_push;
  logic                     fifo_pop;
  logic                     done_r;
  logic [       SLOT_W-1:0] done_slot_r;
  logic                     wdata_valid_r;
  logic [DATA_W+STRB_W-1:0] buf_rdata;

  assign cur_valid = ent_valid_r[sel_r];
  assign cur_slot = ent_slot_r[sel_r];
  assign o_axi_wready = i_init_done && cur_valid;
  assign w_fire = i_axi_wvalid && o_axi_wready;

  // Refill an empty register from the FIFO, or straight from the allocation when the FIFO
  // is empty; the current one first
  assign fifo_empty = wr_ptr_r == rd_ptr_r;
  assign refill = !(&ent_valid_r) && (!fifo_empty || i_alloc);
  assign refill_ent = cur_valid ? !sel_r : sel_r;
  assign fifo_pop = refill && !fifo_empty;
  assign fifo_push = i_alloc && !(refill && fifo_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r       <= 1'b0;
      ent_valid_r <= '0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
    end else begin
      if (w_fire) begin
        sel_r <= !sel_r;
        ent_valid_r[sel_r] <= 1'b0;
      end
      if (refill) begin
        ent_valid_r[refill_ent] <= 1'b1;
      end
      if (fifo_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end
  end

  // Load the slots of the registers (not reset)
  always_ff @(posedge i_clk) begin
    if (refill) begin
      ent_slot_r[refill_ent] <= fifo_empty ? i_alloc_slot : order_r[rd_ptr_r];
    end
  end

  // Write every allocation at the write pointer; only a push moves the pointer
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      order_r[wr_ptr_r] <= i_alloc_slot;
    end
  end

  // Mark the slot in the next cycle, to keep W off the slot table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      done_slot_r <= '0;
    end else begin
      done_r      <= w_fire;
      done_slot_r <= cur_slot;
    end
  end

  assign o_w_done = done_r;
  assign o_w_vec  = done_r ? (SLOTS'(1) << done_slot_r) : '0;
  assign o_w_slot = done_slot_r;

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
      .i_waddr(cur_slot),
      .i_wdata({i_axi_wdata, i_axi_wstrb})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_valid_r <= 1'b0;
    end else begin
      wdata_valid_r <= i_read_taken;
    end
  end

  assign o_wdata_valid = wdata_valid_r;
  assign o_wdata = wdata_t'(buf_rdata);

`ifndef SYNTHESIS
  logic [SLOT_W-1:0] fifo_used;

  assign fifo_used = wr_ptr_r - rd_ptr_r;

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid);
  a_not_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_axi_wready);
  a_fifo_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_push && !fifo_pop |-> fifo_used < SLOT_W'(SLOTS - 2));
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> !fifo_empty);
  a_current_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ent_valid_r[!sel_r] |-> cur_valid);
  a_registers_before_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_empty |-> cur_valid);
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_taken && w_fire |-> i_read_slot != cur_slot);
  a_taken_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_taken |-> i_read);
`endif

endmodule

// Fill buffer of one miss tracker slice

module rdc_mshr_fbuf
  import rdc_pkg::*;
#(
    parameter int WROW_DEPTH = 4,
    parameter int DM_DEPTH = 2,
    parameter int DLV_DEPTH = 3,
    localparam int USED_W = $clog2(DLV_DEPTH + 3)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host data, one write on arrival; the slot is held whenever a message is in
    input logic              i_host_slot,
    input logic              i_host_wr,
    input logic [MSHR_W-1:0] i_host_idx,
    input logic [DATA_W-1:0] i_host_data,

    // Write-data rows of new write misses
    input  logic              i_wrow_push,
    input  logic [MSHR_W-1:0] i_wrow_idx,
    input  logic [DATA_W-1:0] i_wrow_data,
    output logic              o_wrow_room,
    output logic              o_wrow_done,
    output logic [MSHR_W-1:0] o_wrow_done_idx,

    // Device-memory read data
    input  logic              i_dm_valid,
    output logic              o_dm_ready,
    input  logic [MSHR_W-1:0] i_dm_idx,
    input  logic [DATA_W-1:0] i_dm_data,
    input  logic              i_dm_err,
    output logic              o_dm_head_valid,
    output logic [MSHR_W-1:0] o_dm_head_idx,
    output logic              o_dm_head_err,
    input  logic              i_dm_head_ok,
    output logic              o_dm_pop,

    // Line read operations; the payload is taken whenever the register is free
    output logic               o_op_free,
    input  logic               i_op_load,
    input  logic               i_op_fill,
    input  logic  [MSHR_W-1:0] i_op_idx,
    input  logic               i_op_need_w,
    input  logic               i_op_need_h,
    input  dlv_t               i_op_dlv,
    output logic  [MSHR_W-1:0] o_op_idx,
    input  logic  [STRB_W-1:0] i_op_mask,
    input  fill_t              i_op_fill_info,
    output logic  [USED_W-1:0] o_dlv_used,
    output logic               o_dlv_landing,
    output logic               o_fill_busy,

    // Delivery straight from arriving host data
    input logic i_byp_push,
    input dlv_t i_byp_dlv,

    // Deliveries
    output logic              o_dlv_valid,
    output dlv_t              o_dlv,
    output logic [DATA_W-1:0] o_dlv_data,
    input  logic              i_dlv_ready,

    // Fill, also loaded straight from arriving host data
    input  logic               i_fill_direct,
    input  fill_t              i_fill_info,
    output logic               o_fill_valid,
    output fill_t              o_fill,
    output logic  [DATA_W-1:0] o_fill_data,
    input  logic               i_fill_ready
);

  localparam int ROWS = 2 * MSHRS;
  localparam int ROW_W = $clog2(ROWS);
  localparam logic ROW_WRITE = 1'b0;
  localparam logic ROW_HOST = 1'b1;
  localparam int WROW_CNT_W = $clog2(WROW_DEPTH + 1);
  localparam int DM_CNT_W = $clog2(DM_DEPTH + 1);
  localparam int DLV_QUEUE = DLV_DEPTH - 1;
  localparam int DLV_CNT_W = $clog2(DLV_QUEUE + 1);

  typedef struct packed {
    logic [MSHR_W-1:0] idx;
    logic [DATA_W-1:0] data;
  } wrow_t;

  typedef struct packed {
    logic [MSHR_W-1:0] idx;
    logic              err;
    logic [DATA_W-1:0] data;
  } dm_t;

  typedef struct packed {
    dlv_t              dlv;
    logic [DATA_W-1:0] data;
  } dlv_entry_t;

  // Read operation waiting for the RAM port
  typedef struct packed {
    logic              fill;
    logic [MSHR_W-1:0] idx;
    logic              need_w;
    logic              need_h;
    logic              merge;
    dlv_t              dlv;
  } op_t;

  // Write-data row queue
  wrow_t                       wrow_head;
  logic                        wrow_empty;
  logic                        wrow_full;
  logic                        wrow_pop;
  logic       [WROW_CNT_W-1:0] wrow_count;
  logic       [  WROW_CNT_W:0] wrow_count_nxt;

  // Device-memory data queue
  dm_t                         dm_head;
  logic                        dm_empty;
  logic                        dm_full;
  logic                        dm_write;
  logic       [  DM_CNT_W-1:0] dm_count;

  // Operation and access stages
  logic                        op_valid_r;
  op_t                         op_r;
  logic                        op_access;
  logic                        op_last;
  logic                        op_last_early;
  logic                        port_free;
  logic                        acc_valid_r;
  logic                        acc_last_r;
  logic                        acc_read_r;
  op_t                         acc_r;
  logic       [    STRB_W-1:0] acc_mask_r;
  fill_t                       acc_fill_r;
  logic       [    DATA_W-1:0] wrow_data_r;
  logic       [    DATA_W-1:0] result;

  // RAM port
  logic                        ram_ce;
  logic                        ram_we;
  logic       [     ROW_W-1:0] ram_addr;
  logic       [    DATA_W-1:0] ram_wdata;
  logic       [    DATA_W-1:0] ram_rdata;

  // Delivery output register and the queue behind it
  logic                        dlv_push;
  dlv_entry_t                  dlv_push_entry;
  logic                        out_valid_r;
  dlv_entry_t                  out_r;
  logic                        out_pop;
  logic                        out_from_push;
  logic                        queue_push;
  dlv_entry_t                  queue_head;
  logic                        queue_empty;
  logic                        queue_full;
  logic                        queue_pop;
  logic       [ DLV_CNT_W-1:0] queue_count;

  // Fill output register
  logic                        fill_valid_r;
  fill_t                       fill_r;
  logic       [    DATA_W-1:0] fill_data_r;
  logic                        fill_load;

  // Queue the write-data rows
  rdc_fifo #(
      .WIDTH($bits(wrow_t)),
      .DEPTH(WROW_DEPTH)
  ) u_wrow_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_wrow_push),
      .i_data ({i_wrow_idx, i_wrow_data}),
      .o_full (wrow_full),
      .i_pop  (wrow_pop),
      .o_data (wrow_head),
      .o_empty(wrow_empty),
      .o_count(wrow_count)
  );

  // Leave room for the command already decided in the tag pipeline
  assign wrow_count_nxt = (WROW_CNT_W + 1)'(wrow_count) + (WROW_CNT_W + 1)'(i_wrow_push)
                        - (WROW_CNT_W + 1)'(wrow_pop);
  assign o_wrow_room = wrow_count_nxt <= (WROW_CNT_W + 1)'(WROW_DEPTH - 2);
  assign o_wrow_done = wrow_pop;
  assign o_wrow_done_idx = wrow_head.idx;

  // Queue device-memory data
  rdc_fifo #(
      .WIDTH($bits(dm_t)),
      .DEPTH(DM_DEPTH)
  ) u_dm_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_dm_valid && !dm_full),
      .i_data ({i_dm_idx, i_dm_err, i_dm_data}),
      .o_full (dm_full),
      .i_pop  (o_dm_pop),
      .o_data (dm_head),
      .o_empty(dm_empty),
      .o_count(dm_count)
  );

  assign o_dm_ready = !dm_full;
  assign o_dm_head_valid = !dm_empty;
  assign o_dm_head_idx = dm_head.idx;
  assign o_dm_head_err = dm_head.err;

  // Arbitrate the RAM port: host data never waits, and a dropped message still holds its slot so
  // that the wide selects need not wait for the message check
  always_comb begin
    wrow_pop  = !i_host_slot && !wrow_empty;
    dm_write  = !i_host_slot && wrow_empty && !dm_empty && i_dm_head_ok && !dm_head.err;
    o_dm_pop  = !dm_empty && (dm_write || !i_dm_head_ok || dm_head.err);
    port_free = !i_host_slot && wrow_empty && !dm_write;
  end

  // Step the current operation: write row first, then host row
  always_comb begin
    op_access = op_valid_r && (op_r.need_w || op_r.need_h) && port_free;
    op_last   = op_valid_r && ((!op_r.need_w && !op_r.need_h)
                               || (op_access && !(op_r.need_w && op_r.need_h)));
  end

  // Free the register for the next load only when the port is free without the device-memory
  // check, which would otherwise lead into the load decisions. A dropped entry costs a bubble.
  assign op_last_early = op_valid_r && ((!op_r.need_w && !op_r.need_h)
                                        || (!i_host_slot && wrow_empty && dm_empty
                                            && !(op_r.need_w && op_r.need_h)));
  assign o_op_free = !op_valid_r || op_last_early;

  always_comb begin
    ram_ce    = i_host_wr || wrow_pop || dm_write || op_access;
    ram_we    = i_host_wr || wrow_pop || dm_write;
    ram_addr  = {op_r.idx, op_r.need_w ? ROW_WRITE : ROW_HOST};
    ram_wdata = dm_head.data;
    if (i_host_slot) begin
      ram_addr  = {i_host_idx, ROW_HOST};
      ram_wdata = i_host_data;
    end else if (wrow_pop) begin
      ram_addr  = {wrow_head.idx, ROW_WRITE};
      ram_wdata = wrow_head.data;
    end else if (dm_write) begin
      ram_addr = {dm_head.idx, ROW_HOST};
    end
  end

  rdc_sram_sp #(
      .ROWS (ROWS),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Operation register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else if (i_op_load) begin
      op_valid_r <= 1'b1;
    end else if (op_last) begin
      op_valid_r <= 1'b0;
    end
  end

  // Take the payload whenever the register is free, so that its enables wait for no load decision
  always_ff @(posedge i_clk) begin
    if (o_op_free) begin
      op_r.fill   <= i_op_fill;
      op_r.idx    <= i_op_idx;
      op_r.need_w <= i_op_need_w;
      op_r.need_h <= i_op_need_h;
      op_r.merge  <= i_op_need_w && i_op_need_h;
      op_r.dlv    <= i_op_dlv;
    end else if (op_access && op_r.need_w) begin
      op_r.need_w <= 1'b0;
    end
  end

  // Access stage, RAM data valid in this stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= op_access || op_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_access || op_last) begin
      acc_last_r <= op_last;
      acc_read_r <= op_access;
      acc_r      <= op_r;
      acc_mask_r <= i_op_mask;
      acc_fill_r <= i_op_fill_info;
    end
  end

  // The write mask and the fill are read for the MSHR in the operation register, which keeps them
  // fixed until its deliveries are counted or its fill is done
  assign o_op_idx = op_r.idx;

  // Hold the write row of a two-row read
  always_ff @(posedge i_clk) begin
    if (acc_valid_r && !acc_last_r) begin
      wrow_data_r <= ram_rdata;
    end
  end

  // Merge write bytes over host data
  always_comb begin
    result = '0;
    if (acc_read_r) begin
      result = ram_rdata;
      if (acc_r.merge) begin
        for (int b = 0; b < STRB_W; b++) begin
          if (acc_mask_r[b]) begin
            result[b*8+:8] = wrow_data_r[b*8+:8];
          end
        end
      end
    end
  end

  assign o_dlv_landing = acc_valid_r && acc_last_r && !acc_r.fill;
  assign fill_load = acc_valid_r && acc_last_r && acc_r.fill;

  // Delivery queue
  always_comb begin
    dlv_push = o_dlv_landing || i_byp_push;
    dlv_push_entry.dlv = i_byp_dlv;
    dlv_push_entry.data = i_host_data;
    if (o_dlv_landing) begin
      dlv_push_entry.dlv  = acc_r.dlv;
      dlv_push_entry.data = result;
    end
  end

  // The head sits in a register so that the crossbar starts from a flop
  assign out_pop       = out_valid_r && i_dlv_ready;
  assign out_from_push = dlv_push && (!out_valid_r || (out_pop && queue_empty));
  assign queue_push    = dlv_push && !out_from_push;
  assign queue_pop     = out_pop && !queue_empty;

  rdc_fifo #(
      .WIDTH($bits(dlv_entry_t)),
      .DEPTH(DLV_QUEUE)
  ) u_dlv_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (dlv_push_entry),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_from_push || queue_pop) begin
      out_valid_r <= 1'b1;
    end else if (out_pop) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      out_r <= queue_head;
    end else if (out_from_push) begin
      out_r <= dlv_push_entry;
    end
  end

  assign o_dlv_valid = out_valid_r;
  assign o_dlv = out_r.dlv;
  assign o_dlv_data = out_r.data;

  // Credits held by queued and in-flight deliveries
  assign o_dlv_used = USED_W'(out_valid_r) + USED_W'(queue_count)
                    + USED_W'(op_valid_r && !op_r.fill) + USED_W'(o_dlv_landing);

  // Fill output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else if (fill_load || i_fill_direct) begin
      fill_valid_r <= 1'b1;
    end else if (i_fill_ready) begin
      fill_valid_r <= 1'b0;
    end
  end

  // Take arriving host data into an empty fill register whether or not it fills now, to keep the
  // fill decision off the wide enable
  always_ff @(posedge i_clk) begin
    if (fill_load) begin
      fill_r      <= acc_fill_r;
      fill_data_r <= result;
    end else if (i_host_slot && !fill_valid_r) begin
      fill_r      <= i_fill_info;
      fill_data_r <= i_host_data;
    end
  end

  assign o_fill_valid = fill_valid_r;
  assign o_fill = fill_r;
  assign o_fill_data = fill_data_r;
  assign o_fill_busy = fill_valid_r || (op_valid_r && op_r.fill) || (acc_valid_r && acc_r.fill);

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = ^{wrow_full, dm_count, acc_r.idx, acc_r.need_w, acc_r.need_h};

  a_wrow_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wrow_push |-> !wrow_full);
  a_early_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_last_early |-> op_last);
  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_load |-> o_op_free);
  a_one_dlv_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_dlv_landing && i_byp_push));
  a_dlv_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full || queue_pop);
  a_dlv_queue_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid_r |-> queue_empty);
  a_fill_reg_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_load |-> !fill_valid_r);
  a_fill_direct_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_direct |-> !o_fill_busy && !(i_op_load && i_op_fill) && i_host_wr);
  a_byp_needs_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_byp_push |-> i_host_wr);
  a_host_wr_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_wr |-> i_host_slot);
  a_dlv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dlv_valid && !i_dlv_ready |=> o_dlv_valid && $stable(
      o_dlv
  ) && $stable(
      o_dlv_data
  ));
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ) && $stable(
      o_fill_data
  ));
`endif

endmodule

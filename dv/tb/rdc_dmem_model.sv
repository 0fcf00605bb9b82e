// Device memory model

module rdc_dmem_model
  import rdc_pkg::ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::STRB_W;
  import rdc_pkg::DM_ID_W;
  import rdc_tb_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Read address
    input  logic               i_arvalid,
    output logic               o_arready,
    input  logic [DM_ID_W-1:0] i_arid,
    input  logic [ ADDR_W-1:0] i_araddr,
    input  logic [        7:0] i_arlen,
    input  logic [        2:0] i_arsize,
    input  logic [        1:0] i_arburst,
    // Read data
    output logic               o_rvalid,
    input  logic               i_rready,
    output logic [DM_ID_W-1:0] o_rid,
    output logic [ DATA_W-1:0] o_rdata,
    output logic [        1:0] o_rresp,
    output logic               o_rlast,
    // Write address
    input  logic               i_awvalid,
    output logic               o_awready,
    input  logic [DM_ID_W-1:0] i_awid,
    input  logic [ ADDR_W-1:0] i_awaddr,
    input  logic [        7:0] i_awlen,
    input  logic [        2:0] i_awsize,
    input  logic [        1:0] i_awburst,
    // Write data
    input  logic               i_wvalid,
    output logic               o_wready,
    input  logic [ DATA_W-1:0] i_wdata,
    input  logic [ STRB_W-1:0] i_wstrb,
    input  logic               i_wlast,
    // Write response
    output logic               o_bvalid,
    input  logic               i_bready,
    output logic [DM_ID_W-1:0] o_bid,
    output logic [        1:0] o_bresp
);

  typedef struct {
    logic [DM_ID_W-1:0] id;
    tb_laddr_t line;
    longint due_cycle;
    logic error;
    tb_line_t data;
  } dm_txn_t;

  typedef struct {
    tb_laddr_t line;
    logic write;
    logic error;
    longint cycle;
  } dm_log_t;

  // Settings
  int ready_percent = 100;
  int response_ready_percent = 100;
  int min_latency = 4;
  int max_latency = 20;
  int read_error_percent = 0;
  int write_error_percent = 0;
  int read_errors_left[tb_laddr_t];
  int write_errors_left[tb_laddr_t];

  // Statistics and log
  longint read_count;
  longint write_count;
  longint read_error_count;
  longint write_error_count;
  dm_log_t log_q[$];

  longint unsigned rng_state;
  longint cycle;
  dm_txn_t reads_q[$];
  dm_txn_t writes_q[$];
  dm_txn_t aw_q[$];
  tb_line_t w_data_q[$];
  bit r_busy;
  bit b_busy;
  int r_index;
  int b_index;

  function automatic int unsigned random_below(int unsigned limit);
    if (limit == 0) return 0;
    rng_state = rdc_tb_pkg::rng_next(rng_state);
    return int'(rng_state % longint'(limit));
  endfunction

  function automatic bit chance(int percent);
    return random_below(100) < percent;
  endfunction

  function automatic bit take_read_error(tb_laddr_t line);
    if (read_errors_left.exists(line) && read_errors_left[line] > 0) begin
      read_errors_left[line]--;
      return 1'b1;
    end
    return chance(read_error_percent);
  endfunction

  function automatic bit take_write_error(tb_laddr_t line);
    if (write_errors_left.exists(line) && write_errors_left[line] > 0) begin
      write_errors_left[line]--;
      return 1'b1;
    end
    return chance(write_error_percent);
  endfunction

  // Pick the oldest due transaction of an ID with nothing older pending
  function automatic int pick_due(ref dm_txn_t queue[$]);
    for (int index = 0; index < queue.size(); index++) begin
      bit older_same_id;
      older_same_id = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (queue[older].id == queue[index].id) older_same_id = 1'b1;
      end
      if (!older_same_id && queue[index].due_cycle <= cycle) return index;
    end
    return -1;
  endfunction

  // Clear everything outstanding
  function automatic void reset_state();
    reads_q.delete();
    writes_q.delete();
    aw_q.delete();
    w_data_q.delete();
    r_busy = 1'b0;
    b_busy = 1'b0;
  endfunction

  initial begin
    rng_state = rdc_tb_pkg::rng_seed(32'h0d0e_0001);
    cycle = 0;
    reset_state();
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      reset_state();
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
    end else begin
      dm_txn_t txn;

      // Accept a read address
      if (i_arvalid && o_arready) begin
        if (i_arlen != 8'd0 || i_arsize != LINE_SIZE || i_arburst != BURST_INCR ||
            i_araddr[5:0] != 6'd0) begin
          tb_error($sformatf(
                   "device memory read 0x%0h is not one aligned line (len %0d size %0d)",
                   i_araddr,
                   i_arlen,
                   i_arsize
                   ));
        end
        if (!in_hdm_window(line_of(i_araddr))) begin
          tb_error($sformatf("device memory read 0x%0h lies outside the HDM window", i_araddr));
        end
        txn.id = i_arid;
        txn.line = line_of(i_araddr);
        txn.due_cycle = cycle + longint'(min_latency) +
            longint'(random_below(max_latency - min_latency + 1));
        txn.error = take_read_error(txn.line);
        txn.data = '0;
        reads_q.push_back(txn);
        read_count++;
      end

      // Accept a write address
      if (i_awvalid && o_awready) begin
        if (i_awlen != 8'd0 || i_awsize != LINE_SIZE || i_awburst != BURST_INCR ||
            i_awaddr[5:0] != 6'd0) begin
          tb_error($sformatf("device memory write 0x%0h is not one aligned line", i_awaddr));
        end
        if (!in_hdm_window(line_of(i_awaddr))) begin
          tb_error($sformatf("device memory write 0x%0h lies outside the HDM window", i_awaddr));
        end
        txn.id = i_awid;
        txn.line = line_of(i_awaddr);
        txn.due_cycle = 0;
        txn.error = 1'b0;
        txn.data = '0;
        aw_q.push_back(txn);
      end

      // Take write data, which may come before its address
      if (i_wvalid && o_wready) begin
        if (i_wlast !== 1'b1 || i_wstrb !== {STRB_W{1'b1}}) begin
          tb_error("device memory write beat is not one full line");
        end
        w_data_q.push_back(i_wdata);
      end

      // Pair write data with addresses in order
      while (aw_q.size() > 0 && w_data_q.size() > 0) begin
        txn = aw_q.pop_front();
        txn.data = w_data_q.pop_front();
        txn.due_cycle = cycle + longint'(min_latency) +
            longint'(random_below(max_latency - min_latency + 1));
        txn.error = take_write_error(txn.line);
        writes_q.push_back(txn);
        write_count++;
      end

      // Complete a read beat
      if (o_rvalid && i_rready) begin
        log_q.push_back('{reads_q[r_index].line, 1'b0, reads_q[r_index].error, cycle});
        reads_q.delete(r_index);
        r_busy = 1'b0;
      end
      if (!r_busy) begin
        r_index = pick_due(reads_q);
        if (r_index >= 0 && chance(response_ready_percent)) begin
          r_busy = 1'b1;
          o_rvalid <= 1'b1;
          o_rid <= reads_q[r_index].id;
          o_rresp <= reads_q[r_index].error ? RESP_SLVERR : RESP_OKAY;
          o_rdata <= reads_q[r_index].error ? {DATA_W / 32{32'hdead_beef}} : device_mem_read(
              reads_q[r_index].line
          );
          o_rlast <= 1'b1;
          if (reads_q[r_index].error) read_error_count++;
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Complete a write response, which is when memory changes
      if (o_bvalid && i_bready) begin
        if (!writes_q[b_index].error) begin
          device_mem_write(writes_q[b_index].line, writes_q[b_index].data, '1);
        end
        log_q.push_back('{writes_q[b_index].line, 1'b1, writes_q[b_index].error, cycle});
        writes_q.delete(b_index);
        b_busy = 1'b0;
      end
      if (!b_busy) begin
        b_index = pick_due(writes_q);
        if (b_index >= 0 && chance(response_ready_percent)) begin
          b_busy = 1'b1;
          o_bvalid <= 1'b1;
          o_bid <= writes_q[b_index].id;
          o_bresp <= writes_q[b_index].error ? RESP_SLVERR : RESP_OKAY;
          if (writes_q[b_index].error) write_error_count++;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Randomize channel readiness
      o_arready <= chance(ready_percent);
      o_awready <= chance(ready_percent);
      o_wready  <= chance(ready_percent);
    end
  end

  // Protocol checks on the requests
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_arvalid && !o_arready) |=>
    (i_arvalid && $stable(
      i_araddr
  ) && $stable(
      i_arid
  )))
  else tb_error("device memory AR changed before its handshake");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_awvalid && !o_awready) |=>
    (i_awvalid && $stable(
      i_awaddr
  ) && $stable(
      i_awid
  )))
  else tb_error("device memory AW changed before its handshake");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wvalid && !o_wready) |=>
    (i_wvalid && $stable(
      i_wdata
  )))
  else tb_error("device memory W changed before its handshake");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arvalid, i_awvalid, i_wvalid, i_rready, i_bready}
  ))
  else tb_error("device memory port control signal unknown");

endmodule

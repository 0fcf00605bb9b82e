// Snoop engine properties

module rdc_snoop_fv
  import rdc_pkg::*;
#(
    // Watched data bit; every bit takes the same path
    parameter int WATCH_BIT  = 0,
    parameter int IDLE_BOUND = 10,
    parameter bit SMALL      = 1'b0,
    parameter bit PROGRESS   = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input logic                   i_snp_valid,
    input logic [            1:0] i_snp_opcode,
    input logic [LINE_ADDR_W-1:0] i_snp_addr,
    input logic [   SNP_ID_W-1:0] i_snp_id,
    input logic                   i_snprsp_ready,

    input bias_e i_bias,

    input snp_chk_t [NUM_BANKS-1:0] i_chk,

    input logic     [NUM_BANKS-1:0]             i_op_ready,
    input logic     [NUM_BANKS-1:0]             i_res_valid,
    input snp_res_t [NUM_BANKS-1:0]             i_res,
    input logic     [NUM_BANKS-1:0][DATA_W-1:0] i_res_data,

    input logic  [NUM_BANKS-1:0]             i_fill_done_valid,
    input logic  [NUM_BANKS-1:0][MSHR_W-1:0] i_fill_done_idx,
    input wake_t [NUM_BANKS-1:0]             i_wake,

    // Watched tracker, held for the whole run
    input logic [SNOOP_W-1:0] i_watch
);

  localparam int COUNT_W = $clog2(SNOOPS + 1);

  logic                                        snp_ready;
  logic                                        snprsp_valid;
  logic     [            1:0]                  snprsp_opcode;
  logic     [   SNP_ID_W-1:0]                  snprsp_id;
  logic     [     DATA_W-1:0]                  snprsp_data;
  logic     [LINE_ADDR_W-1:0]                  bias_line;
  logic     [  NUM_BANKS-1:0]                  chk_valid;
  logic     [BANK_LINE_W-1:0]                  chk_line;
  snp_op_e                                     chk_op;
  logic     [  NUM_BANKS-1:0]                  op_valid;
  snp_op_t  [  NUM_BANKS-1:0]                  op;
  logic     [     SNOOPS-1:0]                  pend_valid;
  logic     [     SNOOPS-1:0][LINE_ADDR_W-1:0] pend_line;
  logic                                        proto_err;

  logic                                        started_r = 1'b0;
  logic                                        run_r;

  // Reference queue of accepted snoops, one slot per tracker
  logic     [    SNOOP_W-1:0]                  head_r;
  logic     [    SNOOP_W-1:0]                  tail_r;
  logic     [    COUNT_W-1:0]                  count_r;
  logic     [     SNOOPS-1:0]                  live_r;
  logic     [     SNOOPS-1:0][   SNP_ID_W-1:0] id_r;
  logic     [     SNOOPS-1:0][LINE_ADDR_W-1:0] line_r;
  logic     [     SNOOPS-1:0][            1:0] opcode_r;

  // How far each snoop has gone: applied means its response is decided
  logic     [     SNOOPS-1:0]                  applied_r;
  logic     [     SNOOPS-1:0]                  need_op_r;
  logic     [     SNOOPS-1:0]                  op_out_r;
  logic     [     SNOOPS-1:0]                  fill_wait_r;
  logic     [     SNOOPS-1:0]                  ev_wait_r;
  logic     [     SNOOPS-1:0][     MSHR_W-1:0] mshr_r;
  logic     [     SNOOPS-1:0]                  inv_only_r;
  snp_rsp_e [     SNOOPS-1:0]                  rsp_r;
  logic     [     SNOOPS-1:0]                  data_r;

  // Check pipeline: bias lookup one cycle after acceptance, MSHR check the next
  logic                                        bias_r;
  logic     [    SNOOP_W-1:0]                  bias_slot_r;
  logic                                        chk_r;
  logic                                        init_done_r;
  logic     [    SNOOP_W-1:0]                  chk_slot_r;
  logic                                        chk_device_r;
  logic                                        err_r;

  logic                                        accept;
  logic                                        rsp_take;
  logic     [     BANK_W-1:0]                  chk_bank;
  snp_chk_t                                    chk_now;
  logic                                        chk_issue;
  logic     [     SNOOPS-1:0]                  older_same;
  logic     [  NUM_BANKS-1:0]                  res_taken;

  // Watched tracker of the progress checks
  logic     [    SNOOP_W-1:0]                  watch_r;

  rdc_snoop u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_snp_valid      (i_snp_valid),
      .o_snp_ready      (snp_ready),
      .i_snp_opcode     (i_snp_opcode),
      .i_snp_addr       (i_snp_addr),
      .i_snp_id         (i_snp_id),
      .o_snprsp_valid   (snprsp_valid),
      .i_snprsp_ready   (i_snprsp_ready),
      .o_snprsp_opcode  (snprsp_opcode),
      .o_snprsp_id      (snprsp_id),
      .o_snprsp_data    (snprsp_data),
      .o_bias_line      (bias_line),
      .i_bias           (i_bias),
      .o_chk_valid      (chk_valid),
      .o_chk_line       (chk_line),
      .o_chk_op         (chk_op),
      .i_chk            (i_chk),
      .o_op_valid       (op_valid),
      .o_op             (op),
      .i_op_ready       (i_op_ready),
      .i_res_valid      (i_res_valid),
      .i_res            (i_res),
      .i_res_data       (i_res_data),
      .i_fill_done_valid(i_fill_done_valid),
      .i_fill_done_idx  (i_fill_done_idx),
      .i_wake           (i_wake),
      .o_pend_valid     (pend_valid),
      .o_pend_line      (pend_line),
      .o_proto_err      (proto_err)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    run_r     <= i_rst_n;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Keep the watched tracker
  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
  end

  am_watch_stable :
  assume property (@(posedge i_clk) !started_r || (i_watch == watch_r));

  // Follow the banks' contract: a result only for an operation taken by that
  // bank and not yet answered, and a check answer never with data
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      res_taken[b] = op_out_r[i_res[b].tracker] &&
          (line_bank(line_r[i_res[b].tracker]) == BANK_W'(b));
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_contract
    am_res_taken :
    assume property (@(posedge i_clk) !i_rst_n || !i_res_valid[b] || res_taken[b]);
    am_chk_no_data :
    assume property (@(posedge i_clk) i_chk[b].rsp != RSP_FWD_M);
  end

  // Narrow the run to two lines of bank 0, two snoops in flight, one ID and
  // zero data, which leaves the collisions on one bank in place
  if (SMALL) begin : g_small
    am_lines :
    assume property (@(posedge i_clk)
      (i_snp_addr == LINE_ADDR_W'(0)) || (i_snp_addr == LINE_ADDR_W'(4)));
    am_in_flight :
    assume property (@(posedge i_clk) !i_snp_valid || (count_r < COUNT_W'(2)));
    am_ids :
    assume property (@(posedge i_clk) i_snp_id == '0);
    am_data :
    assume property (@(posedge i_clk) i_res_data == '0);
  end

  // Name the events of this cycle
  assign accept    = i_snp_valid && snp_ready;
  assign rsp_take  = snprsp_valid && i_snprsp_ready;
  assign chk_bank  = line_bank(line_r[chk_slot_r]);
  assign chk_now   = i_chk[chk_bank];
  // The unit sees the end of the reset walk one cycle late
  assign chk_issue = chk_r && init_done_r && !chk_device_r && (opcode_r[chk_slot_r] != 2'd3);

  // Mark the live snoops that are older than a given one and share its line
  function automatic logic [SNOOPS-1:0] older_of(input logic [SNOOP_W-1:0] slot);
    logic [SNOOPS-1:0] older;
    for (int j = 0; j < SNOOPS; j++) begin
      older[j] = live_r[j] && (line_r[j] == line_r[slot])
                 && ((SNOOP_W'(j) - head_r) < (slot - head_r));
    end
    return older;
  endfunction

  // Follow every snoop from acceptance to its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      live_r      <= '0;
      applied_r   <= '0;
      need_op_r   <= '0;
      op_out_r    <= '0;
      fill_wait_r <= '0;
      ev_wait_r   <= '0;
      inv_only_r  <= '0;
      bias_r      <= 1'b0;
      init_done_r <= 1'b0;
      chk_r       <= 1'b0;
      err_r       <= 1'b0;
    end else begin
      bias_r <= accept;
      init_done_r <= i_init_done;
      chk_r <= bias_r;
      err_r <= chk_r && init_done_r && (chk_device_r || (opcode_r[chk_slot_r] == 2'd3));
      head_r <= head_r + SNOOP_W'(rsp_take);
      tail_r <= tail_r + SNOOP_W'(accept);
      count_r <= count_r + COUNT_W'(accept) - COUNT_W'(rsp_take);

      for (int i = 0; i < SNOOPS; i++) begin
        logic [BANK_W-1:0] bank;
        bank = line_bank(line_r[i]);

        // Wait for a fill or an evict to end
        if (fill_wait_r[i] && i_fill_done_valid[bank] && (i_fill_done_idx[bank] == mshr_r[i])) begin
          fill_wait_r[i] <= 1'b0;
          need_op_r[i]   <= 1'b1;
        end
        if (ev_wait_r[i] && i_wake[bank].mshr[mshr_r[i]]) begin
          ev_wait_r[i] <= 1'b0;
          applied_r[i] <= 1'b1;
        end

        // Operation taken by its bank, and its result
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (op_valid[b] && i_op_ready[b] && (op[b].tracker == SNOOP_W'(i))) begin
            op_out_r[i] <= 1'b1;
          end
          if (i_res_valid[b] && (i_res[b].tracker == SNOOP_W'(i))) begin
            op_out_r[i] <= 1'b0;
            if (!i_res[b].retry) begin
              need_op_r[i] <= 1'b0;
              applied_r[i] <= 1'b1;
              if (!inv_only_r[i]) begin
                rsp_r[i]  <= i_res[b].rsp;
                data_r[i] <= i_res_data[b][WATCH_BIT];
              end
            end
          end
        end

        if (rsp_take && (head_r == SNOOP_W'(i))) begin
          live_r[i] <= 1'b0;
        end
      end

      // Check outcome
      if (chk_r) begin
        rsp_r[chk_slot_r] <= RSP_I;
        if (!chk_issue) begin
          applied_r[chk_slot_r] <= 1'b1;
        end else begin
          unique case (chk_now.action)
            SCHK_ANSWERED: begin
              applied_r[chk_slot_r] <= 1'b1;
              rsp_r[chk_slot_r]     <= chk_now.rsp;
            end
            SCHK_WAIT_FILL: begin
              if (i_fill_done_valid[chk_bank] && (i_fill_done_idx[chk_bank] == chk_now.idx)) begin
                need_op_r[chk_slot_r] <= 1'b1;
              end else begin
                fill_wait_r[chk_slot_r] <= 1'b1;
              end
            end
            SCHK_INV_TAGS: begin
              need_op_r[chk_slot_r]  <= 1'b1;
              inv_only_r[chk_slot_r] <= 1'b1;
              rsp_r[chk_slot_r]      <= chk_now.rsp;
            end
            SCHK_WAIT_EVICT: begin
              ev_wait_r[chk_slot_r] <= 1'b1;
              rsp_r[chk_slot_r]     <= chk_now.rsp;
            end
            default: begin
              need_op_r[chk_slot_r] <= 1'b1;
            end
          endcase
        end
      end

      if (accept) begin
        live_r[tail_r]      <= 1'b1;
        applied_r[tail_r]   <= 1'b0;
        need_op_r[tail_r]   <= 1'b0;
        op_out_r[tail_r]    <= 1'b0;
        fill_wait_r[tail_r] <= 1'b0;
        ev_wait_r[tail_r]   <= 1'b0;
        inv_only_r[tail_r]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      id_r[tail_r]     <= i_snp_id;
      line_r[tail_r]   <= i_snp_addr;
      opcode_r[tail_r] <= i_snp_opcode;
    end
    if (chk_r) begin
      mshr_r[chk_slot_r] <= chk_now.idx;
    end
    bias_slot_r  <= tail_r;
    chk_slot_r   <= bias_slot_r;
    chk_device_r <= i_bias == BIAS_DEVICE;
  end

  // Check that a snoop is taken whenever fewer than eight are in flight
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!snp_ready || (count_r < COUNT_W'(SNOOPS))) && (!run_r || snp_ready || (count_r == COUNT_W'(SNOOPS))));

  // Check that responses leave in acceptance order, each once with its own
  // ID, as soon as the snoop at the head has been applied
  a_rsp_when_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snprsp_valid == ((count_r != '0) && applied_r[head_r]));
  a_rsp_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !snprsp_valid || ((snprsp_id == id_r[head_r]) && (snprsp_opcode == rsp_r[head_r])));
  a_rsp_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(snprsp_valid && (snprsp_opcode == RSP_FWD_M)) || (snprsp_data[WATCH_BIT] == data_r[head_r]));

  // Check the MSHR check of every snoop, two cycles after acceptance, with
  // its line sent a cycle ahead for the slices to compare
  a_chk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (chk_valid == (chk_issue ? (NUM_BANKS'(1) << chk_bank) : '0))
    && (!chk_issue || (chk_op == snp_op_e'(opcode_r[chk_slot_r]))));
  a_bias_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bias_r || ((bias_line == line_r[bias_slot_r])
                && (chk_line == line_r[bias_slot_r][LINE_ADDR_W-1:BANK_W])));
  a_proto_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) proto_err == err_r);

  // Check that a bank operation is for a snoop that needs one, on its own
  // bank and line, and only once every older snoop of that line is applied
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_op
    a_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !op_valid[b] || (live_r[op[b].tracker] && need_op_r[op[b].tracker] && !op_out_r[op[b].tracker]
                       && (line_bank(
        line_r[op[b].tracker]
    ) == BANK_W'(b)) && (op[b].line == line_r[op[b].tracker]) &&
        (op[b].op == (inv_only_r[op[b].tracker] ? SNP_INV : snp_op_e'(opcode_r[op[b].tracker])))));
    a_op_line_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_valid[b] || ((older_of(
        op[b].tracker
    ) & ~applied_r) == '0));
  end

  // Check the lines that hold back device requests
  a_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid == live_r);
  for (genvar i = 0; i < SNOOPS; i++) begin : g_pend
    a_pend_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !live_r[i] || (pend_line[i] == line_r[i]));
  end

  // Tie the reference queue to the unit's trackers, so that the checks
  // above hold in every state that satisfies these, not only within a depth
  a_inv_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (u_dut.head_r == head_r) && (u_dut.tail_r == tail_r) && (u_dut.count_r == count_r)
    && (count_r <= COUNT_W'(SNOOPS)) && (tail_r == SNOOP_W'(head_r + count_r)) && (!u_dut.snp_ready_r || (count_r != COUNT_W'(SNOOPS)))
    && (!run_r || u_dut.snp_ready_r || (count_r == COUNT_W'(SNOOPS))));
  a_inv_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (u_dut.bias_valid_r == bias_r) && (u_dut.chk_valid_r == chk_r) && (u_dut.proto_err_r == err_r)
    && (!bias_r || ((u_dut.bias_trk_r == bias_slot_r) && live_r[bias_slot_r]
                    && (u_dut.bias_line_r == line_r[bias_slot_r])
                    && (u_dut.bias_op_r == snp_op_e'(opcode_r[bias_slot_r]))
                    && (u_dut.bias_bad_op_r == (opcode_r[bias_slot_r] == 2'd3))))
    && (!chk_r || ((u_dut.chk_trk_r == chk_slot_r) && live_r[chk_slot_r]
                   && (u_dut.chk_line_r == line_r[chk_slot_r])
                   && (u_dut.chk_op_r == snp_op_e'(opcode_r[chk_slot_r]))
                   && (u_dut.chk_bad_op_r == (opcode_r[chk_slot_r] == 2'd3))
                   && (u_dut.chk_device_r == chk_device_r)))
    && (!bias_r || (bias_slot_r == SNOOP_W'(tail_r - 1'b1)))
    && (!chk_r || (chk_slot_r == SNOOP_W'(tail_r - 1'b1 - SNOOP_W'(bias_r)))));

  for (genvar i = 0; i < SNOOPS; i++) begin : g_inv
    logic [2:0] state;
    logic       checking;
    logic       checked;
    assign state = u_dut.state_r[i];
    assign checking = (bias_r && (bias_slot_r == SNOOP_W'(i))) || (chk_r && (chk_slot_r == SNOOP_W'(i)));
    assign checked = live_r[i] && !checking;

    // Count the live slots between head and tail
    a_inv_live_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r[i] == (COUNT_W'(SNOOP_W'(SNOOP_W'(i) - head_r)) < count_r));

    // Match the tracker state with the reference
    a_inv_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state == 3'd0) == !live_r[i]) && ((state == 3'd1) == (live_r[i] && checking))
      && ((state == 3'd6) == (checked && applied_r[i]))
      && ((state == 3'd2) == (checked && fill_wait_r[i]))
      && ((state == 3'd7) == (checked && ev_wait_r[i]))
      && ((state == 3'd4) == (checked && need_op_r[i] && op_out_r[i]))
      && (((state == 3'd3) || (state == 3'd5)) == (checked && need_op_r[i] && !op_out_r[i])));
    a_inv_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!checking || !(applied_r[i] || need_op_r[i] || fill_wait_r[i] || ev_wait_r[i] || op_out_r[i]
                      || inv_only_r[i]))
      && (!live_r[i] || ((32'(applied_r[i]) + 32'(need_op_r[i]) + 32'(fill_wait_r[i])
                          + 32'(ev_wait_r[i])) <= 1))
      && (!op_out_r[i] || need_op_r[i]) && (!op_out_r[i] || live_r[i]));
    a_inv_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r[i] || ((u_dut.line_r[i] == line_r[i]) && (u_dut.id_r[i] == id_r[i])
                     && (u_dut.op_r[i] == snp_op_e'(opcode_r[i]))));
    a_inv_checked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !checked || ((u_dut.rsp_r[i] == rsp_r[i]) && (u_dut.inv_only_r[i] == inv_only_r[i])
                   && (!(inv_only_r[i] || !applied_r[i]) || (rsp_r[i] != RSP_FWD_M))
                   && (!(fill_wait_r[i] || ev_wait_r[i]) || (u_dut.fill_idx_r[i] == mshr_r[i]))
                   && (!(applied_r[i] && (rsp_r[i] == RSP_FWD_M))
                       || (u_dut.data_r[i][WATCH_BIT] == data_r[i]))));

    // Keep every older pending snoop of the line in the dependence set
    for (genvar j = 0; j < SNOOPS; j++) begin : g_dep
      if (j != i) begin : g_other
        a_inv_dep :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(checked && live_r[j] && !applied_r[j] && (line_r[j] == line_r[i])
            && ((SNOOP_W'(j) - head_r) < (SNOOP_W'(i) - head_r)))
          || u_dut.dep_r[i][j]);
      end
    end
  end

  // Tie the operation registers to their trackers
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inv_op
    a_inv_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.op_valid_r[b] || ((u_dut.state_r[u_dut.op_trk_r[b]] == 3'd3)
                               && (line_bank(
        line_r[u_dut.op_trk_r[b]]
    ) == BANK_W'(b))));
  end

  // Reach a forwarded response and a bank operation behind an older
  // snoop of its line
  assign older_same = older_of(op[0].tracker);

  c_fwd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_take && (snprsp_opcode == RSP_FWD_M));
  c_same_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_valid[0] && (older_same != '0));

  // Check progress only in the progress run, because the idle bound is not
  // inductive at the depth of the proof
  if (PROGRESS) begin : g_progress
    logic [BANK_W-1:0] w_bank;
    logic              w_ready;
    logic              w_taken;
    logic              w_pass;
    logic [       3:0] w_idle_r;

    // Follow the watched tracker while it needs a bank operation that has not
    // been taken, after its check and once every older snoop of its line is
    // applied; a retry or a finished fill wait brings it back here
    assign w_bank = line_bank(line_r[watch_r]);
    assign w_ready = live_r[watch_r] && need_op_r[watch_r] && !op_out_r[watch_r]
        && !(bias_r && (bias_slot_r == watch_r)) && !(chk_r && (chk_slot_r == watch_r))
        && ((older_of(
        watch_r
    ) & ~applied_r) == '0);
    assign w_taken = op_valid[w_bank] && i_op_ready[w_bank] && (op[w_bank].tracker == watch_r);
    assign w_pass = w_ready && op_valid[w_bank] && i_op_ready[w_bank] && !w_taken;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        w_idle_r <= '0;
      end else begin
        if (!w_ready || op_valid[w_bank]) begin
          w_idle_r <= '0;
        end else if (w_idle_r != '1) begin
          w_idle_r <= w_idle_r + 1'b1;
        end
      end
    end

    // Check that the bank is not left without an operation for IDLE_BOUND
    // cycles in a row while the watched tracker waits for one
    a_no_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) w_idle_r < 4'(IDLE_BOUND));

    // Reach the longest idle wait, and the watched tracker passed over
    c_idle_longest :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) w_idle_r == 4'(IDLE_BOUND - 1));
    c_passed :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) w_pass);

`ifndef SYNTHESIS
    a_no_idle_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_ready && !op_valid[w_bank]) [* IDLE_BOUND - 1] |=> !w_ready || op_valid[w_bank]);
`endif
  end

`ifndef SYNTHESIS
  // Reach a full queue, which takes more cycles than the bounded run
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'(SNOOPS));
  // Check the same in implication form
  a_ready_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && (count_r < COUNT_W'(SNOOPS)) |-> snp_ready);
  a_rsp_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snprsp_valid |-> (count_r != '0) && applied_r[head_r] && (snprsp_id == id_r[head_r]));
  a_rsp_prompt_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r != '0) && applied_r[head_r] |-> snprsp_valid);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_op_seq
    a_op_line_order_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) op_valid[b] |-> (older_of(
        op[b].tracker
    ) & ~applied_r) == '0);
  end
`endif

endmodule

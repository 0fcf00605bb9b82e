// Snoop engine

module rdc_snoop
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Host snoop channel
    input  logic                   i_snp_valid,
    output logic                   o_snp_ready,
    input  logic [            1:0] i_snp_opcode,
    input  logic [LINE_ADDR_W-1:0] i_snp_addr,
    input  logic [   SNP_ID_W-1:0] i_snp_id,

    // Device snoop response channel
    output logic                o_snprsp_valid,
    input  logic                i_snprsp_ready,
    output logic [         1:0] o_snprsp_opcode,
    output logic [SNP_ID_W-1:0] o_snprsp_id,
    output logic [  DATA_W-1:0] o_snprsp_data,

    // Region bias lookup
    output logic  [LINE_ADDR_W-1:0] o_bias_line,
    input  bias_e                   i_bias,

    // Miss tracker check
    output logic     [  NUM_BANKS-1:0] o_chk_valid,
    output logic     [BANK_LINE_W-1:0] o_chk_line,
    output snp_op_e                    o_chk_op,
    input  snp_chk_t [  NUM_BANKS-1:0] i_chk,

    // Bank pipeline operations
    output logic     [NUM_BANKS-1:0]             o_op_valid,
    output snp_op_t  [NUM_BANKS-1:0]             o_op,
    input  logic     [NUM_BANKS-1:0]             i_op_ready,
    input  logic     [NUM_BANKS-1:0]             i_res_valid,
    input  snp_res_t [NUM_BANKS-1:0]             i_res,
    input  logic     [NUM_BANKS-1:0][DATA_W-1:0] i_res_data,

    // Fill completions and writeback-buffer wake events
    input logic  [NUM_BANKS-1:0]             i_fill_done_valid,
    input logic  [NUM_BANKS-1:0][MSHR_W-1:0] i_fill_done_idx,
    input wake_t [NUM_BANKS-1:0]             i_wake,

    // Lines of accepted snoops whose responses are not yet accepted
    output logic [SNOOPS-1:0]                  o_pend_valid,
    output logic [SNOOPS-1:0][LINE_ADDR_W-1:0] o_pend_line,

    output logic o_proto_err
);

  localparam int COUNT_W = $clog2(SNOOPS + 1);

  // A retried lookup also goes again on a periodic tick. A snoop that met a
  // victim still being handed over gets no wake until that entry leaves, and
  // the entry's evict may be held back by this very snoop.
  localparam int RETRY_POLL_W = 3;

  typedef enum logic [2:0] {
    TRK_FREE      = 3'd0,
    TRK_CHECK     = 3'd1,
    TRK_WAIT_FILL = 3'd2,
    TRK_OP_REQ    = 3'd3,
    TRK_OP_WAIT   = 3'd4,
    TRK_RETRY     = 3'd5,
    TRK_DONE      = 3'd6,
    TRK_WAIT_EV   = 3'd7
  } trk_state_e;

  // Trackers
  trk_state_e [      SNOOPS-1:0]                  state_r;
  trk_state_e [      SNOOPS-1:0]                  state_nxt;
  snp_op_e    [      SNOOPS-1:0]                  op_r;
  logic       [      SNOOPS-1:0][LINE_ADDR_W-1:0] line_r;
  logic       [      SNOOPS-1:0][   SNP_ID_W-1:0] id_r;
  snp_rsp_e   [      SNOOPS-1:0]                  rsp_r;
  snp_rsp_e   [      SNOOPS-1:0]                  rsp_nxt;
  logic       [      SNOOPS-1:0]                  inv_only_r;
  logic       [      SNOOPS-1:0]                  inv_only_nxt;
  logic       [      SNOOPS-1:0][     MSHR_W-1:0] fill_idx_r;
  logic       [      SNOOPS-1:0]                  pend_valid_r;
  logic       [      SNOOPS-1:0]                  wake_seen_r;
  logic       [RETRY_POLL_W-1:0]                  poll_r;
  logic                                           poll_tick;
  logic       [      SNOOPS-1:0]                  wake_seen_nxt;
  logic       [      SNOOPS-1:0]                  data_load;
  logic       [      SNOOPS-1:0][     DATA_W-1:0] data_r;

  // Same-line order: dep_r[i][j] set while tracker i must wait for older tracker j
  logic       [      SNOOPS-1:0][     SNOOPS-1:0] dep_r;
  logic       [      SNOOPS-1:0][     SNOOPS-1:0] dep_nxt;

  // Arrival queue
  logic       [     SNOOP_W-1:0]                  head_r;
  logic       [     SNOOP_W-1:0]                  tail_r;
  logic       [     COUNT_W-1:0]                  count_r;
  logic       [     COUNT_W-1:0]                  count_nxt;
  logic                                           snp_ready_r;

  // Bias stage, then the MSHR check stage
  logic                                           bias_valid_r;
  logic       [     SNOOP_W-1:0]                  bias_trk_r;
  logic       [ LINE_ADDR_W-1:0]                  bias_line_r;
  snp_op_e                                        bias_op_r;
  logic                                           bias_bad_op_r;
  logic                                           chk_valid_r;
  logic                                           init_done_r;
  logic       [     SNOOP_W-1:0]                  chk_trk_r;
  logic       [ LINE_ADDR_W-1:0]                  chk_line_r;
  snp_op_e                                        chk_op_r;
  logic                                           chk_bad_op_r;
  logic                                           chk_device_r;
  logic       [      BANK_W-1:0]                  chk_bank;
  snp_chk_t                                       chk;
  logic       [   NUM_BANKS-1:0]                  chk_fill_match;
  logic                                           chk_filled;
  logic                                           chk_issue;
  logic                                           proto_err_r;

  // Bank operation registers
  logic       [   NUM_BANKS-1:0]                  op_valid_r;
  logic       [   NUM_BANKS-1:0][    SNOOP_W-1:0] op_trk_r;
  logic       [   NUM_BANKS-1:0]                  op_load;
  logic       [   NUM_BANKS-1:0][    SNOOP_W-1:0] op_pick;
  logic       [      SNOOPS-1:0]                  pending;
  logic       [      SNOOPS-1:0]                  eligible;
  logic       [      SNOOPS-1:0]                  issued;
  logic       [   NUM_BANKS-1:0]                  bank_wake;

  logic                                           accept;
  logic                                           rsp_take;

  // Oldest requesting tracker: the lowest at or above the queue head, else the lowest
  function automatic logic [SNOOP_W-1:0] oldest_trk(input logic [SNOOPS-1:0] req,
                                                    input logic [SNOOP_W-1:0] head);
    logic [ SNOOPS-1:0] upper;
    logic [SNOOP_W-1:0] pick;
    upper = req & ~((SNOOPS'(1) << head) - SNOOPS'(1));
    pick  = '0;
    for (int k = SNOOPS - 1; k >= 0; k--) begin
      if (req[k]) begin
        pick = SNOOP_W'(k);
      end
    end
    if (|upper) begin
      for (int k = SNOOPS - 1; k >= 0; k--) begin
        if (upper[k]) begin
          pick = SNOOP_W'(k);
        end
      end
    end
    return pick;
  endfunction

  // Accept into the tail tracker
  assign o_snp_ready = snp_ready_r;
  assign poll_tick   = (poll_r == '0);
  assign accept      = i_snp_valid && snp_ready_r;

  // Bias lookup in the cycle after acceptance; the slices compare the line meanwhile
  assign o_bias_line = bias_line_r;
  assign o_chk_line  = bias_line_r[LINE_ADDR_W-1:BANK_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_valid_r <= 1'b0;
    end else begin
      bias_valid_r <= accept;
    end
  end

  // The free tail tracker and the bias stage take the channel's fields whenever it is ready, so
  // that the valid only reaches the control flops
  always_ff @(posedge i_clk) begin
    if (snp_ready_r) begin
      bias_trk_r    <= tail_r;
      bias_line_r   <= i_snp_addr;
      bias_op_r     <= snp_op_e'(i_snp_opcode);
      bias_bad_op_r <= (i_snp_opcode == 2'd3);
    end
  end

  // MSHR check two cycles after acceptance, with the GO and data of that cycle
  assign chk_bank = line_bank(chk_line_r);
  assign chk      = i_chk[chk_bank];

  // Compare every bank's fill with its check result ahead of the bank select
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      chk_fill_match[b] = i_fill_done_valid[b] && (i_fill_done_idx[b] == i_chk[b].idx);
    end
  end

  assign chk_filled = chk_fill_match[chk_bank];
  assign chk_issue  = chk_valid_r && init_done_r && !chk_device_r && !chk_bad_op_r;
  assign o_chk_op   = chk_op_r;

  always_comb begin
    o_chk_valid = '0;
    o_chk_valid[chk_bank] = chk_issue;
  end

  // Register the end of the reset walk before it reaches the check valids. A snoop checked in
  // the first cycle after the walk is answered RspI, which is right because no line can be
  // valid yet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      chk_valid_r <= 1'b0;
      proto_err_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
      chk_valid_r <= bias_valid_r;
      proto_err_r <= chk_valid_r && init_done_r && (chk_device_r || chk_bad_op_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (bias_valid_r) begin
      chk_trk_r    <= bias_trk_r;
      chk_line_r   <= bias_line_r;
      chk_op_r     <= bias_op_r;
      chk_bad_op_r <= bias_bad_op_r;
      chk_device_r <= (i_bias == BIAS_DEVICE);
    end
  end

  assign o_proto_err = proto_err_r;

  // Wake events per bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_wake[b] = i_wake[b].wbb_any || (|i_wake[b].wbb);
    end
  end

  // Trackers that may issue: same-line order against older trackers
  always_comb begin
    for (int i = 0; i < SNOOPS; i++) begin
      pending[i] = (state_r[i] != TRK_FREE) && (state_r[i] != TRK_DONE);
    end
    for (int i = 0; i < SNOOPS; i++) begin
      eligible[i] = (state_r[i] == TRK_OP_REQ) && !(|(dep_r[i] & pending));
    end
  end

  // One operation per bank, oldest first, held in a register until the bank takes it
  always_comb begin
    issued = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [SNOOPS-1:0] req;
      for (int i = 0; i < SNOOPS; i++) begin
        req[i] = eligible[i] && (line_bank(line_r[i]) == BANK_W'(b)) &&
            !(op_valid_r[b] && (op_trk_r[b] == SNOOP_W'(i)));
      end
      op_pick[b] = oldest_trk(req, head_r);
      op_load[b] = (!op_valid_r[b] || i_op_ready[b]) && (|req);
      if (op_valid_r[b] && i_op_ready[b]) begin
        issued[op_trk_r[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= '0;
      op_trk_r   <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (op_load[b]) begin
          op_valid_r[b] <= 1'b1;
          op_trk_r[b]   <= op_pick[b];
        end else if (i_op_ready[b]) begin
          op_valid_r[b] <= 1'b0;
        end
      end
    end
  end

  // The tracker fields do not change while its operation waits in the register
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_op[b].tracker = op_trk_r[b];
      o_op[b].line    = line_r[op_trk_r[b]];
      o_op[b].op      = inv_only_r[op_trk_r[b]] ? SNP_INV : op_r[op_trk_r[b]];
    end
  end

  assign o_op_valid = op_valid_r;

  // Tracker state
  always_comb begin
    state_nxt     = state_r;
    rsp_nxt       = rsp_r;
    inv_only_nxt  = inv_only_r;
    wake_seen_nxt = wake_seen_r;
    data_load     = '0;
    dep_nxt       = dep_r;

    for (int i = 0; i < SNOOPS; i++) begin
      logic [BANK_W-1:0] bank;
      bank = line_bank(line_r[i]);
      for (int j = 0; j < SNOOPS; j++) begin
        dep_nxt[i][j] = dep_r[i][j] && pending[j];
      end

      unique case (state_r[i])
        TRK_WAIT_FILL: begin
          if (i_fill_done_valid[bank] && (i_fill_done_idx[bank] == fill_idx_r[i])) begin
            state_nxt[i] = TRK_OP_REQ;
          end
        end
        TRK_OP_REQ: begin
          if (issued[i]) begin
            state_nxt[i]     = TRK_OP_WAIT;
            wake_seen_nxt[i] = bank_wake[bank];
          end
        end
        TRK_OP_WAIT: begin
          wake_seen_nxt[i] = wake_seen_r[i] || bank_wake[bank];
          if (i_res_valid[bank] && (i_res[bank].tracker == SNOOP_W'(i))) begin
            if (i_res[bank].retry) begin
              // A wake between the lookup and the result may already have freed the entry
              state_nxt[i] = (wake_seen_r[i] || bank_wake[bank]) ? TRK_OP_REQ : TRK_RETRY;
            end else begin
              state_nxt[i] = TRK_DONE;
              if (!inv_only_r[i]) begin
                rsp_nxt[i]   = i_res[bank].rsp;
                data_load[i] = (i_res[bank].rsp == RSP_FWD_M);
              end
            end
          end
        end
        TRK_RETRY: begin
          if (bank_wake[bank] || poll_tick) begin
            state_nxt[i] = TRK_OP_REQ;
          end
        end
        TRK_WAIT_EV: begin
          if (i_wake[bank].mshr[fill_idx_r[i]]) begin
            state_nxt[i] = TRK_DONE;
          end
        end
        TRK_DONE: begin
          if (rsp_take && (head_r == SNOOP_W'(i))) begin
            state_nxt[i] = TRK_FREE;
          end
        end
        default: begin
        end
      endcase
    end

    // Check outcome
    if (chk_valid_r) begin
      inv_only_nxt[chk_trk_r] = 1'b0;
      rsp_nxt[chk_trk_r]      = RSP_I;
      // The snoop in the bias stage is younger and is left out
      for (int j = 0; j < SNOOPS; j++) begin
        dep_nxt[chk_trk_r][j] = pending[j] && (SNOOP_W'(j) != chk_trk_r)
                                && !(bias_valid_r && (SNOOP_W'(j) == bias_trk_r))
                                && (line_r[j] == chk_line_r);
      end
      if (!chk_issue) begin
        state_nxt[chk_trk_r] = TRK_DONE;
      end else begin
        unique case (chk.action)
          SCHK_ANSWERED: begin
            state_nxt[chk_trk_r] = TRK_DONE;
            rsp_nxt[chk_trk_r]   = chk.rsp;
          end
          SCHK_WAIT_FILL: begin
            if (chk_filled) begin
              state_nxt[chk_trk_r] = TRK_OP_REQ;
            end else begin
              state_nxt[chk_trk_r] = TRK_WAIT_FILL;
            end
          end
          SCHK_INV_TAGS: begin
            state_nxt[chk_trk_r]    = TRK_OP_REQ;
            rsp_nxt[chk_trk_r]      = chk.rsp;
            inv_only_nxt[chk_trk_r] = 1'b1;
          end
          SCHK_WAIT_EVICT: begin
            state_nxt[chk_trk_r] = TRK_WAIT_EV;
            rsp_nxt[chk_trk_r]   = chk.rsp;
          end
          default: begin
            state_nxt[chk_trk_r] = TRK_OP_REQ;
          end
        endcase
      end
    end

    if (accept) begin
      state_nxt[tail_r] = TRK_CHECK;
    end
  end

  // Lines that hold back device requests until their responses are accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      for (int i = 0; i < SNOOPS; i++) begin
        pend_valid_r[i] <= (accept && (tail_r == SNOOP_W'(i)))
                        || ((state_r[i] != TRK_FREE) && !(rsp_take && (head_r == SNOOP_W'(i))));
      end
    end
  end

  assign o_pend_valid = pend_valid_r;
  assign o_pend_line  = line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= {SNOOPS{TRK_FREE}};
      rsp_r       <= {SNOOPS{RSP_I}};
      inv_only_r  <= '0;
      wake_seen_r <= '0;
      poll_r      <= '0;
      dep_r       <= '0;
    end else begin
      state_r     <= state_nxt;
      rsp_r       <= rsp_nxt;
      inv_only_r  <= inv_only_nxt;
      wake_seen_r <= wake_seen_nxt;
      poll_r      <= poll_r + 1'b1;
      dep_r       <= dep_nxt;
    end
  end

  // Snoop fields, fill index and response data
  always_ff @(posedge i_clk) begin
    if (snp_ready_r) begin
      op_r[tail_r]   <= snp_op_e'(i_snp_opcode);
      line_r[tail_r] <= i_snp_addr;
      id_r[tail_r]   <= i_snp_id;
    end
    if (chk_valid_r) begin
      fill_idx_r[chk_trk_r] <= chk.idx;
    end
  end

  for (genvar i = 0; i < SNOOPS; i++) begin : g_data
    always_ff @(posedge i_clk) begin
      if (data_load[i]) begin
        data_r[i] <= i_res_data[line_bank(line_r[i])];
      end
    end
  end

  // Arrival queue pointers
  assign rsp_take  = o_snprsp_valid && i_snprsp_ready;
  assign count_nxt = count_r + COUNT_W'(accept) - COUNT_W'(rsp_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      snp_ready_r <= 1'b0;
    end else begin
      head_r      <= head_r + SNOOP_W'(rsp_take);
      tail_r      <= tail_r + SNOOP_W'(accept);
      count_r     <= count_nxt;
      snp_ready_r <= (count_nxt != COUNT_W'(SNOOPS));
    end
  end

  // Responses in arrival order
  assign o_snprsp_valid  = (state_r[head_r] == TRK_DONE);
  assign o_snprsp_opcode = rsp_r[head_r];
  assign o_snprsp_id     = id_r[head_r];
  assign o_snprsp_data   = data_r[head_r];

`ifndef SYNTHESIS
  // Host channel handshakes
  a_snp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snprsp_valid && !i_snprsp_ready |=> o_snprsp_valid && $stable(
      o_snprsp_id
  ) && $stable(
      o_snprsp_opcode
  ));
  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> state_r[tail_r] == TRK_FREE);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(SNOOPS));

  // Bank operations held until taken, and results only for a waiting tracker
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_chk
    a_op_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid[b] && !i_op_ready[b] |=> o_op_valid[b] && $stable(
        o_op[b]
    ));
    a_res_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid[b] |-> (state_r[i_res[b].tracker] == TRK_OP_WAIT)
                         && (line_bank(
        line_r[i_res[b].tracker]
    ) == BANK_W'(b)));
  end

  // Only a tracker that asks for an operation gets one
  a_issue_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issued & ~eligible) == '0);

  // Pending lines are exactly the live trackers
  for (genvar i = 0; i < SNOOPS; i++) begin : g_pend_chk
    a_pend_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_valid_r[i] == (state_r[i] != TRK_FREE));
  end

  // Only the queue holds live trackers
  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pending) <= int'(count_r));
`endif

endmodule

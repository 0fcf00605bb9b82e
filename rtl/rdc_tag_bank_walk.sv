// Ownership walker of one bank

module rdc_tag_bank_walk
  import rdc_pkg::*;
  import rdc_tag_bank_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operation from the ownership unit (the snapshot flag is for the miss tracker)
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_ctl_t i_walk,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue into the tag pipeline
    output logic                       o_want,
    output logic                       o_force,
    input  logic                       i_issue,
    output logic     [BANK_LINE_W-1:0] o_line,
    output logic                       o_set_walk,
    output logic                       o_flush,
    output walk_op_e                   o_op,

    // Outcome of the walk op, registered after its decision, with the ways of
    // the set that it selected and those left once its own way is done
    input logic                i_outcome_valid,
    input logic                i_outcome_advance,
    input logic [NUM_WAYS-1:0] i_outcome_sel,
    input logic [NUM_WAYS-1:0] i_outcome_rest,

    // A set walk op is waiting for a writeback entry, and one is free within the quota
    input logic i_wbb_wait,
    input logic i_walk_wbb_avail,

    // Range compare of the row read in C2, limited to the ways of the set
    // snapshot, and of the op's line registered for C3
    input  tag_entry_t [   NUM_WAYS-1:0] i_row,
    input  logic       [BANK_LINE_W-1:0] i_line,
    output logic       [   NUM_WAYS-1:0] o_cand,
    output logic       [   NUM_WAYS-1:0] o_snap,
    output logic                         o_line_match,

    // Demand flushes: a port request in C3 found a device-bias copy of its line
    // in a device-to-host region. A flush is issued only while a writeback
    // entry is free.
    input logic                   i_flush_req,
    input logic [BANK_LINE_W-1:0] i_flush_line,
    input logic                   i_wbb_free_avail,

    // Line wakes: an op in C4 took a device-bias line, or a demand flush acted
    input  logic                         i_take_valid,
    input  logic       [BANK_LINE_W-1:0] i_take_line,
    output logic                         o_wake_line,
    output logic       [ WAKE_KEY_W-1:0] o_wake_line_key,

    // Lines of snoops not yet answered, and of the snoop being accepted
    input  logic [     SNOOPS-1:0]                  i_snp_pend_valid,
    input  logic [     SNOOPS-1:0][LINE_ADDR_W-1:0] i_snp_pend_line,
    input  logic                                    i_snp_new_valid,
    input  logic [LINE_ADDR_W-1:0]                  i_snp_new_line,
    output logic                                    o_snooped,

    output logic o_walk_done,
    output logic o_wake_hold
);

  localparam int LINE_IDX_W = 13;
  localparam int LINES = 1 << LINE_IDX_W;
  localparam int URGENT = 4;
  localparam int FLUSHES = 4;
  localparam int WAIT_W = 5;
  localparam int REGION_LINE_LSB = LINE_IDX_W + BANK_W;

  logic                                      active_r;
  walk_op_e                                  op_r;
  logic                                      busy_r;
  logic                                      cur_valid_r;
  logic        [       SET_W-1:0]            cur_set_r;
  logic                                      snap_valid_r;
  logic        [    NUM_WAYS-1:0]            snap_r;
  logic        [    NUM_WAYS-1:0]            snap_nxt;
  logic                                      set_outcome;
  logic                                      set_stall;
  logic                                      wbb_avail_r;
  logic        [         SET_W:0]            seq_r;
  logic        [  LINE_IDX_W-1:0]            idx_r;
  logic        [    NUM_SETS-1:0]            done_r;
  logic        [      URGENT-1:0]            urgent_valid_r;
  logic        [      URGENT-1:0][SET_W-1:0] urgent_set_r;
  logic        [      WAIT_W-1:0]            wait_r;
  logic                                      walk_done_r;
  logic                                      wake_r;
  walk_phase_e                               phase_r;
  logic        [SET_W+BANK_W-1:0]            range_base_r;
  logic        [SET_W+BANK_W-1:0]            range_mask_r;

  logic                                      set_walk;
  logic                                      seq_end;
  logic                                      pick_urgent;
  logic                                      pick_seq;
  logic                                      seq_in_range;
  logic                                      urgent_known;
  logic                                      urgent_push;
  logic                                      ovf;
  logic        [       SET_W-1:0]            ovf_set;
  logic        [      URGENT-1:0]            urgent_free;
  logic                                      set_done_evt;
  logic                                      finish;
  logic        [       SET_W-1:0]            set_nxt;
  logic        [    NUM_WAYS-1:0]            cand;
  logic                                      line_snooped;
  logic                                      snooped_r;
  logic                                      line_step;

  // Demand flush list, oldest first; the head is the one issued
  logic        [     FLUSHES-1:0]                  flush_valid_r;
  logic        [     FLUSHES-1:0][BANK_LINE_W-1:0] flush_line_r;
  logic                                            flush_req_r;
  logic        [ BANK_LINE_W-1:0]                  flush_req_line_r;
  logic                                            flush_known;
  logic                                            flush_push;
  logic        [     FLUSHES-1:0]                  flush_free;
  logic                                            flush_pop;
  logic                                            flush_sel;
  logic                                            busy_flush_r;
  logic                                            wbb_free_r;
  logic                                            set_want;
  logic                                            wake_line_r;
  logic        [  WAKE_KEY_W-1:0]                  wake_line_key_r;

  assign set_walk = op_r != WALK_TO_DEVICE;
  assign seq_end = seq_r[SET_W];

  // ---------------------------------------------------------------------------
  // Next set: urgent list first, then in order, skipping done sets
  // ---------------------------------------------------------------------------

  assign pick_urgent = active_r && set_walk && !cur_valid_r && urgent_valid_r[0];
  assign pick_seq = active_r && set_walk && !cur_valid_r && !urgent_valid_r[0] && !seq_end;
  assign set_nxt = pick_urgent ? urgent_set_r[0] : seq_r[SET_W-1:0];

  // A set whose index or bank is outside the range holds no line of it. The
  // base and mask hold still through the walk, so the copy taken at the start
  // keeps the input off the done bits.
  assign seq_in_range = ((({seq_r[SET_W-1:0], BANK} ^ range_base_r) & range_mask_r) == '0);

  always_ff @(posedge i_clk) begin
    if (i_walk.start) begin
      range_base_r <= i_walk.base[SET_W+BANK_W-1:0];
      range_mask_r <= i_walk.mask[SET_W+BANK_W-1:0];
    end
  end

  // A set is done once no way of its snapshot is left
  assign set_outcome  = i_outcome_valid && set_walk && !busy_flush_r;
  assign snap_nxt     = i_outcome_advance ? i_outcome_rest : i_outcome_sel;
  assign set_done_evt = set_outcome && (snap_nxt == '0);
  assign line_step = i_outcome_valid && i_outcome_advance && !set_walk && !snooped_r &&
                     !busy_flush_r;
  assign finish = active_r && (set_walk ? (!cur_valid_r && !busy_r && !urgent_valid_r[0] && seq_end) :
                                          (line_step && (idx_r == LINE_IDX_W'(LINES - 1))));

  // Sets already listed or being walked are not listed again
  always_comb begin
    urgent_known = cur_valid_r && (cur_set_r == ovf_set);
    for (int u = 0; u < URGENT; u++) begin
      urgent_known |= urgent_valid_r[u] && (urgent_set_r[u] == ovf_set);
    end
  end

  // A line that finds the flush list full has its set walked next instead
  assign ovf = flush_req_r && !flush_known && !(|flush_free);
  assign ovf_set = flush_req_line_r[SET_W-1:0];
  assign urgent_push = ovf && active_r && (op_r == WALK_TO_HOST) && !urgent_known &&
                       !done_r[ovf_set];

  // ---------------------------------------------------------------------------
  // Demand flushes
  // ---------------------------------------------------------------------------

  // Take the request a cycle later, off the decide stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_req_r <= 1'b0;
    end else begin
      flush_req_r <= i_flush_req;
    end
  end

  always_ff @(posedge i_clk) begin
    flush_req_line_r <= i_flush_line;
  end

  // A line already listed is not listed again. The listed one leaves only once
  // its flush op has acted, so a request that saw the copy is woken by it.
  always_comb begin
    flush_known = 1'b0;
    for (int f = 0; f < FLUSHES; f++) begin
      flush_known |= flush_valid_r[f] && (flush_line_r[f] == flush_req_line_r);
    end
  end

  assign flush_pop  = i_outcome_valid && busy_flush_r && i_outcome_advance;
  assign flush_push = flush_req_r && active_r && (op_r == WALK_TO_HOST) && !flush_known;

  // First free place after a pop
  always_comb begin
    logic [FLUSHES-1:0] kept;
    kept = flush_pop ? (flush_valid_r >> 1) : flush_valid_r;
    flush_free = '0;
    for (int f = FLUSHES - 1; f >= 0; f--) begin
      if (!kept[f]) begin
        flush_free    = '0;
        flush_free[f] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_valid_r <= '0;
    end else if (i_walk.start || finish) begin
      // Every device-bias line of the region is gone once the walk finishes
      flush_valid_r <= '0;
    end else begin
      if (flush_pop) begin
        flush_valid_r <= flush_valid_r >> 1;
        flush_line_r  <= flush_line_r >> BANK_LINE_W;
      end
      if (flush_push) begin
        for (int f = 0; f < FLUSHES; f++) begin
          if (flush_free[f]) begin
            flush_valid_r[f] <= 1'b1;
            flush_line_r[f]  <= flush_req_line_r;
          end
        end
      end
    end
  end

  // A flush goes ahead of port requests and of the walk's own ops. The free
  // flag of the writeback buffer is taken a cycle late, so that the flush
  // choice leaves registers. C3 finds an entry gone since then and flushes
  // the line again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbb_free_r <= 1'b0;
    end else begin
      wbb_free_r <= i_wbb_free_avail;
    end
  end

  assign flush_sel = flush_valid_r[0] && !busy_r && wbb_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_flush_r <= 1'b0;
    end else if (i_issue) begin
      busy_flush_r <= flush_sel;
    end else if (i_outcome_valid) begin
      busy_flush_r <= 1'b0;
    end
  end

  // First free place after a pop
  always_comb begin
    logic [URGENT-1:0] kept;
    kept = pick_urgent ? (urgent_valid_r >> 1) : urgent_valid_r;
    urgent_free = '0;
    for (int u = URGENT - 1; u >= 0; u--) begin
      if (!kept[u]) begin
        urgent_free    = '0;
        urgent_free[u] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      op_r           <= WALK_NONE;
      busy_r         <= 1'b0;
      cur_valid_r    <= 1'b0;
      cur_set_r      <= '0;
      snap_valid_r   <= 1'b0;
      snap_r         <= '0;
      seq_r          <= '0;
      idx_r          <= '0;
      done_r         <= '0;
      urgent_valid_r <= '0;
      urgent_set_r   <= '0;
      walk_done_r    <= 1'b0;
    end else if (i_walk.start) begin
      active_r       <= 1'b1;
      op_r           <= i_walk.op;
      cur_valid_r    <= 1'b0;
      snap_valid_r   <= 1'b0;
      seq_r          <= '0;
      idx_r          <= '0;
      done_r         <= '0;
      urgent_valid_r <= '0;
      walk_done_r    <= 1'b0;
    end else begin
      // Issue and outcome of the one op in flight
      if (i_issue) begin
        busy_r <= 1'b1;
      end else if (i_outcome_valid) begin
        busy_r <= 1'b0;
      end

      // Set walk: the first op of a set takes the snapshot of the ways in
      // range, and every op removes the way it is done with. Lines brought in
      // later never keep a set current.
      if (set_done_evt) begin
        cur_valid_r       <= 1'b0;
        snap_valid_r      <= 1'b0;
        done_r[cur_set_r] <= 1'b1;
      end else if (set_outcome) begin
        snap_valid_r <= 1'b1;
        snap_r       <= snap_nxt;
      end else if ((pick_urgent && !done_r[urgent_set_r[0]]) ||
                   (pick_seq && !done_r[seq_r[SET_W-1:0]] && seq_in_range)) begin
        cur_valid_r <= 1'b1;
        cur_set_r   <= set_nxt;
      end else if (pick_seq) begin
        done_r[seq_r[SET_W-1:0]] <= 1'b1;
      end
      if (pick_seq) begin
        seq_r <= seq_r + 1'b1;
      end

      // Urgent list: pop the head, append a newly held set
      if (pick_urgent) begin
        urgent_valid_r <= urgent_valid_r >> 1;
        urgent_set_r   <= urgent_set_r >> SET_W;
      end
      if (urgent_push) begin
        for (int u = 0; u < URGENT; u++) begin
          if (urgent_free[u]) begin
            urgent_valid_r[u] <= 1'b1;
            urgent_set_r[u]   <= ovf_set;
          end
        end
      end

      // Line walk
      if (line_step) begin
        idx_r <= idx_r + 1'b1;
      end

      if (finish) begin
        active_r    <= 1'b0;
        walk_done_r <= 1'b1;
      end

      // Done bits of an earlier operation never count in a new one. The
      // registered phase is used, a cycle late but still inside the snapshot.
      if (phase_r == PHASE_SNAP) begin
        done_r <= '0;
      end
    end
  end

  // The buffer's flag is registered again, to keep it off the path to
  // o_req_ready. Only the walk can take a kept entry, so the flag a cycle
  // late is still true when the op reaches C3.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbb_avail_r <= 1'b0;
    end else begin
      wbb_avail_r <= i_walk_wbb_avail;
    end
  end

  // Slot rate: after 31 cycles of waiting the walker goes ahead of port
  // requests. Cycles in which a demand flush is in flight do not count. A set
  // walk op that found no writeback entry is issued again only once one is
  // free within the quota, and then at once, because port victims are kept
  // off that entry until the op has taken it.
  assign set_stall = i_wbb_wait && !wbb_avail_r;
  assign set_want  = active_r && !busy_r && (set_walk ? (cur_valid_r && !set_stall) : 1'b1);
  assign o_want    = set_want || flush_sel;
  assign o_force   = flush_sel || (set_want && ((wait_r == '1) || i_wbb_wait));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if ((i_issue && !flush_sel) || !(active_r && (set_walk ? cur_valid_r : 1'b1))) begin
      wait_r <= '0;
    end else if (!busy_r && (wait_r != '1)) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign o_line = flush_sel ? flush_line_r[0] :
                  set_walk ? BANK_LINE_W'(cur_set_r) :
                             {i_walk.base[LINE_ADDR_W-1:REGION_LINE_LSB], idx_r};
  assign o_flush = flush_sel;
  assign o_set_walk = set_walk;
  assign o_op = op_r;
  assign o_walk_done = walk_done_r;

  // ---------------------------------------------------------------------------
  // Snoops pending on the walked line
  // ---------------------------------------------------------------------------

  // The line holds still from the outcome of one op to the outcome of the next,
  // so the compare is made a cycle ahead and registered. In C3 the flag covers
  // snoops accepted up to C2, and the op then leaves the line. A snoop accepted
  // in C3 is ordered after the op, but the flag seen with the outcome in C4
  // also covers it and keeps the walker on the line until its response.
  always_comb begin
    logic [LINE_ADDR_W-1:0] line;
    line = {i_walk.base[LINE_ADDR_W-1:REGION_LINE_LSB], idx_r, BANK};
    line_snooped = i_snp_new_valid && (i_snp_new_line == line);
    for (int i = 0; i < SNOOPS; i++) begin
      line_snooped |= i_snp_pend_valid[i] && (i_snp_pend_line[i] == line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snooped_r <= 1'b0;
    end else begin
      snooped_r <= active_r && !set_walk && line_snooped;
    end
  end

  assign o_snooped = snooped_r;

  // ---------------------------------------------------------------------------
  // C2: ways in range that the set walk acts on
  // ---------------------------------------------------------------------------

  assign o_snap = snap_valid_r ? snap_r : '1;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      cand[w] = walk_acts(i_row[w].state, i_row[w].device, op_r) && o_snap[w] &&
                walk_match({i_row[w].tag, i_line[SET_W-1:0], BANK}, i_walk.base, i_walk.mask);
    end
  end

  assign o_cand = cand;

  always_ff @(posedge i_clk) begin
    o_line_match <= walk_match({i_line, BANK}, i_walk.base, i_walk.mask);
  end

  // ---------------------------------------------------------------------------
  // Wakes: a phase change wakes every held request, and an op that took a
  // device-bias line, or a demand flush that acted, wakes the requests of the line
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= PHASE_IDLE;
      wake_r      <= 1'b0;
      wake_line_r <= 1'b0;
    end else begin
      phase_r     <= i_walk.phase;
      wake_r      <= i_walk.phase != phase_r;
      wake_line_r <= i_take_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wake_line_key_r <= line_wake_key({i_take_line, BANK});
  end

  assign o_wake_hold     = wake_r;
  assign o_wake_line     = wake_line_r;
  assign o_wake_line_key = wake_line_key_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_want && !busy_r);
  a_flush_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue && o_flush |-> $past(
      i_wbb_free_avail
  ));
  a_flush_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      flush_valid_r
  ) && ((flush_valid_r & (flush_valid_r + 1'b1)) == '0));
  for (genvar f = 0; f < FLUSHES; f++) begin : g_flush_unique
    for (genvar g = f + 1; g < FLUSHES; g++) begin : g_pair
      a_flush_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          flush_valid_r[f] && flush_valid_r[g] |-> flush_line_r[f] != flush_line_r[g]);
    end
  end
  a_outcome_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_outcome_valid |-> busy_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk.start |-> !active_r && !busy_r);
  a_start_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk.start |-> i_walk.op != WALK_NONE);
  a_done_falls_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      walk_done_r
  ) |-> $past(
      i_walk.start
  ));
  a_done_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_done_r |-> !active_r && !busy_r);
  a_set_walk_all_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      walk_done_r
  ) && (op_r != WALK_TO_DEVICE) |-> &done_r);
  a_forced_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      set_want && !i_issue [* (1 << WAIT_W) - 1] |=> o_force);
  a_range_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> (range_base_r == i_walk.base[SET_W+BANK_W-1:0]) &&
      (range_mask_r == i_walk.mask[SET_W+BANK_W-1:0]));
  a_snooped_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snooped_r && !i_walk.start |=> $stable(
      idx_r
  ));
  a_snap_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_valid_r |-> cur_valid_r && set_walk);
  a_snap_shrinks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      set_outcome && snap_valid_r |-> (snap_nxt & ~snap_r) == '0);
  a_urgent_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      urgent_valid_r
  ) && ((urgent_valid_r & (urgent_valid_r + 1'b1)) == '0));
`endif

endmodule

// Ownership walker of one bank

module rdc_tag_bank_walk
  import rdc_pkg::*;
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
    output walk_op_e                   o_op,

    // Outcome of the walk op, registered after its decision
    input logic i_outcome_valid,
    input logic i_outcome_advance,

    // Range compare of the row read in C2, and of the op's line registered for C3
    input  tag_entry_t [   NUM_WAYS-1:0] i_row,
    input  logic       [BANK_LINE_W-1:0] i_line,
    output logic       [   NUM_WAYS-1:0] o_cand,
    output logic                         o_line_match,

    // Holds
    input  logic [SET_W-1:0] i_hold_set,
    output logic             o_hold_done,
    input  logic             i_urgent_valid,
    input  logic [SET_W-1:0] i_urgent_set,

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
  localparam int WAIT_W = 4;
  localparam int REGION_LINE_LSB = LINE_IDX_W + BANK_W;

  logic                                      active_r;
  walk_op_e                                  op_r;
  logic                                      busy_r;
  logic                                      cur_valid_r;
  logic        [       SET_W-1:0]            cur_set_r;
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
  logic                                      held_r;
  logic        [       SET_W-1:0]            held_set_r;
  logic        [      URGENT-1:0]            urgent_free;
  logic                                      set_done_evt;
  logic                                      finish;
  logic        [       SET_W-1:0]            set_nxt;
  logic        [    NUM_WAYS-1:0]            cand;
  logic                                      line_snooped;
  logic                                      snooped_r;
  logic                                      line_step;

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

  assign set_done_evt = i_outcome_valid && i_outcome_advance && set_walk;
  assign line_step = i_outcome_valid && i_outcome_advance && !set_walk && !snooped_r;
  assign finish = active_r && (set_walk ? (!cur_valid_r && !busy_r && !urgent_valid_r[0] && seq_end) :
                                          (line_step && (idx_r == LINE_IDX_W'(LINES - 1))));

  // Sets already listed or being walked are not listed again
  always_comb begin
    urgent_known = cur_valid_r && (cur_set_r == held_set_r);
    for (int u = 0; u < URGENT; u++) begin
      urgent_known |= urgent_valid_r[u] && (urgent_set_r[u] == held_set_r);
    end
  end

  assign urgent_push = held_r && active_r && (op_r == WALK_TO_HOST) && !urgent_known &&
                       !done_r[held_set_r];

  // Take the held set a cycle later, off the decide stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_urgent_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    held_set_r <= i_urgent_set;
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

      // Set walk: a set stays current until an op finds nothing left in it
      if (set_done_evt) begin
        cur_valid_r       <= 1'b0;
        done_r[cur_set_r] <= 1'b1;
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
            urgent_set_r[u]   <= held_set_r;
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

  // Slot rate: after 15 cycles of waiting the walker goes ahead of port requests
  assign o_want  = active_r && !busy_r && (set_walk ? cur_valid_r : 1'b1);
  assign o_force = o_want && (wait_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (i_issue || !o_want) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign o_line = set_walk ? BANK_LINE_W'(cur_set_r) :
                             {i_walk.base[LINE_ADDR_W-1:REGION_LINE_LSB], idx_r};
  assign o_set_walk = set_walk;
  assign o_op = op_r;
  assign o_walk_done = walk_done_r;
  assign o_hold_done = done_r[i_hold_set] && !i_walk.start;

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

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      cand[w] = (i_row[w].state != LINE_I) &&
                ((op_r != WALK_FLUSH) || (i_row[w].state == LINE_M)) &&
                walk_match({i_row[w].tag, i_line[SET_W-1:0], BANK}, i_walk.base, i_walk.mask);
    end
  end

  assign o_cand = cand;

  always_ff @(posedge i_clk) begin
    o_line_match <= walk_match({i_line, BANK}, i_walk.base, i_walk.mask);
  end

  // ---------------------------------------------------------------------------
  // Hold wakes: a set of the device-to-host walk done, or a phase change
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      wake_r  <= 1'b0;
    end else begin
      phase_r <= i_walk.phase;
      wake_r  <= (set_done_evt && (op_r == WALK_TO_HOST)) || (i_walk.phase != phase_r);
    end
  end

  assign o_wake_hold = wake_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_want && !busy_r);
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
      o_want && !i_issue [* (1 << WAIT_W) - 1] |=> o_force);
  a_range_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> (range_base_r == i_walk.base[SET_W+BANK_W-1:0]) &&
      (range_mask_r == i_walk.mask[SET_W+BANK_W-1:0]));
  a_snooped_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snooped_r && !i_walk.start |=> $stable(
      idx_r
  ));
  a_urgent_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      urgent_valid_r
  ) && ((urgent_valid_r & (urgent_valid_r + 1'b1)) == '0));
`endif

endmodule

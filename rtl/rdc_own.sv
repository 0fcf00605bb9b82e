// Ownership unit

module rdc_own
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic  [HDM_BASE_W-1:0] i_hdm_base,
    input logic                   i_commit,
    input bias_e [   REGIONS-1:0] i_bias_shadow,

    // Bias lookups
    input  logic  [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] i_bank_line,
    output bias_e [  NUM_BANKS-1:0]                  o_bank_bias,
    input  logic  [LINE_ADDR_W-1:0]                  i_snp_line,
    output bias_e                                    o_snp_bias,

    // Live table for register reads
    output bias_e [REGIONS-1:0] o_bias_live,

    output logic o_busy,

    // Operations
    input  logic                      i_op_start,
    input  op_cmd_t                   i_op_cmd,
    input  logic      [NUM_BANKS-1:0] i_walk_done,
    input  logic      [NUM_BANKS-1:0] i_snap_busy,
    input  logic      [NUM_BANKS-1:0] i_mshr_match_busy,
    input  logic      [NUM_BANKS-1:0] i_wbb_match_busy,
    input  logic      [NUM_BANKS-1:0] i_wbb_walk_busy,
    input  logic                      i_dm_wr_err,
    output walk_ctl_t                 o_walk,
    output logic                      o_op_done,
    output logic                      o_op_fail
);

  // Line address fields: region is address bits [28:21], window base [51:29]
  localparam int REGION_LSB = 21 - LINE_OFFSET_W;
  localparam int REGION_ADDR_W = LINE_ADDR_W - REGION_LSB;

  // Snapshot window after the start, in cycles
  localparam int SNAP_CYCLES = 4;
  localparam int SNAP_CNT_W = $clog2(SNAP_CYCLES);

  // Range sizes in bytes, as log2
  localparam int LOG2_W = 6;
  localparam int LOG2_MIN = LINE_OFFSET_W;
  localparam int LOG2_MAX = ADDR_W;
  localparam int LOG2_CMP_W = LOG2_W + 1;

  // Range operation codes
  localparam logic [1:0] RANGE_FLUSH = 2'd1;
  localparam logic [1:0] RANGE_INVAL = 2'd2;

  typedef bias_e [REGIONS-1:0] bias_table_t;

  bias_table_t                   bias_r;
  bias_table_t                   bias_nxt;

  // Single-entry write port into the live table
  logic                          entry_wr_valid;
  bias_e                         entry_wr_bias;

  // Operation state
  walk_ctl_t                     walk_r;
  walk_ctl_t                     walk_nxt;
  logic        [ SNAP_CNT_W-1:0] snap_cnt_r;
  logic        [ SNAP_CNT_W-1:0] snap_cnt_nxt;
  logic        [   REGION_W-1:0] region_r;
  logic        [   REGION_W-1:0] region_nxt;
  logic                          done_r;
  logic                          done_nxt;
  logic                          fail_seen_r;
  logic                          fail_seen_nxt;
  logic                          fail_r;
  logic                          fail_nxt;

  // Start decode, one cycle ahead of the start
  walk_op_e                      start_op;
  logic        [LINE_ADDR_W-1:0] start_mask;
  logic        [LINE_ADDR_W-1:0] start_base;
  logic                          start_bias_bit;
  walk_op_e                      pre_op_r;
  logic        [LINE_ADDR_W-1:0] pre_mask_r;
  logic        [LINE_ADDR_W-1:0] pre_base_r;
  logic        [   REGION_W-1:0] pre_region_r;
  logic        [    REGIONS-1:0] pre_region_onehot_r;
  logic                          pre_flip_r;
  bias_e                         pre_flip_bias_r;
  logic                          start_now;
  logic        [    REGIONS-1:0] region_onehot_r;
  logic                          drain_clear;
  logic                          op_end;

  // Bias of one region address (line address bits above the region index)
  function automatic bias_e region_bias(input logic [REGION_ADDR_W-1:0] region_addr,
                                        input logic [HDM_BASE_W-1:0] base,
                                        input bias_table_t table_bias);
    if (region_addr[REGION_W+:HDM_BASE_W] == base) begin
      return table_bias[region_addr[REGION_W-1:0]];
    end
    return BIAS_HOST;
  endfunction

  // Bits below the region index do not affect the bias
  logic unused_line_bits;
  always_comb begin
    unused_line_bits = ^i_snp_line[REGION_LSB-1:0];
    for (int b = 0; b < NUM_BANKS; b++) begin
      unused_line_bits ^= ^i_bank_line[b][REGION_LSB-1:0];
    end
  end

  // Look up bank and snoop lines
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_bias[b] = region_bias(i_bank_line[b][REGION_LSB+:REGION_ADDR_W], i_hdm_base, bias_r);
    end
    o_snp_bias = region_bias(i_snp_line[REGION_LSB+:REGION_ADDR_W], i_hdm_base, bias_r);
  end

  assign o_bias_live = bias_r;

  // Decode the command
  // A flip is compared with the bias its region takes at this commit, which
  // is the shadow entry, because a start always comes with a commit. The
  // window base of a flip comes with the command, because the live base
  // changes at the same commit.
  always_comb begin
    start_bias_bit = i_bias_shadow[i_op_cmd.region][0];
    start_op       = WALK_NONE;
    if (i_op_cmd.flip) begin
      if (i_op_cmd.target != start_bias_bit) begin
        start_op = i_op_cmd.target ? WALK_TO_DEVICE : WALK_TO_HOST;
      end
    end else if (i_op_cmd.range_op == RANGE_FLUSH) begin
      start_op = WALK_FLUSH;
    end else if (i_op_cmd.range_op == RANGE_INVAL) begin
      start_op = WALK_INVAL;
    end
  end

  // Build the compare mask: a flip compares the region, a range the bits
  // at and above its size
  always_comb begin
    for (int i = 0; i < LINE_ADDR_W; i++) begin
      if (i_op_cmd.flip) begin
        start_mask[i] = (i >= REGION_LSB);
      end else begin
        start_mask[i] = (LOG2_CMP_W'(i + LINE_OFFSET_W) >= LOG2_CMP_W'(i_op_cmd.log2));
      end
    end
    start_base = i_op_cmd.base & start_mask;
    if (i_op_cmd.flip) begin
      start_base[REGION_LSB+:REGION_W] = i_op_cmd.region;
    end
  end

  // Register the decoded command in every cycle
  // The register block holds the command and the shadow table in the cycle
  // before a start, so the start acts on this copy and the command never
  // reaches the table write or the walk registers through the decode.
  always_ff @(posedge i_clk) begin
    pre_op_r        <= start_op;
    pre_mask_r      <= start_mask;
    pre_base_r      <= start_base;
    pre_region_r    <= i_op_cmd.region;
    pre_flip_r      <= i_op_cmd.flip && (start_op != WALK_NONE);
    pre_flip_bias_r <= i_op_cmd.target ? BIAS_TO_DEVICE : BIAS_TO_HOST;
    for (int i = 0; i < REGIONS; i++) begin
      pre_region_onehot_r[i] <= (i_op_cmd.region == REGION_W'(i));
    end
  end

  assign start_now = i_op_start && (pre_op_r != WALK_NONE);

  // Check the drain condition of the running operation
  always_comb begin
    unique case (walk_r.op)
      WALK_TO_DEVICE: drain_clear = !(|i_mshr_match_busy) && !(|i_wbb_match_busy);
      WALK_TO_HOST:   drain_clear = !(|i_wbb_match_busy);
      default:        drain_clear = !(|i_wbb_walk_busy);
    endcase
  end

  // Step the sequencer
  always_comb begin
    walk_nxt       = walk_r;
    walk_nxt.start = 1'b0;
    snap_cnt_nxt   = snap_cnt_r;
    region_nxt     = region_r;
    done_nxt       = 1'b0;
    fail_seen_nxt  = fail_seen_r || i_dm_wr_err;
    fail_nxt       = fail_r;
    op_end         = 1'b0;

    unique case (walk_r.phase)
      PHASE_IDLE: begin
        if (i_op_start) begin
          fail_seen_nxt = i_dm_wr_err;
          fail_nxt      = 1'b0;
          region_nxt    = pre_region_r;
          if (start_now) begin
            walk_nxt.op    = pre_op_r;
            walk_nxt.phase = PHASE_SNAP;
            walk_nxt.snap  = 1'b1;
            walk_nxt.base  = pre_base_r;
            walk_nxt.mask  = pre_mask_r;
            snap_cnt_nxt   = SNAP_CNT_W'(SNAP_CYCLES - 1);
          end else begin
            // Nothing to walk: end in the next cycle
            done_nxt = 1'b1;
            fail_nxt = i_dm_wr_err;
          end
        end
      end
      PHASE_SNAP: begin
        if (walk_r.snap) begin
          if (snap_cnt_r == '0) begin
            walk_nxt.snap = 1'b0;
          end else begin
            snap_cnt_nxt = snap_cnt_r - 1'b1;
          end
        end else if (!(|i_snap_busy)) begin
          walk_nxt.phase = PHASE_WALK;
          walk_nxt.start = 1'b1;
        end
      end
      // The done levels still show the previous walk in the start cycle
      PHASE_WALK: begin
        if (!walk_r.start && (&i_walk_done)) begin
          walk_nxt.phase = PHASE_DRAIN;
        end
      end
      PHASE_DRAIN: begin
        if (drain_clear) begin
          op_end         = 1'b1;
          walk_nxt.op    = WALK_NONE;
          walk_nxt.phase = PHASE_IDLE;
          done_nxt       = 1'b1;
          fail_nxt       = fail_seen_r || i_dm_wr_err;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '{
          op: WALK_NONE,
          phase: PHASE_IDLE,
          snap: 1'b0,
          start: 1'b0,
          base: '0,
          mask: '0
      };
      snap_cnt_r <= '0;
      region_r <= '0;
      region_onehot_r <= '0;
      done_r <= 1'b0;
      fail_seen_r <= 1'b0;
      fail_r <= 1'b0;
    end else begin
      walk_r     <= walk_nxt;
      snap_cnt_r <= snap_cnt_nxt;
      region_r   <= region_nxt;
      if (i_op_start) begin
        region_onehot_r <= pre_region_onehot_r;
      end
      done_r      <= done_nxt;
      fail_seen_r <= fail_seen_nxt;
      fail_r      <= fail_nxt;
    end
  end

  assign o_walk    = walk_r;
  assign o_op_done = done_r;
  assign o_op_fail = fail_r;

  // Busy until the cycle of the done pulse, so that the register block has
  // recorded the end before it reads the block idle
  assign o_busy    = (walk_r.phase != PHASE_IDLE) || done_r;

  // Write the transitional state at the start of a flip and the final state
  // at its end
  always_comb begin
    entry_wr_valid = 1'b0;
    entry_wr_bias  = (walk_r.op == WALK_TO_DEVICE) ? BIAS_DEVICE : BIAS_HOST;
    if (i_op_start && pre_flip_r) begin
      entry_wr_valid = 1'b1;
      entry_wr_bias  = pre_flip_bias_r;
    end else if (op_end && ((walk_r.op == WALK_TO_DEVICE) || (walk_r.op == WALK_TO_HOST))) begin
      entry_wr_valid = 1'b1;
    end
  end

  // Update live table
  always_comb begin
    for (int i = 0; i < REGIONS; i++) begin
      bias_nxt[i] = i_commit ? i_bias_shadow[i] : bias_r[i];
      if (i_op_start ? (pre_flip_r && pre_region_onehot_r[i]) :
          (entry_wr_valid && region_onehot_r[i])) begin
        bias_nxt[i] = entry_wr_bias;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_r <= {REGIONS{BIAS_HOST}};
    end else begin
      bias_r <= bias_nxt;
    end
  end

`ifndef SYNTHESIS
  // Commits
  a_commit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_commit));
  a_commit_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !o_busy);
  a_live_table_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit && !entry_wr_valid |=> $stable(
      bias_r
  ));
  a_live_table_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && !entry_wr_valid |=> bias_r == $past(
      i_bias_shadow
  ));

  // The start write lands on top of its own commit, the end write never meets one
  a_entry_write_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_wr_valid |-> (i_commit == i_op_start));
  a_end_write_no_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_end |-> !i_commit && !i_op_start);

  // Command and shadow table settle in the cycle before a start
  a_start_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_start |-> $stable(
      i_op_cmd
  ) && $stable(
      i_bias_shadow
  ));
  a_region_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.phase != PHASE_IDLE |-> region_onehot_r == (REGIONS'(1) << region_r));

  // One operation at a time, started by a commit
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_op_start));
  a_start_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_start |-> i_commit);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_start |-> !o_busy);
  a_start_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_start |=> !i_op_start);
  a_range_log2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_start && !i_op_cmd.flip |->
      (i_op_cmd.log2 >= LOG2_W'(LOG2_MIN)) && (i_op_cmd.log2 <= LOG2_W'(LOG2_MAX)));

  // Phases run in order
  a_phase_from_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.phase == PHASE_IDLE |=> walk_r.phase inside {PHASE_IDLE, PHASE_SNAP});
  a_phase_from_snap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.phase == PHASE_SNAP |=> walk_r.phase inside {PHASE_SNAP, PHASE_WALK});
  a_phase_from_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.phase == PHASE_WALK |=> walk_r.phase inside {PHASE_WALK, PHASE_DRAIN});
  a_phase_from_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.phase == PHASE_DRAIN |=> walk_r.phase inside {PHASE_DRAIN, PHASE_IDLE});
  a_op_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_r.phase == PHASE_IDLE) == (walk_r.op == WALK_NONE));

  // Snapshot window of exactly SNAP_CYCLES from the start
  a_snap_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_now |=> walk_r.snap [* SNAP_CYCLES] ##1 !walk_r.snap);
  a_snap_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.snap |-> walk_r.phase == PHASE_SNAP);

  // Walk start pulses once, as the walk phase begins
  a_walk_start_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.start |-> walk_r.phase == PHASE_WALK && $past(
      walk_r.phase
  ) == PHASE_SNAP);
  a_walk_start_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r.start |=> !walk_r.start);
  a_walk_entered_by_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.phase == PHASE_SNAP ##1 walk_r.phase == PHASE_WALK |-> walk_r.start);

  // Done pulses once per operation and busy covers it
  a_done_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_done |=> !o_op_done);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_done |-> o_busy);
  a_done_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_done |-> walk_r.phase == PHASE_IDLE && $past(
      (walk_r.phase == PHASE_DRAIN) || i_op_start
  ));

  // Flip region holds its transitional state while the flip runs
  a_flip_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.op == WALK_TO_DEVICE |-> bias_r[region_r] == BIAS_TO_DEVICE);
  a_flip_state_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r.op == WALK_TO_HOST |-> bias_r[region_r] == BIAS_TO_HOST);
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_busy, o_op_done, o_op_fail, walk_r.op, walk_r.phase, walk_r.snap, walk_r.start}
  ));
`endif

endmodule

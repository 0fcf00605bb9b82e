// Ownership unit properties

module rdc_own_fv
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  [HDM_BASE_W-1:0] i_hdm_base,
    input logic                   i_commit,
    input bias_e [   REGIONS-1:0] i_bias_shadow,

    input logic [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] i_bank_line,
    input logic [LINE_ADDR_W-1:0]                  i_snp_line,

    input logic                    i_op_start,
    input op_cmd_t                 i_op_cmd,
    input logic    [NUM_BANKS-1:0] i_walk_done,
    input logic    [NUM_BANKS-1:0] i_snap_busy,
    input logic    [NUM_BANKS-1:0] i_mshr_match_busy,
    input logic    [NUM_BANKS-1:0] i_wbb_match_busy,
    input logic    [NUM_BANKS-1:0] i_wbb_walk_busy,
    input logic                    i_dm_wr_err
);

  localparam int REGION_LSB = 21 - LINE_OFFSET_W;

  // Cycles an operation may run while every bank lets it go on: the
  // snapshot window, the snapshot check, the walk start, the walk and the drain
  localparam int RUN_BOUND = 8;
  localparam int RUN_W = $clog2(RUN_BOUND + 2);

  bias_e     [  NUM_BANKS-1:0] bank_bias;
  bias_e                       snp_bias;
  bias_e     [    REGIONS-1:0] bias_live;
  logic                        busy;
  walk_ctl_t                   walk;
  logic                        op_done;
  logic                        op_fail;

  logic                        started_r = 1'b0;
  op_cmd_t                     op_cmd_d_r;
  walk_op_e                    cmd_op_d_r;
  logic      [LINE_ADDR_W-1:0] cmd_mask_d_r;
  logic                        real_flip_d_r;
  logic      [LINE_ADDR_W-1:0] base_d;
  bias_e     [    REGIONS-1:0] bias_shadow_d_r;

  // Reference: live table, the running operation and its walk
  bias_e     [    REGIONS-1:0] table_r;
  bias_e     [    REGIONS-1:0] table_now;
  logic                        running_r;
  logic                        flip_r;
  logic      [   REGION_W-1:0] region_r;
  logic                        target_r;
  walk_op_e                    op_r;
  logic      [LINE_ADDR_W-1:0] base_r;
  logic      [LINE_ADDR_W-1:0] mask_r;
  logic      [      RUN_W-1:0] run_r;

  logic                        real_flip;
  walk_op_e                    cmd_op;
  logic      [LINE_ADDR_W-1:0] cmd_mask;
  logic                        banks_clear;
  int                          remaining;

  rdc_own u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hdm_base       (i_hdm_base),
      .i_commit         (i_commit),
      .i_bias_shadow    (i_bias_shadow),
      .i_bank_line      (i_bank_line),
      .o_bank_bias      (bank_bias),
      .i_snp_line       (i_snp_line),
      .o_snp_bias       (snp_bias),
      .o_bias_live      (bias_live),
      .o_busy           (busy),
      .i_op_start       (i_op_start),
      .i_op_cmd         (i_op_cmd),
      .i_walk_done      (i_walk_done),
      .i_snap_busy      (i_snap_busy),
      .i_mshr_match_busy(i_mshr_match_busy),
      .i_wbb_match_busy (i_wbb_match_busy),
      .i_wbb_walk_busy  (i_wbb_walk_busy),
      .i_dm_wr_err      (i_dm_wr_err),
      .o_walk           (walk),
      .o_op_done        (op_done),
      .o_op_fail        (op_fail)
  );

  // Start in reset, and keep the command and shadow table of the cycle before
  always_ff @(posedge i_clk) begin
    started_r       <= 1'b1;
    op_cmd_d_r      <= i_op_cmd;
    cmd_op_d_r      <= cmd_op;
    cmd_mask_d_r    <= cmd_mask;
    real_flip_d_r   <= real_flip;
    bias_shadow_d_r <= i_bias_shadow;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Follow the register block's contract: commits only while idle, a start
  // only with a commit and with the command and shadow table of the cycle
  // before, and range sizes from a line to the whole space
  am_commit_idle :
  assume property (@(posedge i_clk) !i_rst_n || !i_commit || !busy);
  am_start_commit :
  assume property (@(posedge i_clk) !i_rst_n || !i_op_start || i_commit);
  am_start_settled :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_op_start || ((i_op_cmd == op_cmd_d_r) && (i_bias_shadow == bias_shadow_d_r)));
  am_range_size :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_op_start || i_op_cmd.flip
    || ((i_op_cmd.log2 >= 6'(LINE_OFFSET_W)) && (i_op_cmd.log2 <= 6'(ADDR_W))));

  // Decode the started operation: a flip to the bias the region already
  // takes at this commit, or a command without a range, walks nothing
  assign real_flip = i_op_cmd.flip && (i_op_cmd.target != i_bias_shadow[i_op_cmd.region][0]);

  always_comb begin
    cmd_op = WALK_NONE;
    if (i_op_cmd.flip) begin
      if (real_flip) begin
        cmd_op = i_op_cmd.target ? WALK_TO_DEVICE : WALK_TO_HOST;
      end
    end else if (i_op_cmd.range_op == 2'd1) begin
      cmd_op = WALK_FLUSH;
    end else if (i_op_cmd.range_op == 2'd2) begin
      cmd_op = WALK_INVAL;
    end
    for (int i = 0; i < LINE_ADDR_W; i++) begin
      cmd_mask[i] = i_op_cmd.flip ? (i >= REGION_LSB) : ((i + LINE_OFFSET_W) >= int'(i_op_cmd.log2));
    end
  end

  // Count the cycles the sequencer still needs while every bank lets it go on
  always_comb begin
    unique case (walk.phase)
      PHASE_SNAP:  remaining = walk.snap ? 32'(u_dut.snap_cnt_r) + 5 : 4;
      PHASE_WALK:  remaining = walk.start ? 3 : 2;
      PHASE_DRAIN: remaining = 1;
      default:     remaining = 0;
    endcase
  end

  // Note whether every bank lets the running operation go on
  assign banks_clear = !(|i_snap_busy) && (&i_walk_done) && !(|i_mshr_match_busy)
                       && !(|i_wbb_match_busy) && !(|i_wbb_walk_busy);

  // Give the live table as it should read now: the end of a flip shows in
  // the cycle of its done pulse
  always_comb begin
    table_now = table_r;
    if (op_done && flip_r) begin
      table_now[region_r] = target_r ? BIAS_DEVICE : BIAS_HOST;
    end
  end

  // Follow the table and the operation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r   <= {REGIONS{BIAS_HOST}};
      running_r <= 1'b0;
      flip_r    <= 1'b0;
      op_r      <= WALK_NONE;
      run_r     <= '0;
    end else begin
      table_r <= table_now;
      if (op_done) begin
        running_r <= 1'b0;
        flip_r    <= 1'b0;
        op_r      <= WALK_NONE;
      end
      if (i_commit) begin
        table_r <= i_bias_shadow;
      end
      if (i_op_start) begin
        running_r <= 1'b1;
        flip_r    <= real_flip;
        op_r      <= cmd_op;
        region_r  <= i_op_cmd.region;
        target_r  <= i_op_cmd.target;
        base_r    <= i_op_cmd.base & cmd_mask;
        mask_r    <= cmd_mask;
        if (i_op_cmd.flip) begin
          base_r[REGION_LSB+:REGION_W] <= i_op_cmd.region;
        end
        if (real_flip) begin
          table_r[i_op_cmd.region] <= i_op_cmd.target ? BIAS_TO_DEVICE : BIAS_TO_HOST;
        end
      end
      run_r <= (running_r && !op_done && banks_clear) ? run_r + 1'b1 : '0;
    end
  end

  // Check one operation at a time: busy from the cycle after its start to
  // its done pulse, and a done pulse only for a running operation
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy == running_r);
  a_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_done || running_r);

  // Check that an operation ends within the bound while every bank lets it go on
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r <= RUN_W'(RUN_BOUND));

  // Check the live table and both lookups
  a_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bias_live == table_now);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_bank_bias :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_bias[b] == ((i_bank_line[b][LINE_ADDR_W-1-:HDM_BASE_W] == i_hdm_base)
                       ? table_now[i_bank_line[b][REGION_LSB+:REGION_W]] : BIAS_HOST));
  end
  a_snp_bias :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snp_bias == ((i_snp_line[LINE_ADDR_W-1-:HDM_BASE_W] == i_hdm_base)
                 ? table_now[i_snp_line[REGION_LSB+:REGION_W]] : BIAS_HOST));

  // Check the walk of the running operation: its kind, and the lines it covers
  a_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk.op == (op_done ? WALK_NONE : op_r))
    && ((walk.op == WALK_NONE) || ((walk.base == base_r) && (walk.mask == mask_r))));
  a_walk_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk.phase == PHASE_IDLE) == (walk.op == WALK_NONE));

  // Tie the reference to the unit's sequencer
  a_inv_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!running_r || (op_r != WALK_NONE) || op_done) && (!flip_r || (op_r == WALK_TO_DEVICE)
                                                      || (op_r == WALK_TO_HOST))
    && (!(op_r == WALK_TO_DEVICE || op_r == WALK_TO_HOST) || (flip_r && (u_dut.region_r == region_r)
                                                             && (target_r == (op_r == WALK_TO_DEVICE))))
    && (running_r || (op_r == WALK_NONE)) && (!op_done || (walk.op == WALK_NONE)));

  // Give the walk base of the command of the cycle before
  always_comb begin
    base_d = op_cmd_d_r.base & cmd_mask_d_r;
    if (op_cmd_d_r.flip) begin
      base_d[REGION_LSB+:REGION_W] = op_cmd_d_r.region;
    end
  end

  // Tie the unit's decode of the command to the reference
  a_inv_decode :
  assert property (@(posedge i_clk)
    !started_r || ((u_dut.pre_op_r == cmd_op_d_r) && (u_dut.pre_mask_r == cmd_mask_d_r)
                   && (u_dut.pre_region_r == op_cmd_d_r.region) && (u_dut.pre_flip_r == real_flip_d_r)
                   && (u_dut.pre_region_onehot_r == (REGIONS'(1) << op_cmd_d_r.region))
                   && (u_dut.pre_flip_bias_r == (op_cmd_d_r.target ? BIAS_TO_DEVICE : BIAS_TO_HOST))
                   && (u_dut.pre_base_r == base_d)));
  a_inv_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk.phase == PHASE_IDLE) || (u_dut.region_onehot_r == (REGIONS'(1) << u_dut.region_r)));
  a_inv_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !running_r || op_done || ((32'(run_r) + remaining) <= RUN_BOUND));

  // Reach the end of a flip and of a range operation
  c_flip_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_done && flip_r);
  c_range_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    op_done && ((op_r == WALK_FLUSH) || (op_r == WALK_INVAL)));

`ifndef SYNTHESIS
  // Check the same in implication form
  a_busy_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_start |=> busy);
  a_idle_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_done |=> !busy);
  a_done_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_done |-> running_r && busy);
  a_table_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && flip_r && !op_done |-> bias_live[region_r] == (target_r ? BIAS_TO_DEVICE : BIAS_TO_HOST));
`endif

endmodule

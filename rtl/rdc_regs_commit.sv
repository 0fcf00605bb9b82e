// Commit decision and live configuration

module rdc_regs_commit
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMIT write completing in this cycle
    input logic i_commit_write,

    // Shadow registers
    input cfg_t                   i_cfg_shadow,
    input logic [   REGION_W-1:0] i_flip_region,
    input logic                   i_flip_target,
    input logic                   i_flip_start,
    input logic [LINE_ADDR_W-1:0] i_range_base,
    input logic [            5:0] i_range_log2,
    input logic [            1:0] i_range_op,
    input logic                   i_range_start,

    // Block state
    input logic                i_init_done,
    input logic                i_busy,
    input bias_e [REGIONS-1:0] i_bias_live,

    // Commit outcome, in the cycle after the COMMIT write
    output logic    o_commit,
    output logic    o_refused,
    output logic    o_op_start,
    output op_cmd_t o_op_cmd,
    output cfg_t    o_cfg
);

  localparam int LOG2_W = 6;

  // Walker quota limits applied to the live copy
  localparam logic [2:0] QUOTA_MIN = 3'd1;
  localparam logic [2:0] QUOTA_MAX = 3'd4;

  // Range size limits applied to a started operation
  localparam logic [LOG2_W-1:0] LOG2_MIN = LOG2_W'(LINE_OFFSET_W);
  localparam logic [LOG2_W-1:0] LOG2_MAX = LOG2_W'(ADDR_W);

  // Region index position in a line address
  localparam int REGION_LSB = 21 - LINE_OFFSET_W;

  localparam cfg_t CFG_RESET = '{hdm_base: '0, port_part: '0, way_mask: '1, walk_quota: 3'd2};

  logic    live_not_host_r;
  logic    way_mask_empty;
  logic    hdm_base_change;
  logic    start_both;
  logic    refuse;
  logic    commit_r;
  logic    refused_r;
  logic    start_r;
  op_cmd_t cmd_nxt;
  op_cmd_t cmd_r;
  cfg_t    cfg_nxt;
  cfg_t    cfg_r;

  // Register whether any live entry is not HOST
  // The value is one cycle old when a commit is decided. The table can only
  // have changed in that cycle by a commit, which leaves no HDM_BASE change to
  // refuse, or by the end of a flip, which keeps the unit busy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_not_host_r <= 1'b0;
    end else begin
      live_not_host_r <= 1'b0;
      for (int i = 0; i < REGIONS; i++) begin
        if (i_bias_live[i] != BIAS_HOST) begin
          live_not_host_r <= 1'b1;
        end
      end
    end
  end

  // Check commit conditions
  // The commit is decided in the cycle of the COMMIT write from the state of
  // that cycle, and applied in the next one from registers only. The shadow
  // registers and the live copy cannot change in between, because no other
  // write completes and no commit is applied in the COMMIT write cycle.
  always_comb begin
    way_mask_empty = 1'b0;
    for (int n = 0; n < NUM_PARTS; n++) begin
      way_mask_empty |= (i_cfg_shadow.way_mask[n] == '0);
    end
    hdm_base_change = (i_cfg_shadow.hdm_base != cfg_r.hdm_base);
    start_both = i_flip_start && i_range_start;
    refuse = !i_init_done || i_busy || way_mask_empty || start_both ||
        (hdm_base_change && live_not_host_r);
  end

  // Build the operation command
  always_comb begin
    cmd_nxt          = '0;
    cmd_nxt.flip     = i_flip_start;
    cmd_nxt.region   = i_flip_region;
    cmd_nxt.target   = i_flip_target;
    cmd_nxt.range_op = i_range_op;
    cmd_nxt.log2     = i_range_log2;
    if (i_range_log2 < LOG2_MIN) begin
      cmd_nxt.log2 = LOG2_MIN;
    end else if (i_range_log2 > LOG2_MAX) begin
      cmd_nxt.log2 = LOG2_MAX;
    end

    // A flip carries the first line of its region under the new window base
    if (i_flip_start) begin
      cmd_nxt.base = {i_cfg_shadow.hdm_base, i_flip_region, REGION_LSB'(0)};
    end else begin
      cmd_nxt.base = i_range_base;
    end
  end

  // Register the outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r  <= 1'b0;
      refused_r <= 1'b0;
      start_r   <= 1'b0;
      cmd_r     <= '0;
    end else begin
      commit_r  <= i_commit_write && !refuse;
      refused_r <= i_commit_write && refuse;
      start_r   <= i_commit_write && !refuse && (i_flip_start || i_range_start);
      cmd_r     <= cmd_nxt;
    end
  end

  assign o_commit   = commit_r;
  assign o_refused  = refused_r;
  assign o_op_start = start_r;
  assign o_op_cmd   = cmd_r;

  // Copy shadow to live
  always_comb begin
    cfg_nxt = cfg_r;
    if (commit_r) begin
      cfg_nxt = i_cfg_shadow;
      if (i_cfg_shadow.walk_quota < QUOTA_MIN) begin
        cfg_nxt.walk_quota = QUOTA_MIN;
      end else if (i_cfg_shadow.walk_quota > QUOTA_MAX) begin
        cfg_nxt.walk_quota = QUOTA_MAX;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg = cfg_r;

`ifndef SYNTHESIS
  // Conditions as they stand in the commit cycle
  logic live_not_host_now;
  always_comb begin
    live_not_host_now = 1'b0;
    for (int i = 0; i < REGIONS; i++) begin
      live_not_host_now |= (i_bias_live[i] != BIAS_HOST);
    end
  end

  // Commit pulses
  a_commit_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit || o_refused |-> $past(
      i_commit_write
  ));
  a_commit_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> !o_commit);
  a_commit_or_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && o_refused));
  a_commit_conditions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit |-> i_init_done && !i_busy && !way_mask_empty);
  a_commit_refusal_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit |-> !start_both && !(hdm_base_change && live_not_host_now));

  // Shadow stable from the COMMIT write into the commit cycle
  a_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_write |=> $stable(
      {
        i_cfg_shadow,
        i_flip_region,
        i_flip_target,
        i_flip_start,
        i_range_base,
        i_range_log2,
        i_range_op,
        i_range_start
      }
  ));

  // Live configuration
  a_cfg_only_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_commit |=> $stable(o_cfg));
  a_live_way_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> o_cfg.way_mask == $past(
      i_cfg_shadow.way_mask
  ));
  a_live_quota_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg.walk_quota >= QUOTA_MIN && o_cfg.walk_quota <= QUOTA_MAX);

  // Operation start
  a_start_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_start |=> !o_op_start);
  a_start_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_start |-> o_commit);
  a_start_log2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_start |-> (o_op_cmd.log2 >= LOG2_MIN) && (o_op_cmd.log2 <= LOG2_MAX));
  a_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_start |=> i_busy);
`endif

endmodule

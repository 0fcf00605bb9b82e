// Decision and in-flight bypass of the tag pipeline

module rdc_tag_bank_resolve
  import rdc_pkg::*;
  import rdc_tag_bank_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic [NUM_PARTS-1:0][NUM_WAYS-1:0] i_way_mask,

    // Op in C2 and its lookups in the other units
    input  logic                     i_c2_valid,
    input  op_t                      i_c2_op,
    input  logic      [NUM_WAYS-1:0] i_c2_mask,
    input  logic      [NUM_WAYS-1:0] i_c2_hit,
    input  logic      [   WAY_W-1:0] i_c2_hit_way,
    input  tag_row_t                 i_c2_row_b,
    input  logic      [NUM_WAYS-1:0] i_c2_hit_b,
    input  wdata_t                   i_c2_wdata,
    input  logic                     i_c2_hold,
    input  logic                     i_c2_cancel,
    input  logic                     i_c2_seq_a,
    input  logic                     i_c2_leq_a,
    input  logic                     i_c2_seq_b,
    input  logic                     i_c2_leq_b,
    input  logic      [NUM_WAYS-1:0] i_c2_eligible,
    input  logic      [NUM_WAYS-1:0] i_c2_row_valid,
    output logic      [   WAY_W-1:0] o_c2_vic_way,
    output logic      [NUM_WAYS-1:0] o_c2_vic_way_en,
    // The write, upgrade, poisoned and device status do not change a decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_cam_t                i_cam,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_WAYS-1:0] i_rsv_ways,
    input  wbb_cam_t                 i_wbb_cam,
    input  bias_e                    i_bias,

    // Data-array way read for the op
    input logic [NUM_WAYS-1:0] i_read_way_en,
    input logic                i_direct_write,
    input logic [   WAY_W-1:0] i_walk_way,
    input logic                i_walk_found,
    input logic [NUM_WAYS-1:0] i_walk_sel,
    input logic [NUM_WAYS-1:0] i_walk_snap,

    // Free entries of the miss tracker and writeback buffer
    input logic              i_mshr_free_avail,
    input logic [MSHR_W-1:0] i_mshr_free_idx,
    input logic              i_wbb_free_avail,
    input logic [ WBB_W-1:0] i_wbb_free_idx,

    // MSHR claimants of the ports, idle MSHRs, and grants of free MSHRs to the
    // oldest parked claimant
    input  logic                  i_mshr_waiting,
    input  logic                  i_mshr_claimant,
    input  logic [MSHR_CNT_W-1:0] i_mshr_free_count,
    output logic                  o_wake_mshr_grant,

    // Ownership walk
    input  walk_phase_e                   i_walk_phase,
    input  logic        [LINE_ADDR_W-1:0] i_walk_base,
    input  logic        [LINE_ADDR_W-1:0] i_walk_mask,
    input  logic                          i_walk_set,
    input  walk_op_e                      i_walk_op,
    input  logic                          i_walk_mshr_avail,
    input  logic                          i_walk_wbb_avail,
    input  logic                          i_walk_snooped,
    input  logic                          i_line_match,
    output logic                          o_c4_walk,
    output logic                          o_c4_walk_advance,
    output logic        [   NUM_WAYS-1:0] o_c4_walk_sel,
    output logic        [   NUM_WAYS-1:0] o_c4_walk_rest,
    output logic                          o_c4_line_match,
    output logic                          o_wbb_wait,

    // Demand flush request of the port op in C3, and the device-bias line taken
    // by the op in C4
    output logic                          o_flush_req,
    output logic                          o_c4_take_valid,
    output logic        [BANK_LINE_W-1:0] o_c4_take_line,

    // Op in C3
    output logic   o_c3_valid,
    output op_t    o_c3_op,
    output wdata_t o_c3_wdata,

    // Decision for the result stages
    output logic                  o_res_valid,
    output bank_res_t             o_res,
    output logic                  o_data_en,
    output logic                  o_data_we,
    output logic      [WAY_W-1:0] o_data_way,
    output logic                  o_data_rd,
    output logic                  o_byp_c5,
    output logic                  o_byp_c6,
    output logic                  o_vict_data,
    output logic                  o_snp_res_valid,
    output snp_res_t              o_snp_res,
    output logic                  o_snp_wbb_data,
    output logic                  o_fill_done,
    output bank_evt_t             o_evt,

    // Writeback-buffer snoop action
    output logic                o_wbb_snp_valid,
    output logic    [WBB_W-1:0] o_wbb_snp_idx,
    output snp_op_e             o_wbb_snp_op,

    // Tag row write, commands and victim of the op in C4
    output logic                      o_c4_slot,
    output logic                      o_c4_tag_we,
    output logic       [   SET_W-1:0] o_c4_set,
    output tag_row_t                  o_c4_row,
    output logic       [NUM_WAYS-1:0] o_c4_tag_way_en,
    output tag_entry_t                o_c4_tag_entry,
    output logic                      o_c4_rmw,
    output logic       [   WAY_W-1:0] o_c4_data_way,
    output logic                      o_c4_cmd_valid,
    output mshr_cmd_t                 o_c4_cmd,
    output logic                      o_c4_rsv_alloc,
    output logic       [NUM_WAYS-1:0] o_c4_rsv_way_en,
    output logic                      o_c4_vict_valid,
    output vict_t                     o_c4_vict,

    // Merge write of the op in C5, and the victim whose data leaves in C5
    output logic             o_c5_rmw,
    output logic [SET_W-1:0] o_c5_set,
    output logic [WAY_W-1:0] o_c5_data_way,
    output logic [WBB_W-1:0] o_c5_vict_idx,
    output logic             o_c6_rmw
);

  localparam int PARK_HISTORY = 3;
  localparam int GRANT_GAP = 3;
  localparam int GAP_W = $clog2(GRANT_GAP);
  localparam int REPARK_HOLD = 5;
  localparam int HOLD_W = $clog2(REPARK_HOLD + 1);

  // Ownership walk
  logic                                     walk_way_a;
  logic                                     walk_rsv_a;
  logic                                     walk_acts_a;
  logic                                     walk_still;
  logic       [ NUM_WAYS-1:0]               walk_left;
  logic                                     dec_walk_wbb_miss;
  logic                                     wbb_wait_r;
  logic                                     wbb_kept;
  logic       [ NUM_WAYS-1:0]               c4_walk_sel_r;
  logic       [ NUM_WAYS-1:0]               c4_walk_rest_r;
  logic                                     walk_mshr_ok;
  logic                                     walk_wbb_ok;
  logic                                     dec_walk_advance;
  logic                                     c4_walk_r;
  logic                                     c4_walk_advance_r;
  logic                                     c4_line_match_r;
  logic                                     c5_walk_alloc_r;
  logic                                     c5_walk_vict_r;

  // Decide (C3)
  logic                                     c3_valid_r;
  op_t                                      c3_op_r;
  tag_row_t                                 c3_row_r;
  logic       [ NUM_WAYS-1:0]               c3_hit_r;
  logic       [    WAY_W-1:0]               c3_hit_way_r;
  logic       [    WAY_W-1:0]               c2_hit_way_b;
  logic                                     c3_own_b_r;
  logic                                     c3_snp_wbb_r;
  logic                                     c4_tag_valid_r;
  logic                                     hit_left;
  logic                                     dec_wbb_snp_valid;
  logic                                     c3_mshr_hit_r;
  logic       [   MSHR_W-1:0]               c3_mshr_idx_r;
  logic                                     c3_merge_blocked_r;
  logic       [ NUM_WAYS-1:0]               c3_rsv_r;
  wbb_cam_t                                 c3_wbb_r;
  bias_e                                    c3_bias_r;
  logic                                     c3_hold_r;
  logic                                     c3_cancel_r;
  logic                                     c3_port_op;
  logic                                     hit_read_ok;
  logic                                     dec_take_valid;
  logic       [BANK_LINE_W-1:0]             dec_take_line;
  logic                                     c4_take_valid_r;
  logic       [BANK_LINE_W-1:0]             c4_take_line_r;
  logic                                     c3_mshr_walk_r;
  logic                                     c3_mshr_upgrade_r;
  logic       [ NUM_WAYS-1:0]               c3_mask_r;
  logic       [NUM_PARTS-1:0][NUM_WAYS-1:0] mask_last_r;
  logic                                     mask_chg_r;
  logic                                     mask_moved;
  logic                                     vic_read_ok;
  logic                                     c3_seq_a_r;
  logic                                     c3_leq_a_r;
  logic                                     c3_seq_b_r;
  logic                                     c3_leq_b_r;
  wdata_t                                   c3_wdata_r;
  logic                                     a_tag;
  tag_row_t                                 row;
  logic       [ NUM_WAYS-1:0]               hit_b;
  logic       [ NUM_WAYS-1:0]               hit;
  logic                                     hit_any;
  logic       [    WAY_W-1:0]               hit_way;
  logic                                     own_a_mshr;
  logic                                     own_b_mshr;
  logic                                     own_mshr;
  logic       [   MSHR_W-1:0]               own_mshr_idx;
  logic                                     mshr_upgrade;
  logic                                     own_a_wbb;
  logic                                     own_b_wbb;
  logic                                     own_wbb;
  logic       [    WBB_W-1:0]               own_wbb_idx;
  logic                                     mshr_stale;
  logic                                     mshr_free;
  logic                                     wbb_stale;
  logic                                     wbb_free;
  logic       [ NUM_WAYS-1:0]               rsv;
  logic       [ NUM_WAYS-1:0]               row_valid;
  logic       [ NUM_WAYS-1:0]               eligible;
  logic                                     vic_found;
  logic       [    WAY_W-1:0]               vic_way;
  logic       [ NUM_WAYS-1:0]               vic_way_en;
  tag_entry_t                               vic_entry;
  logic       [ NUM_WAYS-1:0]               c3_eligible_r;
  logic       [ NUM_WAYS-1:0]               c3_row_valid_r;
  logic       [ NUM_WAYS-1:0]               vic_eligible;
  logic       [    WAY_W-1:0]               read_way;
  logic       [ NUM_WAYS-1:0]               vic_valid;
  logic                                     a_rmw;
  logic                                     b_rmw;
  logic                                     rmw_pending;
  tag_entry_t                               fill_entry;

  // Decision
  logic                                     dec_tag_we;
  logic       [    WAY_W-1:0]               dec_tag_way;
  tag_entry_t                               dec_tag_entry;
  logic                                     dec_data_en;
  logic                                     dec_data_we;
  logic       [    WAY_W-1:0]               dec_data_way;
  logic                                     dec_rmw;
  logic                                     dec_cmd_valid;
  mshr_cmd_t                                dec_cmd;
  logic                                     dec_vict_valid;
  vict_t                                    dec_vict;
  logic                                     dec_res_valid;
  bank_res_t                                dec_res;
  logic                                     dec_touch;
  logic       [    WAY_W-1:0]               dec_touch_way;

  // Tag write, commands and victims in flight (C4, C5)
  logic                                     c4_slot_r;
  logic                                     c4_tag_we_r;
  logic       [    SET_W-1:0]               c4_set_r;
  tag_row_t                                 c4_row_r;
  logic       [    WAY_W-1:0]               c4_tag_way_r;
  tag_entry_t                               c4_tag_entry_r;
  logic                                     c4_rmw_r;
  logic       [    WAY_W-1:0]               c4_data_way_r;
  logic                                     c4_cmd_valid_r;
  mshr_cmd_t                                c4_cmd_r;
  logic                                     dec_alloc;
  logic                                     dec_rsv_alloc;
  logic                                     c4_alloc_r;
  logic                                     c4_rsv_alloc_r;
  logic                                     c4_upgrade_alloc_r;
  logic                                     c4_walk_cmd_r;
  logic                                     c4_walk_vict_r;
  logic       [    WAY_W-1:0]               c4_rsv_way_r;
  logic       [ NUM_WAYS-1:0]               c4_rsv_way_en_r;
  logic       [ NUM_WAYS-1:0]               c4_array_rsv_way_en_r;
  logic       [ NUM_WAYS-1:0]               c4_tag_way_en_r;
  logic       [ NUM_WAYS-1:0]               c4_array_tag_way_en_r;
  logic       [ NUM_WAYS-1:0]               c5_rsv_way_en_r;
  logic       [   MSHR_W-1:0]               c4_own_idx_r;
  logic       [   MSHR_W-1:0]               c4_stale_idx_r;
  logic       [    WBB_W-1:0]               c4_own_vict_idx_r;
  logic       [    WBB_W-1:0]               c4_stale_vict_idx_r;
  logic                                     c4_vict_valid_r;
  vict_t                                    c4_vict_r;
  logic                                     c5_rmw_r;
  logic       [    WAY_W-1:0]               c5_data_way_r;
  logic       [    SET_W-1:0]               c5_set_r;
  logic                                     c5_cmd_valid_r;
  logic                                     c5_alloc_r;
  logic                                     c5_upgrade_r;
  logic       [   MSHR_W-1:0]               c5_cmd_idx_r;
  logic                                     c5_vict_valid_r;
  logic       [    WBB_W-1:0]               c5_vict_idx_r;
  logic                                     c6_rmw_r;
  logic                                     c4_fill_r;
  logic                                     c5_fill_r;
  logic                                     fill_ahead;

  // Grants of free MSHRs to claimants
  logic                                     c4_res_valid_r;
  res_kind_e                                c4_res_kind_r;
  wait_e                                    c4_wait_kind_r;
  logic                                     c4_granted_r;
  logic                                     c5_alloc_any_r;
  logic                                     park_any;
  logic                                     grant_kept;
  logic                                     grant_used;
  logic                                     grant_repark;
  logic       [  MSHR_CNT_W:0]              mshr_claimed;
  logic       [  MSHR_CNT_W:0]              mshr_free_soon;
  logic                                     c4_fill_done_r;
  logic                                     c5_fill_done_r;
  logic                                     grant_nxt;
  logic       [  MSHR_CNT_W-1:0]            granted_nxt;
  logic       [  MSHR_CNT_W-1:0]            granted_r;
  logic                                     c2_granted;
  logic       [  MSHR_CNT_W-1:0]            grant_travel_r;
  logic       [  MSHR_CNT_W-1:0]            grant_travel_nxt;
  logic                                     grant_r;
  logic       [       GAP_W-1:0]            grant_gap_r;
  logic       [      HOLD_W-1:0]            grant_hold_r;
  logic       [PARK_HISTORY-1:0]            park_hist_r;
  logic                                     mshr_claim_r;
  logic                                     mshr_held;

  // A port read cancelled in its C2 changes no state from C2 on and returns
  // no result: it is decided as no op at all
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r  <= 1'b0;
      c3_cancel_r <= 1'b0;
    end else begin
      c3_valid_r  <= i_c2_valid;
      c3_cancel_r <= i_c2_valid && (i_c2_op.kind == OP_PORT) && i_c2_cancel;
    end
  end

  assign c3_port_op = c3_valid_r && (c3_op_r.kind == OP_PORT) && !c3_cancel_r;

  // Stage registers, with same-set and same-line flags against the two ops ahead
  always_ff @(posedge i_clk) begin
    c3_op_r <= i_c2_op;
    c3_mask_r <= i_c2_mask;
    c3_row_r <= i_c2_row_b;
    c3_hit_r <= i_c2_hit_b;
    c3_hit_way_r <= c2_hit_way_b;
    c3_own_b_r <= i_c2_seq_b && |(i_c2_hit & c4_tag_way_en_r);
    c3_mshr_hit_r <= i_cam.hit;
    c3_mshr_idx_r <= i_cam.idx;
    c3_merge_blocked_r <= i_cam.full ||
                          (i_cam.spec_full[i_c2_op.port] && i_cam.has_data && !i_cam.go);
    c3_rsv_r <= i_rsv_ways;
    c3_wbb_r <= i_wbb_cam;
    c3_snp_wbb_r <= i_c2_valid && (i_c2_op.kind == OP_SNOOP) && i_wbb_cam.hit &&
                    !i_wbb_cam.presented && (i_wbb_cam.kind inside {VICT_DIRTY_EVICT, VICT_CLEAN_EVICT});
    c3_bias_r <= i_bias;
    c3_hold_r <= i_c2_hold;
    c3_mshr_walk_r <= i_cam.walk;
    c3_mshr_upgrade_r <= i_cam.upgrade;
    c3_seq_a_r <= i_c2_seq_a;
    c3_leq_a_r <= i_c2_leq_a;
    c3_seq_b_r <= i_c2_seq_b;
    c3_leq_b_r <= i_c2_leq_b;
    c3_wdata_r <= i_c2_wdata;
    c3_eligible_r <= i_c2_eligible;
    c3_row_valid_r <= i_c2_row_valid;
  end

  assign o_c3_valid  = c3_valid_r;
  assign o_c3_op     = c3_op_r;
  assign o_c3_wdata  = c3_wdata_r;

  // ---------------------------------------------------------------------------
  // C3: bypass of the ops ahead
  // ---------------------------------------------------------------------------

  // Apply the tag writes of the ops in C4 (a) and C5 (b), older first. Each
  // writer changes one way, and a non-invalid entry it writes always holds its
  // own line, so a same-line flag from C2 gives the hit. The op now in C5 was
  // the op in C4 when this one was in C2, so its write comes applied from
  // there in the row, the hits and the hit way.
  assign a_tag = c4_tag_we_r && c3_seq_a_r;

  always_comb begin
    c2_hit_way_b = i_c2_hit_way;
    if (c4_tag_we_r && i_c2_seq_b && |(i_c2_hit_b & c4_tag_way_en_r)) begin
      c2_hit_way_b = c4_tag_way_r;
    end
  end

  always_comb begin
    row   = c3_row_r;
    hit_b = c3_hit_r;
    hit   = hit_b;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (a_tag && c4_tag_way_en_r[w]) begin
        row[w] = c4_tag_entry_r;
        hit[w] = c3_leq_a_r && (c4_tag_entry_r.state != LINE_I);
      end
    end
  end

  assign hit_any = |hit;

  always_comb begin
    hit_way = c3_hit_way_r;
    if (a_tag && |(hit & c4_tag_way_en_r)) begin
      hit_way = c4_tag_way_r;
    end
  end

  // Own MSHR commands not yet in the lookup
  assign own_a_mshr = c4_cmd_valid_r && c3_leq_a_r;
  assign own_b_mshr = c5_cmd_valid_r && c3_leq_b_r;
  assign own_mshr = own_a_mshr || own_b_mshr;
  assign own_mshr_idx = own_a_mshr ? c4_own_idx_r : c5_cmd_idx_r;

  // An S upgrade of this line, own allocations in C4 and C5 included
  assign mshr_upgrade = (own_a_mshr && c4_upgrade_alloc_r) || (own_b_mshr && c5_upgrade_r) ||
                        (c3_mshr_hit_r && c3_mshr_upgrade_r);

  // Own victims not yet in the buffer lookup: this line sat in the victim way
  assign own_a_wbb = c4_vict_valid_r && c3_seq_a_r && |(hit_b & c4_tag_way_en_r);
  assign own_b_wbb = c5_vict_valid_r && c3_own_b_r;
  assign own_wbb = own_a_wbb || own_b_wbb;
  assign own_wbb_idx = own_a_wbb ? c4_own_vict_idx_r : c5_vict_idx_r;

  // A fill of this line in C4 or C5 completes the MSHR that the lookup found.
  // If a snoop has since taken the line, the request must not merge into it.
  assign fill_ahead = (c4_fill_r && c3_leq_a_r) || (c5_fill_r && c3_leq_b_r);

  // Free entries; the C4 op's allocation may not have left the free index yet
  assign mshr_stale = c4_alloc_r && (c4_stale_idx_r == i_mshr_free_idx);
  assign mshr_free = i_mshr_free_avail && !mshr_stale;
  assign wbb_stale = c4_vict_valid_r && (c4_stale_vict_idx_r == i_wbb_free_idx);
  assign wbb_free = i_wbb_free_avail && !wbb_stale;

  // Reserved ways, own in-flight allocations included. A walker miss that is
  // not an upgrade reserves no way.
  always_comb begin
    rsv = c3_rsv_r;
    if (c4_rsv_alloc_r && c3_seq_a_r) begin
      rsv = rsv | c4_rsv_way_en_r;
    end
    if (c5_alloc_r && c3_seq_b_r) begin
      rsv = rsv | c5_rsv_way_en_r;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      row_valid[w] = row[w].state != LINE_I;
    end
  end

  // The mask was taken at issue. A commit that has changed it since replays
  // the miss, so every victim is chosen under the live mask.
  assign mask_moved = (i_way_mask != mask_last_r) || mask_chg_r;
  assign eligible   = c3_mask_r & ~rsv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_last_r <= '0;
      mask_chg_r  <= 1'b1;
    end else begin
      mask_last_r <= i_way_mask;
      mask_chg_r  <= i_way_mask != mask_last_r;
    end
  end

  // Set walk: the way was picked in C2 with the op in C5 applied. The op in
  // C4 is applied here to that way alone, so that traffic in the set can
  // never stop the walk from acting on it.
  assign walk_way_a  = a_tag && |(c4_tag_way_en_r & i_read_way_en);
  assign walk_rsv_a  = c4_rsv_alloc_r && c3_seq_a_r && |(c4_rsv_way_en_r & i_read_way_en);
  assign walk_acts_a = c4_line_match_r &&
                       walk_acts(c4_tag_entry_r.state, c4_tag_entry_r.device, i_walk_op);
  assign walk_still  = i_walk_found && !walk_rsv_a && (!walk_way_a || walk_acts_a);

  // Ways of the set left for the walk, with the op in C4 applied to them all.
  // The first op of a set takes this as the snapshot.
  always_comb begin
    walk_left = i_walk_sel;
    if (c4_rsv_alloc_r && c3_seq_a_r) begin
      walk_left = walk_left & ~c4_rsv_way_en_r;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (a_tag && c4_tag_way_en_r[w]) begin
        walk_left[w] = walk_acts_a && i_walk_snap[w];
      end
    end
  end

  // Walker quota, counting the walker's own commands not yet seen by the units
  assign walk_mshr_ok = i_walk_mshr_avail && !c4_walk_cmd_r && !c5_walk_alloc_r;
  assign walk_wbb_ok  = i_walk_wbb_avail && !c4_walk_vict_r && !c5_walk_vict_r;

  // A set walk op that found no writeback entry for its way keeps the next
  // one that is free within the quota: port victims wait for it with a retry
  // until the op has taken it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_walk_phase != PHASE_WALK)) begin
      wbb_wait_r <= 1'b0;
    end else if (c3_valid_r && (c3_op_r.kind == OP_WALK) && !c3_op_r.flush && i_walk_set) begin
      wbb_wait_r <= dec_walk_wbb_miss;
    end
  end

  assign wbb_kept   = wbb_wait_r && walk_wbb_ok;
  assign o_wbb_wait = wbb_wait_r;

  // Grant free MSHRs to the parked claimants, one at a time. A grant is counted
  // until the op that carries it is decided, whatever the decision, unless the
  // op is retried at once. MSHRs allocated in C4 and C5 are not in the idle count
  // yet. The claimant reports need GRANT_GAP cycles to drop a woken claimant.
  assign park_any = c4_res_valid_r && (c4_res_kind_r == RES_PARK) &&
                    (c4_wait_kind_r == WAIT_MSHR_ANY);
  assign grant_kept = c4_res_valid_r && (c4_res_kind_r == RES_PARK) && (c4_wait_kind_r == WAIT_NOW);
  assign grant_used = c4_granted_r && !grant_kept;
  assign grant_repark = c4_granted_r && park_any;
  assign mshr_claimed = (MSHR_CNT_W + 1)'(granted_r) + (MSHR_CNT_W + 1)'(c4_alloc_r)
                        + (MSHR_CNT_W + 1)'(c5_alloc_any_r);

  // Grant ahead on a fill done in C4 or C5: its MSHR frees in C4 and reaches the
  // idle count in C6, long before a claimant woken now can reach C3. An MSHR whose
  // deliveries are not done yet frees later, and a claimant that finds no MSHR
  // parks again and stays the oldest.
  assign mshr_free_soon = (MSHR_CNT_W + 1)'(i_mshr_free_count) + (MSHR_CNT_W + 1)'(c4_fill_done_r)
                          + (MSHR_CNT_W + 1)'(c5_fill_done_r);

  // A claimant that found no MSHR parks again, and its report takes five cycles
  // from its C4. Grants wait for it, because it is still the oldest.
  assign grant_nxt = i_mshr_claimant && (mshr_free_soon > mshr_claimed)
                     && (grant_gap_r == '0) && (grant_hold_r == '0) && !grant_repark
                     && (grant_travel_nxt == '0);
  assign granted_nxt = granted_r + MSHR_CNT_W'(grant_nxt) - MSHR_CNT_W'(grant_used);

  // Give the next grant only once the last one has reached C2, so that granted
  // claimants reach the decision in the order of their grants. A claimant retried
  // at once is on its way again.
  assign c2_granted = i_c2_valid && (i_c2_op.kind == OP_PORT) && i_c2_op.granted;
  assign grant_travel_nxt = grant_travel_r - MSHR_CNT_W'(c2_granted)
                            + MSHR_CNT_W'(c4_granted_r && grant_kept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_res_valid_r <= 1'b0;
      c4_granted_r   <= 1'b0;
      c5_alloc_any_r <= 1'b0;
      c4_fill_done_r <= 1'b0;
      c5_fill_done_r <= 1'b0;
      granted_r      <= '0;
      grant_travel_r <= '0;
      grant_r        <= 1'b0;
      grant_gap_r    <= '0;
      grant_hold_r   <= '0;
    end else begin
      c4_res_valid_r <= dec_res_valid;
      c4_granted_r   <= c3_port_op && c3_op_r.granted;
      c5_alloc_any_r <= c4_alloc_r;
      c4_fill_done_r <= o_fill_done;
      c5_fill_done_r <= c4_fill_done_r;
      granted_r      <= granted_nxt;
      grant_travel_r <= grant_travel_nxt + MSHR_CNT_W'(grant_nxt);
      grant_r        <= grant_nxt;
      if (grant_nxt) begin
        grant_gap_r <= GAP_W'(GRANT_GAP - 1);
      end else if (grant_gap_r != '0) begin
        grant_gap_r <= grant_gap_r - 1'b1;
      end
      if (grant_repark) begin
        grant_hold_r <= HOLD_W'(REPARK_HOLD);
      end else if (grant_hold_r != '0) begin
        grant_hold_r <= grant_hold_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c4_res_kind_r  <= dec_res.kind;
    c4_wait_kind_r <= dec_res.wait_kind;
  end

  assign o_wake_mshr_grant = grant_r;

  // A port op without a grant leaves a free MSHR to the claimants. The ports'
  // flag shows a park of this bank five cycles after its C3: the slot table
  // takes it in C6, the port registers its flag from the table, and the flag is
  // registered here. Parks of the last five cycles therefore count from this
  // bank's own results, and grants on their way from the bank's own count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_hist_r  <= '0;
      mshr_claim_r <= 1'b0;
    end else begin
      park_hist_r  <= {park_hist_r[PARK_HISTORY-2:0], park_any};
      mshr_claim_r <= i_mshr_waiting || park_any || (|park_hist_r) || (granted_nxt != '0);
    end
  end

  assign mshr_held = (mshr_claim_r || park_any) && !c3_op_r.granted;

  // Victim inputs from C2, where the op now in C5 was applied as the op in C4.
  // Only the op in C4 is applied here.
  always_comb begin
    vic_eligible = c3_eligible_r;
    if (c4_rsv_alloc_r && c3_seq_a_r) begin
      vic_eligible = vic_eligible & ~c4_rsv_way_en_r;
    end
    vic_valid = c3_row_valid_r;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (a_tag && c4_tag_way_en_r[w]) begin
        vic_valid[w] = c4_tag_entry_r.state != LINE_I;
      end
    end
  end

  rdc_tag_bank_victim u_victim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_set          (c3_op_r.line[SET_W-1:0]),
      .i_next_set     (i_c2_op.line[SET_W-1:0]),
      .i_same_set     (c3_seq_a_r),
      .i_next_same_set(i_c2_seq_b),
      .i_eligible     (vic_eligible),
      .i_valid        (vic_valid),
      .o_found        (vic_found),
      .o_way          (vic_way),
      .o_way_en       (vic_way_en),
      .o_next_way_en  (o_c2_vic_way_en),
      .i_next_eligible(i_c2_eligible),
      .i_next_valid   (i_c2_row_valid),
      .o_next_way     (o_c2_vic_way),
      .i_touch        (dec_touch),
      .i_touch_way    (dec_touch_way)
  );

  // Select the victim entry by the one-hot way
  always_comb begin
    vic_entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      vic_entry = vic_entry | (row[w] & {$bits(tag_entry_t) {vic_way_en[w]}});
    end
  end

  // Pending RMW writes of the ops in C4 and C5
  assign a_rmw = c4_rmw_r && c3_seq_a_r;
  assign b_rmw = c5_rmw_r && c3_seq_b_r;
  assign rmw_pending = (a_rmw && (c4_data_way_r == hit_way)) ||
                       (b_rmw && (c5_data_way_r == hit_way));

  assign fill_entry = '{
          pad: '0,
          device: c3_op_r.device,
          state: c3_op_r.state,
          tag: c3_op_r.line[BANK_LINE_W-1:SET_W]
      };

  // The way read in C3 must be the one the decision uses
  assign vic_read_ok = |(vic_way_en & i_read_way_en);
  assign hit_read_ok = |(hit & i_read_way_en);

  always_comb begin
    read_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (i_read_way_en[w]) begin
        read_way = read_way | WAY_W'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // C3: decide
  // ---------------------------------------------------------------------------

  rdc_tag_bank_decide u_decide (
      .i_port_op      (c3_port_op),
      .i_fill_op      (c3_valid_r && (c3_op_r.kind == OP_FILL)),
      .i_snp_op       (c3_valid_r && (c3_op_r.kind == OP_SNOOP)),
      .i_walk_op      (c3_valid_r && (c3_op_r.kind == OP_WALK)),
      .i_flush        (c3_op_r.flush),
      .i_line         (c3_op_r.line),
      .i_port         (c3_op_r.port),
      .i_slot         (c3_op_r.slot),
      .i_write        (c3_op_r.write),
      .i_strb         (c3_wdata_r.strb),
      .i_snp          (c3_op_r.snp),
      .i_tracker      (c3_op_r.tracker),
      .i_fill_way     (c3_op_r.way),
      .i_fill_entry   (fill_entry),
      .i_fill_tag_only(c3_op_r.tag_only),
      .i_row          (row),
      .i_hit          (hit_any),
      .i_hit_way      (hit_way),
      .i_rmw_pending  (rmw_pending),
      .i_direct_write (i_direct_write),
      .i_vic_read_ok  (vic_read_ok),
      .i_hit_read_ok  (hit_read_ok),
      .i_mask_moved   (mask_moved),
      .i_hit_eligible (vic_eligible[hit_way]),
      .i_mshr_hit     (c3_mshr_hit_r),
      .i_mshr_idx     (c3_mshr_idx_r),
      .i_merge_blocked(c3_merge_blocked_r),
      .i_own_mshr     (own_mshr),
      .i_own_mshr_idx (own_mshr_idx),
      .i_wbb          (c3_wbb_r),
      .i_own_wbb      (own_wbb),
      .i_own_wbb_idx  (own_wbb_idx),
      .i_bias         (c3_bias_r),
      .i_hold         (c3_hold_r),
      .i_mshr_walk    (c3_mshr_walk_r),
      .i_fill_ahead   (fill_ahead),
      .i_mshr_upgrade (mshr_upgrade),
      .i_walk_set     (i_walk_set),
      .i_walk_kind    (i_walk_op),
      .i_walk_still   (walk_still),
      .i_walk_way     (i_walk_way),
      .i_walk_snooped (i_walk_snooped),
      .i_walk_mshr_ok (walk_mshr_ok),
      .i_walk_wbb_ok  (walk_wbb_ok),
      .i_mshr_free    (mshr_free),
      .i_mshr_held    (mshr_held),
      .i_mshr_stale   (mshr_stale),
      .i_mshr_free_idx(i_mshr_free_idx),
      .i_wbb_free     (wbb_free),
      .i_wbb_kept     (wbb_kept),
      .i_wbb_stale    (wbb_stale),
      .i_wbb_free_idx (i_wbb_free_idx),
      .i_vic_found    (vic_found),
      .i_vic_way      (vic_way),
      .i_vic_entry    (vic_entry),
      .o_res_valid    (dec_res_valid),
      .o_res          (dec_res),
      .o_tag_we       (dec_tag_we),
      .o_tag_way      (dec_tag_way),
      .o_tag_entry    (dec_tag_entry),
      .o_data_en      (dec_data_en),
      .o_data_we      (dec_data_we),
      .o_data_way     (dec_data_way),
      .o_rmw          (dec_rmw),
      .o_cmd_valid    (dec_cmd_valid),
      .o_cmd          (dec_cmd),
      .o_vict_valid   (dec_vict_valid),
      .o_vict         (dec_vict),
      .o_vict_data    (o_vict_data),
      .o_snp_res_valid(o_snp_res_valid),
      .o_snp_res      (o_snp_res),
      .o_snp_wbb_data (o_snp_wbb_data),
      .o_wbb_snp_valid(dec_wbb_snp_valid),
      .o_wbb_snp_idx  (o_wbb_snp_idx),
      .o_touch        (dec_touch),
      .o_touch_way    (dec_touch_way),
      .o_fill_done    (o_fill_done),
      .o_walk_advance (dec_walk_advance),
      .o_walk_wbb_miss(dec_walk_wbb_miss),
      .o_flush_req    (o_flush_req),
      .o_take_valid   (dec_take_valid),
      .o_take_line    (dec_take_line),
      .o_evt          (o_evt)
  );

  assign o_wbb_snp_op = c3_op_r.snp;

  // Snoop action on the writeback buffer, the decide stage's own choice taken
  // apart so that the port sees only a few gates after registers: the entry
  // was checked in C2, and only the tag write and victim of the op in C4 are
  // left. A line sits in at most one way.
  assign hit_left = |(c3_hit_r & ~c4_tag_way_en_r);
  assign o_wbb_snp_valid = c3_snp_wbb_r && c3_valid_r &&
                           (a_tag ? !hit_left && !(c3_leq_a_r && c4_tag_valid_r) : !(|c3_hit_r)) &&
                           !(c4_vict_valid_r && c3_seq_a_r && |(c3_hit_r & c4_tag_way_en_r)) &&
                           !(c5_vict_valid_r && c3_own_b_r);
  assign o_res_valid  = dec_res_valid;
  assign o_res        = dec_res;
  assign o_data_en    = dec_data_en;
  assign o_data_we    = dec_data_we;
  assign o_data_way   = dec_data_way;

  // Reads of a line whose RMW write is still pending take the merged line
  assign o_data_rd    = dec_data_en && !dec_data_we;
  assign o_byp_c5     = a_rmw && (c4_data_way_r == read_way);
  assign o_byp_c6     = b_rmw && (c5_data_way_r == read_way);

  // ---------------------------------------------------------------------------
  // C4 and C5: tag writes, commands and victims in flight
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_slot_r       <= 1'b0;
      c4_tag_we_r     <= 1'b0;
      c4_rmw_r        <= 1'b0;
      c4_cmd_valid_r  <= 1'b0;
      c4_vict_valid_r <= 1'b0;
      c4_walk_r       <= 1'b0;
      c4_fill_r       <= 1'b0;
      c4_take_valid_r <= 1'b0;
    end else begin
      c4_take_valid_r <= dec_take_valid;
      c4_slot_r       <= dec_tag_we || dec_rmw;
      c4_tag_we_r     <= dec_tag_we;
      c4_rmw_r        <= dec_rmw;
      c4_cmd_valid_r  <= dec_cmd_valid;
      c4_vict_valid_r <= dec_vict_valid;
      c4_walk_r       <= c3_valid_r && (c3_op_r.kind == OP_WALK);
      c4_fill_r       <= c3_valid_r && (c3_op_r.kind == OP_FILL);
    end
  end

  // Decode the command for its users in C3 before it is registered, and keep
  // a copy of its way and index per user, so that no command bit drives the
  // whole decide cone
  assign dec_alloc = dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC);
  assign dec_rsv_alloc = dec_alloc && (!dec_cmd.walk || dec_cmd.upgrade);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_alloc_r         <= 1'b0;
      c4_rsv_alloc_r     <= 1'b0;
      c4_upgrade_alloc_r <= 1'b0;
      c4_walk_cmd_r      <= 1'b0;
      c4_walk_vict_r     <= 1'b0;
    end else begin
      c4_alloc_r         <= dec_alloc;
      c4_rsv_alloc_r     <= dec_rsv_alloc;
      c4_upgrade_alloc_r <= dec_alloc && dec_cmd.upgrade;
      c4_walk_cmd_r      <= dec_cmd_valid && dec_cmd.walk;
      c4_walk_vict_r     <= dec_vict_valid && dec_vict.walk;
    end
  end

  always_ff @(posedge i_clk) begin
    c4_rsv_way_r          <= dec_cmd.way;
    c4_rsv_way_en_r       <= NUM_WAYS'(1) << dec_cmd.way;
    c4_array_rsv_way_en_r <= NUM_WAYS'(1) << dec_cmd.way;
    c4_tag_way_en_r       <= NUM_WAYS'(1) << dec_tag_way;
    c4_array_tag_way_en_r <= NUM_WAYS'(1) << dec_tag_way;
    c4_own_idx_r          <= dec_cmd.idx;
    c4_stale_idx_r        <= dec_cmd.idx;
    c4_own_vict_idx_r     <= dec_vict.idx;
    c4_stale_vict_idx_r   <= dec_vict.idx;
  end

  always_ff @(posedge i_clk) begin
    c4_set_r          <= c3_op_r.line[SET_W-1:0];
    c4_row_r          <= row;
    c4_tag_way_r      <= dec_tag_way;
    c4_tag_entry_r    <= dec_tag_entry;
    c4_tag_valid_r    <= dec_tag_entry.state != LINE_I;
    c4_data_way_r     <= dec_data_way;
    c4_cmd_r          <= dec_cmd;
    c4_vict_r         <= dec_vict;
    c4_walk_advance_r <= dec_walk_advance;
    c4_walk_sel_r     <= walk_left;
    c4_walk_rest_r    <= walk_left & ~i_read_way_en;
    c4_line_match_r   <= i_line_match;
    c4_take_line_r    <= dec_take_line;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c5_rmw_r        <= 1'b0;
      c5_cmd_valid_r  <= 1'b0;
      c5_alloc_r      <= 1'b0;
      c5_upgrade_r    <= 1'b0;
      c5_vict_valid_r <= 1'b0;
      c5_walk_alloc_r <= 1'b0;
      c5_walk_vict_r  <= 1'b0;
      c6_rmw_r        <= 1'b0;
      c5_fill_r       <= 1'b0;
    end else begin
      c5_rmw_r <= c4_rmw_r;
      c5_cmd_valid_r <= c4_cmd_valid_r;
      c5_alloc_r <= c4_rsv_alloc_r;
      c5_upgrade_r <= c4_upgrade_alloc_r;
      c5_walk_alloc_r <= c4_walk_cmd_r;
      c5_walk_vict_r <= c4_walk_vict_r;
      c5_vict_valid_r <= c4_vict_valid_r;
      c6_rmw_r <= c5_rmw_r;
      c5_fill_r <= c4_fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c5_data_way_r   <= c4_data_way_r;
    c5_set_r        <= c4_set_r;
    c5_cmd_idx_r    <= c4_own_idx_r;
    c5_rsv_way_en_r <= c4_rsv_way_en_r;
    c5_vict_idx_r   <= c4_vict_r.idx;
  end

  assign o_c4_slot         = c4_slot_r;
  assign o_c4_tag_we       = c4_tag_we_r;
  assign o_c4_set          = c4_set_r;
  assign o_c4_row          = c4_row_r;
  assign o_c4_tag_way_en   = c4_array_tag_way_en_r;
  assign o_c4_tag_entry    = c4_tag_entry_r;
  assign o_c4_rmw          = c4_rmw_r;
  assign o_c4_data_way     = c4_data_way_r;
  assign o_c4_cmd_valid    = c4_cmd_valid_r;
  assign o_c4_cmd          = c4_cmd_r;
  assign o_c4_rsv_alloc    = c4_rsv_alloc_r;
  assign o_c4_rsv_way_en   = c4_array_rsv_way_en_r;
  assign o_c4_vict_valid   = c4_vict_valid_r;
  assign o_c4_vict         = c4_vict_r;
  assign o_c4_walk         = c4_walk_r;
  assign o_c4_walk_advance = c4_walk_advance_r;
  assign o_c4_walk_sel     = c4_walk_sel_r;
  assign o_c4_walk_rest    = c4_walk_rest_r;
  assign o_c4_line_match   = c4_line_match_r;
  assign o_c4_take_valid   = c4_take_valid_r;
  assign o_c4_take_line    = c4_take_line_r;
  assign o_c5_rmw          = c5_rmw_r;
  assign o_c5_set          = c5_set_r;
  assign o_c5_data_way     = c5_data_way_r;
  assign o_c5_vict_idx     = c5_vict_idx_r;
  assign o_c6_rmw          = c6_rmw_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Allocation uses free, unreserved resources
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC) |-> i_mshr_free_avail);
  // The victim inputs taken from C2 are those of the row and reservations here
  a_vic_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r |-> (vic_eligible == eligible) && (vic_valid == row_valid));
  a_vic_way_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r |-> vic_way_en == (NUM_WAYS'(1) << vic_way));
  a_alloc_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC) && !dec_cmd.upgrade && !dec_cmd.walk |->
      eligible[dec_cmd.way]);
  a_vict_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_vict_valid |-> i_wbb_free_avail);
  a_merge_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_MERGE) |-> !dec_cmd.write);

  // A line sits in at most one way
  a_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c3_valid_r |-> $onehot0(hit));

  // Fill targets a reserved way
  a_fill_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_FILL) |-> c3_rsv_r[c3_op_r.way]);

  // Ways in range left in the set after the bypass, compared afresh
  logic c3_walk_op;
  logic [NUM_WAYS-1:0] chk_left;

  assign c3_walk_op = c3_valid_r && (c3_op_r.kind == OP_WALK) && !c3_op_r.flush;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      chk_left[w] = walk_acts(row[w].state, row[w].device, i_walk_op) && !rsv[w] &&
          walk_match({row[w].tag, c3_op_r.line[SET_W-1:0], BANK}, i_walk_base, i_walk_mask);
    end
  end

  // No device-bias line of the region enters a set during a device-to-host
  // walk, so its set is done only when no line in range is left besides the
  // one taken
  a_walk_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && i_walk_set && (i_walk_op == WALK_TO_HOST) && dec_walk_advance &&
      ((walk_left & ~i_read_way_en) == '0) |->
      (chk_left & ~(dec_tag_we ? (NUM_WAYS'(1) << i_walk_way) : '0)) == '0);
  a_walk_way_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && i_walk_set |-> read_way == i_walk_way);
  a_walk_sel_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && i_walk_set && i_walk_found |-> |(i_walk_sel & i_read_way_en));
  a_walk_left_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && i_walk_set && i_walk_found |-> walk_left[i_walk_way] == walk_still);

  // The C4 op applied to the walked way gives exactly the fresh compare
  a_walk_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && i_walk_set && i_walk_found |-> walk_still == chk_left[i_walk_way]);

  // A set walk op acts on its way, or leaves it only for want of a writeback entry
  a_walk_acts_or_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && i_walk_set |-> dec_walk_advance != dec_walk_wbb_miss);

  // A kept entry goes to no port victim, and a port op that is no claimant
  // takes no MSHR while one waits
  a_wbb_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_port_op && wbb_kept |-> !(dec_vict_valid && !dec_vict.walk));
  a_mshr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_port_op && mshr_held |-> !(dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC)));

  // A grant is never lost: a granted op is never cancelled, the counts stay
  // within the MSHRs, and with no grant on its way to C2 a free MSHR that is
  // neither granted nor allocating goes to a reported claimant within
  // GRANT_BOUND cycles: a grant gap, and a hold after a claimant parked again
  localparam int GRANT_BOUND = GRANT_GAP + REPARK_HOLD + 2;
  int grant_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || grant_nxt || (grant_travel_nxt != '0) ||
        !(i_mshr_claimant && (mshr_free_soon > mshr_claimed))) begin
      grant_wait <= 0;
    end else begin
      grant_wait <= grant_wait + 1;
    end
  end

  a_grant_not_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_PORT) && c3_op_r.granted |-> !c3_cancel_r);
  a_grant_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (granted_r <= MSHR_CNT_W'(MSHRS)) && (grant_travel_r <= granted_r)
      && !(grant_used && (granted_r == '0)) && !(c2_granted && (grant_travel_r == '0)));
  a_grant_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_wait < GRANT_BOUND);

  // Walker resources stay within the quota, own commands in flight included
  a_walk_mshr_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && dec_cmd.walk |-> i_walk_mshr_avail && !(c4_cmd_valid_r && c4_cmd_r.walk) &&
      !c5_walk_alloc_r);

  // The decoded copies follow the command and victim in C4
  a_c4_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c4_alloc_r == (c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC))) &&
      (c4_rsv_alloc_r == (c4_alloc_r && (!c4_cmd_r.walk || c4_cmd_r.upgrade))) &&
      (c4_upgrade_alloc_r == (c4_alloc_r && c4_cmd_r.upgrade)) &&
      (c4_walk_cmd_r == (c4_cmd_valid_r && c4_cmd_r.walk)) &&
      (c4_walk_vict_r == (c4_vict_valid_r && c4_vict_r.walk)) &&
      (c4_rsv_way_r == c4_cmd_r.way) && (c4_rsv_way_en_r == (NUM_WAYS'(1) << c4_cmd_r.way)) &&
      (c4_tag_way_en_r == (NUM_WAYS'(1) << c4_tag_way_r)) && (c4_own_idx_r == c4_cmd_r.idx) &&
      (c4_own_vict_idx_r == c4_vict_r.idx));
  a_walk_wbb_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_vict_valid && dec_vict.walk |-> i_walk_wbb_avail && !(c4_vict_valid_r && c4_vict_r.walk) &&
      !c5_walk_vict_r);

  // Walker resources come from walk ops only, and port requests never merge into them
  a_walk_cmd_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid |-> dec_cmd.walk == c3_walk_op);
  a_walk_vict_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_vict_valid |-> dec_vict.walk == c3_walk_op);
  a_no_walk_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_MERGE) |-> !c3_mshr_walk_r);
  a_walk_snooped_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && !i_walk_set && i_walk_snooped |->
      !dec_tag_we && !dec_cmd_valid && !dec_vict_valid && !dec_walk_advance);
  a_walk_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c3_walk_op |-> !dec_res_valid);

  // Holds only in flipping regions, and host-to-device misses only in TO_DEVICE
  a_hold_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_res_valid && (dec_res.wait_kind == WAIT_HOLD) |->
      (c3_bias_r == BIAS_TO_HOST) || (c3_bias_r == BIAS_TO_DEVICE));
  a_hold_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_c2_valid && (i_c2_op.kind == OP_PORT) && (i_bias == BIAS_TO_DEVICE) &&
       (i_walk_phase == PHASE_WALK)) |=> !c3_hold_r);
  a_to_device_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC) && !dec_cmd.walk |->
      dec_cmd.to_device == (c3_bias_r == BIAS_TO_DEVICE));

  // A demand flush takes only a device-bias copy of its own line, with any free
  // writeback entry outside the walk quota, and returns nothing
  a_flush_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_WALK) && c3_op_r.flush && dec_tag_we |->
      hit_any && row[hit_way].device && (dec_tag_way == hit_way));
  a_flush_vict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_WALK) && c3_op_r.flush && dec_vict_valid |->
      !dec_vict.walk && (dec_vict.kind == VICT_DM_WRITE) && wbb_free);
  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_WALK) && c3_op_r.flush |-> !dec_cmd_valid && !dec_res_valid);

  // A flush request only from a port op in a device-to-host region that found
  // a device-bias copy
  a_flush_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush_req |-> c3_port_op && (c3_bias_r == BIAS_TO_HOST) && hit_any && row[hit_way].device);

  // A request replaces only a clean device-bias copy, in its own way, and
  // sends nothing for it
  a_own_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_port_op && (c3_bias_r == BIAS_TO_HOST) && hit_any && row[hit_way].device &&
      dec_cmd_valid |-> (row[hit_way].state != LINE_M) && (dec_cmd.op == MCMD_ALLOC) &&
      (dec_cmd.way == hit_way) && dec_tag_we && (dec_tag_way == hit_way) && !dec_vict_valid);

  // Only a port read is cancelled, and a cancelled op changes nothing
  a_cancel_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_c2_cancel |-> i_c2_valid && (i_c2_op.kind == OP_PORT) && !i_c2_op.write);
  a_cancel_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && c3_cancel_r |-> !dec_res_valid && !dec_tag_we && !dec_cmd_valid &&
      !dec_vict_valid && !dec_rmw && !dec_touch && !dec_data_en && !o_flush_req &&
      !dec_take_valid && (o_evt == '0));

  // The snoop action on the writeback buffer is the decide stage's
  a_wbb_snp_fast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wbb_snp_valid == dec_wbb_snp_valid);

  // A tag-only fill leaves the data array alone
  a_tag_only_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_FILL) && c3_op_r.tag_only |-> !dec_data_en);
`endif

endmodule

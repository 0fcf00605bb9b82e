// MSHR lookups of one miss tracker slice: tag pipeline CAM, snoop check and operation match

module rdc_mshr_lookup
  import rdc_pkg::*;
  import rdc_mshr_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // MSHR state
    input ctl_t  [MSHRS-1:0]                i_ctl,
    input info_t [MSHRS-1:0]                i_info,
    input logic  [MSHRS-1:0]                i_active,
    input logic  [MSHRS-1:0]                i_has_data,
    input logic  [MSHRS-1:0]                i_epoch_go,
    input logic  [MSHRS-1:0]                i_list_full,
    input logic  [MSHRS-1:0][NUM_PORTS-1:0] i_spec_full,

    // Tag pipeline lookup
    input  logic      [BANK_LINE_W-1:0] i_cam_line,
    output mshr_cam_t                   o_cam,
    output logic      [      MSHRS-1:0] o_way_held,

    // Allocation and frees of this cycle
    input logic                   i_alloc_valid,
    input logic [     MSHR_W-1:0] i_alloc_idx,
    input logic [BANK_LINE_W-1:0] i_alloc_line,
    input logic                   i_alloc_walk,
    input logic                   i_alloc_upgrade,
    input logic [      MSHRS-1:0] i_free_now,
    input logic [      MSHRS-1:0] i_settled,
    input logic                   i_fill_done_valid,
    input logic [     MSHR_W-1:0] i_fill_done_idx,
    input logic                   i_free_avail_nxt,

    // Snoop check; the line comes one cycle ahead of the check
    input  logic                       i_snp_chk_valid,
    input  logic     [BANK_LINE_W-1:0] i_snp_chk_line,
    input  snp_op_e                    i_snp_chk_op,
    output snp_chk_t                   o_snp_chk,

    // GO of this cycle and CleanEvict progress
    input logic     [MSHRS-1:0] i_go_ok,
    input go_kind_e             i_go_kind,
    input logic                 i_go_retry,
    input logic     [MSHRS-1:0] i_ev_shown,
    input logic                 i_ev_take,
    input logic     [MSHRS-1:0] i_ev_waiting,
    input logic                 i_ev_done,

    // Snoop effects on every MSHR
    output logic [MSHRS-1:0] o_snp_poison,
    output logic [MSHRS-1:0] o_snp_unupgrade,
    output logic [MSHRS-1:0] o_snp_cancel_ev,
    output logic [MSHRS-1:0] o_snp_drop_ev,

    // Ownership operation
    input  logic                   i_snap,
    input  logic [LINE_ADDR_W-1:0] i_op_base,
    input  logic [LINE_ADDR_W-1:0] i_op_mask,
    input  logic [            2:0] i_walk_quota,
    output logic                   o_walk_avail,
    output logic                   o_snap_busy,
    output logic                   o_match_busy
);

  logic     [      MSHRS-1:0]             cam_match;
  logic     [      MSHRS-1:0]             way_held_r;
  logic     [      MSHRS-1:0]             line_match_r;
  logic     [      MSHRS-1:0]             snp_match;
  logic     [     MSHR_W-1:0]             snp_idx;
  logic                                   snp_inv;
  logic                                   snp_cur;

  // Snoop class of every MSHR
  logic     [      MSHRS-1:0]             k_quiet;
  logic     [      MSHRS-1:0]             k_out;
  logic     [      MSHRS-1:0]             k_out_upg;
  logic     [      MSHRS-1:0]             k_fill;
  logic     [      MSHRS-1:0]             k_owed;
  logic     [      MSHRS-1:0]             k_evict;
  logic     [      MSHRS-1:0]             k_upg;

  // Class of the snooped MSHR
  logic                                   s_quiet;
  logic                                   s_out;
  logic                                   s_out_upg;
  logic                                   s_fill;
  logic                                   s_owed;
  logic                                   s_evict;
  logic                                   s_upg;
  logic                                   s_ev_wait;
  logic                                   s_ev_shown;

  // Operation match and snapshot marks
  logic     [      MSHRS-1:0]             valid;
  logic     [      MSHRS-1:0]             stay;
  logic     [      MSHRS-1:0]             alloc_sel;
  logic     [      MSHRS-1:0]             op_match;
  logic                                   alloc_match;
  logic                                   snap_r;
  logic     [LINE_ADDR_W-1:0]             op_base_r;
  logic     [LINE_ADDR_W-1:0]             op_mask_r;
  logic     [      MSHRS-1:0]             mark_r;
  logic     [      MSHRS-1:0]             mark_nxt;
  logic                                   snap_busy_r;
  logic                                   match_busy_r;

  // Walker slots: each valid walker miss holds one, which frees with its MSHR
  logic     [   WALK_MAX-1:0]             slot_valid_r;
  logic     [   WALK_MAX-1:0][MSHR_W-1:0] slot_idx_r;
  logic     [   WALK_MAX-1:0]             slot_keep;
  logic     [   WALK_MAX-1:0]             slot_take;
  logic     [   WALK_MAX-1:0]             slot_valid_nxt;
  logic     [ WALK_CNT_W-1:0]             walk_count;
  logic     [ WALK_CNT_W-1:0]             walk_count_nxt;
  logic     [ WALK_CNT_W-1:0]             walk_quota;
  logic                                   walk_avail_r;

  // Tag pipeline lookup
  always_comb begin
    o_cam = '0;
    for (int i = 0; i < MSHRS; i++) begin
      cam_match[i] = i_active[i] && i_info[i].line == i_cam_line;
      if (cam_match[i]) begin
        o_cam.hit       = 1'b1;
        o_cam.idx       = o_cam.idx | MSHR_W'(i);
        o_cam.write     = o_cam.write | i_info[i].write;
        o_cam.upgrade   = o_cam.upgrade | i_ctl[i].upgrade;
        o_cam.has_data  = o_cam.has_data | i_has_data[i];
        o_cam.go        = o_cam.go | i_epoch_go[i];
        o_cam.poisoned  = o_cam.poisoned | i_ctl[i].poisoned;
        o_cam.full      = o_cam.full | i_list_full[i];
        o_cam.device    = o_cam.device | i_info[i].device;
        o_cam.spec_full = o_cam.spec_full | i_spec_full[i];
      end
      if (cam_match[i]) begin
        o_cam.walk = o_cam.walk | i_info[i].walk;
      end
    end
  end

  // Drive the held ways from a register. An allocation shows in the next cycle, and an MSHR that
  // frees now drops its way at once, because it can be offered in the next cycle. Every other end
  // of a hold shows a cycle late, which only keeps the way reserved longer. A walker miss that is
  // not an upgrade installs nothing, so it holds no way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_held_r <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        way_held_r[i] <= (i_alloc_valid && i_alloc_idx == MSHR_W'(i)
                          && !(i_alloc_walk && !i_alloc_upgrade))
                      || (i_active[i] && !(i_info[i].walk && !i_ctl[i].upgrade)
                          && !i_free_now[i]);
      end
    end
  end

  assign o_way_held = way_held_r;

  // Compare the snoop line a cycle ahead, including an MSHR allocated now
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MSHRS; i++) begin
      if (i_alloc_valid && i_alloc_idx == MSHR_W'(i)) begin
        line_match_r[i] <= i_alloc_line == i_snp_chk_line;
      end else begin
        line_match_r[i] <= i_info[i].line == i_snp_chk_line;
      end
    end
  end

  // Classify every MSHR for a snoop of its line, after any GO of this cycle. The classes come
  // from registers, so that only the select, the snoop op and the CleanEvict take and done follow
  // the line match.
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic waiting;
      logic outstanding;
      logic go_seen;
      logic ev_owed;
      logic before_go;
      waiting = i_ctl[i].phase == PH_WAIT && !i_info[i].device;
      outstanding = waiting && !i_ctl[i].go_in && !i_go_ok[i];
      go_seen = (waiting && (i_ctl[i].go_in || (i_go_ok[i] && !i_go_retry)))
             || (i_ctl[i].phase == PH_FILL && !i_info[i].device);
      // A poisoned GO-E or GO-M owes a CleanEvict unless a snoop already took the line
      ev_owed = !i_ctl[i].ev_drop && (i_ctl[i].go_in ? i_ctl[i].go_kind : i_go_kind) != GO_S;
      before_go = !i_info[i].device && !outstanding && !go_seen;

      k_quiet[i]   = i_ctl[i].poisoned && (outstanding || (go_seen && !ev_owed));
      k_out[i]     = outstanding && !i_ctl[i].poisoned && !i_ctl[i].upgrade;
      k_out_upg[i] = outstanding && !i_ctl[i].poisoned && i_ctl[i].upgrade;
      k_fill[i]    = go_seen && !i_ctl[i].poisoned;
      k_owed[i]    = go_seen && i_ctl[i].poisoned && ev_owed;
      k_evict[i]   = before_go && i_ctl[i].phase == PH_EVICT;
      k_upg[i]     = before_go && i_ctl[i].phase != PH_EVICT && i_ctl[i].upgrade;
    end
  end

  // Select the snooped MSHR and its class
  always_comb begin
    snp_match = line_match_r & i_active;
    snp_idx   = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (snp_match[i]) begin
        snp_idx = snp_idx | MSHR_W'(i);
      end
    end
    s_quiet    = |(snp_match & k_quiet);
    s_out      = |(snp_match & k_out);
    s_out_upg  = |(snp_match & k_out_upg);
    s_fill     = |(snp_match & k_fill);
    s_owed     = |(snp_match & k_owed);
    s_evict    = |(snp_match & k_evict);
    s_upg      = |(snp_match & k_upg);
    s_ev_wait  = |(snp_match & k_evict & i_ev_waiting);
    s_ev_shown = |(snp_match & k_evict & i_ev_shown);
  end

  // Snoop check
  always_comb begin
    logic ev_held;
    logic ev_unsent;
    snp_inv   = i_snp_chk_op == SNP_INV;
    snp_cur   = i_snp_chk_op == SNP_CUR;
    // A CleanEvict taken by the host holds RspI until the host has accepted it
    ev_held   = (s_ev_wait && !i_ev_done) || (s_ev_shown && i_ev_take);
    ev_unsent = !s_ev_wait && !(s_ev_shown && i_ev_take);

    o_snp_chk.idx = snp_idx;
    if (s_evict && ev_held) begin
      o_snp_chk.action = SCHK_WAIT_EVICT;
    end else if ((s_out_upg || s_upg) && snp_inv) begin
      // A request not yet sent drops its S copy here, so that later checks stop answering RspS
      o_snp_chk.action = SCHK_INV_TAGS;
    end else if (s_fill) begin
      o_snp_chk.action = SCHK_WAIT_FILL;
    end else if (s_quiet || s_out || s_out_upg || s_owed || s_evict) begin
      o_snp_chk.action = SCHK_ANSWERED;
    end else begin
      o_snp_chk.action = SCHK_LOOKUP;
    end
    // The owed CleanEvict answers like a clean E writeback entry
    if (!snp_inv && (s_out_upg || s_owed || (s_evict && ev_unsent))) begin
      o_snp_chk.rsp = RSP_S;
    end else begin
      o_snp_chk.rsp = RSP_I;
    end
  end

  // Apply the snoop to its MSHR
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic hit;
      hit = i_snp_chk_valid && snp_match[i];
      o_snp_poison[i]    = hit && snp_inv && (k_out[i] || k_out_upg[i]);
      o_snp_unupgrade[i] = hit && snp_inv && (k_out_upg[i] || k_upg[i]);
      o_snp_drop_ev[i]   = hit && !snp_cur && k_owed[i];
      o_snp_cancel_ev[i] = hit && !snp_cur && k_evict[i] && !i_ev_waiting[i]
                        && !(i_ev_shown[i] && i_ev_take);
    end
  end

  // Register the operation before the compares. It changes only at a commit, and its snapshot
  // window moves a cycle later as a whole.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r    <= 1'b0;
      op_base_r <= '0;
      op_mask_r <= '0;
    end else begin
      snap_r    <= i_snap;
      op_base_r <= i_op_base;
      op_mask_r <= i_op_mask;
    end
  end

  // Compare every MSHR line, and the one allocated now, with the operation's base and mask
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      valid[i]     = i_ctl[i].phase != PH_IDLE;
      stay[i]      = valid[i] && !i_free_now[i];
      alloc_sel[i] = i_alloc_valid && i_alloc_idx == MSHR_W'(i);
      op_match[i]  = walk_match({i_info[i].line, BANK}, op_base_r, op_mask_r);
    end
    alloc_match = walk_match({i_alloc_line, BANK}, op_base_r, op_mask_r);
  end

  // Mark the matching MSHRs while the snapshot is open; a mark clears when its MSHR frees
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      mark_nxt[i] = (stay[i] && (mark_r[i] || (snap_r && op_match[i])))
                 || (alloc_sel[i] && snap_r && alloc_match);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r       <= '0;
      snap_busy_r  <= 1'b0;
      match_busy_r <= 1'b0;
    end else begin
      mark_r       <= mark_nxt;
      snap_busy_r  <= |mark_nxt;
      match_busy_r <= (|(stay & op_match)) || (i_alloc_valid && alloc_match);
    end
  end

  assign o_snap_busy  = snap_busy_r;
  assign o_match_busy = match_busy_r;

  // Walker slots: a new walker miss takes the first slot not held after this cycle's frees
  always_comb begin
    slot_take = '0;
    // Form the free of a slot's MSHR from its index register, so that the fill done index meets
    // only a compare. No request merges into a walker miss.
    for (int k = 0; k < WALK_MAX; k++) begin
      slot_keep[k] = slot_valid_r[k] && !(i_settled[slot_idx_r[k]]
                                          && (i_ctl[slot_idx_r[k]].phase == PH_DONE
                                              || (i_fill_done_valid
                                                  && i_fill_done_idx == slot_idx_r[k])));
    end
    for (int k = WALK_MAX - 1; k >= 0; k--) begin
      if (!slot_keep[k]) begin
        slot_take = '0;
        slot_take[k] = i_alloc_valid && i_alloc_walk;
      end
    end
    slot_valid_nxt = slot_keep | slot_take;
    walk_count     = '0;
    walk_count_nxt = '0;
    for (int k = 0; k < WALK_MAX; k++) begin
      walk_count     = walk_count + WALK_CNT_W'(slot_valid_r[k]);
      walk_count_nxt = walk_count_nxt + WALK_CNT_W'(slot_valid_nxt[k]);
    end
    walk_quota = walk_limit(i_walk_quota);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_idx_r   <= '0;
      walk_avail_r <= 1'b0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      for (int k = 0; k < WALK_MAX; k++) begin
        if (slot_take[k]) begin
          slot_idx_r[k] <= i_alloc_idx;
        end
      end
      walk_avail_r <= i_free_avail_nxt && (walk_count_nxt < walk_quota);
    end
  end

  assign o_walk_avail = walk_avail_r;

`ifndef SYNTHESIS
  a_one_line_cam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_match));

  // A held way never shows its end early
  for (genvar i = 0; i < MSHRS; i++) begin : g_held
    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[i] && !(i_info[i].walk && !i_ctl[i].upgrade) |-> way_held_r[i]);
  end

  a_one_line_snp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_chk_valid |-> $onehot0(snp_match));

  // Walker quota: never more walker misses than the quota, and a slot for every new one; the quota
  // only changes at a commit, which is refused while an operation runs
  a_walk_within_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_count <= walk_quota);
  a_walk_alloc_under_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_alloc_walk |-> walk_count < walk_quota && (|slot_take));
  a_walk_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && i_alloc_walk |-> $past(
      walk_avail_r
  ));

  // A slot frees exactly with its MSHR
  for (genvar k = 0; k < WALK_MAX; k++) begin : g_slot_free
    a_walk_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_keep[k] == (slot_valid_r[k] && !i_free_now[slot_idx_r[k]]));
  end

  // Every valid walker miss holds exactly one slot
  for (genvar i = 0; i < MSHRS; i++) begin : g_walk_slot
    logic [WALK_MAX-1:0] held;
    for (genvar k = 0; k < WALK_MAX; k++) begin : g_slot
      assign held[k] = slot_valid_r[k] && slot_idx_r[k] == MSHR_W'(i);
    end
    a_walk_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        held
    ) && ((|held) == (valid[i] && i_info[i].walk)));
  end

  // Marks only on valid MSHRs, and only set while the snapshot is open
  a_mark_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mark_r & ~valid) == '0);
  a_mark_in_snap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !snap_r |-> (mark_nxt & ~mark_r) == '0);
`endif

endmodule

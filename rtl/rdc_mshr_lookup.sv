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
    input logic     [MSHRS-1:0] i_ev_presented,
    input logic     [MSHRS-1:0] i_ev_accepted,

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
  logic     [      MSHRS-1:0]             line_match_r;
  logic     [      MSHRS-1:0]             snp_match;
  logic                                   snp_hit;
  logic     [     MSHR_W-1:0]             snp_idx;

  // Fields of the snooped MSHR
  phase_e                                 s_phase;
  logic                                   s_device;
  logic                                   s_poisoned;
  logic                                   s_upgrade;
  logic                                   s_go_in;
  go_kind_e                               s_go_kind;
  logic                                   s_ev_drop;
  logic                                   s_go_now;
  logic                                   s_ev_presented;
  logic                                   s_ev_accepted;

  // Snoop outcome before the valid
  logic                                   poison;
  logic                                   unupgrade;
  logic                                   cancel_ev;
  logic                                   drop_ev;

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

  // A walker miss that is not an upgrade installs nothing, so it holds no way
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      o_way_held[i] = i_active[i] && !(i_info[i].walk && !i_ctl[i].upgrade);
    end
  end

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

  // Select the snooped MSHR
  always_comb begin
    snp_match      = line_match_r & i_active;
    snp_hit        = |snp_match;
    snp_idx        = '0;
    s_phase        = PH_IDLE;
    s_device       = 1'b0;
    s_poisoned     = 1'b0;
    s_upgrade      = 1'b0;
    s_go_in        = 1'b0;
    s_go_kind      = GO_S;
    s_ev_drop      = 1'b0;
    s_go_now       = |(snp_match & i_go_ok);
    s_ev_presented = |(snp_match & i_ev_presented);
    s_ev_accepted  = |(snp_match & i_ev_accepted);
    for (int i = 0; i < MSHRS; i++) begin
      if (snp_match[i]) begin
        snp_idx    = snp_idx | MSHR_W'(i);
        s_phase    = phase_e'(s_phase | i_ctl[i].phase);
        s_device   = s_device | i_info[i].device;
        s_poisoned = s_poisoned | i_ctl[i].poisoned;
        s_upgrade  = s_upgrade | i_ctl[i].upgrade;
        s_go_in    = s_go_in | i_ctl[i].go_in;
        s_go_kind  = go_kind_e'(s_go_kind | i_ctl[i].go_kind);
        s_ev_drop  = s_ev_drop | i_ctl[i].ev_drop;
      end
    end
  end

  // Snoop check, after any GO of this cycle
  always_comb begin
    logic outstanding;
    logic go_seen;
    logic ev_owed;
    outstanding = s_phase == PH_WAIT && !s_go_in && !s_go_now;
    go_seen = (s_phase == PH_WAIT && (s_go_in || (s_go_now && i_go_kind != GO_RETRY)))
           || s_phase == PH_FILL;
    // A poisoned GO-E or GO-M owes a CleanEvict unless a snoop already took the line
    ev_owed = !s_ev_drop && (s_go_in ? s_go_kind : i_go_kind) != GO_S;

    o_snp_chk.action = SCHK_LOOKUP;
    o_snp_chk.rsp = RSP_I;
    o_snp_chk.idx = snp_idx;
    poison = 1'b0;
    unupgrade = 1'b0;
    cancel_ev = 1'b0;
    drop_ev = 1'b0;
    if (!snp_hit || s_device) begin
      o_snp_chk.action = SCHK_LOOKUP;
    end else if (outstanding) begin
      o_snp_chk.action = SCHK_ANSWERED;
      if (s_poisoned) begin
        o_snp_chk.rsp = RSP_I;
      end else if (i_snp_chk_op == SNP_INV) begin
        poison = 1'b1;
        if (s_upgrade) begin
          o_snp_chk.action = SCHK_INV_TAGS;
          unupgrade = 1'b1;
        end
      end else if (s_upgrade) begin
        o_snp_chk.rsp = RSP_S;
      end
    end else if (go_seen && !s_poisoned) begin
      o_snp_chk.action = SCHK_WAIT_FILL;
    end else if (go_seen) begin
      // The owed CleanEvict answers like a clean E writeback entry
      o_snp_chk.action = SCHK_ANSWERED;
      if (ev_owed && i_snp_chk_op != SNP_INV) begin
        o_snp_chk.rsp = RSP_S;
      end
      drop_ev = ev_owed && i_snp_chk_op != SNP_CUR;
    end else if (s_phase == PH_EVICT && s_ev_presented && !s_ev_accepted) begin
      // Hold RspI until the host has accepted the CleanEvict
      o_snp_chk.action = SCHK_WAIT_EVICT;
    end else if (s_phase == PH_EVICT) begin
      o_snp_chk.action = SCHK_ANSWERED;
      if (!s_ev_presented && i_snp_chk_op != SNP_INV) begin
        o_snp_chk.rsp = RSP_S;
      end
      cancel_ev = !s_ev_presented && i_snp_chk_op != SNP_CUR;
    end else if (s_upgrade && i_snp_chk_op == SNP_INV) begin
      // Not yet sent: drop the S copy here so that later checks stop answering RspS
      o_snp_chk.action = SCHK_INV_TAGS;
      unupgrade = 1'b1;
    end
  end

  assign o_snp_poison    = (poison && i_snp_chk_valid) ? snp_match : '0;
  assign o_snp_unupgrade = (unupgrade && i_snp_chk_valid) ? snp_match : '0;
  assign o_snp_cancel_ev = (cancel_ev && i_snp_chk_valid) ? snp_match : '0;
  assign o_snp_drop_ev   = (drop_ev && i_snp_chk_valid) ? snp_match : '0;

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
      match_busy_r <= 1'b0;
    end else begin
      mark_r       <= mark_nxt;
      match_busy_r <= (|(stay & op_match)) || (i_alloc_valid && alloc_match);
    end
  end

  assign o_snap_busy  = |mark_r;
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

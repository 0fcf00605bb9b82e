// Writeback buffer of one bank

module rdc_wbb
  import rdc_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag pipeline lookup
    input  logic     [BANK_LINE_W-1:0] i_cam_line,
    output wbb_cam_t                   o_cam,
    output logic                       o_free_avail,
    output logic     [      WBB_W-1:0] o_free_idx,

    // Snoop operation entering the tag pipeline
    input logic i_snp_op_valid,
    input logic i_snp_op_ready,

    // Victims
    input logic               i_vict_valid,
    input vict_t              i_vict,
    input logic               i_vict_data_valid,
    input logic  [ WBB_W-1:0] i_vict_data_idx,
    input logic  [DATA_W-1:0] i_vict_data,

    // Snoop action on an entry
    input  logic                 i_snp_valid,
    input  logic    [ WBB_W-1:0] i_snp_idx,
    input  snp_op_e              i_snp_op,
    output logic    [DATA_W-1:0] o_snp_data,

    // Evict lane
    output logic                 o_ev_valid,
    output req_ev_t              o_ev,
    output logic    [DATA_W-1:0] o_ev_data,
    input  logic                 i_ev_take,
    input  logic                 i_ev_done,

    // Device-memory writes
    output logic                o_dm_wr_valid,
    output dm_wr_t              o_dm_wr,
    output logic   [DATA_W-1:0] o_dm_wr_data,
    input  logic                i_dm_wr_ready,
    input  logic                i_dm_b_valid,
    input  logic   [ WBB_W-1:0] i_dm_b_idx,
    input  logic                i_dm_b_err,

    // Wake events and errors
    output logic                   o_wake_wbb_any,
    output logic [       WBBS-1:0] o_wake_wbb,
    output logic                   o_dm_wr_err,
    output logic [LINE_ADDR_W-1:0] o_dm_wr_err_line,

    // Ownership walk; the buffer needs only the kind, base and mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_ctl_t       i_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [2:0] i_walk_quota,
    output logic            o_walk_avail,
    output logic            o_match_busy,
    output logic            o_walk_busy
);

  localparam int TRIES_W = $clog2(DM_WRITE_TRIES + 1);

  typedef enum logic [1:0] {
    ENTRY_FREE = 2'd0,
    ENTRY_HELD = 2'd1,
    ENTRY_SENT = 2'd2
  } entry_state_e;

  entry_state_e [       WBBS-1:0]                  state_r;
  entry_state_e [       WBBS-1:0]                  state_nxt;
  vict_kind_e   [       WBBS-1:0]                  kind_r;
  vict_kind_e   [       WBBS-1:0]                  kind_nxt;
  logic         [       WBBS-1:0]                  data_ok_r;
  logic         [       WBBS-1:0]                  data_ok_nxt;
  logic         [       WBBS-1:0][    TRIES_W-1:0] tries_r;
  logic         [       WBBS-1:0][    TRIES_W-1:0] tries_nxt;
  logic         [       WBBS-1:0][BANK_LINE_W-1:0] line_r;
  logic         [       WBBS-1:0]                  walk_r;
  logic         [       WBBS-1:0]                  walk_nxt;
  logic         [       WBBS-1:0][     DATA_W-1:0] data_r;

  // Age matrix: older_r[i][j] set when entry i was allocated before entry j
  logic         [       WBBS-1:0][       WBBS-1:0] older_r;

  logic         [       WBBS-1:0]                  guard_r;
  logic         [       WBBS-1:0]                  guard_nxt;
  logic                                            cam_snoop_r;
  logic                                            ev_offer_r;
  logic         [      WBB_W-1:0]                  ev_idx_r;
  logic                                            dm_offer_r;
  logic         [      WBB_W-1:0]                  dm_idx_r;
  logic         [      WBB_W-1:0]                  snp_idx_r;
  logic                                            free_avail_r;
  logic         [      WBB_W-1:0]                  free_idx_r;
  logic         [       WBBS-1:0]                  wake_r;
  logic                                            dm_wr_err_r;
  logic         [LINE_ADDR_W-1:0]                  dm_wr_err_line_r;

  logic         [       WBBS-1:0]                  is_evict;
  logic         [       WBBS-1:0]                  ev_ready;
  logic         [       WBBS-1:0]                  dm_ready;
  logic         [       WBBS-1:0]                  ev_sent;
  logic         [       WBBS-1:0]                  ev_oldest;
  logic         [       WBBS-1:0]                  dm_oldest;
  logic                                            ev_reload;
  logic                                            dm_reload;
  logic         [       WBBS-1:0]                  done_oldest;
  logic         [      WBB_W-1:0]                  ev_idx;
  logic         [      WBB_W-1:0]                  dm_idx;
  logic         [      WBB_W-1:0]                  done_idx;
  logic         [       WBBS-1:0]                  offered;
  logic         [       WBBS-1:0]                  dm_offered;
  logic         [       WBBS-1:0]                  snp_cancel;
  logic         [       WBBS-1:0]                  snp_clean;
  logic         [       WBBS-1:0]                  cam_hit;
  logic         [       WBBS-1:0]                  presented;
  logic         [       WBBS-1:0]                  freeing;
  logic         [       WBBS-1:0]                  free_vec;
  logic                                            dm_drop;

  // Operation drain and walker quota
  logic         [       WBBS-1:0]                  valid_nxt;
  logic         [       WBBS-1:0]                  match_nxt;
  logic         [ WALK_CNT_W-1:0]                  walk_count;
  logic         [ WALK_CNT_W-1:0]                  walk_count_nxt;
  logic         [ WALK_CNT_W-1:0]                  walk_quota;
  logic                                            walk_avail_r;
  logic                                            match_busy_r;
  logic                                            walk_busy_r;

  // Oldest set bit of a request vector
  function automatic logic [WBBS-1:0] oldest(input logic [WBBS-1:0] req,
                                             input logic [WBBS-1:0][WBBS-1:0] older);
    logic [WBBS-1:0] pick;
    for (int i = 0; i < WBBS; i++) begin
      pick[i] = req[i];
      for (int j = 0; j < WBBS; j++) begin
        if (req[j] && older[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic logic [WBB_W-1:0] encode(input logic [WBBS-1:0] onehot);
    logic [WBB_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < WBBS; i++) begin
      if (onehot[i]) begin
        idx = WBB_W'(i);
      end
    end
    return idx;
  endfunction

  always_comb begin
    dm_offered = '0;
    if (dm_offer_r) begin
      dm_offered[dm_idx_r] = 1'b1;
    end
  end

  // Entries ready for each lane
  always_comb begin
    for (int i = 0; i < WBBS; i++) begin
      is_evict[i] = (kind_r[i] == VICT_DIRTY_EVICT) || (kind_r[i] == VICT_CLEAN_EVICT);
      ev_ready[i] = (state_r[i] == ENTRY_HELD) && is_evict[i] && data_ok_r[i] && !guard_r[i];
      dm_ready[i] = (state_r[i] == ENTRY_HELD) && !is_evict[i] && data_ok_r[i];
      ev_sent[i]  = (state_r[i] == ENTRY_SENT) && is_evict[i];
    end
    ev_oldest   = oldest(ev_ready & ~offered & ~snp_cancel, older_r);
    dm_oldest   = oldest(dm_ready & ~dm_offered, older_r);
    done_oldest = oldest(ev_sent, older_r);
    done_idx    = encode(done_oldest);
  end

  // Evict lane: the offer comes from a register and stays until it is taken or cancelled. The
  // next offer is chosen in the cycle the current one leaves, leaving out both.
  assign ev_idx     = ev_idx_r;
  assign o_ev_valid = ev_offer_r;
  assign o_ev.op    = (kind_r[ev_idx] == VICT_CLEAN_EVICT) ? REQ_CLEAN_EVICT : REQ_DIRTY_EVICT;
  assign o_ev.line  = {line_r[ev_idx], BANK};
  assign o_ev_data  = data_r[ev_idx];
  assign ev_reload  = !ev_offer_r || i_ev_take || snp_cancel[ev_idx_r];

  always_comb begin
    offered = '0;
    if (ev_offer_r) begin
      offered[ev_idx_r] = 1'b1;
    end
  end

  // Device-memory lane, likewise
  assign dm_idx        = dm_idx_r;
  assign o_dm_wr_valid = dm_offer_r;
  assign dm_reload     = !dm_offer_r || i_dm_wr_ready;
  assign o_dm_wr.idx   = dm_idx;
  assign o_dm_wr.line  = {line_r[dm_idx], BANK};
  assign o_dm_wr_data  = data_r[dm_idx];
  assign dm_drop       = i_dm_b_err && (tries_r[i_dm_b_idx] == TRIES_W'(DM_WRITE_TRIES));

  // Snoop actions on an entry that is not yet presented
  always_comb begin
    snp_cancel = '0;
    snp_clean  = '0;
    if (i_snp_valid && is_evict[i_snp_idx]) begin
      if (i_snp_op == SNP_CUR) begin
        snp_clean[i_snp_idx] = (kind_r[i_snp_idx] == VICT_DIRTY_EVICT);
      end else begin
        snp_cancel[i_snp_idx] = 1'b1;
      end
    end
  end

  // Lookup, with this cycle's snoop action already applied
  always_comb begin
    for (int i = 0; i < WBBS; i++) begin
      cam_hit[i]   = (state_r[i] != ENTRY_FREE) && (line_r[i] == i_cam_line) && !snp_cancel[i];
      presented[i] = (state_r[i] == ENTRY_SENT) || !is_evict[i];
    end
    o_cam.hit       = |cam_hit;
    o_cam.idx       = encode(cam_hit);
    o_cam.presented = |(cam_hit & presented);
    o_cam.kind      = snp_clean[o_cam.idx] ? VICT_CLEAN_EVICT : kind_r[o_cam.idx];
  end

  // Hold a cancellable entry off the evict lane while a snoop that found it acts on it
  assign guard_nxt = cam_snoop_r ? (cam_hit & ~presented) : '0;

  // Entry updates
  always_comb begin
    state_nxt   = state_r;
    kind_nxt    = kind_r;
    data_ok_nxt = data_ok_r;
    tries_nxt   = tries_r;
    freeing     = snp_cancel;

    if (i_vict_data_valid) begin
      data_ok_nxt[i_vict_data_idx] = 1'b1;
    end

    for (int i = 0; i < WBBS; i++) begin
      if (snp_clean[i]) begin
        kind_nxt[i]    = VICT_CLEAN_EVICT;
        data_ok_nxt[i] = 1'b1;
      end
    end

    if (o_ev_valid && i_ev_take) begin
      state_nxt[ev_idx] = ENTRY_SENT;
    end
    if (i_ev_done) begin
      freeing[done_idx] = 1'b1;
    end

    if (o_dm_wr_valid && i_dm_wr_ready) begin
      state_nxt[dm_idx] = ENTRY_SENT;
    end
    if (i_dm_b_valid) begin
      if (!i_dm_b_err || dm_drop) begin
        freeing[i_dm_b_idx] = 1'b1;
      end else begin
        state_nxt[i_dm_b_idx] = ENTRY_HELD;
        tries_nxt[i_dm_b_idx] = tries_r[i_dm_b_idx] + 1'b1;
      end
    end

    for (int i = 0; i < WBBS; i++) begin
      if (freeing[i]) begin
        state_nxt[i] = ENTRY_FREE;
      end
    end

    if (i_vict_valid) begin
      state_nxt[i_vict.idx]   = ENTRY_HELD;
      kind_nxt[i_vict.idx]    = i_vict.kind;
      data_ok_nxt[i_vict.idx] = (i_vict.kind == VICT_CLEAN_EVICT);
      tries_nxt[i_vict.idx]   = '0;
    end

    for (int i = 0; i < WBBS; i++) begin
      free_vec[i] = (state_nxt[i] == ENTRY_FREE);
    end
  end

  // Walk-created entries and entries in the operation's range, as they stand after this
  // cycle. A device-to-host flip waits only for the device-memory writes of its region:
  // host evicts of lines brought in as host-bias during the flip are not its concern.
  always_comb begin
    walk_nxt = walk_r;
    if (i_vict_valid) begin
      walk_nxt[i_vict.idx] = i_vict.walk;
    end
    walk_count     = '0;
    walk_count_nxt = '0;
    for (int i = 0; i < WBBS; i++) begin
      logic [BANK_LINE_W-1:0] line;
      line = (i_vict_valid && i_vict.idx == WBB_W'(i)) ? i_vict.line : line_r[i];
      valid_nxt[i] = !free_vec[i];
      match_nxt[i] = valid_nxt[i] && walk_match({line, BANK}, i_walk.base, i_walk.mask) &&
                     ((i_walk.op != WALK_TO_HOST) || (kind_nxt[i] == VICT_DM_WRITE));
      walk_count = walk_count + WALK_CNT_W'(state_r[i] != ENTRY_FREE && walk_r[i]);
      walk_count_nxt = walk_count_nxt + WALK_CNT_W'(valid_nxt[i] && walk_nxt[i]);
    end
    walk_quota = walk_limit(i_walk_quota);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r       <= '0;
      walk_avail_r <= 1'b0;
      match_busy_r <= 1'b0;
      walk_busy_r  <= 1'b0;
    end else begin
      walk_r       <= walk_nxt;
      walk_avail_r <= (|free_vec) && (walk_count_nxt < walk_quota);
      match_busy_r <= |match_nxt;
      walk_busy_r  <= |(valid_nxt & walk_nxt);
    end
  end

  assign o_walk_avail = walk_avail_r;
  assign o_match_busy = match_busy_r;
  assign o_walk_busy  = walk_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= {WBBS{ENTRY_FREE}};
      kind_r       <= {WBBS{VICT_DIRTY_EVICT}};
      data_ok_r    <= '0;
      tries_r      <= '0;
      older_r      <= '0;
      guard_r      <= '0;
      cam_snoop_r  <= 1'b0;
      ev_offer_r   <= 1'b0;
      ev_idx_r     <= '0;
      dm_offer_r   <= 1'b0;
      dm_idx_r     <= '0;
      free_avail_r <= 1'b0;
      free_idx_r   <= '0;
      wake_r       <= '0;
    end else begin
      state_r     <= state_nxt;
      kind_r      <= kind_nxt;
      data_ok_r   <= data_ok_nxt;
      tries_r     <= tries_nxt;
      guard_r     <= guard_nxt;
      cam_snoop_r <= i_snp_op_valid && i_snp_op_ready;
      if (ev_reload) begin
        ev_offer_r <= |ev_oldest;
        ev_idx_r   <= encode(ev_oldest);
      end
      if (dm_reload) begin
        dm_offer_r <= |dm_oldest;
        dm_idx_r   <= encode(dm_oldest);
      end
      free_avail_r <= |free_vec;
      free_idx_r   <= encode(free_vec & (~free_vec + 1'b1));
      wake_r       <= freeing;
      if (i_vict_valid) begin
        for (int j = 0; j < WBBS; j++) begin
          older_r[j][i_vict.idx] <= (state_r[j] != ENTRY_FREE) && !freeing[j];
          older_r[i_vict.idx][j] <= 1'b0;
        end
      end
    end
  end

  // Lines and data
  always_ff @(posedge i_clk) begin
    if (i_vict_valid) begin
      line_r[i_vict.idx] <= i_vict.line;
    end
    if (i_vict_data_valid) begin
      data_r[i_vict_data_idx] <= i_vict_data;
    end
    if (i_snp_valid) begin
      snp_idx_r <= i_snp_idx;
    end
  end

  // Snoop data in the cycle after the action; a cancelled entry keeps its data until it is reused
  assign o_snp_data   = data_r[snp_idx_r];

  assign o_free_avail = free_avail_r;
  assign o_free_idx   = free_idx_r;

  // Wake events and write errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dm_wr_err_r <= 1'b0;
    end else begin
      dm_wr_err_r <= i_dm_b_valid && dm_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dm_b_valid && dm_drop) begin
      dm_wr_err_line_r <= {line_r[i_dm_b_idx], BANK};
    end
  end

  assign o_wake_wbb       = wake_r;
  assign o_wake_wbb_any   = |wake_r;
  assign o_dm_wr_err      = dm_wr_err_r;
  assign o_dm_wr_err_line = dm_wr_err_line_r;

`ifndef SYNTHESIS
  // Allocation only of a free entry; the tag bank's command arrives one
  // cycle after it saw the free index, which may have moved on since
  a_vict_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vict_valid |-> (state_r[i_vict.idx] == ENTRY_FREE));

  // Victim data for a dirty entry that is still held
  a_data_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vict_data_valid |-> (state_r[i_vict_data_idx] == ENTRY_HELD) && !data_ok_r[i_vict_data_idx]
                          && (kind_r[i_vict_data_idx] != VICT_CLEAN_EVICT));

  // Snoop actions only on an entry that could not have been presented
  a_snp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_valid |-> (state_r[i_snp_idx] == ENTRY_HELD) && !(i_ev_take && offered[i_snp_idx]));

  // Lane handshakes
  a_ev_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_take |-> o_ev_valid);
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_take && !i_snp_valid |=> o_ev_valid && $stable(
      o_ev
  ) && (ev_idx == $past(
      ev_idx
  )));
  a_ev_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_done |-> |ev_sent);
  a_dm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dm_wr_valid && !i_dm_wr_ready |=> o_dm_wr_valid && $stable(
      o_dm_wr
  ));
  a_dm_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dm_b_valid |-> (state_r[i_dm_b_idx] == ENTRY_SENT) && !is_evict[i_dm_b_idx]);

  // Entries are offered only with their data
  a_ev_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_valid |-> data_ok_r[ev_idx]);
  a_dm_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dm_wr_valid |-> data_ok_r[dm_idx]);

  // Walker entries stay within the quota, which only a commit changes, and a commit is refused
  // while an operation runs
  a_walk_within_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_count <= walk_quota);
  a_walk_vict_under_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vict_valid && i_vict.walk |-> walk_count < walk_quota);
  a_walk_vict_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vict_valid && i_vict.walk |-> $past(
      walk_avail_r
  ));

  // A device-memory write entry leaves only on its write response
  for (genvar i = 0; i < WBBS; i++) begin : g_dm_free
    a_dm_free_on_b :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[i] != ENTRY_FREE && kind_r[i] == VICT_DM_WRITE && state_nxt[i] == ENTRY_FREE
      |-> i_dm_b_valid && i_dm_b_idx == WBB_W'(i) && (!i_dm_b_err || dm_drop));
  end

  // A dropped write is reported
  a_dm_drop_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dm_b_valid && dm_drop |=> o_dm_wr_err);

  // A line sits in at most one entry
  for (genvar i = 0; i < WBBS; i++) begin : g_unique
    for (genvar j = i + 1; j < WBBS; j++) begin : g_pair
      a_line_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[i] != ENTRY_FREE) && (state_r[j] != ENTRY_FREE) |-> line_r[i] != line_r[j]);
    end
  end
`endif

endmodule

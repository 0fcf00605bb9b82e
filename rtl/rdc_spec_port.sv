// Speculation ID table of one port

module rdc_spec_port
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ID pool
    output logic                   o_id_avail,
    output logic   [SPEC_ID_W-1:0] o_id,
    input  logic                   i_alloc_valid,
    input  logic   [  GMSHR_W-1:0] i_alloc_mshr,
    input  epoch_t                 i_alloc_epoch,

    // Speculative R beat transferred
    input logic                 i_rbeat_valid,
    input logic [SPEC_ID_W-1:0] i_rbeat_id,

    // Attempt outcomes and epochs of every bank, one cycle late
    input logic   [NUM_BANKS-1:0]             i_commit_prev_valid,
    input logic   [NUM_BANKS-1:0][MSHR_W-1:0] i_commit_prev_idx,
    input logic   [NUM_BANKS-1:0]             i_squash_prev_valid,
    input logic   [NUM_BANKS-1:0][MSHR_W-1:0] i_squash_prev_idx,
    input epoch_t [NUM_BANKS-1:0][ MSHRS-1:0] i_epoch_prev,

    // Sideband event
    output logic                 o_spec_valid,
    output logic                 o_spec_squash,
    output logic [SPEC_ID_W-1:0] o_spec_id
);

  // Event arbiters: two kinds, each of groups of eight IDs
  localparam int KINDS = 2;
  localparam int KIND_SQUASH = 0;
  localparam int KIND_COMMIT = 1;
  localparam int GROUP_IDS = 8;
  localparam int GROUPS = SPEC_IDS / GROUP_IDS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int LOCAL_W = $clog2(GROUP_IDS);

  typedef enum logic [1:0] {
    ID_FREE     = 2'd0,
    ID_RECORDED = 2'd1,
    ID_COMMIT   = 2'd2,
    ID_SQUASH   = 2'd3
  } id_state_e;

  id_state_e [ SPEC_IDS-1:0]                state_r;
  id_state_e [ SPEC_IDS-1:0]                state_nxt;
  logic      [ SPEC_IDS-1:0]                rbeat_r;
  logic      [ SPEC_IDS-1:0]                rbeat_nxt;
  logic      [ SPEC_IDS-1:0][  GMSHR_W-1:0] mshr_r;

  logic                                     id_avail_r;
  logic                                     id_avail_nxt;
  logic      [SPEC_ID_W-1:0]                id_r;
  logic      [SPEC_ID_W-1:0]                id_nxt;
  logic      [ SPEC_IDS-1:0]                id_onehot_r;

  logic                                     spec_valid_r;
  logic                                     spec_squash_r;
  logic      [SPEC_ID_W-1:0]                spec_id_r;

  logic      [NUM_BANKS-1:0][  GMSHR_W-1:0] commit_mshr;
  logic      [NUM_BANKS-1:0][  GMSHR_W-1:0] squash_mshr;
  logic      [ SPEC_IDS-1:0]                free_r;
  logic      [ SPEC_IDS-1:0]                free_vec;
  logic      [ SPEC_IDS-1:0]                free_below;
  logic      [ SPEC_IDS-1:0]                pick_vec;
  logic      [ SPEC_IDS-1:0]                squash_ready;
  logic      [ SPEC_IDS-1:0]                commit_ready;
  logic      [ SPEC_IDS-1:0]                squash_ready_nxt;
  logic      [ SPEC_IDS-1:0]                commit_ready_nxt;
  logic      [ SPEC_IDS-1:0]                emit_vec;
  id_state_e [ SPEC_IDS-1:0]                state_cur;
  id_state_e [ SPEC_IDS-1:0]                state_upd;
  logic      [ SPEC_IDS-1:0]                rbeat_upd;
  logic      [ SPEC_IDS-1:0]                squash_grant;
  logic      [ SPEC_IDS-1:0]                commit_grant;
  logic      [SPEC_ID_W-1:0]                squash_grant_idx;
  logic      [SPEC_ID_W-1:0]                commit_grant_idx;
  logic                                     emit_squash;
  logic                                     emit_commit;
  logic                                     emit;
  logic      [SPEC_ID_W-1:0]                emit_id;
  logic      [    KINDS-1:0][ SPEC_IDS-1:0] kind_req;
  logic      [    KINDS-1:0]                kind_advance;
  logic      [    KINDS-1:0][ SPEC_IDS-1:0] kind_grant;
  logic      [    KINDS-1:0][SPEC_ID_W-1:0] kind_grant_idx;

  logic                                     rbeat_valid_r;
  logic      [SPEC_ID_W-1:0]                rbeat_id_r;
  logic                                     rec_valid_r;
  logic      [SPEC_ID_W-1:0]                rec_id_r;
  logic      [ SPEC_IDS-1:0]                rec_onehot_r;
  logic      [  GMSHR_W-1:0]                rec_mshr_r;
  epoch_t                                   rec_epoch_r;
  epoch_t                                   alloc_now;
  logic                                     alloc_squash;
  logic                                     alloc_commit;
  id_state_e                                alloc_state;

  // Sweep keys as global MSHR numbers
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      commit_mshr[b] = {BANK_W'(b), i_commit_prev_idx[b]};
      squash_mshr[b] = {BANK_W'(b), i_squash_prev_idx[b]};
    end
  end

  // Register the R beat before its decode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbeat_valid_r <= 1'b0;
    end else begin
      rbeat_valid_r <= i_rbeat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rbeat_id_r <= i_rbeat_id;
  end

  // Record a delivery one cycle late, against the epochs and sweeps of the
  // cycle in which it was taken, to keep the delivery arbiter out of the epoch
  // lookup. The result is the same as recording it at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      rec_id_r    <= id_r;
      rec_mshr_r  <= i_alloc_mshr;
      rec_epoch_r <= i_alloc_epoch;
    end
  end

  // Keep the record one-hot as well, to keep its decode out of the entry
  // update and the next pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_onehot_r <= '0;
    end else if (i_alloc_valid) begin
      rec_onehot_r <= id_onehot_r;
    end
  end

  // Resolve the new record against the epoch and the sweeps of its cycle
  assign alloc_now = i_epoch_prev[rec_mshr_r[GMSHR_W-1-:BANK_W]][rec_mshr_r[MSHR_W-1:0]];

  always_comb begin
    alloc_squash = (alloc_now.attempt != rec_epoch_r.attempt);
    alloc_commit = alloc_now.go && !rec_epoch_r.go;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_squash_prev_valid[b] && ({BANK_W'(b), i_squash_prev_idx[b]} == rec_mshr_r)) begin
        alloc_squash = 1'b1;
      end
      if (i_commit_prev_valid[b] && ({BANK_W'(b), i_commit_prev_idx[b]} == rec_mshr_r)) begin
        alloc_commit = 1'b1;
      end
    end
    if (alloc_squash) begin
      alloc_state = ID_SQUASH;
    end else if (alloc_commit) begin
      alloc_state = ID_COMMIT;
    end else begin
      alloc_state = ID_RECORDED;
    end
  end

  // Pick the next event: squashes ahead of commits
  // Each kind picks round-robin in two levels, a group of eight IDs and then
  // an ID in it, to keep the pick and the priority update short. Every
  // arbiter moves on only when it has a request, so the squash arbiters
  // advance at every squash and the commit arbiters whenever no squash goes
  // out. This keeps the emit decision off the mask enables.
  assign kind_req[KIND_SQUASH]     = squash_ready;
  assign kind_req[KIND_COMMIT]     = commit_ready;
  assign kind_advance[KIND_SQUASH] = 1'b1;
  assign kind_advance[KIND_COMMIT] = !emit_squash;

  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    logic [ GROUPS-1:0]                group_req;
    logic [ GROUPS-1:0]                group_grant;
    logic [GROUP_W-1:0]                group_idx;
    logic [ GROUPS-1:0][GROUP_IDS-1:0] local_grant;
    logic [ GROUPS-1:0][  LOCAL_W-1:0] local_idx;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign group_req[g] = |kind_req[k][g*GROUP_IDS+:GROUP_IDS];

      rdc_rr_arb #(
          .N(GROUP_IDS)
      ) u_id_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (kind_req[k][g*GROUP_IDS+:GROUP_IDS]),
          .i_advance  (kind_advance[k] && group_grant[g]),
          .o_grant    (local_grant[g]),
          .o_grant_idx(local_idx[g])
      );

      assign kind_grant[k][g*GROUP_IDS+:GROUP_IDS] = group_grant[g] ? local_grant[g] : '0;
    end

    rdc_rr_arb #(
        .N(GROUPS)
    ) u_group_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (group_req),
        .i_advance  (kind_advance[k]),
        .o_grant    (group_grant),
        .o_grant_idx(group_idx)
    );

    // Take the ID of the granted group
    always_comb begin
      kind_grant_idx[k] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_grant[g]) begin
          kind_grant_idx[k] = {group_idx, local_idx[g]};
        end
      end
    end
  end

  always_comb begin
    squash_grant     = kind_grant[KIND_SQUASH];
    squash_grant_idx = kind_grant_idx[KIND_SQUASH];
    commit_grant     = kind_grant[KIND_COMMIT];
    commit_grant_idx = kind_grant_idx[KIND_COMMIT];
  end

  assign emit_squash = |squash_ready;
  assign emit_commit = !emit_squash && (|commit_ready);
  assign emit        = emit_squash || emit_commit;
  assign emit_id     = emit_squash ? squash_grant_idx : commit_grant_idx;
  assign emit_vec    = emit_squash ? squash_grant : commit_grant;

  // Apply the outcomes of the cycle before, with the late record in place
  always_comb begin
    for (int i = 0; i < SPEC_IDS; i++) begin
      state_cur[i] = (rec_valid_r && rec_onehot_r[i]) ? alloc_state : state_r[i];
    end
    state_upd = state_cur;
    rbeat_upd = rbeat_r;
    for (int i = 0; i < SPEC_IDS; i++) begin
      if (state_cur[i] == ID_RECORDED) begin
        for (int b = NUM_BANKS - 1; b >= 0; b--) begin
          if (i_commit_prev_valid[b] && (commit_mshr[b] == mshr_r[i])) begin
            state_upd[i] = ID_COMMIT;
          end
        end
        for (int b = NUM_BANKS - 1; b >= 0; b--) begin
          if (i_squash_prev_valid[b] && (squash_mshr[b] == mshr_r[i])) begin
            state_upd[i] = ID_SQUASH;
          end
        end
      end
      if (rbeat_valid_r && (rbeat_id_r == SPEC_ID_W'(i))) begin
        rbeat_upd[i] = 1'b1;
      end
    end
  end

  // Free the emitted entry, and keep the ready vectors in registers
  always_comb begin
    for (int i = 0; i < SPEC_IDS; i++) begin
      state_nxt[i]        = emit_vec[i] ? ID_FREE : state_upd[i];
      rbeat_nxt[i]        = rbeat_upd[i] && !emit_vec[i];
      squash_ready_nxt[i] = rbeat_nxt[i] && (state_upd[i] == ID_SQUASH);
      commit_ready_nxt[i] = rbeat_nxt[i] && (state_upd[i] == ID_COMMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= {SPEC_IDS{ID_FREE}};
      free_r       <= '1;
      rbeat_r      <= '0;
      squash_ready <= '0;
      commit_ready <= '0;
    end else begin
      state_r <= state_nxt;
      for (int i = 0; i < SPEC_IDS; i++) begin
        free_r[i] <= (state_nxt[i] == ID_FREE);
      end
      rbeat_r      <= rbeat_nxt;
      squash_ready <= squash_ready_nxt;
      commit_ready <= commit_ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SPEC_IDS; i++) begin
      if (i_alloc_valid && id_onehot_r[i]) begin
        mshr_r[i] <= i_alloc_mshr;
      end
    end
  end

  // Offer the lowest free ID and hold it until it is taken. The next pick
  // leaves out the offered ID whenever one is offered, because it is only used
  // once that ID is taken, so the allocation only enables the register.
  always_comb begin
    for (int i = 0; i < SPEC_IDS; i++) begin
      free_vec[i] = free_r[i] && !(rec_valid_r && rec_onehot_r[i]) &&
          !(id_avail_r && id_onehot_r[i]);
    end

    // Find the lowest free ID in log2(SPEC_IDS) levels
    free_below = free_vec << 1;
    for (int shift = 1; shift < SPEC_IDS; shift = shift * 2) begin
      free_below = free_below | (free_below << shift);
    end
    pick_vec = free_vec & ~free_below;
    id_nxt   = '0;
    for (int i = 0; i < SPEC_IDS; i++) begin
      if (pick_vec[i]) begin
        id_nxt = id_nxt | SPEC_ID_W'(i);
      end
    end
    id_avail_nxt = |free_vec;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_avail_r  <= 1'b0;
      id_r        <= '0;
      id_onehot_r <= '0;
    end else if (i_alloc_valid || !id_avail_r) begin
      id_avail_r  <= id_avail_nxt;
      id_r        <= id_nxt;
      id_onehot_r <= pick_vec;
    end
  end

  assign o_id_avail = id_avail_r;
  assign o_id       = id_r;

  // Sideband register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_valid_r  <= 1'b0;
      spec_squash_r <= 1'b0;
      spec_id_r     <= '0;
    end else begin
      spec_valid_r  <= emit;
      spec_squash_r <= emit_squash;
      spec_id_r     <= emit_id;
    end
  end

  assign o_spec_valid  = spec_valid_r;
  assign o_spec_squash = spec_squash_r;
  assign o_spec_id     = spec_id_r;

`ifndef SYNTHESIS
  // Allocation only of an offered, free ID
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> id_avail_r && (state_r[id_r] == ID_FREE) && !(rec_valid_r && (rec_id_r == id_r)));

  // One-hot copies follow the IDs
  a_id_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    id_avail_r |-> id_onehot_r == (SPEC_IDS'(1) << id_r));
  a_rec_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid_r |-> rec_onehot_r == (SPEC_IDS'(1) << rec_id_r));

  // Offered ID stays until taken
  a_id_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    id_avail_r && !i_alloc_valid |=> id_avail_r && $stable(
      id_r
  ));

  // Deliveries are recorded before GO
  a_alloc_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !i_alloc_epoch.go);

  // One R beat per recorded ID
  a_rbeat_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rbeat_valid |-> ((state_r[i_rbeat_id] != ID_FREE) || (rec_valid_r && (rec_id_r == i_rbeat_id)))
                      && !rbeat_r[i_rbeat_id]);

  // Emitted IDs were resolved after their R beat, and free afterwards
  a_emit_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> rbeat_r[emit_id] && ((state_r[emit_id] == ID_SQUASH) || (state_r[emit_id] == ID_COMMIT)));
  a_emit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |=> (state_r[$past(
      emit_id
  )] == ID_FREE) && !rbeat_r[$past(
      emit_id
  )]);

  // Event taken from the granted ID
  a_emit_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> (emit_squash ? squash_grant[emit_id] : commit_grant[emit_id]));

  // Free flags and ready vectors follow the entries
  for (genvar i = 0; i < SPEC_IDS; i++) begin : g_ready_chk
    a_free_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[i] == (state_r[i] == ID_FREE));
    a_ready_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (squash_ready[i] == (rbeat_r[i] && (state_r[i] == ID_SQUASH)))
      && (commit_ready[i] == (rbeat_r[i] && (state_r[i] == ID_COMMIT))));
  end

  // Squashes ahead of commits
  a_squash_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit && !emit_squash |-> !(|squash_ready));
`endif

endmodule

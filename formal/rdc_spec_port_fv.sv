// Speculation ID properties of one port

module rdc_spec_port_fv
  import rdc_pkg::*;
#(
    parameter int LIVE_IDS = SPEC_IDS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_alloc_valid,
    input logic   [  GMSHR_W-1:0] i_alloc_mshr,
    input epoch_t                 i_alloc_epoch,
    input logic                   i_rbeat_valid,
    input logic   [SPEC_ID_W-1:0] i_rbeat_id,

    input logic   [NUM_BANKS-1:0]             i_commit_valid,
    input logic   [NUM_BANKS-1:0][MSHR_W-1:0] i_commit_idx,
    input logic   [NUM_BANKS-1:0]             i_squash_valid,
    input logic   [NUM_BANKS-1:0][MSHR_W-1:0] i_squash_idx,
    input epoch_t [NUM_BANKS-1:0][ MSHRS-1:0] i_epoch,

    // Watched ID, held for the whole run
    input logic [SPEC_ID_W-1:0] i_watch
);

  typedef enum logic [1:0] {
    OUT_NONE   = 2'd0,
    OUT_COMMIT = 2'd1,
    OUT_SQUASH = 2'd2
  } outcome_e;

  logic                                 id_avail;
  logic     [SPEC_ID_W-1:0]             id;
  logic                                 spec_valid;
  logic                                 spec_squash;
  logic     [SPEC_ID_W-1:0]             spec_id;

  logic     [NUM_BANKS-1:0]             commit_prev_valid_r;
  logic     [NUM_BANKS-1:0][MSHR_W-1:0] commit_prev_idx_r;
  logic     [NUM_BANKS-1:0]             squash_prev_valid_r;
  logic     [NUM_BANKS-1:0][MSHR_W-1:0] squash_prev_idx_r;
  epoch_t   [NUM_BANKS-1:0][ MSHRS-1:0] epoch_prev_r;

  logic                                 started_r = 1'b0;
  logic     [SPEC_ID_W-1:0]             watch_r;
  logic     [ SPEC_IDS-1:0]             busy_r;
  logic     [ SPEC_IDS-1:0]             beat_r;

  logic                                 w_alloc;
  logic                                 w_emit;
  logic                                 w_busy_r;
  logic                                 w_beat_r;
  logic     [  GMSHR_W-1:0]             w_mshr_r;
  outcome_e                             w_out_r;
  outcome_e                             w_out_nxt;
  logic     [  GMSHR_W-1:0]             w_mshr_now;
  logic                                 w_sweep_squash;
  logic                                 w_sweep_commit;
  epoch_t                               w_epoch_now;

  // Values of the cycle before, to compare with an event one cycle after its decision
  logic                                 w_busy_d;
  logic                                 w_beat_d;
  outcome_e                             w_out_d;
  logic                                 w_squash_ready_d;

  // Resolved watched ID and the IDs that passed it
  logic                                 w_ready;
  logic                                 w_waited_r;
  logic                                 w_pass;
  logic     [ SPEC_IDS-1:0]             w_passed_r;
  logic                                 beat_late_valid_r;
  logic     [SPEC_ID_W-1:0]             beat_late_id_r;

  rdc_spec_port u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_id_avail         (id_avail),
      .o_id               (id),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc_mshr       (i_alloc_mshr),
      .i_alloc_epoch      (i_alloc_epoch),
      .i_rbeat_valid      (i_rbeat_valid),
      .i_rbeat_id         (i_rbeat_id),
      .i_commit_prev_valid(commit_prev_valid_r),
      .i_commit_prev_idx  (commit_prev_idx_r),
      .i_squash_prev_valid(squash_prev_valid_r),
      .i_squash_prev_idx  (squash_prev_idx_r),
      .i_epoch_prev       (epoch_prev_r),
      .o_spec_valid       (spec_valid),
      .o_spec_squash      (spec_squash),
      .o_spec_id          (spec_id)
  );

  // Delay the R beat as the unit does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_late_valid_r <= 1'b0;
    end else begin
      beat_late_valid_r <= i_rbeat_valid;
    end
    beat_late_id_r <= i_rbeat_id;
  end

  // Delay the outcomes and epochs as the speculation tracker does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_prev_valid_r <= '0;
      squash_prev_valid_r <= '0;
    end else begin
      commit_prev_valid_r <= i_commit_valid;
      squash_prev_valid_r <= i_squash_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_prev_idx_r <= i_commit_idx;
    squash_prev_idx_r <= i_squash_idx;
    epoch_prev_r      <= i_epoch;
  end

  // Start in reset and keep the watched ID
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch_r   <= i_watch;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  am_watch_stable :
  assume property (@(posedge i_clk) !started_r || (i_watch == watch_r));

  // Track every ID from allocation to its event, and its R beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      beat_r <= '0;
    end else begin
      for (int i = 0; i < SPEC_IDS; i++) begin
        if (i_alloc_valid && (id == SPEC_ID_W'(i))) begin
          busy_r[i] <= 1'b1;
          beat_r[i] <= 1'b0;
        end else if (spec_valid && (spec_id == SPEC_ID_W'(i))) begin
          busy_r[i] <= 1'b0;
          beat_r[i] <= 1'b0;
        end else if (i_rbeat_valid && (i_rbeat_id == SPEC_ID_W'(i))) begin
          beat_r[i] <= 1'b1;
        end
      end
    end
  end

  // Follow the contract: take only an offered ID, before GO, and one R beat
  // per allocated ID in a later cycle; one bank never commits and squashes
  // the same MSHR in a cycle
  am_alloc_offered :
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || id_avail);
  am_alloc_spec :
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || !i_alloc_epoch.go);
  am_rbeat_once :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_rbeat_valid || (busy_r[i_rbeat_id] && !beat_r[i_rbeat_id]));
  // Keep at most LIVE_IDS IDs in use, so that a few IDs contend for the sideband
  am_live_ids :
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || ($countones(busy_r) < LIVE_IDS));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_sweep_contract
    am_sweep_exclusive :
    assume property (@(posedge i_clk)
      !i_rst_n || !(i_commit_valid[b] && i_squash_valid[b] && (i_commit_idx[b] == i_squash_idx[b])));
  end

  // Resolve the watched ID at once: its MSHR's epoch and outcomes in the
  // allocation cycle, then the first outcome of that MSHR, squash ahead of
  // commit. After the allocation the unit sees the outcomes and the R beat
  // one cycle late, and so does this reference.
  assign w_alloc = i_alloc_valid && (id == watch_r);
  assign w_emit = spec_valid && (spec_id == watch_r);
  assign w_mshr_now = w_alloc ? i_alloc_mshr : w_mshr_r;
  assign w_epoch_now = i_epoch[w_mshr_now[GMSHR_W-1-:BANK_W]][w_mshr_now[MSHR_W-1:0]];

  always_comb begin
    w_sweep_squash = 1'b0;
    w_sweep_commit = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (w_alloc ? (i_squash_valid[b] && ({BANK_W'(b), i_squash_idx[b]} == w_mshr_now))
          : (squash_prev_valid_r[b] && ({BANK_W'(b), squash_prev_idx_r[b]} == w_mshr_now))) begin
        w_sweep_squash = 1'b1;
      end
      if (w_alloc ? (i_commit_valid[b] && ({BANK_W'(b), i_commit_idx[b]} == w_mshr_now))
          : (commit_prev_valid_r[b] && ({BANK_W'(b), commit_prev_idx_r[b]} == w_mshr_now))) begin
        w_sweep_commit = 1'b1;
      end
    end
    if (w_alloc) begin
      w_sweep_squash = w_sweep_squash || (w_epoch_now.attempt != i_alloc_epoch.attempt);
      w_sweep_commit = w_sweep_commit || w_epoch_now.go;
    end
    w_out_nxt = w_alloc ? OUT_NONE : w_out_r;
    if ((w_alloc || w_busy_r) && (w_out_nxt == OUT_NONE)) begin
      if (w_sweep_squash) begin
        w_out_nxt = OUT_SQUASH;
      end else if (w_sweep_commit) begin
        w_out_nxt = OUT_COMMIT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_busy_r         <= 1'b0;
      w_beat_r         <= 1'b0;
      w_out_r          <= OUT_NONE;
      w_busy_d         <= 1'b0;
      w_beat_d         <= 1'b0;
      w_out_d          <= OUT_NONE;
      w_squash_ready_d <= 1'b0;
    end else begin
      w_busy_r <= w_alloc || (w_busy_r && !w_emit);
      w_beat_r <= !w_alloc && !w_emit && (w_beat_r || (beat_late_valid_r && (beat_late_id_r == watch_r)));
      w_out_r <= w_emit ? OUT_NONE : w_out_nxt;
      w_busy_d <= w_busy_r;
      w_beat_d <= w_beat_r;
      w_out_d <= w_out_r;
      w_squash_ready_d <= w_busy_r && w_beat_r && (w_out_r == OUT_SQUASH) && !w_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_alloc) begin
      w_mshr_r <= i_alloc_mshr;
    end
  end

  // Check that an offered ID is not in use
  a_offer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !id_avail || !busy_r[id]);

  // Check that every event is for an ID in use whose R beat was seen
  a_event_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !spec_valid || (busy_r[spec_id] && beat_r[spec_id]));

  // Check the watched ID's event: decided after its R beat, of the kind of its first outcome
  a_watch_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_emit || (w_busy_d && w_beat_d && (w_out_d != OUT_NONE)));
  a_watch_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_emit || (spec_squash == (w_out_d == OUT_SQUASH)));

  // Check that a commit never goes out while the watched ID waits to be squashed
  a_squash_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !spec_valid || spec_squash || !w_squash_ready_d);

  // Check that the watched ID is free in the unit after its event
  a_watch_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_emit || ((u_dut.state_r[watch_r] == 2'd0) && !u_dut.rbeat_r[watch_r]));

  // Tie the harness shadow to the unit's table, so that the checks above
  // hold in every state that satisfies these, not only within a depth
  for (genvar i = 0; i < SPEC_IDS; i++) begin : g_inv
    logic rec_here;
    logic sent_here;
    logic beat_here;
    assign rec_here  = u_dut.rec_valid_r && (u_dut.rec_id_r == SPEC_ID_W'(i));
    assign sent_here = spec_valid && (spec_id == SPEC_ID_W'(i));
    assign beat_here = beat_late_valid_r && (beat_late_id_r == SPEC_ID_W'(i));

    a_inv_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r[i] == ((u_dut.state_r[i] != 2'd0) || rec_here || sent_here));
    a_inv_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_r[i] == (u_dut.rbeat_r[i] || sent_here || beat_here));
    a_inv_beat_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !beat_here || (!u_dut.rbeat_r[i] && !sent_here && ((u_dut.state_r[i] != 2'd0) || rec_here)
                     && u_dut.rbeat_valid_r && (u_dut.rbeat_id_r == SPEC_ID_W'(i))));
    a_inv_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.free_r[i] == (u_dut.state_r[i] == 2'd0));
    a_inv_rbeat_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.rbeat_r[i] || (u_dut.state_r[i] != 2'd0));
    a_inv_one_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rec_here || sent_here) || ((u_dut.state_r[i] == 2'd0) && !(rec_here && sent_here)));
    a_inv_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_dut.squash_ready[i] == (u_dut.rbeat_r[i] && (u_dut.state_r[i] == 2'd3)))
      && (u_dut.commit_ready[i] == (u_dut.rbeat_r[i] && (u_dut.state_r[i] == 2'd2))));
  end

  a_inv_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !id_avail || ((u_dut.state_r[id] == 2'd0) && !(u_dut.rec_valid_r && (u_dut.rec_id_r == id))
                  && !(spec_valid && (spec_id == id))));
  a_inv_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!id_avail || (u_dut.id_onehot_r == (SPEC_IDS'(1) << id)))
    && (!u_dut.rec_valid_r || (u_dut.rec_onehot_r == (SPEC_IDS'(1) << u_dut.rec_id_r))));
  a_inv_rec_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_dut.rec_valid_r || (u_dut.rec_mshr_r == u_dut.mshr_r[u_dut.rec_id_r]));

  // Tie the watched ID's outcome to its entry
  a_inv_watch_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_busy_r == busy_r[watch_r])
    && (beat_r[watch_r] == (w_beat_r || (beat_late_valid_r && (beat_late_id_r == watch_r)))));
  a_inv_watch_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_busy_r || (w_mshr_r == u_dut.mshr_r[watch_r]));
  a_inv_watch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_busy_r || (w_out_r == OUT_NONE));
  a_inv_watch_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((u_dut.state_r[watch_r] != 2'd1) || (w_out_r == OUT_NONE))
    && ((u_dut.state_r[watch_r] != 2'd2) || (w_out_r == OUT_COMMIT))
    && ((u_dut.state_r[watch_r] != 2'd3) || (w_out_r == OUT_SQUASH)));
  a_inv_watch_rec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(u_dut.rec_valid_r && (u_dut.rec_id_r == watch_r))
    || ((u_dut.alloc_state == 2'd3) == (w_out_r == OUT_SQUASH))
       && ((u_dut.alloc_state == 2'd2) == (w_out_r == OUT_COMMIT)));
  a_inv_watch_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_emit || ((w_out_r == w_out_d) && w_busy_d && w_beat_d));
  a_inv_watch_squash_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_squash_ready_d || (spec_valid && spec_squash));

  // Reach a commit and a squash of the watched ID
  c_watch_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_emit && !spec_squash);
  c_watch_squash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_emit && spec_squash);

  // Follow the resolved watched ID and the IDs of its kind emitted ahead of it
  assign w_ready = w_busy_r && w_beat_r && (w_out_r != OUT_NONE);
  assign w_pass  = w_ready && spec_valid && !w_emit && (spec_squash == (w_out_r == OUT_SQUASH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_waited_r <= 1'b0;
      w_passed_r <= '0;
    end else begin
      w_waited_r <= w_ready && !w_emit;
      if (!w_ready || w_emit) begin
        w_passed_r <= '0;
      end else if (w_pass) begin
        w_passed_r[spec_id] <= 1'b1;
      end
    end
  end

  // Check that no cycle is lost: one cycle after the watched ID is resolved,
  // an event goes out in every cycle until its own, and a squash wherever
  // the watched ID is to be squashed
  a_no_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_waited_r || (spec_valid && (spec_squash || (w_out_r == OUT_COMMIT))));

  // Reach a second ID passing the watched one
  c_two_passed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_pass && ($countones(w_passed_r) == 1));

`ifndef SYNTHESIS
  // Check the same in implication form
  a_offer_free_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_avail |-> !busy_r[id]);
  a_event_busy_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_valid |-> busy_r[spec_id] && beat_r[spec_id]);
  a_watch_event_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_busy_r && w_beat_r && (w_out_r != OUT_NONE) ##1 w_emit
    |-> spec_squash == $past(
      w_out_r == OUT_SQUASH
  ));
  a_watch_only_resolved_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_emit |-> $past(
      w_busy_r && w_beat_r && (w_out_r != OUT_NONE)
  ));
  a_no_idle_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_ready && !w_emit |=> spec_valid && (spec_squash || (w_out_r == OUT_COMMIT)));
  // Check that no ID of the same kind is emitted twice ahead of the watched
  // ID, so that it waits for at most 63 events of its kind. This is checked
  // only here, because a second pass by one ID takes more cycles than a
  // bounded run of the unit can reach.
  a_pass_once_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_pass |-> !w_passed_r[spec_id]);
  a_squash_first_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_busy_r && w_beat_r && (w_out_r == OUT_SQUASH) && !w_emit |=> spec_valid && spec_squash);
`endif

endmodule

// Writeback buffer properties of one bank

module rdc_wbb_fv
  import rdc_pkg::*;
#(
    localparam int DATA_BIT_W = $clog2(DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [BANK_LINE_W-1:0] i_cam_line,
    input logic                   i_snp_op_valid,
    input logic                   i_snp_op_ready,
    input logic [BANK_LINE_W-1:0] i_snp_op_line,

    input logic               i_vict_valid,
    input vict_t              i_vict,
    input logic               i_vict_data_valid,
    input logic  [ WBB_W-1:0] i_vict_data_idx,
    input logic  [DATA_W-1:0] i_vict_data,

    input logic    i_snp_valid,
    input snp_op_e i_snp_op,

    input logic i_ev_take,
    input logic i_ev_done,

    input logic             i_dm_wr_ready,
    input logic             i_dm_b_valid,
    input logic [WBB_W-1:0] i_dm_b_idx,
    input logic             i_dm_b_err,

    input walk_ctl_t       i_walk,
    input logic      [2:0] i_walk_quota,

    // Watched data bit, held for the whole run
    input logic [DATA_BIT_W-1:0] i_watch_bit
);

  localparam int TRIES_W = $clog2(DM_WRITE_TRIES + 2);

  wbb_cam_t                                      cam;
  logic                                          free_avail;
  logic       [      WBB_W-1:0]                  free_idx;
  logic       [     DATA_W-1:0]                  snp_data;
  logic                                          ev_valid;
  req_ev_t                                       ev;
  logic       [     DATA_W-1:0]                  ev_data;
  logic                                          dm_wr_valid;
  dm_wr_t                                        dm_wr;
  logic       [     DATA_W-1:0]                  dm_wr_data;
  logic                                          wake_any;
  logic       [       WBBS-1:0]                  wake;
  logic                                          dm_wr_err;
  logic       [LINE_ADDR_W-1:0]                  dm_wr_err_line;
  logic                                          walk_avail;
  logic                                          match_busy;
  logic                                          walk_busy;

  logic                                          started_r = 1'b0;
  logic       [ DATA_BIT_W-1:0]                  watch_bit_r;

  // Shadow of every entry: in use, kind, line, watched data bit, and how far it has gone
  logic       [       WBBS-1:0]                  live_r;
  vict_kind_e [       WBBS-1:0]                  kind_r;
  logic       [       WBBS-1:0][BANK_LINE_W-1:0] line_r;
  logic       [       WBBS-1:0]                  data_r;
  logic       [       WBBS-1:0]                  data_ok_r;
  logic       [       WBBS-1:0]                  left_r;
  logic       [       WBBS-1:0]                  done_r;
  logic       [       WBBS-1:0]                  cancel_r;
  logic       [       WBBS-1:0]                  dm_out_r;
  logic       [       WBBS-1:0][    TRIES_W-1:0] errors_r;

  // Snoop pipeline: operation, lookup, action, data
  logic                                          snp_c2_r;
  logic       [BANK_LINE_W-1:0]                  snp_c2_line_r;
  logic                                          snp_c3_r;
  wbb_cam_t                                      snp_c3_cam_r;
  logic       [BANK_LINE_W-1:0]                  snp_c3_line_r;
  logic                                          snp_c4_r;
  logic       [      WBB_W-1:0]                  snp_c4_idx_r;
  logic                                          snp_c4_data_r;
  logic                                          snp_c4_dirty_r;
  logic       [BANK_LINE_W-1:0]                  snp_c4_line_r;

  logic                                          ev_out_r;
  logic                                          ev_fire;
  logic       [      WBB_W-1:0]                  ev_entry;
  logic                                          dm_fire;
  logic                                          b_left;
  logic                                          snp_cancel;
  logic                                          snp_clean;
  logic       [BANK_LINE_W-1:0]                  ev_line;
  logic                                          ev_line_snooped;

  rdc_wbb #(
      .BANK(BANK_W'(1))
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cam_line       (i_cam_line),
      .o_cam            (cam),
      .o_free_avail     (free_avail),
      .o_free_idx       (free_idx),
      .i_snp_op_valid   (i_snp_op_valid),
      .i_snp_op_ready   (i_snp_op_ready),
      .i_vict_valid     (i_vict_valid),
      .i_vict           (i_vict),
      .i_vict_data_valid(i_vict_data_valid),
      .i_vict_data_idx  (i_vict_data_idx),
      .i_vict_data      (i_vict_data),
      .i_snp_valid      (i_snp_valid),
      .i_snp_idx        (snp_c3_cam_r.idx),
      .i_snp_op         (i_snp_op),
      .o_snp_data       (snp_data),
      .o_ev_valid       (ev_valid),
      .o_ev             (ev),
      .o_ev_data        (ev_data),
      .i_ev_take        (i_ev_take),
      .i_ev_done        (i_ev_done),
      .o_dm_wr_valid    (dm_wr_valid),
      .o_dm_wr          (dm_wr),
      .o_dm_wr_data     (dm_wr_data),
      .i_dm_wr_ready    (i_dm_wr_ready),
      .i_dm_b_valid     (i_dm_b_valid),
      .i_dm_b_idx       (i_dm_b_idx),
      .i_dm_b_err       (i_dm_b_err),
      .o_wake_wbb_any   (wake_any),
      .o_wake_wbb       (wake),
      .o_dm_wr_err      (dm_wr_err),
      .o_dm_wr_err_line (dm_wr_err_line),
      .i_walk           (i_walk),
      .i_walk_quota     (i_walk_quota),
      .o_walk_avail     (walk_avail),
      .o_match_busy     (match_busy),
      .o_walk_busy      (walk_busy)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    watch_bit_r <= i_watch_bit;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  am_watch_stable :
  assume property (@(posedge i_clk) !started_r || (i_watch_bit == watch_bit_r));

  // Name the events of this cycle
  assign ev_fire = ev_valid && i_ev_take;
  assign ev_entry = u_dut.ev_idx;
  assign ev_line = ev.line[LINE_ADDR_W-1:BANK_W];
  assign dm_fire = dm_wr_valid && i_dm_wr_ready;
  assign b_left     = i_dm_b_valid && (!i_dm_b_err || (errors_r[i_dm_b_idx] == TRIES_W'(DM_WRITE_TRIES)));
  assign snp_cancel = i_snp_valid && (i_snp_op != SNP_CUR);
  assign snp_clean  = i_snp_valid && (i_snp_op == SNP_CUR) && (kind_r[snp_c3_cam_r.idx] == VICT_DIRTY_EVICT);
  assign ev_line_snooped = (snp_c2_r && (snp_c2_line_r == ev_line))
                        || (snp_c3_r && (snp_c3_line_r == ev_line))
                        || (snp_c4_r && (snp_c4_line_r == ev_line))
                        || (i_snp_op_valid && i_snp_op_ready && (i_snp_op_line == ev_line));

  // Follow the tag bank's snoop timing: lookup in the next cycle, action in
  // the one after, only on an evict entry that has its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_c2_r <= 1'b0;
      snp_c3_r <= 1'b0;
      snp_c4_r <= 1'b0;
    end else begin
      snp_c2_r <= i_snp_op_valid && i_snp_op_ready;
      snp_c3_r <= snp_c2_r;
      snp_c4_r <= i_snp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    snp_c2_line_r  <= i_snp_op_line;
    snp_c3_line_r  <= snp_c2_line_r;
    snp_c3_cam_r   <= cam;
    snp_c4_idx_r   <= snp_c3_cam_r.idx;
    snp_c4_data_r  <= data_r[snp_c3_cam_r.idx];
    snp_c4_dirty_r <= kind_r[snp_c3_cam_r.idx] == VICT_DIRTY_EVICT;
    snp_c4_line_r  <= snp_c3_line_r;
  end

  am_cam_snoop_line :
  assume property (@(posedge i_clk) !i_rst_n || !snp_c2_r || (i_cam_line == snp_c2_line_r));
  am_snp_action :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_snp_valid || (snp_c3_r && snp_c3_cam_r.hit && !snp_c3_cam_r.presented
                                 && (snp_c3_cam_r.kind != VICT_DM_WRITE)
                                 && (data_ok_r[snp_c3_cam_r.idx] || (snp_c3_cam_r.kind == VICT_CLEAN_EVICT))));

  // Follow the rest of the contract: victims into free entries with a new
  // line, data once for a dirty entry, one evict outstanding at the host
  // request stage and none of a snooped line, write responses for sent writes
  am_vict_free :
  assume property (@(posedge i_clk) !i_rst_n || !i_vict_valid || !live_r[i_vict.idx]);
  am_vict_kind :
  assume property (@(posedge i_clk) !i_rst_n || !i_vict_valid || (i_vict.kind != vict_kind_e'(2'd3)));
  for (genvar i = 0; i < WBBS; i++) begin : g_line_contract
    am_vict_new_line :
    assume property (@(posedge i_clk)
      !i_rst_n || !i_vict_valid || !live_r[i] || (line_r[i] != i_vict.line));
  end
  am_data_once :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_vict_data_valid || (live_r[i_vict_data_idx] && !data_ok_r[i_vict_data_idx]
                                       && (kind_r[i_vict_data_idx] != VICT_CLEAN_EVICT)
                                       && !(i_vict_valid && (i_vict.idx == i_vict_data_idx))
                                       && !(i_snp_valid && (snp_c3_cam_r.idx == i_vict_data_idx))));
  am_ev_take :
  assume property (@(posedge i_clk) !i_rst_n || !i_ev_take || (ev_valid && (!ev_out_r || i_ev_done)));
  am_ev_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_ev_done || ev_out_r);
  am_ev_snooped :
  assume property (@(posedge i_clk) !i_rst_n || !i_ev_take || !ev_line_snooped);
  am_dm_b :
  assume property (@(posedge i_clk) !i_rst_n || !i_dm_b_valid || dm_out_r[i_dm_b_idx]);

  // Track the entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r    <= '0;
      left_r    <= '0;
      done_r    <= '0;
      cancel_r  <= '0;
      dm_out_r  <= '0;
      data_ok_r <= '0;
      errors_r  <= '0;
      ev_out_r  <= 1'b0;
    end else begin
      ev_out_r <= ev_fire || (ev_out_r && !i_ev_done);
      for (int i = 0; i < WBBS; i++) begin
        if (wake[i]) begin
          live_r[i] <= 1'b0;
        end
        if (ev_fire && (ev_entry == WBB_W'(i))) begin
          left_r[i] <= 1'b1;
        end
        if (i_ev_done && live_r[i] && left_r[i] && (kind_r[i] != VICT_DM_WRITE) && !done_r[i]) begin
          done_r[i] <= 1'b1;
        end
        if (dm_fire && (dm_wr.idx == WBB_W'(i))) begin
          dm_out_r[i] <= 1'b1;
        end
        if (i_dm_b_valid && (i_dm_b_idx == WBB_W'(i))) begin
          dm_out_r[i] <= 1'b0;
          errors_r[i] <= errors_r[i] + TRIES_W'(i_dm_b_err);
          if (b_left) begin
            left_r[i] <= 1'b1;
            done_r[i] <= 1'b1;
          end
        end
        if (snp_cancel && (snp_c3_cam_r.idx == WBB_W'(i))) begin
          cancel_r[i] <= 1'b1;
        end
        if (snp_clean && (snp_c3_cam_r.idx == WBB_W'(i))) begin
          data_ok_r[i] <= 1'b1;
        end
        if (i_vict_data_valid && (i_vict_data_idx == WBB_W'(i))) begin
          data_ok_r[i] <= 1'b1;
        end
        if (i_vict_valid && (i_vict.idx == WBB_W'(i))) begin
          live_r[i]    <= 1'b1;
          left_r[i]    <= 1'b0;
          done_r[i]    <= 1'b0;
          cancel_r[i]  <= 1'b0;
          dm_out_r[i]  <= 1'b0;
          errors_r[i]  <= '0;
          data_ok_r[i] <= i_vict.kind == VICT_CLEAN_EVICT;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WBBS; i++) begin
      if (i_vict_valid && (i_vict.idx == WBB_W'(i))) begin
        kind_r[i] <= i_vict.kind;
        line_r[i] <= i_vict.line;
      end else if (snp_clean && (snp_c3_cam_r.idx == WBB_W'(i))) begin
        kind_r[i] <= VICT_CLEAN_EVICT;
      end
      if (i_vict_data_valid && (i_vict_data_idx == WBB_W'(i))) begin
        data_r[i] <= i_vict_data[watch_bit_r];
      end
    end
  end

  // Check that an evict leaves once, from a live evict entry, with its own line, kind and data
  a_ev_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ev_fire || (live_r[ev_entry] && !left_r[ev_entry] && !cancel_r[ev_entry]
                 && (kind_r[ev_entry] != VICT_DM_WRITE)));
  a_ev_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ev_valid || (ev_line == line_r[ev_entry]));
  a_ev_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ev_valid || ((ev.op == REQ_CLEAN_EVICT) == (kind_r[ev_entry] == VICT_CLEAN_EVICT)));
  a_ev_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ev_valid || (kind_r[ev_entry] == VICT_CLEAN_EVICT) || (ev_data[watch_bit_r] == data_r[ev_entry]));

  // Check that a device-memory write is sent only while it has not left, with its line and data
  a_dm_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !dm_wr_valid || (live_r[dm_wr.idx] && !left_r[dm_wr.idx] && !dm_out_r[dm_wr.idx]
                     && (kind_r[dm_wr.idx] == VICT_DM_WRITE)
                     && (dm_wr.line[LINE_ADDR_W-1:BANK_W] == line_r[dm_wr.idx])
                     && (dm_wr_data[watch_bit_r] == data_r[dm_wr.idx])));

  // Check that an entry frees only after its line has left and been answered, or after a snoop took it
  for (genvar i = 0; i < WBBS; i++) begin : g_free
    a_free_after_leave :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wake[i] || (live_r[i] && ((left_r[i] && done_r[i]) || cancel_r[i])));
    a_answered_frees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(live_r[i] && ((left_r[i] && done_r[i]) || cancel_r[i])) || (u_dut.state_r[i] == 2'd0) || wake[i]);
  end

  // Check that a snoop acts only on an entry whose line has not left, and reads its data
  a_snp_not_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_snp_valid || (live_r[snp_c3_cam_r.idx] && !left_r[snp_c3_cam_r.idx]
                     && !(ev_fire && (ev_entry == snp_c3_cam_r.idx))));
  a_snp_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(snp_c4_r && snp_c4_dirty_r) || (snp_data[watch_bit_r] == snp_c4_data_r));

  // Tie the shadow entries to the unit's entries, so that the checks above
  // hold in every state that satisfies these, not only within a depth
  for (genvar i = 0; i < WBBS; i++) begin : g_inv
    logic held;
    logic sent;
    logic in_use;
    logic evict_kind;
    assign held       = u_dut.state_r[i] == 2'd1;
    assign sent       = u_dut.state_r[i] == 2'd2;
    assign in_use     = held || sent;
    assign evict_kind = kind_r[i] != VICT_DM_WRITE;

    a_inv_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_dut.state_r[i] != 2'd3) && (u_dut.kind_r[i] != vict_kind_e'(2'd3)));
    a_inv_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[i] == (in_use || wake[i])) && !(in_use && wake[i]));
    a_inv_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r[i] || ((u_dut.kind_r[i] == kind_r[i]) && (u_dut.line_r[i] == line_r[i])
                     && (u_dut.data_ok_r[i] == data_ok_r[i])));
    a_inv_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(live_r[i] && data_ok_r[i] && (kind_r[i] != VICT_CLEAN_EVICT))
      || (u_dut.data_r[i][watch_bit_r] == data_r[i]));
    a_inv_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !held || (!left_r[i] && !done_r[i] && !cancel_r[i] && !dm_out_r[i]));
    a_inv_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sent || (!done_r[i] && !cancel_r[i] && (evict_kind ? (left_r[i] && !dm_out_r[i])
                                                           : (!left_r[i] && dm_out_r[i]))));
    a_inv_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !wake[i] || !dm_out_r[i]);
    a_inv_dm_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !dm_out_r[i] || (sent && !evict_kind));
    a_inv_tries :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_use || ((u_dut.tries_r[i] == errors_r[i]) && (errors_r[i] <= TRIES_W'(DM_WRITE_TRIES))));
    a_inv_no_self_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !u_dut.older_r[i][i]);
    for (genvar j = 0; j < WBBS; j++) begin : g_pair
      if (j != i) begin : g_other
        a_inv_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(in_use && (u_dut.state_r[j] != 2'd0))
          || (u_dut.older_r[i][j] != u_dut.older_r[j][i]));
        for (genvar k = 0; k < WBBS; k++) begin : g_third
          if ((k != i) && (k != j)) begin : g_other
            a_inv_age_chain :
            assert property (@(posedge i_clk) disable iff (!i_rst_n)
              !(in_use && (u_dut.state_r[j] != 2'd0) && (u_dut.state_r[k] != 2'd0)
                && u_dut.older_r[i][j] && u_dut.older_r[j][k])
              || u_dut.older_r[i][k]);
          end
        end
      end
    end
  end

  // Tie the lanes and the host request stage to the entries
  a_inv_ev_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_out_r == (|u_dut.ev_sent)) && ((u_dut.ev_sent & (u_dut.ev_sent - 1'b1)) == '0));
  a_inv_ev_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_dut.ev_offer_r || ((u_dut.state_r[u_dut.ev_idx_r] == 2'd1)
                         && u_dut.is_evict[u_dut.ev_idx_r]
                         && u_dut.data_ok_r[u_dut.ev_idx_r]));
  a_inv_dm_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_dut.dm_offer_r || ((u_dut.state_r[u_dut.dm_idx_r] == 2'd1)
                         && !u_dut.is_evict[u_dut.dm_idx_r]
                         && u_dut.data_ok_r[u_dut.dm_idx_r]));

  // Reach an evict taken, a snoop data read, a snoop cancel and a freed entry
  c_ev_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_fire);
  c_snp_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) snp_c4_r && snp_c4_dirty_r);
  c_snp_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) snp_cancel);
  c_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wake_any);

`ifndef SYNTHESIS
  // Check the same in implication form
  a_ev_once_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_fire |-> live_r[ev_entry] && !left_r[ev_entry] && !cancel_r[ev_entry]);
  a_ev_line_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_valid |-> (ev_line == line_r[ev_entry]));
  a_dm_send_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dm_wr_valid |-> live_r[dm_wr.idx] && !left_r[dm_wr.idx] && !dm_out_r[dm_wr.idx]);
  for (genvar i = 0; i < WBBS; i++) begin : g_free_seq
    a_free_after_leave_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake[i] |-> live_r[i] && ((left_r[i] && done_r[i]) || cancel_r[i]));
  end
  a_snp_not_left_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_valid |-> live_r[snp_c3_cam_r.idx] && !left_r[snp_c3_cam_r.idx]);
  a_snp_data_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_valid && (kind_r[snp_c3_cam_r.idx] == VICT_DIRTY_EVICT) |=> snp_data[watch_bit_r] == $past(
      data_r[snp_c3_cam_r.idx]
  ));
`endif

endmodule

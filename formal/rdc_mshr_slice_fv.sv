// Miss tracker slice properties of one bank

module rdc_mshr_slice_fv
  import rdc_pkg::*;
#(
    // MSHRs between allocation and fill done at one time
    parameter int LIVE_MAX = 2,
    // Fill buffer read latency, then one read for each fill and merged request
    parameter int BOUND    = 3 + LIVE_MAX * (MERGE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [BANK_LINE_W-1:0] i_cam_line,
    input logic                        i_cmd_valid,
    input mshr_cmd_t                   i_cmd,

    input logic i_fill_ready,
    input logic i_rd_take,
    input logic i_ev_take,
    input logic i_ev_done,

    input logic                  i_go_valid,
    input logic     [MSHR_W-1:0] i_go_idx,
    input go_kind_e              i_go_kind,
    input logic                  i_data_valid,
    input logic     [MSHR_W-1:0] i_data_idx,

    input logic i_dm_rd_ready,
    input logic i_dlv_ready,

    input logic                      i_snp_chk_valid,
    input logic    [BANK_LINE_W-1:0] i_snp_chk_line,
    input snp_op_e                   i_snp_chk_op,
    input logic    [            2:0] i_walk_quota,

    // Watched request and MSHR, held for the whole run
    input logic [PORT_W-1:0] i_watch_port,
    input logic [SLOT_W-1:0] i_watch_slot,
    input logic [MSHR_W-1:0] i_watch_idx
);

  localparam logic [BANK_W-1:0] BANK = BANK_W'(1);
  localparam logic [BANK_LINE_W-1:0] LINE_A = {TAG_W'(1), SET_W'(5)};
  localparam logic [BANK_LINE_W-1:0] LINE_B = {TAG_W'(2), SET_W'(5)};
  localparam int LIVE_W = $clog2(MSHRS + 1);
  localparam int FILL_DONE_DELAY = 3;
  localparam int WAIT_W = 6;
  localparam int RETRY_BOUND = BOUND + RETRY_BACKOFF;

  mshr_cam_t                                        cam;
  logic      [          MSHRS-1:0]                  way_held;
  logic                                             free_avail;
  logic      [         MSHR_W-1:0]                  free_idx;
  logic                                             fill_valid;
  fill_t                                            fill;
  logic      [         DATA_W-1:0]                  fill_data;
  logic                                             rd_valid;
  req_rd_t                                          rd;
  logic                                             ev_valid;
  req_ev_t                                          ev;
  logic                                             dm_rd_valid;
  dm_rd_t                                           dm_rd;
  logic                                             dm_rdata_ready;
  logic                                             dlv_valid;
  dlv_t                                             dlv;
  logic      [         DATA_W-1:0]                  dlv_data;
  logic                                             commit_valid;
  logic      [         MSHR_W-1:0]                  commit_idx;
  logic                                             squash_valid;
  logic      [         MSHR_W-1:0]                  squash_idx;
  epoch_t    [          MSHRS-1:0]                  epoch;
  snp_chk_t                                         snp_chk;
  logic                 [            MSHR_CNT_W-1:0] free_count;
  logic      [          MSHRS-1:0]                  wake;
  logic                                             proto_err;
  logic                                             dm_rd_err;
  logic      [    LINE_ADDR_W-1:0]                  dm_rd_err_line;
  logic                                             retry_evt;
  logic                                             walk_avail;
  logic                                             snap_busy;
  logic                                             match_busy;

  logic                                             started_r = 1'b0;
  logic      [         PORT_W-1:0]                  watch_port_r;
  logic      [         SLOT_W-1:0]                  watch_slot_r;
  logic      [         MSHR_W-1:0]                  watch_idx_r;

  // Shadow of every MSHR: allocation, current attempt and install
  logic      [          MSHRS-1:0]                  alloc_r;
  logic      [          MSHRS-1:0]                  active_r;
  logic      [          MSHRS-1:0]                  line_b_r;
  logic      [          MSHRS-1:0]                  write_r;
  logic      [          MSHRS-1:0]                  nodata_r;
  logic      [          MSHRS-1:0]                  sent_r;
  logic      [          MSHRS-1:0]                  sent_old_r;
  logic      [          MSHRS-1:0]                  go_r;
  go_kind_e  [          MSHRS-1:0]                  kind_r;
  logic      [          MSHRS-1:0]                  data_r;
  logic      [          MSHRS-1:0]                  poison_r;
  logic      [          MSHRS-1:0]                  snooped_r;
  logic      [          MSHRS-1:0]                  discard_r;
  logic      [          MSHRS-1:0]                  filled_r;
  logic      [          MSHRS-1:0]                  filled_old_r;
  logic      [          MSHRS-1:0]                  ev_offered_r;
  logic      [          MSHRS-1:0]                  ev_done_r;
  logic      [          MSHRS-1:0]                  ev_cancel_r;
  logic      [          MSHRS-1:0]                  ev_taken_r;
  logic      [          MSHRS-1:0]                  ev_cancel_old_r;
  logic      [          MSHRS-1:0]                  acted_r;

  // Watched request
  logic                                             watch_out_r;
  logic      [         MSHR_W-1:0]                  watch_mshr_r;
  logic                                             watch_write_r;

  // Handshake history of the lanes, the snoop checks and the commands
  logic      [                1:0]                  rd_valid_hist_r;
  logic      [                1:0]                  rd_take_hist_r;
  req_rd_t                                          rd_prev_r;
  logic      [                1:0]                  ev_valid_hist_r;
  logic      [                1:0]                  ev_take_hist_r;
  req_ev_t                                          ev_prev_r;
  logic                                             ev_out_r;
  logic      [    BANK_LINE_W-1:0]                  ev_out_line_r;
  logic      [    BANK_LINE_W-1:0]                  snp_line_r;
  logic      [                1:0]                  snp_hist_r;
  logic      [                1:0][BANK_LINE_W-1:0] snp_hist_line_r;
  logic                                             rd_took_r;
  logic      [    BANK_LINE_W-1:0]                  rd_took_line_r;
  logic                                             ev_took_r;
  logic      [    BANK_LINE_W-1:0]                  ev_took_line_r;
  logic                                             offer_r;
  logic      [         MSHR_W-1:0]                  offer_idx_r;
  logic                                             alloc_prev_r;
  logic                                             cmd_prev_r;
  logic      [         MSHR_W-1:0]                  cmd_prev_idx_r;
  mshr_cam_t                                        cam_r;
  logic      [    BANK_LINE_W-1:0]                  cam_line_r;
  logic      [FILL_DONE_DELAY-1:0]                  done_pipe_r;
  logic      [FILL_DONE_DELAY-1:0][     MSHR_W-1:0] done_idx_r;
  logic      [         WAIT_W-1:0]                  end_wait_r;
  logic      [         WAIT_W-1:0]                  dlv_wait_r;

  logic                                             fill_done_valid;
  logic      [         MSHR_W-1:0]                  fill_done_idx;
  logic      [          MSHRS-1:0]                  ended;
  logic      [         LIVE_W-1:0]                  live_count;
  logic                                             fill_fire;
  logic                                             dlv_fire;
  logic                                             dlv_watch;
  logic                                             cmd_watch;
  logic                                             cmd_alloc;
  logic                                             cmd_merge;
  logic                                             cmd_line_b;
  logic                                             cmd_line_busy;
  logic      [         MSHR_W-1:0]                  rd_idx;
  logic      [    BANK_LINE_W-1:0]                  rd_line;
  logic      [    BANK_LINE_W-1:0]                  ev_line;
  logic      [          MSHRS-1:0]                  ev_match;
  logic      [          MSHRS-1:0]                  ev_out_match;
  logic      [          MSHRS-1:0]                  ev_take_match;
  logic      [          MSHRS-1:0]                  fill_line_ok;
  logic      [          MSHRS-1:0]                  snp_hit;
  logic      [          MSHRS-1:0]                  snp_outstanding;
  logic      [          MSHRS-1:0]                  snp_ev_owed;
  logic      [         MSHR_W-1:0]                  snp_idx;
  logic      [          MSHRS-1:0]                  go_ok;
  logic      [          MSHRS-1:0]                  data_ok;
  logic                                             snp_ok;
  logic                                             rd_take_ok;
  logic                                             ev_take_ok;
  logic                                             alloc_ok;
  logic                                             merge_ok;
  logic                                             accept;
  logic                                             end_pending;
  logic                                             end_act;
  logic                                             end_retry;
  logic                                             dlv_due;
  logic      [          MSHRS-1:0]                  resend_ok;
  logic                                             fill_em;

  rdc_mshr_slice #(
      .BANK(BANK)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cam_line       (i_cam_line),
      .o_cam            (cam),
      .o_way_held       (way_held),
      .o_free_avail     (free_avail),
      .o_free_idx       (free_idx),
      .i_cmd_valid      (i_cmd_valid),
      .i_cmd            (i_cmd),
      .i_cmd_wdata      ('0),
      .o_fill_valid     (fill_valid),
      .o_fill           (fill),
      .o_fill_data      (fill_data),
      .i_fill_ready     (i_fill_ready),
      .i_fill_done_valid(fill_done_valid),
      .i_fill_done_idx  (fill_done_idx),
      .o_rd_valid       (rd_valid),
      .o_rd             (rd),
      .i_rd_take        (i_rd_take),
      .o_ev_valid       (ev_valid),
      .o_ev             (ev),
      .i_ev_take        (i_ev_take),
      .i_ev_done        (i_ev_done),
      .i_go_valid       (i_go_valid),
      .i_go_idx         (i_go_idx),
      .i_go_kind        (i_go_kind),
      .i_data_valid     (i_data_valid),
      .i_data_idx       (i_data_idx),
      .i_data           ('0),
      .o_dm_rd_valid    (dm_rd_valid),
      .o_dm_rd          (dm_rd),
      .i_dm_rd_ready    (i_dm_rd_ready),
      .i_dm_rdata_valid (1'b0),
      .o_dm_rdata_ready (dm_rdata_ready),
      .i_dm_rdata_idx   ('0),
      .i_dm_rdata       ('0),
      .i_dm_rdata_err   (1'b0),
      .o_dlv_valid      (dlv_valid),
      .o_dlv            (dlv),
      .o_dlv_data       (dlv_data),
      .i_dlv_ready      (i_dlv_ready),
      .o_commit_valid   (commit_valid),
      .o_commit_idx     (commit_idx),
      .o_squash_valid   (squash_valid),
      .o_squash_idx     (squash_idx),
      .o_epoch          (epoch),
      .i_snp_chk_valid  (i_snp_chk_valid),
      .i_snp_chk_line   (i_snp_chk_line),
      .i_snp_chk_op     (i_snp_chk_op),
      .o_snp_chk        (snp_chk),
      .o_free_count     (free_count),
      .o_wake_mshr      (wake),
      .o_proto_err      (proto_err),
      .o_dm_rd_err      (dm_rd_err),
      .o_dm_rd_err_line (dm_rd_err_line),
      .o_retry_evt      (retry_evt),
      .i_walk           ('0),
      .i_walk_quota     (i_walk_quota),
      .o_walk_avail     (walk_avail),
      .o_snap_busy      (snap_busy),
      .o_match_busy     (match_busy)
  );

  // Start in reset and hold the watched request and MSHR
  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    watch_port_r <= i_watch_port;
    watch_slot_r <= i_watch_slot;
    watch_idx_r  <= i_watch_idx;
  end

  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  am_watch_stable :
  assume property (@(posedge i_clk)
    !started_r || ((i_watch_port == watch_port_r) && (i_watch_slot == watch_slot_r)
                   && (i_watch_idx == watch_idx_r)));

  // Name the events of this cycle
  assign fill_fire = fill_valid && i_fill_ready;
  assign dlv_fire = dlv_valid && i_dlv_ready;
  assign dlv_watch = dlv_fire && (dlv.port == watch_port_r) && (dlv.slot == watch_slot_r);
  assign cmd_alloc = i_cmd_valid && (i_cmd.op == MCMD_ALLOC);
  assign cmd_merge = i_cmd_valid && (i_cmd.op == MCMD_MERGE);
  assign cmd_watch = i_cmd_valid && (i_cmd.port == watch_port_r) && (i_cmd.slot == watch_slot_r);
  assign cmd_line_b = i_cmd.line == LINE_B;
  assign rd_idx = rd.tag[MSHR_W-1:0];
  assign rd_line = rd.line[LINE_ADDR_W-1:BANK_W];
  assign ev_line = ev.line[LINE_ADDR_W-1:BANK_W];
  assign fill_done_valid = done_pipe_r[FILL_DONE_DELAY-1];
  assign fill_done_idx = done_idx_r[FILL_DONE_DELAY-1];
  assign fill_em = (fill.state == LINE_E) || (fill.state == LINE_M);

  always_comb begin
    live_count    = '0;
    cmd_line_busy = 1'b0;
    snp_idx       = '0;
    for (int i = 0; i < MSHRS; i++) begin
      live_count += LIVE_W'(active_r[i]);
      cmd_line_busy |= active_r[i] && (line_b_r[i] == cmd_line_b);
      ended[i] = sent_r[i] && go_r[i] && ((kind_r[i] == GO_RETRY) || data_r[i] || nodata_r[i]);
      ev_match[i] = active_r[i] && ((line_b_r[i] ? LINE_B : LINE_A) == ev_line);
      ev_out_match[i] = active_r[i] && ((line_b_r[i] ? LINE_B : LINE_A) == ev_out_line_r);
      ev_take_match[i] = active_r[i]
                         && ((line_b_r[i] ? LINE_B : LINE_A) == ev_prev_r.line[LINE_ADDR_W-1:BANK_W]);
      fill_line_ok[i] = (line_b_r[i] ? LINE_B : LINE_A) == {fill.tag, fill.set};
      snp_hit[i] = active_r[i] && ((line_b_r[i] ? LINE_B : LINE_A) == snp_line_r);
      snp_outstanding[i] = snp_hit[i] && sent_r[i] && !go_r[i];
      snp_ev_owed[i] = snp_hit[i] && sent_r[i] && go_r[i] && poison_r[i]
                       && ((kind_r[i] == GO_E) || (kind_r[i] == GO_M)) && !ev_taken_r[i];
      if (snp_hit[i]) begin
        snp_idx = MSHR_W'(i);
      end
      resend_ok[i] = !sent_r[i]
                     || (ended[i] && ((kind_r[i] == GO_RETRY)
                                      || (poison_r[i] && ((kind_r[i] == GO_S) || ev_done_r[i]
                                                          || ev_cancel_r[i]))));
    end
  end

  // Follow the host: GO and data only for a presented attempt from the
  // second cycle after its take, GO of a kind the request accepts, and no
  // data after GO-Retry
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      go_ok[i] = alloc_r[i] && sent_old_r[i] && !go_r[i];
      data_ok[i] = alloc_r[i] && sent_old_r[i] && !data_r[i] && !nodata_r[i]
                   && !(go_r[i] && (kind_r[i] == GO_RETRY));
    end
  end

  am_go :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_go_valid || (go_ok[i_go_idx]
                                && ((i_go_kind == GO_RETRY)
                                    || (write_r[i_go_idx] ? ((i_go_kind == GO_E) || (i_go_kind == GO_M))
                                                          : ((i_go_kind == GO_S) || (i_go_kind == GO_E))))));
  am_data :
  assume property (@(posedge i_clk) !i_rst_n || !i_data_valid || data_ok[i_data_idx]);

  // Follow the snoop engine: the line a cycle ahead of the check, lines A and
  // B only, no second snoop of a snooped outstanding request before its GO,
  // and none in the cycle after a take of its line
  assign snp_ok = ((snp_line_r == LINE_A) || (snp_line_r == LINE_B))
                  && ((snooped_r & snp_outstanding) == '0)
                  && !(rd_took_r && (rd_took_line_r == snp_line_r))
                  && !(ev_took_r && (ev_took_line_r == snp_line_r));
  am_snp :
  assume property (@(posedge i_clk) !i_rst_n || !i_snp_chk_valid || snp_ok);
  am_snp_op :
  assume property (@(posedge i_clk) !i_rst_n || (i_snp_chk_op != snp_op_e'(2'd3)));

  // Follow the host request lanes: take a request that was up for the two
  // cycles before, at most once in three cycles, never while a snoop of its
  // line checked in this or the two cycles before still blocks the load, and
  // an evict only after the previous one was accepted
  assign rd_take_ok = rd_valid && (&rd_valid_hist_r) && !(|rd_take_hist_r)
                      && !(i_snp_chk_valid && (snp_line_r == rd_line))
                      && !(snp_hist_r[0] && (snp_hist_line_r[0] == rd_line))
                      && !(snp_hist_r[1] && (snp_hist_line_r[1] == rd_line));
  assign ev_take_ok = (&ev_valid_hist_r) && !(|ev_take_hist_r) && (!ev_out_r || i_ev_done)
                      && !(i_snp_chk_valid && (snp_line_r == ev_prev_r.line[LINE_ADDR_W-1:BANK_W]))
                      && !(snp_hist_r[0] && (snp_hist_line_r[0] == ev_prev_r.line[LINE_ADDR_W-1:BANK_W]))
                      && !(snp_hist_r[1] && (snp_hist_line_r[1] == ev_prev_r.line[LINE_ADDR_W-1:BANK_W]));
  am_rd_take :
  assume property (@(posedge i_clk) !i_rst_n || !i_rd_take || rd_take_ok);
  am_ev_take :
  assume property (@(posedge i_clk) !i_rst_n || !i_ev_take || ev_take_ok);
  am_ev_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_ev_done || ev_out_r);

  // Follow the tag pipeline: allocate the offer of the cycle before to a
  // port miss of a line that no MSHR holds, merge a read only where the
  // lookup of the cycle before found the MSHR open, and never reuse the
  // watched slot while its request waits
  assign alloc_ok = offer_r && (i_cmd.idx == offer_idx_r)
                    && !(alloc_prev_r && (cmd_prev_idx_r == i_cmd.idx))
                    && (live_count < LIVE_W'(LIVE_MAX))
                    && ((i_cmd.line == LINE_A) || (i_cmd.line == LINE_B)) && !cmd_line_busy
                    && !i_cmd.device && !i_cmd.upgrade && !i_cmd.walk && !i_cmd.to_device
                    && (i_cmd.rd_op == (!i_cmd.write ? REQ_RD_SHARED
                                        : (&i_cmd.strb) ? REQ_RD_OWN_NODATA : REQ_RD_OWN))
                    && (i_cmd.write || (i_cmd.strb == '0));
  assign merge_ok = active_r[i_cmd.idx] && !filled_old_r[i_cmd.idx]
                    && (i_cmd.line == (line_b_r[i_cmd.idx] ? LINE_B : LINE_A))
                    && (cam_line_r == i_cmd.line) && cam_r.hit && (cam_r.idx == i_cmd.idx)
                    && !cam_r.full && !cam_r.spec_full[i_cmd.port] && !cam_r.poisoned
                    && !cam_r.walk && !(cmd_prev_r && (cmd_prev_idx_r == i_cmd.idx))
                    && !i_cmd.write && (i_cmd.strb == '0) && !i_cmd.device && !i_cmd.upgrade
                    && !i_cmd.walk && !i_cmd.to_device;
  am_cmd :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_cmd_valid || ((cmd_alloc ? alloc_ok : (cmd_merge && merge_ok))
                                 && !(cmd_watch && watch_out_r)));

  // Record the history of the lanes, checks and commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_hist_r <= '0;
      rd_take_hist_r  <= '0;
      ev_valid_hist_r <= '0;
      ev_take_hist_r  <= '0;
      ev_out_r        <= 1'b0;
      snp_hist_r      <= '0;
      rd_took_r       <= 1'b0;
      ev_took_r       <= 1'b0;
      offer_r         <= 1'b0;
      alloc_prev_r    <= 1'b0;
      cmd_prev_r      <= 1'b0;
      done_pipe_r     <= '0;
    end else begin
      rd_valid_hist_r <= {rd_valid_hist_r[0], rd_valid};
      rd_take_hist_r  <= {rd_take_hist_r[0], i_rd_take};
      ev_valid_hist_r <= {ev_valid_hist_r[0], ev_valid};
      ev_take_hist_r  <= {ev_take_hist_r[0], i_ev_take};
      ev_out_r        <= i_ev_take || (ev_out_r && !i_ev_done);
      snp_hist_r      <= {snp_hist_r[0], i_snp_chk_valid};
      rd_took_r       <= i_rd_take;
      ev_took_r       <= i_ev_take;
      offer_r         <= free_avail;
      alloc_prev_r    <= cmd_alloc;
      cmd_prev_r      <= i_cmd_valid;
      done_pipe_r     <= {done_pipe_r[FILL_DONE_DELAY-2:0], fill_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_prev_r       <= rd;
    ev_prev_r       <= ev;
    snp_line_r      <= i_snp_chk_line;
    snp_hist_line_r <= {snp_hist_line_r[0], snp_line_r};
    rd_took_line_r  <= rd_line;
    ev_took_line_r  <= ev_prev_r.line[LINE_ADDR_W-1:BANK_W];
    offer_idx_r     <= free_idx;
    cmd_prev_idx_r  <= i_cmd.idx;
    cam_r           <= cam;
    cam_line_r      <= i_cam_line;
    done_idx_r      <= {done_idx_r[FILL_DONE_DELAY-2:0], fill.idx};
    if (i_ev_take) begin
      ev_out_line_r <= ev_prev_r.line[LINE_ADDR_W-1:BANK_W];
    end
  end

  // Track every MSHR: allocation, take, GO, data, snoop, evict, fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r         <= '0;
      active_r        <= '0;
      sent_r          <= '0;
      sent_old_r      <= '0;
      go_r            <= '0;
      data_r          <= '0;
      poison_r        <= '0;
      snooped_r       <= '0;
      discard_r       <= '0;
      filled_r        <= '0;
      filled_old_r    <= '0;
      ev_offered_r    <= '0;
      ev_done_r       <= '0;
      ev_cancel_r     <= '0;
      ev_taken_r      <= '0;
      ev_cancel_old_r <= '0;
      acted_r         <= '0;
    end else begin
      sent_old_r <= sent_r;
      ev_cancel_old_r <= ev_cancel_r;
      filled_old_r <= filled_r;
      for (int i = 0; i < MSHRS; i++) begin
        if (ended[i] && ((fill_valid && (fill.idx == MSHR_W'(i)))
                         || (rd_valid && (rd_idx == MSHR_W'(i))))) begin
          acted_r[i] <= 1'b1;
        end
        if (ended[i] && ev_valid && ev_match[i]) begin
          ev_offered_r[i] <= 1'b1;
        end
        if (i_ev_take && ev_take_match[i]) begin
          ev_taken_r[i] <= 1'b1;
        end
        if (i_ev_done && ev_out_match[i]) begin
          ev_done_r[i] <= 1'b1;
        end
        if (fill_fire && (fill.idx == MSHR_W'(i))) begin
          filled_r[i] <= 1'b1;
        end
        if (fill_done_valid && (fill_done_idx == MSHR_W'(i))) begin
          active_r[i] <= 1'b0;
        end
        if (i_snp_chk_valid && snp_outstanding[i]) begin
          snooped_r[i] <= 1'b1;
          if (i_snp_chk_op == SNP_INV) begin
            poison_r[i]  <= 1'b1;
            discard_r[i] <= 1'b1;
          end
        end
        if (i_snp_chk_valid && snp_ev_owed[i] && (i_snp_chk_op != SNP_CUR)) begin
          ev_cancel_r[i] <= 1'b1;
        end
        if (i_go_valid && (i_go_idx == MSHR_W'(i))) begin
          go_r[i]   <= 1'b1;
          kind_r[i] <= i_go_kind;
          if (i_go_kind == GO_RETRY) begin
            discard_r[i] <= 1'b1;
          end
        end
        if (i_data_valid && (i_data_idx == MSHR_W'(i))) begin
          data_r[i] <= 1'b1;
        end
        if (i_rd_take && (rd_idx == MSHR_W'(i))) begin
          sent_r[i]          <= 1'b1;
          sent_old_r[i]      <= 1'b0;
          go_r[i]            <= 1'b0;
          data_r[i]          <= 1'b0;
          poison_r[i]        <= 1'b0;
          snooped_r[i]       <= 1'b0;
          ev_offered_r[i]    <= 1'b0;
          ev_done_r[i]       <= 1'b0;
          ev_cancel_r[i]     <= 1'b0;
          ev_taken_r[i]      <= 1'b0;
          ev_cancel_old_r[i] <= 1'b0;
          acted_r[i]         <= 1'b0;
        end
        if (cmd_alloc && (i_cmd.idx == MSHR_W'(i))) begin
          alloc_r[i]         <= 1'b1;
          active_r[i]        <= 1'b1;
          sent_r[i]          <= 1'b0;
          sent_old_r[i]      <= 1'b0;
          go_r[i]            <= 1'b0;
          data_r[i]          <= 1'b0;
          poison_r[i]        <= 1'b0;
          snooped_r[i]       <= 1'b0;
          discard_r[i]       <= 1'b0;
          filled_r[i]        <= 1'b0;
          filled_old_r[i]    <= 1'b0;
          ev_offered_r[i]    <= 1'b0;
          ev_done_r[i]       <= 1'b0;
          ev_cancel_r[i]     <= 1'b0;
          ev_taken_r[i]      <= 1'b0;
          ev_cancel_old_r[i] <= 1'b0;
          acted_r[i]         <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MSHRS; i++) begin
      if (cmd_alloc && (i_cmd.idx == MSHR_W'(i))) begin
        line_b_r[i] <= cmd_line_b;
        write_r[i]  <= i_cmd.write;
        nodata_r[i] <= i_cmd.rd_op == REQ_RD_OWN_NODATA;
      end
    end
  end

  // Track the watched request from its command to its delivery
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_out_r <= 1'b0;
    end else if (i_cmd_valid && cmd_watch) begin
      watch_out_r <= 1'b1;
    end else if (dlv_watch) begin
      watch_out_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid && cmd_watch) begin
      watch_mshr_r  <= i_cmd.idx;
      watch_write_r <= i_cmd.write;
    end
  end

  // Count the cycles in a row in which the neighbours accept while the
  // watched MSHR owes its fill or request, or the watched read its delivery
  assign accept = i_fill_ready && i_dlv_ready && i_dm_rd_ready && (i_rd_take == rd_take_ok)
                  && (i_ev_take == (ev_valid && ev_take_ok)) && (i_ev_done == ev_out_r)
                  && !i_snp_chk_valid;
  assign end_pending = active_r[watch_idx_r] && ended[watch_idx_r] && !acted_r[watch_idx_r]
                       && !(ev_offered_r[watch_idx_r] && !ev_done_r[watch_idx_r]
                         && !ev_cancel_r[watch_idx_r]);
  assign end_act = (fill_valid && (fill.idx == watch_idx_r)) || (rd_valid && (rd_idx == watch_idx_r))
                   || (ev_valid && ev_match[watch_idx_r]);
  assign end_retry = go_r[watch_idx_r] && (kind_r[watch_idx_r] == GO_RETRY);
  assign dlv_due = watch_out_r && !watch_write_r && sent_r[watch_mshr_r]
                   && !poison_r[watch_mshr_r]
                   && !(go_r[watch_mshr_r] && (kind_r[watch_mshr_r] == GO_RETRY))
                   && (data_r[watch_mshr_r] || ended[watch_mshr_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_wait_r <= '0;
      dlv_wait_r <= '0;
    end else begin
      end_wait_r <= (end_pending && accept && !end_act) ? end_wait_r + 1'b1 : '0;
      dlv_wait_r <= (dlv_due && accept && !dlv_watch) ? dlv_wait_r + 1'b1 : '0;
    end
  end

  // Check that a fill installs only the ended attempt of an MSHR, never a
  // poisoned or retried one, with its line and a state its GO grants
  a_fill_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !fill_valid || (active_r[fill.idx] && ended[fill.idx] && (kind_r[fill.idx] != GO_RETRY)
                    && !poison_r[fill.idx] && fill_line_ok[fill.idx] && !fill.tag_only
                    && !fill.device));
  a_fill_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fill_valid && fill_em) || (go_r[fill.idx] && !poison_r[fill.idx]
                                 && ((kind_r[fill.idx] == GO_E) || (kind_r[fill.idx] == GO_M))));
  a_fill_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !fill_valid || (fill.state == (write_r[fill.idx] ? LINE_M
                                   : (kind_r[fill.idx] == GO_S) ? LINE_S
                                   : (kind_r[fill.idx] == GO_E) ? LINE_E : LINE_M)));

  // Check that commits follow an ended attempt that was neither poisoned nor
  // retried, and squashes only an allocation with a discarded attempt
  a_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !commit_valid || (alloc_r[commit_idx] && ended[commit_idx] && !poison_r[commit_idx]
                      && (kind_r[commit_idx] != GO_RETRY)));
  a_squash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !squash_valid || (alloc_r[squash_idx] && discard_r[squash_idx]));

  // Check that a snoop of an outstanding request is answered RspI from the check
  a_snp_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_snp_chk_valid && (snp_outstanding != '0))
    || ((snp_chk.action == SCHK_ANSWERED) && (snp_chk.rsp == RSP_I) && (snp_chk.idx == snp_idx)));

  // Check that a request is presented once per attempt, with its own tag,
  // line and opcode, held until taken, and after a poisoned GO-E or GO-M
  // only once the CleanEvict was accepted
  a_rd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_valid || (rd_took_r && (rd == rd_prev_r))
    || (alloc_r[rd_idx] && active_r[rd_idx] && resend_ok[rd_idx]));
  a_rd_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_valid || ((rd.tag[HOST_TAG_W-1:MSHR_W] == {1'b0, BANK}) && (rd.line[BANK_W-1:0] == BANK)
                  && (rd_line == (line_b_r[rd_idx] ? LINE_B : LINE_A))
                  && (rd.op == (!write_r[rd_idx] ? REQ_RD_SHARED
                                : nodata_r[rd_idx] ? REQ_RD_OWN_NODATA : REQ_RD_OWN))));
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rd_valid_hist_r[0] && !rd_took_r) || (rd_valid && (rd == rd_prev_r)));

  // Check that host messages within the host rules raise no protocol error,
  // and that host-bias misses read nothing from device memory
  a_no_proto_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !proto_err);
  a_no_dm_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dm_rd_valid);

  // Check that a CleanEvict leaves only for a poisoned GO-E or GO-M
  a_ev_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ev_valid || (((ev_match & ended & poison_r & ~ev_done_r & ~ev_cancel_old_r) != '0)
                  && (ev.op == REQ_CLEAN_EVICT)));

  // Check that only an MSHR with no attempt in progress is offered, or one
  // whose fill is reported done in this cycle
  a_offer_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !free_avail || !active_r[free_idx] || (fill_done_valid && (fill_done_idx == free_idx)));

  // Check the watched request: delivered once, from its MSHR, with its kind,
  // a write only after its line was installed, and never left behind in an
  // MSHR that is offered again
  a_watch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !dlv_watch || (watch_out_r && (dlv.mshr == watch_mshr_r) && (dlv.resp == AXI_RESP_OKAY)
                   && (dlv.kind == (watch_write_r ? RES_WRITE : RES_READ))));
  a_watch_write_installed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(dlv_watch && watch_write_r) || filled_r[watch_mshr_r]);
  a_watch_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(watch_out_r && free_avail && (free_idx == watch_mshr_r)) || dlv_watch);

  // Check progress: an ended attempt of the watched MSHR offers its fill,
  // request or CleanEvict, and a due read its delivery, within the bounds
  a_end_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_wait_r < WAIT_W'(end_retry ? RETRY_BOUND : BOUND));
  a_dlv_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_wait_r < WAIT_W'(BOUND));

  // Reach an exclusive fill, the CleanEvict and the resend of a poisoned
  // attempt, a squash after GO-Retry and a speculative delivery of the
  // watched request
  c_fill_exclusive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_fire && fill_em);
  c_poisoned_evict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_valid);
  c_retry_squash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    squash_valid && go_r[squash_idx] && (kind_r[squash_idx] == GO_RETRY));
  c_poison_resend :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid && sent_r[rd_idx] && poison_r[rd_idx]);
  c_watch_merged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dlv_watch && (dlv.mshr == watch_mshr_r)
                                                          && dlv.spec);

`ifndef SYNTHESIS
  // Check the same in implication form
  a_fill_ended_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid |-> active_r[fill.idx] && ended[fill.idx] && (kind_r[fill.idx] != GO_RETRY)
                   && !poison_r[fill.idx]);
  a_fill_exclusive_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid && fill_em |-> go_r[fill.idx] && !poison_r[fill.idx] && (kind_r[fill.idx] != GO_S)
                              && (kind_r[fill.idx] != GO_RETRY));
  a_poisoned_no_fill_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_chk_valid && (i_snp_chk_op == SNP_INV) && (snp_outstanding != '0) && !i_rd_take
    |=> !(fill_valid && (fill.idx == $past(
      snp_idx
  ))));
  a_commit_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_valid |-> ended[commit_idx] && !poison_r[commit_idx]);
  a_squash_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) squash_valid |-> discard_r[squash_idx]);
  a_snp_outstanding_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_chk_valid && (snp_outstanding != '0) |-> snp_chk.action == SCHK_ANSWERED);
  a_rd_hold_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid && !i_rd_take |=> rd_valid && $stable(
      rd
  ));
  a_rd_once_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid && !(rd_took_r && (rd == rd_prev_r)) |-> resend_ok[rd_idx]);
  a_no_proto_err_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go_valid || i_data_valid |=> !proto_err);
  a_ev_poisoned_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_valid |-> (ev_match & ended & poison_r & ~ev_cancel_old_r) != '0);
  a_watch_once_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dlv_watch |-> watch_out_r && (dlv.mshr == watch_mshr_r));
  a_watch_single_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_watch |=> !watch_out_r);
  a_watch_kept_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_out_r && !dlv_watch |-> !(free_avail && (free_idx == watch_mshr_r)));
  a_end_progress_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_pending && accept && !end_retry) [* BOUND] |-> end_act);
  a_retry_progress_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_pending && accept && end_retry) [* RETRY_BOUND] |-> end_act);
  a_dlv_progress_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dlv_due && accept) [* BOUND] |-> dlv_watch);
`endif

endmodule

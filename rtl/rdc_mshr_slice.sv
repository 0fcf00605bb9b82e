// Miss tracker slice of one bank

module rdc_mshr_slice
  import rdc_pkg::*;
  import rdc_mshr_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag pipeline lookup
    input  logic      [BANK_LINE_W-1:0] i_cam_line,
    output mshr_cam_t                   o_cam,
    output logic      [      MSHRS-1:0] o_way_held,
    output logic                        o_free_avail,
    output logic      [     MSHR_W-1:0] o_free_idx,

    // Tag pipeline commands
    input logic                   i_cmd_valid,
    input mshr_cmd_t              i_cmd,
    input logic      [DATA_W-1:0] i_cmd_wdata,

    // Fills
    output logic               o_fill_valid,
    output fill_t              o_fill,
    output logic  [DATA_W-1:0] o_fill_data,
    input  logic               i_fill_ready,
    input  logic               i_fill_done_valid,
    input  logic  [MSHR_W-1:0] i_fill_done_idx,

    // Host read lane, taken when presented
    output logic    o_rd_valid,
    output req_rd_t o_rd,
    input  logic    i_rd_take,

    // CleanEvict after a poisoned GO-E or GO-M
    output logic    o_ev_valid,
    output req_ev_t o_ev,
    input  logic    i_ev_take,
    input  logic    i_ev_done,

    // Host responses for this bank; the data follows its tag by one cycle
    input logic                  i_go_valid,
    input logic     [MSHR_W-1:0] i_go_idx,
    input go_kind_e              i_go_kind,
    input logic                  i_data_valid,
    input logic     [MSHR_W-1:0] i_data_idx,
    input logic     [DATA_W-1:0] i_data,

    // Device-memory reads
    output logic                o_dm_rd_valid,
    output dm_rd_t              o_dm_rd,
    input  logic                i_dm_rd_ready,
    input  logic                i_dm_rdata_valid,
    output logic                o_dm_rdata_ready,
    input  logic   [MSHR_W-1:0] i_dm_rdata_idx,
    input  logic   [DATA_W-1:0] i_dm_rdata,
    input  logic                i_dm_rdata_err,

    // Deliveries to the ports
    output logic              o_dlv_valid,
    output dlv_t              o_dlv,
    output logic [DATA_W-1:0] o_dlv_data,
    input  logic              i_dlv_ready,

    // Speculation tracker
    output logic                o_commit_valid,
    output logic   [MSHR_W-1:0] o_commit_idx,
    output logic                o_squash_valid,
    output logic   [MSHR_W-1:0] o_squash_idx,
    output epoch_t [ MSHRS-1:0] o_epoch,

    // Snoop check; the line comes one cycle ahead of the valid
    input  logic                       i_snp_chk_valid,
    input  logic     [BANK_LINE_W-1:0] i_snp_chk_line,
    input  snp_op_e                    i_snp_chk_op,
    output snp_chk_t                   o_snp_chk,

    // Wake events, errors and counters
    output logic [ MSHR_CNT_W-1:0] o_free_count,
    output logic [      MSHRS-1:0] o_wake_mshr,
    output logic                   o_proto_err,
    output logic                   o_dm_rd_err,
    output logic [LINE_ADDR_W-1:0] o_dm_rd_err_line,
    output logic                   o_retry_evt,

    // Ownership walk; the slice needs only the snapshot, base and mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_ctl_t       i_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [2:0] i_walk_quota,
    output logic            o_walk_avail,
    output logic            o_snap_busy,
    output logic            o_match_busy
);

  localparam int DLV_DEPTH = 3;
  localparam int USED_W = $clog2(DLV_DEPTH + 3);

  // Host messages, registered at the slice
  logic                                        go_valid_r;
  go_kind_e                                    go_kind_r;
  go_kind_e                                    go_kind_read_r;
  logic                                        go_retry_r;
  logic     [      MSHRS-1:0]                  go_fit;
  logic     [      MSHRS-1:0]                  go_sel_r;
  logic                                        data_valid_r;
  logic     [     MSHR_W-1:0]                  data_idx_r;
  logic     [      MSHRS-1:0]                  data_sel_r;
  logic                                        go_other_r;

  // MSHR state and status
  ctl_t     [      MSHRS-1:0]                  ctl;
  info_t    [      MSHRS-1:0]                  info;
  logic     [      MSHRS-1:0]                  active;
  logic     [      MSHRS-1:0]                  has_data;
  logic     [      MSHRS-1:0]                  epoch_go;
  logic     [      MSHRS-1:0]                  expect_data;
  logic     [      MSHRS-1:0]                  list_full;
  logic     [      MSHRS-1:0][  NUM_PORTS-1:0] spec_full;
  logic     [      MSHRS-1:0][      ENT_W-1:0] ent_first;
  logic     [      MSHRS-1:0][      ENT_W-1:0] ent_wait;
  logic     [      MSHRS-1:0]                  ent_wait_any;

  // Work and events of every MSHR
  logic     [      MSHRS-1:0]                  dlv_req;
  logic     [      MSHRS-1:0]                  fill_req;
  logic     [      MSHRS-1:0]                  rd_req;
  logic     [      MSHRS-1:0]                  dm_req;
  logic     [      MSHRS-1:0]                  ev_req;
  logic     [      MSHRS-1:0]                  free_now;
  logic     [      MSHRS-1:0]                  settled;
  logic     [      MSHRS-1:0]                  go_ok;
  logic     [      MSHRS-1:0]                  data_ok;
  logic     [      MSHRS-1:0]                  end_good;
  logic     [      MSHRS-1:0]                  commit_pend;
  logic     [      MSHRS-1:0]                  dm_err;
  logic     [      MSHRS-1:0]                  queued;
  logic                                        alloc_queued;
  logic     [      MSHRS-1:0]                  sent;
  logic     [      MSHRS-1:0]                  ev_shown;
  logic     [      MSHRS-1:0]                  ev_waiting;
  logic     [      MSHRS-1:0]                  ev_accepted;
  logic     [      MSHRS-1:0]                  snp_poison;
  logic     [      MSHRS-1:0]                  snp_unupgrade;
  logic     [      MSHRS-1:0]                  snp_cancel_ev;
  logic     [      MSHRS-1:0]                  snp_drop_ev;
  logic                                        host_wr;

  // Free index
  logic                                        free_avail_r;
  logic     [     MSHR_W-1:0]                  free_idx_r;
  logic                                        free_avail_nxt;
  logic     [     MSHR_W-1:0]                  free_idx_nxt;
  logic                                        offer_prev_valid_r;
  logic     [     MSHR_W-1:0]                  offer_prev_idx_r;
  logic     [      MSHRS-1:0]                  free_other;
  logic     [     MSHR_W-1:0]                  free_other_idx;
  logic                                        free_done;
  logic                                        free_again;
  logic                                        cmd_alloc;
  logic                                        cmd_merge;

  // Device-memory data
  logic                                        dm_head_valid;
  logic     [     MSHR_W-1:0]                  dm_head_idx;
  logic                                        dm_head_err;
  logic                                        dm_head_ok;
  logic                                        dm_pop;

  // Delivery straight from arriving data
  logic                                        byp_fire;
  dlv_t                                        byp_dlv;

  // Fill buffer read operations
  logic                                        op_free;
  logic     [     USED_W-1:0]                  dlv_used;
  logic                                        dlv_landing;
  logic                                        fill_busy;
  logic                                        load_fill;
  logic                                        load_dlv;
  logic     [      MSHRS-1:0]                  dlv_grant;
  logic                                        op_fill_sel;
  logic     [     MSHR_W-1:0]                  op_idx;
  logic     [     MSHR_W-1:0]                  op_busy_idx;
  logic                                        op_need_w;
  logic                                        op_need_h;
  logic     [     STRB_W-1:0]                  op_mask;
  dlv_t                                        op_dlv;
  fill_t                                       op_fill;
  logic                                        dlv_pop;
  logic                                        direct_fill;
  fill_t                                       direct_info;
  logic     [      MSHRS-1:0]                  fill_sel;
  logic                                        wrow_room;
  logic                                        wrow_done;
  logic     [     MSHR_W-1:0]                  wrow_done_idx;

  // Wake events, taken from the state a cycle after it changed
  phase_e   [      MSHRS-1:0]                  phase_prev_r;
  logic     [      MSHRS-1:0][MERGE_DEPTH-1:0] busy_prev_r;
  logic     [      MSHRS-1:0]                  event_r;
  logic     [      MSHRS-1:0]                  wake_r;
  logic     [ MSHR_CNT_W-1:0]                  free_count;
  logic     [ MSHR_CNT_W-1:0]                  free_count_r;

  // Error pulses
  logic                                        proto_err_r;
  logic                                        dm_rd_err_r;
  logic     [BANK_LINE_W-1:0]                  dm_rd_err_line_r;
  logic     [LINE_ADDR_W-1:0]                  dm_rd_err_line;
  logic                                        retry_evt_r;

  // Check the GO kind against the request before the register. An MSHR allocated at this edge
  // does not wait for a GO in the next cycle, so its old request fields do no harm.
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      go_fit[i] = i_go_valid && i_go_idx == MSHR_W'(i)
               && !(i_go_kind == GO_S && info[i].rd_op != REQ_RD_SHARED)
               && !(i_go_kind == GO_M && info[i].rd_op == REQ_RD_SHARED);
    end
  end

  // Register the host messages before they touch the table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_valid_r   <= 1'b0;
      go_sel_r     <= '0;
      data_valid_r <= 1'b0;
      data_sel_r   <= '0;
      go_other_r   <= 1'b0;
    end else begin
      go_valid_r   <= i_go_valid;
      go_sel_r     <= go_fit;
      data_valid_r <= i_data_valid;
      data_sel_r   <= i_data_valid ? (MSHRS'(1) << i_data_idx) : '0;
      go_other_r   <= i_go_valid && !(i_data_valid && i_go_idx == i_data_idx);
    end
  end

  // Keep one copy of the GO kind per consumer and decode GO-Retry here, to keep the kind off the
  // wide enables behind it
  always_ff @(posedge i_clk) begin
    go_kind_r      <= i_go_kind;
    go_kind_read_r <= i_go_kind;
    go_retry_r     <= i_go_kind == GO_RETRY;
    data_idx_r     <= i_data_idx;
  end

  assign host_wr = |data_ok;

  // MSHR table
  rdc_mshr_table u_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_valid      (i_cmd_valid),
      .i_cmd            (i_cmd),
      .i_go_sel         (go_sel_r),
      .i_go_kind        (go_kind_r),
      .i_go_retry       (go_retry_r),
      .i_data_sel       (data_sel_r),
      .i_dm_pop         (dm_pop),
      .i_dm_idx         (dm_head_idx),
      .i_dm_err         (dm_head_err),
      .o_dm_ok          (dm_head_ok),
      .i_dlv_load       (load_dlv),
      .i_dlv_sel        (dlv_grant),
      .i_byp_fire       (byp_fire),
      .i_byp_sel        (data_sel_r),
      .i_dlv_pop        (dlv_pop),
      .i_dlv_pop_idx    (o_dlv.mshr),
      .i_alloc_queued   (alloc_queued),
      .i_queued         (queued),
      .i_sent           (sent),
      .i_ev_accepted    (ev_accepted),
      .i_snp_poison     (snp_poison),
      .i_snp_unupgrade  (snp_unupgrade),
      .i_snp_cancel_ev  (snp_cancel_ev),
      .i_snp_drop_ev    (snp_drop_ev),
      .i_fill_sel       (fill_sel),
      .i_fill_done_valid(i_fill_done_valid),
      .i_fill_done_idx  (i_fill_done_idx),
      .i_wrow_done      (wrow_done),
      .i_wrow_done_idx  (wrow_done_idx),
      .o_ctl            (ctl),
      .o_info           (info),
      .o_active         (active),
      .o_has_data       (has_data),
      .o_epoch_go       (epoch_go),
      .o_expect_data    (expect_data),
      .o_list_full      (list_full),
      .o_spec_full      (spec_full),
      .o_ent_first      (ent_first),
      .o_ent_wait       (ent_wait),
      .o_ent_wait_any   (ent_wait_any),
      .o_dlv_req        (dlv_req),
      .o_fill_req       (fill_req),
      .o_rd_req         (rd_req),
      .o_dm_req         (dm_req),
      .o_ev_req         (ev_req),
      .o_free_now       (free_now),
      .o_settled        (settled),
      .o_go_ok          (go_ok),
      .o_data_ok        (data_ok),
      .o_end_good       (end_good),
      .o_dm_err         (dm_err),
      .o_commit_valid   (o_commit_valid),
      .o_commit_idx     (o_commit_idx),
      .o_squash_valid   (o_squash_valid),
      .o_squash_idx     (o_squash_idx)
  );

  // Tag pipeline CAM and snoop check
  rdc_mshr_lookup #(
      .BANK(BANK)
  ) u_lookup (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctl            (ctl),
      .i_info           (info),
      .i_active         (active),
      .i_has_data       (has_data),
      .i_epoch_go       (epoch_go),
      .i_list_full      (list_full),
      .i_spec_full      (spec_full),
      .i_cam_line       (i_cam_line),
      .o_cam            (o_cam),
      .o_way_held       (o_way_held),
      .i_alloc_valid    (cmd_alloc),
      .i_alloc_idx      (i_cmd.idx),
      .i_alloc_line     (i_cmd.line),
      .i_alloc_walk     (i_cmd.walk),
      .i_alloc_upgrade  (i_cmd.upgrade),
      .i_free_now       (free_now),
      .i_settled        (settled),
      .i_fill_done_valid(i_fill_done_valid),
      .i_fill_done_idx  (i_fill_done_idx),
      .i_free_avail_nxt (free_avail_nxt),
      .i_snp_chk_valid  (i_snp_chk_valid),
      .i_snp_chk_line   (i_snp_chk_line),
      .i_snp_chk_op     (i_snp_chk_op),
      .o_snp_chk        (o_snp_chk),
      .i_go_ok          (go_ok),
      .i_go_kind        (go_kind_r),
      .i_go_retry       (go_retry_r),
      .i_ev_shown       (ev_shown),
      .i_ev_take        (i_ev_take),
      .i_ev_waiting     (ev_waiting),
      .i_ev_done        (i_ev_done),
      .o_snp_poison     (snp_poison),
      .o_snp_unupgrade  (snp_unupgrade),
      .o_snp_cancel_ev  (snp_cancel_ev),
      .o_snp_drop_ev    (snp_drop_ev),
      .i_snap           (i_walk.snap),
      .i_op_base        (i_walk.base),
      .i_op_mask        (i_walk.mask),
      .i_walk_quota     (i_walk_quota),
      .o_walk_avail     (o_walk_avail),
      .o_snap_busy      (o_snap_busy),
      .o_match_busy     (o_match_busy)
  );

  // Host read lane, device-memory reads and CleanEvicts
  rdc_mshr_issue #(
      .BANK(BANK)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (cmd_alloc && !i_cmd.device),
      .i_alloc_idx   (i_cmd.idx),
      .i_alloc_line  (i_cmd.line),
      .i_alloc_op    (i_cmd.rd_op),
      .o_alloc_queued(alloc_queued),
      .i_info        (info),
      .i_rd_req      (rd_req),
      .i_dm_req      (dm_req),
      .i_ev_req      (ev_req),
      .i_ev_hold     (i_snp_chk_valid),
      .i_ev_cancel   (snp_cancel_ev),
      .o_queued      (queued),
      .o_sent        (sent),
      .o_ev_shown    (ev_shown),
      .o_ev_waiting  (ev_waiting),
      .o_ev_accepted (ev_accepted),
      .o_rd_valid    (o_rd_valid),
      .o_rd          (o_rd),
      .i_rd_take     (i_rd_take),
      .o_dm_rd_valid (o_dm_rd_valid),
      .o_dm_rd       (o_dm_rd),
      .i_dm_rd_ready (i_dm_rd_ready),
      .o_ev_valid    (o_ev_valid),
      .o_ev          (o_ev),
      .i_ev_take     (i_ev_take),
      .i_ev_done     (i_ev_done)
  );

  // Free index: the next offer is another free MSHR, because the one offered now may be taken in
  // this cycle. Only the last free MSHR is offered again, so that a request retried at a fixed
  // period cannot keep missing it. The tag pipeline treats an offer that its C4 op is allocating as
  // stale.
  assign cmd_alloc = i_cmd_valid && i_cmd.op == MCMD_ALLOC;
  assign cmd_merge = i_cmd_valid && i_cmd.op == MCMD_MERGE;

  // Search idle MSHRs from registers only. An allocation now always takes the previous offer, so
  // that offer is left out for a cycle instead of decoding the command into the search.
  always_comb begin
    free_other_idx = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      free_other[i] = ctl[i].phase == PH_IDLE
                   && !(offer_prev_valid_r && offer_prev_idx_r == MSHR_W'(i))
                   && !(free_avail_r && free_idx_r == MSHR_W'(i));
      if (free_other[i]) begin
        free_other_idx = MSHR_W'(i);
      end
    end
  end

  // Offer an MSHR that frees on its fill done now when no idle one is left
  always_comb begin
    free_done = i_fill_done_valid && settled[i_fill_done_idx]
             && !(cmd_merge && i_cmd.idx == i_fill_done_idx);
    free_again = free_avail_r && ctl[free_idx_r].phase == PH_IDLE
              && !(cmd_alloc && i_cmd.idx == free_idx_r);
    if (|free_other) begin
      free_idx_nxt = free_other_idx;
    end else if (free_done) begin
      free_idx_nxt = i_fill_done_idx;
    end else begin
      free_idx_nxt = free_idx_r;
    end
    free_avail_nxt = ((|free_other) || free_done || free_again) && wrow_room;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_avail_r       <= 1'b0;
      free_idx_r         <= '0;
      offer_prev_valid_r <= 1'b0;
      offer_prev_idx_r   <= '0;
    end else begin
      free_avail_r       <= free_avail_nxt;
      free_idx_r         <= free_idx_nxt;
      offer_prev_valid_r <= free_avail_r;
      offer_prev_idx_r   <= free_idx_r;
    end
  end

  assign o_free_avail = free_avail_r;
  assign o_free_idx   = free_idx_r;

  // Fill buffer read scheduling and fills straight from arriving data
  rdc_mshr_read #(
      .DLV_DEPTH(DLV_DEPTH)
  ) u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctl         (ctl),
      .i_info        (info),
      .i_epoch_go    (epoch_go),
      .i_expect_data (expect_data),
      .i_spec_full   (spec_full),
      .i_ent_first   (ent_first),
      .i_ent_wait    (ent_wait),
      .i_ent_wait_any(ent_wait_any),
      .i_dlv_req     (dlv_req),
      .i_fill_req    (fill_req),
      .i_commit_pend (commit_pend),
      .i_go_valid    (go_valid_r),
      .i_go_kind     (go_kind_read_r),
      .i_go_retry    (go_retry_r),
      .i_go_other    (go_other_r),
      .i_data_valid  (data_valid_r),
      .i_data_sel    (data_sel_r),
      .i_data_idx    (data_idx_r),
      .i_go_ok       (go_ok),
      .i_data_ok     (data_ok),
      .i_end_good    (end_good),
      .i_op_free     (op_free),
      .i_dlv_used    (dlv_used),
      .i_dlv_landing (dlv_landing),
      .i_fill_busy   (fill_busy),
      .o_byp_fire    (byp_fire),
      .o_byp_dlv     (byp_dlv),
      .o_load_fill   (load_fill),
      .o_load_dlv    (load_dlv),
      .o_dlv_grant   (dlv_grant),
      .o_op_fill_sel (op_fill_sel),
      .o_op_idx      (op_idx),
      .o_op_need_w   (op_need_w),
      .o_op_need_h   (op_need_h),
      .o_op_dlv      (op_dlv),
      .i_op_busy_idx (op_busy_idx),
      .o_op_mask     (op_mask),
      .o_op_fill     (op_fill),
      .o_direct_fill (direct_fill),
      .o_direct_info (direct_info),
      .o_fill_sel    (fill_sel)
  );

  assign dlv_pop = o_dlv_valid && i_dlv_ready;

  // Fill buffer and its read and write paths
  rdc_mshr_fbuf #(
      .DLV_DEPTH(DLV_DEPTH)
  ) u_fbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_host_slot    (data_valid_r),
      .i_host_wr      (host_wr),
      .i_host_idx     (data_idx_r),
      .i_host_data    (i_data),
      .i_wrow_push    (cmd_alloc && i_cmd.write),
      .i_wrow_idx     (i_cmd.idx),
      .i_wrow_data    (i_cmd_wdata),
      .o_wrow_room    (wrow_room),
      .o_wrow_done    (wrow_done),
      .o_wrow_done_idx(wrow_done_idx),
      .i_dm_valid     (i_dm_rdata_valid),
      .o_dm_ready     (o_dm_rdata_ready),
      .i_dm_idx       (i_dm_rdata_idx),
      .i_dm_data      (i_dm_rdata),
      .i_dm_err       (i_dm_rdata_err),
      .o_dm_head_valid(dm_head_valid),
      .o_dm_head_idx  (dm_head_idx),
      .o_dm_head_err  (dm_head_err),
      .i_dm_head_ok   (dm_head_ok),
      .o_dm_pop       (dm_pop),
      .o_op_free      (op_free),
      .i_op_load      (load_fill || load_dlv),
      .i_op_fill      (op_fill_sel),
      .i_op_idx       (op_idx),
      .i_op_need_w    (op_need_w),
      .i_op_need_h    (op_need_h),
      .i_op_dlv       (op_dlv),
      .o_op_idx       (op_busy_idx),
      .i_op_mask      (op_mask),
      .i_op_fill_info (op_fill),
      .o_dlv_used     (dlv_used),
      .o_dlv_landing  (dlv_landing),
      .o_fill_busy    (fill_busy),
      .i_byp_push     (byp_fire),
      .i_byp_dlv      (byp_dlv),
      .o_dlv_valid    (o_dlv_valid),
      .o_dlv          (o_dlv),
      .o_dlv_data     (o_dlv_data),
      .i_dlv_ready    (i_dlv_ready),
      .i_fill_direct  (direct_fill),
      .i_fill_info    (direct_info),
      .o_fill_valid   (o_fill_valid),
      .o_fill         (o_fill),
      .o_fill_data    (o_fill_data),
      .i_fill_ready   (i_fill_ready)
  );

  // Epoch of every MSHR
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      o_epoch[i].attempt = ctl[i].attempt;
      o_epoch[i].go      = epoch_go[i];
      commit_pend[i]     = ctl[i].commit_pend;
    end
  end

  // Wake on data, GO, poison, phase change and freed merge places, one cycle after the change
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_prev_r <= {MSHRS{PH_IDLE}};
      busy_prev_r  <= '0;
      event_r      <= '0;
      wake_r       <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        logic [MERGE_DEPTH-1:0] busy;
        for (int e = 0; e < MERGE_DEPTH; e++) begin
          busy[e] = ctl[i].ent[e].state != ENT_FREE;
        end
        phase_prev_r[i] <= ctl[i].phase;
        busy_prev_r[i] <= busy;
        wake_r[i] <= event_r[i] || (ctl[i].phase != phase_prev_r[i]) || (|(busy_prev_r[i] & ~busy));
      end
      event_r <= go_ok | data_ok | snp_poison;
    end
  end

  // Count the idle MSHRs for the tag bank's grants
  always_comb begin
    free_count = '0;
    for (int i = 0; i < MSHRS; i++) begin
      free_count += MSHR_CNT_W'(ctl[i].phase == PH_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= '0;
    end else begin
      free_count_r <= free_count;
    end
  end

  // Error pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_err_r <= 1'b0;
      dm_rd_err_r <= 1'b0;
      retry_evt_r <= 1'b0;
    end else begin
      proto_err_r <= (go_valid_r && !(|go_ok)) || (data_valid_r && !host_wr)
                  || (dm_pop && !dm_head_ok);
      dm_rd_err_r <= |dm_err;
      retry_evt_r <= (|go_ok) && go_retry_r;
    end
  end

  // Keep the line of the failed read, so that the error register reads it from a flop
  always_ff @(posedge i_clk) begin
    if (|dm_err) begin
      dm_rd_err_line_r <= info[dm_head_idx].line;
    end
  end

  assign dm_rd_err_line = {dm_rd_err_line_r, BANK};

  assign o_wake_mshr = wake_r;
  assign o_free_count = free_count_r;
  assign o_proto_err = proto_err_r;
  assign o_dm_rd_err = dm_rd_err_r;
  assign o_dm_rd_err_line = dm_rd_err_line;
  assign o_retry_evt = retry_evt_r;

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = dm_head_valid;

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_alloc |-> $past(
      free_avail_r
  ) && i_cmd.idx == $past(
      free_idx_r
  ));
  a_offered_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_avail_r |-> ctl[free_idx_r].phase == PH_IDLE);

  // The tag pipeline counts on the held way from the cycle after the allocation
  a_offered_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_avail_r |-> !o_way_held[free_idx_r]);
  a_held_after_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_alloc && !(i_cmd.walk && !i_cmd.upgrade) |=> o_way_held[$past(
      i_cmd.idx
  )]);
  a_no_em_when_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> !ctl[o_fill.idx].poisoned);
  a_direct_fill_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_fill |=> o_commit_valid && o_commit_idx == $past(
      data_idx_r
  ) && !ctl[o_commit_idx].commit_pend);
  a_direct_fill_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_fill |-> data_ok[data_idx_r] && !info[data_idx_r].walk && !ctl[data_idx_r].poisoned
                    && !snp_poison[data_idx_r]);
  a_byp_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) byp_fire |-> data_ok[data_idx_r]);

  // Walker misses never deliver, and only an upgrade walker fills, with the tag alone
  a_walk_no_dlv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dlv_valid |-> !info[o_dlv.mshr].walk);
  a_walk_no_byp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) byp_fire |-> !info[data_idx_r].walk);
  a_tag_only_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> o_fill.tag_only == info[o_fill.idx].walk);
  a_tag_only_upgrade :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && o_fill.tag_only |-> ctl[o_fill.idx].upgrade && o_fill.device
                                        && o_fill.state == LINE_E);
  a_walk_no_spec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_commit_valid |-> !info[o_commit_idx].walk) and (o_squash_valid |-> !info[o_squash_idx].walk));
  a_to_device_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && info[o_fill.idx].to_device |-> o_fill.device);
`endif

endmodule

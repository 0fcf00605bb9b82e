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
    input  logic      [      SET_W-1:0] i_rsv_set,
    output logic      [   NUM_WAYS-1:0] o_rsv_ways,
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
    output logic                   o_wake_mshr_any,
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
  logic     [      MSHRS-1:0]                  go_ok;
  logic     [      MSHRS-1:0]                  data_ok;
  logic     [      MSHRS-1:0]                  end_good;
  logic     [      MSHRS-1:0]                  commit_pend;
  logic     [      MSHRS-1:0]                  dm_err;
  logic     [      MSHRS-1:0]                  queued;
  logic                                        alloc_queued;
  logic     [      MSHRS-1:0]                  sent;
  logic     [      MSHRS-1:0]                  ev_presented;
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
  logic     [      MSHRS-1:0]                  free_vec;
  logic     [      MSHRS-1:0]                  free_other;
  logic     [     MSHR_W-1:0]                  free_other_idx;
  logic                                        free_again;
  logic                                        cmd_alloc;

  // Device-memory data
  logic                                        dm_head_valid;
  logic     [     MSHR_W-1:0]                  dm_head_idx;
  logic                                        dm_head_err;
  logic                                        dm_head_ok;
  logic                                        dm_pop;

  // Delivery straight from arriving data
  logic                                        byp_fire;
  logic     [      ENT_W-1:0]                  byp_ent;
  logic                                        byp_spec;
  dlv_t                                        byp_dlv;

  // Fill buffer read operations
  logic                                        op_free;
  logic     [     USED_W-1:0]                  dlv_used;
  logic                                        dlv_landing;
  logic                                        fill_busy;
  logic                                        load_fill;
  logic                                        load_dlv;
  logic     [      MSHRS-1:0]                  fill_req_r;
  logic     [      MSHRS-1:0]                  dlv_req_r;
  logic     [      MSHRS-1:0]                  dlv_grant;
  logic     [     MSHR_W-1:0]                  dlv_pick;
  logic     [      MSHRS-1:0]                  fill_grant;
  logic     [     MSHR_W-1:0]                  fill_pick;
  logic     [      ENT_W-1:0]                  dlv_ent;
  logic                                        op_spec;
  logic     [     MSHR_W-1:0]                  op_idx;
  logic                                        op_need_w;
  logic                                        op_need_h;
  logic     [     STRB_W-1:0]                  op_mask;
  dlv_t                                        op_dlv;
  fill_t                                       op_fill;
  logic                                        dlv_pop;
  logic                                        direct_fill;
  fill_t                                       direct_info;
  logic                                        fill_issue;
  logic     [     MSHR_W-1:0]                  fill_issue_idx;
  logic                                        wrow_room;
  logic                                        wrow_done;
  logic     [     MSHR_W-1:0]                  wrow_done_idx;

  // Wake events, taken from the state a cycle after it changed
  phase_e   [      MSHRS-1:0]                  phase_prev_r;
  logic     [      MSHRS-1:0][MERGE_DEPTH-1:0] busy_prev_r;
  logic     [      MSHRS-1:0]                  event_r;
  logic     [      MSHRS-1:0]                  wake_r;
  logic                                        wake_any_r;

  // Error pulses
  logic                                        proto_err_r;
  logic                                        dm_rd_err_r;
  logic     [     MSHR_W-1:0]                  dm_rd_err_idx_r;
  logic     [LINE_ADDR_W-1:0]                  dm_rd_err_line;
  logic                                        retry_evt_r;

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
      go_sel_r     <= i_go_valid ? (MSHRS'(1) << i_go_idx) : '0;
      data_valid_r <= i_data_valid;
      data_sel_r   <= i_data_valid ? (MSHRS'(1) << i_data_idx) : '0;
      go_other_r   <= i_go_valid && !(i_data_valid && i_go_idx == i_data_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    go_kind_r  <= i_go_kind;
    data_idx_r <= i_data_idx;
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
      .i_data_sel       (data_sel_r),
      .i_dm_pop         (dm_pop),
      .i_dm_idx         (dm_head_idx),
      .i_dm_err         (dm_head_err),
      .o_dm_ok          (dm_head_ok),
      .i_dlv_load       (load_dlv),
      .i_dlv_idx        (dlv_pick),
      .i_dlv_ent        (dlv_ent),
      .i_dlv_spec       (op_spec),
      .i_byp_fire       (byp_fire),
      .i_byp_sel        (data_sel_r),
      .i_byp_ent        (byp_ent),
      .i_byp_spec       (byp_spec),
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
      .i_fill_load      (fill_issue),
      .i_fill_idx       (fill_issue_idx),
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctl           (ctl),
      .i_info          (info),
      .i_active        (active),
      .i_has_data      (has_data),
      .i_epoch_go      (epoch_go),
      .i_list_full     (list_full),
      .i_spec_full     (spec_full),
      .i_cam_line      (i_cam_line),
      .o_cam           (o_cam),
      .i_rsv_set       (i_rsv_set),
      .o_rsv_ways      (o_rsv_ways),
      .i_alloc_valid   (cmd_alloc),
      .i_alloc_idx     (i_cmd.idx),
      .i_alloc_line    (i_cmd.line),
      .i_alloc_walk    (i_cmd.walk),
      .i_free_now      (free_now),
      .i_free_avail_nxt(free_avail_nxt),
      .i_snp_chk_valid (i_snp_chk_valid),
      .i_snp_chk_line  (i_snp_chk_line),
      .i_snp_chk_op    (i_snp_chk_op),
      .o_snp_chk       (o_snp_chk),
      .i_go_ok         (go_ok),
      .i_go_kind       (go_kind_r),
      .i_ev_presented  (ev_presented),
      .i_ev_accepted   (ev_accepted),
      .o_snp_poison    (snp_poison),
      .o_snp_unupgrade (snp_unupgrade),
      .o_snp_cancel_ev (snp_cancel_ev),
      .o_snp_drop_ev   (snp_drop_ev),
      .i_snap          (i_walk.snap),
      .i_op_base       (i_walk.base),
      .i_op_mask       (i_walk.mask),
      .i_walk_quota    (i_walk_quota),
      .o_walk_avail    (o_walk_avail),
      .o_snap_busy     (o_snap_busy),
      .o_match_busy    (o_match_busy)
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
      .o_ev_presented(ev_presented),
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

  // Free index: an MSHR freeing now counts, the one allocated now does not. The next offer is
  // another free MSHR, because the one offered now may be taken in this cycle. Only the last free
  // MSHR is offered again, so that a request retried at a fixed period cannot keep missing it. The
  // tag pipeline treats an offer that its C4 op is allocating as stale.
  assign cmd_alloc = i_cmd_valid && i_cmd.op == MCMD_ALLOC;

  always_comb begin
    free_other_idx = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      free_vec[i] = (ctl[i].phase == PH_IDLE || free_now[i])
                 && !(cmd_alloc && i_cmd.idx == MSHR_W'(i));
      free_other[i] = free_vec[i] && !(free_avail_r && free_idx_r == MSHR_W'(i));
      if (free_other[i]) begin
        free_other_idx = MSHR_W'(i);
      end
    end
    free_again = free_avail_r && free_vec[free_idx_r];
    free_idx_nxt = (|free_other) ? free_other_idx : free_idx_r;
    free_avail_nxt = ((|free_other) || free_again) && wrow_room;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_avail_r <= 1'b0;
      free_idx_r   <= '0;
    end else begin
      free_avail_r <= free_avail_nxt;
      free_idx_r   <= free_idx_nxt;
    end
  end

  assign o_free_avail = free_avail_r;
  assign o_free_idx   = free_idx_r;

  // Deliver to the first waiting reader from the arriving data, selected one-hot by its tag
  always_comb begin
    logic [MSHRS-1:0] can;
    byp_ent  = '0;
    byp_spec = 1'b0;
    byp_dlv  = '0;
    for (int i = 0; i < MSHRS; i++) begin
      logic [PORT_W-1:0] port;
      logic              spec;
      port = ctl[i].ent[ent_wait[i]].port;
      spec = !epoch_go[i];
      can[i] = data_ok[i] && ent_wait_any[i] && !info[i].write && !ctl[i].poisoned
            && !(go_ok[i] && go_kind_r == GO_RETRY) && (!spec || !spec_full[i][port]);
      if (data_sel_r[i]) begin
        byp_ent               = byp_ent | ent_wait[i];
        byp_spec              = byp_spec | spec;
        byp_dlv.port          = byp_dlv.port | port;
        byp_dlv.slot          = byp_dlv.slot | ctl[i].ent[ent_wait[i]].slot;
        byp_dlv.epoch.attempt = byp_dlv.epoch.attempt | ctl[i].attempt;
      end
    end
    byp_fire         = (|can) && dlv_used < USED_W'(DLV_DEPTH) && !dlv_landing;
    byp_dlv.kind     = RES_READ;
    byp_dlv.resp     = AXI_RESP_OKAY;
    byp_dlv.spec     = byp_spec;
    byp_dlv.mshr     = data_idx_r;
    byp_dlv.epoch.go = !byp_spec;
  end

  // Pick the next fill buffer read, fills first, from the requests of the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_req_r <= '0;
      dlv_req_r  <= '0;
    end else begin
      fill_req_r <= fill_req;
      dlv_req_r  <= dlv_req;
    end
  end

  rdc_rr_arb #(
      .N(MSHRS),
      .ADVANCE_ONLY_ON_GRANT(1'b1)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fill_req_r),
      .i_advance  (load_fill),
      .o_grant    (fill_grant),
      .o_grant_idx(fill_pick)
  );

  rdc_rr_arb #(
      .N(MSHRS),
      .ADVANCE_ONLY_ON_GRANT(1'b1)
  ) u_dlv_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (dlv_req_r),
      .i_advance  (load_dlv),
      .o_grant    (dlv_grant),
      .o_grant_idx(dlv_pick)
  );

  always_comb begin
    // A fill pick that turns out stale leaves the port idle for a cycle rather than lengthen the
    // delivery decision
    load_fill = op_free && (|(fill_grant & fill_req)) && !fill_busy;
    load_dlv  = op_free && !((|fill_req_r) && !fill_busy) && (|(dlv_grant & dlv_req))
             && (dlv_used + USED_W'(byp_fire)) < USED_W'(DLV_DEPTH);
  end

  // Fill of one MSHR under the GO it was granted
  function automatic fill_t fill_of(input logic [MSHR_W-1:0] idx, input info_t [MSHRS-1:0] mshr,
                                    input go_kind_e kind);
    fill_t fill;
    fill.idx = idx;
    fill.set = mshr[idx].line[SET_W-1:0];
    fill.tag = mshr[idx].line[SET_W+:TAG_W];
    fill.way = mshr[idx].way;
    // Misses of a host-to-device flip, the walker's included, install device-bias lines
    fill.device = mshr[idx].device || mshr[idx].to_device || mshr[idx].walk;
    fill.tag_only = mshr[idx].walk;
    if (mshr[idx].write) begin
      fill.state = LINE_M;
    end else if (mshr[idx].device || mshr[idx].walk) begin
      fill.state = LINE_E;
    end else begin
      case (kind)
        GO_S:    fill.state = LINE_S;
        GO_E:    fill.state = LINE_E;
        default: fill.state = LINE_M;
      endcase
    end
    return fill;
  endfunction

  // Fill a read miss straight from its arriving data when the attempt ends with it. The commit
  // goes out in the same cycle, because no other MSHR can have one pending or ending now, and the
  // fill register and the fill queue must both be empty.
  always_comb begin
    direct_fill = data_valid_r && (|(data_sel_r & end_good)) && !info[data_idx_r].write
               && !go_other_r && !(|commit_pend) && !fill_busy && !(|fill_req_r);
    direct_info = fill_of(data_idx_r, info, go_valid_r ? go_kind_r : ctl[data_idx_r].go_kind);
    fill_issue = load_fill || direct_fill;
    fill_issue_idx = direct_fill ? data_idx_r : fill_pick;
  end

  // Build the read operation
  always_comb begin
    logic ent_write;
    logic d_err;
    dlv_ent = ent_first[dlv_pick];
    ent_write = ctl[dlv_pick].ent[dlv_ent].write;
    d_err = ctl[dlv_pick].err;

    op_spec = !ent_write && !d_err && !epoch_go[dlv_pick];
    op_dlv.port = ctl[dlv_pick].ent[dlv_ent].port;
    op_dlv.slot = ctl[dlv_pick].ent[dlv_ent].slot;
    op_dlv.kind = ent_write ? RES_WRITE : RES_READ;
    op_dlv.resp = d_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    op_dlv.spec = op_spec;
    op_dlv.mshr = dlv_pick;
    op_dlv.epoch.attempt = ctl[dlv_pick].attempt;
    op_dlv.epoch.go = epoch_go[dlv_pick];

    op_fill = fill_of(fill_pick, info, ctl[fill_pick].go_kind);

    if (load_fill) begin
      op_idx    = fill_pick;
      op_need_w = info[fill_pick].write;
      op_need_h = expect_data[fill_pick];
      op_mask   = info[fill_pick].mask;
    end else begin
      op_idx    = dlv_pick;
      op_need_w = !ent_write && !d_err && info[dlv_pick].write;
      op_need_h = !ent_write && !d_err && expect_data[dlv_pick];
      op_mask   = info[dlv_pick].mask;
    end
  end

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
      .i_op_fill      (load_fill),
      .i_op_idx       (op_idx),
      .i_op_need_w    (op_need_w),
      .i_op_need_h    (op_need_h),
      .i_op_mask      (op_mask),
      .i_op_dlv       (op_dlv),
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

  // Error pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_any_r  <= 1'b0;
      proto_err_r <= 1'b0;
      dm_rd_err_r <= 1'b0;
      retry_evt_r <= 1'b0;
    end else begin
      wake_any_r <= (|free_now) || (free_avail_nxt && !free_avail_r);
      proto_err_r <= (go_valid_r && !(|go_ok)) || (data_valid_r && !host_wr)
                  || (dm_pop && !dm_head_ok);
      dm_rd_err_r <= |dm_err;
      retry_evt_r <= (|go_ok) && go_kind_r == GO_RETRY;
    end
  end

  // Keep the index and read the line in the cycle of the pulse, while the MSHR still holds it
  always_ff @(posedge i_clk) begin
    if (|dm_err) begin
      dm_rd_err_idx_r <= dm_head_idx;
    end
  end

  assign dm_rd_err_line = {info[dm_rd_err_idx_r].line, BANK};

  assign o_wake_mshr = wake_r;
  assign o_wake_mshr_any = wake_any_r;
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
  a_no_em_when_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> !ctl[o_fill.idx].poisoned);
  a_direct_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) direct_fill |-> !load_fill);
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
  a_walk_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_dlv |-> !info[dlv_pick].walk);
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

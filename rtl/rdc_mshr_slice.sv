// Miss tracker slice of one bank

module rdc_mshr_slice
  import rdc_pkg::*;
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

    // Host responses for this bank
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

    // Snoop check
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
    output logic                   o_retry_evt
);

  localparam int ENT_W = $clog2(MERGE_DEPTH);
  localparam int SPEC_CNT_W = $clog2(MERGE_DEPTH + 1);
  localparam int OUT_CNT_W = 3;
  localparam int BACKOFF_W = $clog2(RETRY_BACKOFF + 1);
  localparam int DLV_DEPTH = 3;
  localparam int USED_W = $clog2(DLV_DEPTH + 3);

  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_SEND    = 3'd1,
    PH_WAIT    = 3'd2,
    PH_BACKOFF = 3'd3,
    PH_EVICT   = 3'd4,
    PH_FILL    = 3'd5,
    PH_DONE    = 3'd6
  } phase_e;

  typedef enum logic [1:0] {
    ENT_FREE = 2'd0,
    ENT_WAIT = 2'd1,
    ENT_SPEC = 2'd2
  } ent_state_e;

  // Requester on the merge list
  typedef struct packed {
    ent_state_e        state;
    logic              write;
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
  } ent_t;

  // Control state of one MSHR
  typedef struct packed {
    phase_e                 phase;
    logic                   queued;
    logic                   upgrade;
    logic                   go_in;
    go_kind_e               go_kind;
    logic                   data_in;
    logic                   poisoned;
    logic                   err;
    logic                   fill_issued;
    logic                   wrow_pend;
    logic                   commit_pend;
    logic                   squash_pend;
    logic [ATTEMPT_W-1:0]   attempt;
    logic [BACKOFF_W-1:0]   backoff;
    logic [OUT_CNT_W-1:0]   out_cnt;
    ent_t [MERGE_DEPTH-1:0] ent;
  } ctl_t;

  // Request fields fixed at allocation
  typedef struct packed {
    logic [BANK_LINE_W-1:0] line;
    logic [WAY_W-1:0]       way;
    logic                   device;
    req_rd_e                rd_op;
    logic                   write;
    logic [STRB_W-1:0]      mask;
  } info_t;

  ctl_t                                       ctl_r            [MSHRS];
  ctl_t                                       ctl_nxt          [MSHRS];
  info_t                                      info_r           [MSHRS];

  // Per-MSHR status
  logic    [      MSHRS-1:0]                  active;
  logic    [      MSHRS-1:0]                  epoch_go;
  logic    [      MSHRS-1:0]                  expect_data;
  logic    [      MSHRS-1:0]                  line_ok;
  logic    [      MSHRS-1:0]                  err_done;
  logic    [      MSHRS-1:0]                  has_data;
  logic    [      MSHRS-1:0]                  list_full;
  logic    [ SPEC_CNT_W-1:0]                  spec_cnt         [MSHRS] [NUM_PORTS];
  logic    [      MSHRS-1:0][MERGE_DEPTH-1:0] ent_ready;
  logic    [      ENT_W-1:0]                  ent_first        [MSHRS];
  logic    [      ENT_W-1:0]                  ent_free         [MSHRS];

  // Work requests of every MSHR
  logic    [      MSHRS-1:0]                  dlv_req;
  logic    [      MSHRS-1:0]                  fill_req;
  logic    [      MSHRS-1:0]                  rd_req;
  logic    [      MSHRS-1:0]                  dm_req;
  logic    [      MSHRS-1:0]                  ev_req;
  logic    [      MSHRS-1:0]                  free_now;

  // Lookups
  logic    [      MSHRS-1:0]                  cam_match;
  logic    [      MSHRS-1:0]                  snp_match;

  // Free index
  logic                                       free_avail_r;
  logic    [     MSHR_W-1:0]                  free_idx_r;
  logic                                       free_avail_nxt;
  logic    [     MSHR_W-1:0]                  free_idx_nxt;
  logic    [      MSHRS-1:0]                  free_vec;

  // Commands
  logic                                       cmd_alloc;
  logic                                       cmd_merge;

  // Host messages
  logic                                       go_ok;
  logic                                       go_retry;
  logic                                       data_ok;

  // Device-memory data
  logic                                       dm_head_valid;
  logic    [     MSHR_W-1:0]                  dm_head_idx;
  logic                                       dm_head_err;
  logic                                       dm_head_ok;
  logic                                       dm_pop;

  // Per-MSHR events of this cycle
  logic    [      MSHRS-1:0]                  e_go;
  logic    [      MSHRS-1:0]                  e_retry;
  logic    [      MSHRS-1:0]                  e_data;
  logic    [      MSHRS-1:0]                  e_dm_data;
  logic    [      MSHRS-1:0]                  e_dm_err;
  logic    [      MSHRS-1:0]                  e_end_good;
  logic    [      MSHRS-1:0]                  e_end_poisoned;
  logic    [      MSHRS-1:0]                  e_poison;
  logic    [      MSHRS-1:0]                  e_unupgrade;
  logic    [      MSHRS-1:0]                  e_commit;
  logic    [      MSHRS-1:0]                  e_squash;

  // Snoop check
  logic                                       snp_hit;
  logic    [     MSHR_W-1:0]                  snp_idx;
  logic                                       snp_poison;
  logic                                       snp_unupgrade;
  logic                                       snp_cancel_ev;

  // Delivery straight from arriving data
  logic                                       byp_fire;
  logic    [      ENT_W-1:0]                  byp_ent;
  logic                                       byp_found;
  logic                                       byp_spec;
  dlv_t                                       byp_dlv;

  // Fill buffer read operations
  logic                                       op_free;
  logic    [     USED_W-1:0]                  dlv_used;
  logic                                       dlv_landing;
  logic                                       fill_busy;
  logic                                       load_fill;
  logic                                       load_dlv;
  logic    [      MSHRS-1:0]                  dlv_grant;
  logic    [     MSHR_W-1:0]                  dlv_pick;
  logic    [      MSHRS-1:0]                  fill_grant;
  logic    [     MSHR_W-1:0]                  fill_pick;
  logic    [      ENT_W-1:0]                  dlv_ent;
  logic                                       op_spec;
  logic    [     MSHR_W-1:0]                  op_idx;
  logic                                       op_need_w;
  logic                                       op_need_h;
  logic    [     STRB_W-1:0]                  op_mask;
  dlv_t                                       op_dlv;
  fill_t                                      op_fill;
  logic                                       dlv_pop;
  logic                                       wrow_room;
  logic                                       wrow_done;
  logic    [     MSHR_W-1:0]                  wrow_done_idx;

  // Host read lane register
  logic                                       rd_valid_r;
  logic    [     MSHR_W-1:0]                  rd_idx_r;
  req_rd_t                                    rd_r;
  logic                                       rd_load;
  logic    [      MSHRS-1:0]                  rd_grant;
  logic    [     MSHR_W-1:0]                  rd_pick;

  // Device-memory read register
  logic                                       dm_valid_r;
  logic    [     MSHR_W-1:0]                  dm_idx_r;
  dm_rd_t                                     dm_r;
  logic                                       dm_load;
  logic                                       dm_issued;
  logic    [      MSHRS-1:0]                  dm_grant;
  logic    [     MSHR_W-1:0]                  dm_pick;

  // CleanEvict register
  logic                                       ev_valid_r;
  logic    [     MSHR_W-1:0]                  ev_idx_r;
  req_ev_t                                    ev_r;
  logic                                       ev_wait_r;
  logic    [     MSHR_W-1:0]                  ev_wait_idx_r;
  logic                                       ev_load;
  logic    [      MSHRS-1:0]                  ev_grant;
  logic    [     MSHR_W-1:0]                  ev_pick;

  // Commit and squash emission
  logic    [      MSHRS-1:0]                  commit_cand;
  logic    [      MSHRS-1:0]                  squash_cand;
  logic                                       commit_any;
  logic                                       squash_any;
  logic    [     MSHR_W-1:0]                  commit_pick;
  logic    [     MSHR_W-1:0]                  squash_pick;
  logic                                       commit_valid_r;
  logic    [     MSHR_W-1:0]                  commit_idx_r;
  logic                                       squash_valid_r;
  logic    [     MSHR_W-1:0]                  squash_idx_r;

  // Wake events and error pulses
  logic    [      MSHRS-1:0]                  wake_nxt;
  logic    [      MSHRS-1:0]                  wake_r;
  logic                                       wake_any_r;
  logic                                       proto_err_r;
  logic                                       dm_rd_err_r;
  logic    [LINE_ADDR_W-1:0]                  dm_rd_err_line_r;
  logic                                       retry_evt_r;

  // Derive per-MSHR status
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      active[i] = (ctl_r[i].phase != PH_IDLE) && (ctl_r[i].phase != PH_DONE);
      epoch_go[i] = ctl_r[i].go_in && !ctl_r[i].poisoned;
      expect_data[i] = info_r[i].rd_op != REQ_RD_OWN_NODATA;
      has_data[i]    = (ctl_r[i].phase == PH_WAIT && ctl_r[i].data_in && !ctl_r[i].poisoned)
                    || ctl_r[i].phase == PH_FILL;
      err_done[i] = ctl_r[i].phase == PH_DONE && ctl_r[i].err;
      line_ok[i]     = (has_data[i] || (ctl_r[i].phase == PH_DONE && !ctl_r[i].err))
                    && !(info_r[i].write && ctl_r[i].wrow_pend);

      list_full[i] = 1'b1;
      ent_free[i] = '0;
      for (int e = MERGE_DEPTH - 1; e >= 0; e--) begin
        if (ctl_r[i].ent[e].state == ENT_FREE) begin
          list_full[i] = 1'b0;
          ent_free[i]  = ENT_W'(e);
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        spec_cnt[i][p] = '0;
        for (int e = 0; e < MERGE_DEPTH; e++) begin
          if (ctl_r[i].ent[e].state == ENT_SPEC && ctl_r[i].ent[e].port == PORT_W'(p)) begin
            spec_cnt[i][p] = spec_cnt[i][p] + 1'b1;
          end
        end
      end
    end
  end

  // Requesters ready for a delivery
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      ent_first[i] = '0;
      for (int e = MERGE_DEPTH - 1; e >= 0; e--) begin
        logic spec_room;
        spec_room = spec_cnt[i][ctl_r[i].ent[e].port] < SPEC_CNT_W'(SPEC_PER_PORT);
        ent_ready[i][e] = ctl_r[i].ent[e].state == ENT_WAIT
                       && (ctl_r[i].ent[e].write
                           ? ctl_r[i].phase == PH_DONE
                           : ((line_ok[i] && (epoch_go[i] || spec_room)) || err_done[i]));
        if (ent_ready[i][e]) begin
          ent_first[i] = ENT_W'(e);
        end
      end
      dlv_req[i] = (|ent_ready[i]) && (ctl_r[i].out_cnt != '1);
    end
  end

  // Other work of every MSHR
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic no_deliveries;
      logic list_empty;
      no_deliveries = ctl_r[i].out_cnt == '0;
      list_empty = 1'b1;
      for (int e = 0; e < MERGE_DEPTH; e++) begin
        if (ctl_r[i].ent[e].state != ENT_FREE) begin
          list_empty = 1'b0;
        end
      end
      fill_req[i] = ctl_r[i].phase == PH_FILL && !ctl_r[i].fill_issued
                 && !(info_r[i].write && ctl_r[i].wrow_pend) && !ctl_r[i].commit_pend;
      // A resend waits for older deliveries so that no attempt count can wrap under them
      rd_req[i] = ctl_r[i].phase == PH_SEND && !info_r[i].device && !ctl_r[i].queued
               && no_deliveries && !ctl_r[i].squash_pend;
      dm_req[i] = ctl_r[i].phase == PH_SEND && info_r[i].device && !ctl_r[i].queued;
      ev_req[i] = ctl_r[i].phase == PH_EVICT && !ctl_r[i].queued;
      free_now[i] = ctl_r[i].phase == PH_DONE && list_empty && no_deliveries
                 && !ctl_r[i].wrow_pend && !ctl_r[i].commit_pend && !ctl_r[i].squash_pend
                 && !(cmd_merge && i_cmd.idx == MSHR_W'(i));
    end
  end

  // Tag pipeline lookup
  always_comb begin
    o_cam = '0;
    o_rsv_ways = '0;
    for (int i = 0; i < MSHRS; i++) begin
      cam_match[i] = active[i] && info_r[i].line == i_cam_line;
      if (cam_match[i]) begin
        o_cam.hit      = 1'b1;
        o_cam.idx      = o_cam.idx | MSHR_W'(i);
        o_cam.write    = o_cam.write | info_r[i].write;
        o_cam.upgrade  = o_cam.upgrade | ctl_r[i].upgrade;
        o_cam.has_data = o_cam.has_data | has_data[i];
        o_cam.go       = o_cam.go | epoch_go[i];
        o_cam.poisoned = o_cam.poisoned | ctl_r[i].poisoned;
        o_cam.full     = o_cam.full | list_full[i];
        o_cam.device   = o_cam.device | info_r[i].device;
        for (int p = 0; p < NUM_PORTS; p++) begin
          o_cam.spec_full[p] = o_cam.spec_full[p] | (spec_cnt[i][p] >= SPEC_CNT_W'(SPEC_PER_PORT));
        end
      end
      if (active[i] && info_r[i].line[SET_W-1:0] == i_rsv_set) begin
        o_rsv_ways[info_r[i].way] = 1'b1;
      end
    end
  end

  // Commands from the tag pipeline
  assign cmd_alloc = i_cmd_valid && i_cmd.op == MCMD_ALLOC;
  assign cmd_merge = i_cmd_valid && i_cmd.op == MCMD_MERGE;

  // Free index: skip the one just offered, which the pipeline may be taking now
  always_comb begin
    free_idx_nxt = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      free_vec[i] = ctl_r[i].phase == PH_IDLE
                 && !(cmd_alloc && i_cmd.idx == MSHR_W'(i))
                 && !(free_avail_r && free_idx_r == MSHR_W'(i));
      if (free_vec[i]) begin
        free_idx_nxt = MSHR_W'(i);
      end
    end
    free_avail_nxt = (|free_vec) && wrow_room;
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

  // Check host messages
  always_comb begin
    go_ok = i_go_valid && ctl_r[i_go_idx].phase == PH_WAIT && !info_r[i_go_idx].device
         && !ctl_r[i_go_idx].go_in
         && !(i_go_kind == GO_S && info_r[i_go_idx].rd_op != REQ_RD_SHARED);
    go_retry = go_ok && i_go_kind == GO_RETRY;
    data_ok = i_data_valid && ctl_r[i_data_idx].phase == PH_WAIT && !info_r[i_data_idx].device
           && info_r[i_data_idx].rd_op != REQ_RD_OWN_NODATA && !ctl_r[i_data_idx].data_in;
    dm_head_ok = ctl_r[dm_head_idx].phase == PH_WAIT && info_r[dm_head_idx].device
              && !ctl_r[dm_head_idx].data_in;
  end

  // Deliver to the first waiting reader from the arriving data
  always_comb begin
    logic [PORT_W-1:0] byp_port;
    byp_found = 1'b0;
    byp_ent   = '0;
    for (int e = MERGE_DEPTH - 1; e >= 0; e--) begin
      if (ctl_r[i_data_idx].ent[e].state == ENT_WAIT && !ctl_r[i_data_idx].ent[e].write) begin
        byp_found = 1'b1;
        byp_ent   = ENT_W'(e);
      end
    end
    byp_port = ctl_r[i_data_idx].ent[byp_ent].port;
    byp_spec = !epoch_go[i_data_idx];
    byp_fire = data_ok && byp_found && !info_r[i_data_idx].write && !ctl_r[i_data_idx].poisoned
            && !(go_retry && i_go_idx == i_data_idx)
            && (!byp_spec || spec_cnt[i_data_idx][byp_port] < SPEC_CNT_W'(SPEC_PER_PORT))
            && dlv_used < USED_W'(DLV_DEPTH) && !dlv_landing;
    byp_dlv.port = byp_port;
    byp_dlv.slot = ctl_r[i_data_idx].ent[byp_ent].slot;
    byp_dlv.kind = RES_READ;
    byp_dlv.resp = AXI_RESP_OKAY;
    byp_dlv.spec = byp_spec;
    byp_dlv.mshr = i_data_idx;
    byp_dlv.epoch.attempt = ctl_r[i_data_idx].attempt;
    byp_dlv.epoch.go = epoch_go[i_data_idx];
  end

  // Snoop check, after any GO or data of this cycle
  always_comb begin
    logic   go_now;
    logic   outstanding;
    logic   go_seen;
    logic   s_device;
    logic   s_poisoned;
    logic   s_upgrade;
    logic   ev_presented;
    phase_e s_phase;
    snp_hit = 1'b0;
    snp_idx = '0;
    for (int i = 0; i < MSHRS; i++) begin
      snp_match[i] = active[i] && info_r[i].line == i_snp_chk_line;
      if (snp_match[i]) begin
        snp_hit = 1'b1;
        snp_idx = snp_idx | MSHR_W'(i);
      end
    end
    s_phase = ctl_r[snp_idx].phase;
    s_device = info_r[snp_idx].device;
    s_poisoned = ctl_r[snp_idx].poisoned;
    s_upgrade = ctl_r[snp_idx].upgrade;
    go_now = go_ok && i_go_idx == snp_idx;
    ev_presented = (ev_wait_r && ev_wait_idx_r == snp_idx)
                || (ev_valid_r && i_ev_take && ev_idx_r == snp_idx);
    outstanding = s_phase == PH_WAIT && !s_device && !ctl_r[snp_idx].go_in && !go_now;
    go_seen = !s_device && ((s_phase == PH_WAIT && (ctl_r[snp_idx].go_in || (go_now && !go_retry)))
                            || s_phase == PH_FILL);

    o_snp_chk.action = SCHK_LOOKUP;
    o_snp_chk.rsp = RSP_I;
    o_snp_chk.idx = snp_idx;
    snp_poison = 1'b0;
    snp_unupgrade = 1'b0;
    snp_cancel_ev = 1'b0;
    if (!snp_hit || s_device) begin
      o_snp_chk.action = SCHK_LOOKUP;
    end else if (outstanding) begin
      o_snp_chk.action = SCHK_ANSWERED;
      if (s_poisoned) begin
        o_snp_chk.rsp = RSP_I;
      end else if (i_snp_chk_op == SNP_INV) begin
        snp_poison = 1'b1;
        if (s_upgrade) begin
          o_snp_chk.action = SCHK_INV_TAGS;
          snp_unupgrade = 1'b1;
        end
      end else if (s_upgrade) begin
        o_snp_chk.rsp = RSP_S;
      end
    end else if (go_seen) begin
      if (s_poisoned) begin
        o_snp_chk.action = SCHK_ANSWERED;
      end else begin
        o_snp_chk.action = SCHK_WAIT_FILL;
      end
    end else if (s_phase == PH_EVICT) begin
      // A CleanEvict not yet presented is handled like a clean E writeback entry
      o_snp_chk.action = SCHK_ANSWERED;
      if (!ev_presented && i_snp_chk_op != SNP_INV) begin
        o_snp_chk.rsp = RSP_S;
      end
      snp_cancel_ev = !ev_presented && i_snp_chk_op != SNP_CUR;
    end else if (s_upgrade && i_snp_chk_op == SNP_INV) begin
      // Not yet sent: drop the S copy here so that later checks stop answering RspS
      o_snp_chk.action = SCHK_INV_TAGS;
      snp_unupgrade = 1'b1;
    end
    snp_poison    = snp_poison && i_snp_chk_valid;
    snp_unupgrade = snp_unupgrade && i_snp_chk_valid;
    snp_cancel_ev = snp_cancel_ev && i_snp_chk_valid;
  end

  // Per-MSHR events
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic go_nxt;
      logic data_nxt;
      e_go[i] = go_ok && i_go_idx == MSHR_W'(i);
      e_retry[i] = e_go[i] && go_retry;
      e_data[i] = data_ok && i_data_idx == MSHR_W'(i);
      e_dm_data[i] = dm_pop && dm_head_ok && !dm_head_err && dm_head_idx == MSHR_W'(i);
      e_dm_err[i] = dm_pop && dm_head_ok && dm_head_err && dm_head_idx == MSHR_W'(i);
      e_poison[i] = snp_poison && snp_idx == MSHR_W'(i);
      e_unupgrade[i] = snp_unupgrade && snp_idx == MSHR_W'(i);
      go_nxt = ctl_r[i].go_in || (e_go[i] && !e_retry[i]);
      data_nxt = ctl_r[i].data_in || e_data[i] || !expect_data[i];
      e_end_good[i] = ctl_r[i].phase == PH_WAIT && !info_r[i].device && !e_retry[i]
                   && ((e_go[i] && !e_retry[i]) || e_data[i]) && go_nxt && data_nxt;
      e_end_poisoned[i] = e_end_good[i] && ctl_r[i].poisoned;
      e_end_good[i] = e_end_good[i] && !ctl_r[i].poisoned;
      e_commit[i] = e_end_good[i];
      e_squash[i] = e_poison[i] || (e_retry[i] && !ctl_r[i].poisoned);
    end
  end

  // Pick one commit and one squash per cycle
  always_comb begin
    commit_pick = '0;
    squash_pick = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      commit_cand[i] = ctl_r[i].commit_pend || e_commit[i];
      squash_cand[i] = ctl_r[i].squash_pend || e_squash[i];
      if (commit_cand[i]) begin
        commit_pick = MSHR_W'(i);
      end
      if (squash_cand[i]) begin
        squash_pick = MSHR_W'(i);
      end
    end
    commit_any = |commit_cand;
    squash_any = |squash_cand;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_valid_r <= 1'b0;
      squash_valid_r <= 1'b0;
      commit_idx_r   <= '0;
      squash_idx_r   <= '0;
    end else begin
      commit_valid_r <= commit_any;
      squash_valid_r <= squash_any;
      commit_idx_r   <= commit_pick;
      squash_idx_r   <= squash_pick;
    end
  end

  assign o_commit_valid = commit_valid_r;
  assign o_commit_idx   = commit_idx_r;
  assign o_squash_valid = squash_valid_r;
  assign o_squash_idx   = squash_idx_r;

  // Pick the next fill buffer read: fills first
  rdc_rr_arb #(
      .N(MSHRS)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fill_req),
      .i_advance  (load_fill),
      .o_grant    (fill_grant),
      .o_grant_idx(fill_pick)
  );

  rdc_rr_arb #(
      .N(MSHRS)
  ) u_dlv_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (dlv_req),
      .i_advance  (load_dlv),
      .o_grant    (dlv_grant),
      .o_grant_idx(dlv_pick)
  );

  always_comb begin
    load_fill = op_free && (|fill_req) && !fill_busy;
    load_dlv  = op_free && !load_fill && (|dlv_req)
             && (dlv_used + USED_W'(byp_fire)) < USED_W'(DLV_DEPTH);
  end

  // Build the read operation
  always_comb begin
    logic              ent_write;
    logic              d_err;
    logic [STRB_W-1:0] d_mask;
    dlv_ent              = ent_first[dlv_pick];
    ent_write            = ctl_r[dlv_pick].ent[dlv_ent].write;
    d_err                = ctl_r[dlv_pick].err;
    d_mask               = info_r[dlv_pick].mask;

    op_spec              = !ent_write && !d_err && !epoch_go[dlv_pick];
    op_dlv.port          = ctl_r[dlv_pick].ent[dlv_ent].port;
    op_dlv.slot          = ctl_r[dlv_pick].ent[dlv_ent].slot;
    op_dlv.kind          = ent_write ? RES_WRITE : RES_READ;
    op_dlv.resp          = d_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    op_dlv.spec          = op_spec;
    op_dlv.mshr          = dlv_pick;
    op_dlv.epoch.attempt = ctl_r[dlv_pick].attempt;
    op_dlv.epoch.go      = epoch_go[dlv_pick];

    op_fill.idx          = fill_pick;
    op_fill.set          = info_r[fill_pick].line[SET_W-1:0];
    op_fill.tag          = info_r[fill_pick].line[SET_W+:TAG_W];
    op_fill.way          = info_r[fill_pick].way;
    op_fill.device       = info_r[fill_pick].device;
    if (info_r[fill_pick].write) begin
      op_fill.state = LINE_M;
    end else if (info_r[fill_pick].device) begin
      op_fill.state = LINE_E;
    end else begin
      case (ctl_r[fill_pick].go_kind)
        GO_S:    op_fill.state = LINE_S;
        GO_E:    op_fill.state = LINE_E;
        default: op_fill.state = LINE_M;
      endcase
    end

    if (load_fill) begin
      op_idx    = fill_pick;
      op_need_w = info_r[fill_pick].write;
      op_need_h = expect_data[fill_pick];
      op_mask   = info_r[fill_pick].mask;
    end else begin
      op_idx    = dlv_pick;
      op_need_w = !ent_write && !d_err && info_r[dlv_pick].write;
      op_need_h = !ent_write && !d_err && expect_data[dlv_pick];
      op_mask   = d_mask;
    end
  end

  assign dlv_pop = o_dlv_valid && i_dlv_ready;

  // Host read lane register
  rdc_rr_arb #(
      .N(MSHRS)
  ) u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rd_req),
      .i_advance  (rd_load),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_pick)
  );

  assign rd_load = (!rd_valid_r || i_rd_take) && (|rd_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else if (rd_load) begin
      rd_valid_r <= 1'b1;
    end else if (i_rd_take) begin
      rd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_load) begin
      rd_idx_r  <= rd_pick;
      rd_r.op   <= info_r[rd_pick].rd_op;
      rd_r.line <= {info_r[rd_pick].line, BANK};
      rd_r.tag  <= {1'b0, BANK, rd_pick};
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd = rd_r;

  // Device-memory read register
  rdc_rr_arb #(
      .N(MSHRS)
  ) u_dm_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (dm_req),
      .i_advance  (dm_load),
      .o_grant    (dm_grant),
      .o_grant_idx(dm_pick)
  );

  assign dm_issued = dm_valid_r && i_dm_rd_ready;
  assign dm_load   = (!dm_valid_r || dm_issued) && (|dm_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dm_valid_r <= 1'b0;
    end else if (dm_load) begin
      dm_valid_r <= 1'b1;
    end else if (dm_issued) begin
      dm_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dm_load) begin
      dm_idx_r  <= dm_pick;
      dm_r.idx  <= dm_pick;
      dm_r.line <= {info_r[dm_pick].line, BANK};
    end
  end

  assign o_dm_rd_valid = dm_valid_r;
  assign o_dm_rd = dm_r;

  // CleanEvict register, one in flight per slice
  rdc_rr_arb #(
      .N(MSHRS)
  ) u_ev_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ev_req),
      .i_advance  (ev_load),
      .o_grant    (ev_grant),
      .o_grant_idx(ev_pick)
  );

  assign ev_load = !ev_valid_r && !ev_wait_r && (|ev_req) && !(snp_cancel_ev && ev_pick == snp_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r    <= 1'b0;
      ev_wait_r     <= 1'b0;
      ev_wait_idx_r <= '0;
    end else begin
      if (ev_load) begin
        ev_valid_r <= 1'b1;
      end else if (snp_cancel_ev && ev_idx_r == snp_idx) begin
        ev_valid_r <= 1'b0;
      end else if (i_ev_take) begin
        ev_valid_r    <= 1'b0;
        ev_wait_r     <= 1'b1;
        ev_wait_idx_r <= ev_idx_r;
      end
      if (i_ev_done) begin
        ev_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_load) begin
      ev_idx_r  <= ev_pick;
      ev_r.op   <= REQ_CLEAN_EVICT;
      ev_r.line <= {info_r[ev_pick].line, BANK};
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev = ev_r;

  // Next state of every MSHR
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      ctl_t c;
      logic [OUT_CNT_W-1:0] out_inc;
      logic [OUT_CNT_W-1:0] out_dec;
      logic drop_spec;
      c = ctl_r[i];

      // Deliveries decided now
      out_inc = '0;
      if (load_dlv && dlv_pick == MSHR_W'(i)) begin
        c.ent[dlv_ent].state = op_spec ? ENT_SPEC : ENT_FREE;
        out_inc = out_inc + 1'b1;
      end
      if (byp_fire && i_data_idx == MSHR_W'(i)) begin
        c.ent[byp_ent].state = byp_spec ? ENT_SPEC : ENT_FREE;
        out_inc = out_inc + 1'b1;
      end
      out_dec   = OUT_CNT_W'(dlv_pop && o_dlv.mshr == MSHR_W'(i));
      c.out_cnt = c.out_cnt + out_inc - out_dec;

      // Merge a reader
      if (cmd_merge && i_cmd.idx == MSHR_W'(i)) begin
        c.ent[ent_free[i]].state = ENT_WAIT;
        c.ent[ent_free[i]].write = 1'b0;
        c.ent[ent_free[i]].port  = i_cmd.port;
        c.ent[ent_free[i]].slot  = i_cmd.slot;
      end

      // Request issue
      if ((rd_load && rd_pick == MSHR_W'(i)) || (dm_load && dm_pick == MSHR_W'(i))
          || (ev_load && ev_pick == MSHR_W'(i))) begin
        c.queued = 1'b1;
      end
      if ((i_rd_take && rd_idx_r == MSHR_W'(i)) || (dm_issued && dm_idx_r == MSHR_W'(i))) begin
        c.phase  = PH_WAIT;
        c.queued = 1'b0;
      end
      if (i_ev_done && ev_wait_r && ev_wait_idx_r == MSHR_W'(i)) begin
        c.phase  = PH_SEND;
        c.queued = 1'b0;
      end

      // Retry backoff
      if (c.phase == PH_BACKOFF) begin
        if (c.backoff == '0) begin
          c.phase = PH_SEND;
        end else begin
          c.backoff = c.backoff - 1'b1;
        end
      end

      // Host data and GO
      if (e_data[i]) begin
        c.data_in = 1'b1;
      end
      if (e_go[i]) begin
        c.go_in   = !e_retry[i];
        c.go_kind = i_go_kind;
      end

      // Device-memory data is final on arrival
      if (e_dm_data[i]) begin
        c.data_in = 1'b1;
        c.go_in   = 1'b1;
        c.phase   = PH_FILL;
      end
      if (e_dm_err[i]) begin
        c.err   = 1'b1;
        c.phase = PH_DONE;
      end

      // Attempt end, retry and poison
      drop_spec = 1'b0;
      if (e_end_good[i]) begin
        c.phase   = PH_FILL;
        drop_spec = 1'b1;
      end
      if (e_end_poisoned[i]) begin
        c.phase    = (c.go_kind == GO_S) ? PH_SEND : PH_EVICT;
        c.go_in    = 1'b0;
        c.data_in  = 1'b0;
        c.poisoned = 1'b0;
      end
      if (e_retry[i]) begin
        if (!c.poisoned) begin
          c.attempt = c.attempt + 1'b1;
        end
        c.phase    = PH_BACKOFF;
        c.backoff  = BACKOFF_W'(RETRY_BACKOFF - 1);
        c.go_in    = 1'b0;
        c.data_in  = 1'b0;
        c.poisoned = 1'b0;
        drop_spec  = 1'b1;
      end
      if (e_poison[i]) begin
        c.poisoned = 1'b1;
        c.attempt  = c.attempt + 1'b1;
        drop_spec  = 1'b1;
      end
      if (e_unupgrade[i]) begin
        c.upgrade = 1'b0;
      end
      if (snp_cancel_ev && snp_idx == MSHR_W'(i)) begin
        c.phase  = PH_SEND;
        c.queued = 1'b0;
      end
      if (drop_spec) begin
        for (int e = 0; e < MERGE_DEPTH; e++) begin
          if (c.ent[e].state == ENT_SPEC) begin
            c.ent[e].state = ENT_FREE;
          end
        end
      end

      // Commit and squash emission
      c.commit_pend = commit_cand[i] && !(commit_any && commit_pick == MSHR_W'(i));
      c.squash_pend = squash_cand[i] && !(squash_any && squash_pick == MSHR_W'(i));

      // Fill
      if (load_fill && fill_pick == MSHR_W'(i)) begin
        c.fill_issued = 1'b1;
      end
      if (i_fill_done_valid && i_fill_done_idx == MSHR_W'(i)) begin
        c.phase = PH_DONE;
      end
      if (wrow_done && wrow_done_idx == MSHR_W'(i)) begin
        c.wrow_pend = 1'b0;
      end

      // Free
      if (free_now[i]) begin
        c.phase = PH_IDLE;
      end

      // Allocate
      if (cmd_alloc && i_cmd.idx == MSHR_W'(i)) begin
        c.queued      = 1'b0;
        c.upgrade     = i_cmd.upgrade;
        c.data_in     = 1'b0;
        c.poisoned    = 1'b0;
        c.err         = 1'b0;
        c.fill_issued = 1'b0;
        c.wrow_pend   = i_cmd.write;
        c.backoff     = '0;
        c.out_cnt     = '0;
        // A device-bias full-line write needs no read
        if (i_cmd.device && i_cmd.rd_op == REQ_RD_OWN_NODATA) begin
          c.phase = PH_FILL;
          c.go_in = 1'b1;
        end else begin
          c.phase = PH_SEND;
          c.go_in = 1'b0;
        end
        for (int e = 0; e < MERGE_DEPTH; e++) begin
          c.ent[e].state = ENT_FREE;
        end
        c.ent[0].state = ENT_WAIT;
        c.ent[0].write = i_cmd.write;
        c.ent[0].port  = i_cmd.port;
        c.ent[0].slot  = i_cmd.slot;
      end

      ctl_nxt[i] = c;
    end
  end

  // MSHR table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < MSHRS; i++) begin
        ctl_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        ctl_r[i] <= ctl_nxt[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_alloc) begin
      info_r[i_cmd.idx].line   <= i_cmd.line;
      info_r[i_cmd.idx].way    <= i_cmd.way;
      info_r[i_cmd.idx].device <= i_cmd.device;
      info_r[i_cmd.idx].rd_op  <= i_cmd.rd_op;
      info_r[i_cmd.idx].write  <= i_cmd.write;
      info_r[i_cmd.idx].mask   <= i_cmd.write ? i_cmd.strb : '0;
    end
  end

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      o_epoch[i].attempt = ctl_r[i].attempt;
      o_epoch[i].go      = epoch_go[i];
    end
  end

  // Wake on data, GO, poison, phase change and freed merge places
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic freed;
      freed = 1'b0;
      for (int e = 0; e < MERGE_DEPTH; e++) begin
        if (ctl_r[i].ent[e].state != ENT_FREE && ctl_nxt[i].ent[e].state == ENT_FREE) begin
          freed = 1'b1;
        end
      end
      wake_nxt[i] = e_go[i] || e_data[i] || e_poison[i] || freed
                 || ctl_nxt[i].phase != ctl_r[i].phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r      <= '0;
      wake_any_r  <= 1'b0;
      proto_err_r <= 1'b0;
      dm_rd_err_r <= 1'b0;
      retry_evt_r <= 1'b0;
    end else begin
      wake_r <= wake_nxt;
      wake_any_r <= (|free_now) || (free_avail_nxt && !free_avail_r);
      proto_err_r <= (i_go_valid && !go_ok) || (i_data_valid && !data_ok)
                  || (dm_pop && !dm_head_ok);
      dm_rd_err_r <= |e_dm_err;
      retry_evt_r <= go_retry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|e_dm_err) begin
      dm_rd_err_line_r <= {info_r[dm_head_idx].line, BANK};
    end
  end

  assign o_wake_mshr = wake_r;
  assign o_wake_mshr_any = wake_any_r;
  assign o_proto_err = proto_err_r;
  assign o_dm_rd_err = dm_rd_err_r;
  assign o_dm_rd_err_line = dm_rd_err_line_r;
  assign o_retry_evt = retry_evt_r;

  // Fill buffer and its read and write paths
  rdc_mshr_fbuf #(
      .DLV_DEPTH(DLV_DEPTH)
  ) u_fbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_host_wr      (data_ok),
      .i_host_idx     (i_data_idx),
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
      .o_fill_valid   (o_fill_valid),
      .o_fill         (o_fill),
      .o_fill_data    (o_fill_data),
      .i_fill_ready   (i_fill_ready)
  );

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = ^{dlv_grant, fill_grant, rd_grant, dm_grant, ev_grant, dm_head_valid};

  a_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_alloc |-> ctl_r[i_cmd.idx].phase == PH_IDLE);
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_alloc |-> $past(
      free_avail_r
  ) && i_cmd.idx == $past(
      free_idx_r
  ));
  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_merge |-> ctl_r[i_cmd.idx].phase != PH_IDLE && !list_full[i_cmd.idx]);
  a_merge_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_merge |-> !i_cmd.write);
  a_one_line_cam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_match));
  a_one_line_snp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_chk_valid |-> $onehot0(snp_match));
  a_rd_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> rd_valid_r);
  a_ev_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_take |-> ev_valid_r);
  a_ev_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_done |-> ev_wait_r);
  a_fill_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done_valid |-> ctl_r[i_fill_done_idx].phase == PH_FILL
                          && ctl_r[i_fill_done_idx].fill_issued);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_take |=> o_rd_valid && $stable(
      o_rd
  ));
  a_dm_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dm_rd_valid && !i_dm_rd_ready |=> o_dm_rd_valid && $stable(
      o_dm_rd
  ));
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_take && !snp_cancel_ev |=> o_ev_valid && $stable(
      o_ev
  ));
  a_dlv_from_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dlv_pop |-> ctl_r[o_dlv.mshr].out_cnt != '0);
  a_no_em_when_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> !ctl_r[o_fill.idx].poisoned);
`endif

endmodule

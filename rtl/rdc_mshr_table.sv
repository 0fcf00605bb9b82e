// MSHR table of one miss tracker slice

module rdc_mshr_table
  import rdc_pkg::*;
  import rdc_mshr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tag pipeline commands
    input logic      i_cmd_valid,
    input mshr_cmd_t i_cmd,

    // Host messages of this cycle, one-hot by MSHR; a GO only where its kind fits the request
    input logic     [MSHRS-1:0] i_go_sel,
    input go_kind_e             i_go_kind,
    input logic                 i_go_retry,
    input logic     [MSHRS-1:0] i_data_sel,

    // Device-memory data at the head of its queue
    input  logic              i_dm_pop,
    input  logic [MSHR_W-1:0] i_dm_idx,
    input  logic              i_dm_err,
    output logic              o_dm_ok,

    // Deliveries decided from the fill buffer and from arriving data, and accepted
    input logic              i_dlv_load,
    input logic [ MSHRS-1:0] i_dlv_sel,
    input logic              i_byp_fire,
    input logic [ MSHRS-1:0] i_byp_sel,
    input logic              i_dlv_pop,
    input logic [MSHR_W-1:0] i_dlv_pop_idx,

    // Request issue
    input logic             i_alloc_queued,
    input logic [MSHRS-1:0] i_queued,
    input logic [MSHRS-1:0] i_sent,
    input logic [MSHRS-1:0] i_ev_accepted,

    // Snoop effects
    input logic [MSHRS-1:0] i_snp_poison,
    input logic [MSHRS-1:0] i_snp_unupgrade,
    input logic [MSHRS-1:0] i_snp_cancel_ev,
    input logic [MSHRS-1:0] i_snp_drop_ev,

    // Fills and write-data rows
    input logic [ MSHRS-1:0] i_fill_sel,
    input logic              i_fill_done_valid,
    input logic [MSHR_W-1:0] i_fill_done_idx,
    input logic              i_wrow_done,
    input logic [MSHR_W-1:0] i_wrow_done_idx,

    // State and status of every MSHR
    output ctl_t  [MSHRS-1:0]                o_ctl,
    output info_t [MSHRS-1:0]                o_info,
    output logic  [MSHRS-1:0]                o_active,
    output logic  [MSHRS-1:0]                o_has_data,
    output logic  [MSHRS-1:0]                o_epoch_go,
    output logic  [MSHRS-1:0]                o_expect_data,
    output logic  [MSHRS-1:0]                o_list_full,
    output logic  [MSHRS-1:0][NUM_PORTS-1:0] o_spec_full,
    output logic  [MSHRS-1:0][    ENT_W-1:0] o_ent_first,
    output logic  [MSHRS-1:0][    ENT_W-1:0] o_ent_wait,
    output logic  [MSHRS-1:0]                o_ent_wait_any,

    // Work of every MSHR
    output logic [MSHRS-1:0] o_dlv_req,
    output logic [MSHRS-1:0] o_fill_req,
    output logic [MSHRS-1:0] o_rd_req,
    output logic [MSHRS-1:0] o_dm_req,
    output logic [MSHRS-1:0] o_ev_req,
    output logic [MSHRS-1:0] o_free_now,
    output logic [MSHRS-1:0] o_settled,

    // Host messages taken and attempt events
    output logic [MSHRS-1:0] o_go_ok,
    output logic [MSHRS-1:0] o_data_ok,
    output logic [MSHRS-1:0] o_end_good,
    output logic [MSHRS-1:0] o_dm_err,

    // Commit and squash emission
    output logic              o_commit_valid,
    output logic [MSHR_W-1:0] o_commit_idx,
    output logic              o_squash_valid,
    output logic [MSHR_W-1:0] o_squash_idx
);

  ctl_t  [ MSHRS-1:0]                  ctl_r;
  ctl_t  [ MSHRS-1:0]                  ctl_nxt;
  info_t [ MSHRS-1:0]                  info_r;

  logic  [ MSHRS-1:0]                  err_done;
  logic  [ MSHRS-1:0]                  list_empty;
  logic  [ MSHRS-1:0]                  fill_done_now;
  logic  [ MSHRS-1:0]                  line_ok;
  logic  [ MSHRS-1:0][      ENT_W-1:0] ent_free;
  logic  [ MSHRS-1:0][  NUM_PORTS-1:0] spec_room;
  logic  [ MSHRS-1:0][MERGE_DEPTH-1:0] ent_ready;

  logic  [ MSHRS-1:0]                  dm_ok;
  logic                                cmd_alloc;
  logic                                cmd_merge;
  logic                                cmd_unupgrade;

  // Events of this cycle
  logic  [ MSHRS-1:0]                  e_retry;
  logic  [ MSHRS-1:0]                  e_dm_data;
  logic  [ MSHRS-1:0]                  e_end_good;
  logic  [ MSHRS-1:0]                  e_end_poisoned;
  logic  [ MSHRS-1:0]                  e_squash;

  // Commit and squash emission
  logic  [ MSHRS-1:0]                  commit_cand;
  logic  [ MSHRS-1:0]                  squash_cand;
  logic  [ MSHRS-1:0]                  commit_first;
  logic  [ MSHRS-1:0]                  squash_first;
  logic                                commit_any;
  logic                                squash_any;
  logic  [MSHR_W-1:0]                  commit_pick;
  logic  [MSHR_W-1:0]                  squash_pick;
  logic                                commit_valid_r;
  logic  [MSHR_W-1:0]                  commit_idx_r;
  logic                                squash_valid_r;
  logic  [MSHR_W-1:0]                  squash_idx_r;

  assign cmd_alloc = i_cmd_valid && i_cmd.op == MCMD_ALLOC;
  assign cmd_merge = i_cmd_valid && i_cmd.op == MCMD_MERGE;
  assign cmd_unupgrade = i_cmd_valid && i_cmd.op == MCMD_UNUPGRADE;

  // Derive per-MSHR status
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      o_active[i] = (ctl_r[i].phase != PH_IDLE) && (ctl_r[i].phase != PH_DONE);
      o_epoch_go[i] = ctl_r[i].go_in && !ctl_r[i].poisoned;
      o_expect_data[i] = info_r[i].rd_op != REQ_RD_OWN_NODATA;
      o_has_data[i]  = (ctl_r[i].phase == PH_WAIT && ctl_r[i].data_in && !ctl_r[i].poisoned)
                    || ctl_r[i].phase == PH_FILL;
      err_done[i] = ctl_r[i].phase == PH_DONE && ctl_r[i].err;
      line_ok[i]     = (o_has_data[i] || (ctl_r[i].phase == PH_DONE && !ctl_r[i].err))
                    && !(info_r[i].write && ctl_r[i].wrow_pend);

      o_list_full[i] = 1'b1;
      ent_free[i] = '0;
      o_ent_wait_any[i] = 1'b0;
      o_ent_wait[i] = '0;
      for (int e = MERGE_DEPTH - 1; e >= 0; e--) begin
        if (ctl_r[i].ent[e].state == ENT_FREE) begin
          o_list_full[i] = 1'b0;
          ent_free[i] = ENT_W'(e);
        end
        if (ctl_r[i].ent[e].state == ENT_WAIT && !ctl_r[i].ent[e].write) begin
          o_ent_wait_any[i] = 1'b1;
          o_ent_wait[i] = ENT_W'(e);
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [SPEC_CNT_W-1:0] count;
        count = '0;
        for (int e = 0; e < MERGE_DEPTH; e++) begin
          if (ctl_r[i].ent[e].state == ENT_SPEC && ctl_r[i].ent[e].port == PORT_W'(p)) begin
            count = count + 1'b1;
          end
        end
        spec_room[i][p] = count < SPEC_CNT_W'(SPEC_PER_PORT);
      end
      o_spec_full[i] = ~spec_room[i];
    end
  end

  // Requesters ready for a delivery
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      o_ent_first[i] = '0;
      for (int e = MERGE_DEPTH - 1; e >= 0; e--) begin
        ent_ready[i][e] = ctl_r[i].ent[e].state == ENT_WAIT
                       && (ctl_r[i].ent[e].write
                           ? ctl_r[i].phase == PH_DONE
                           : ((line_ok[i] && (o_epoch_go[i] || spec_room[i][ctl_r[i].ent[e].port]))
                              || err_done[i]));
        if (ent_ready[i][e]) begin
          o_ent_first[i] = ENT_W'(e);
        end
      end
      o_dlv_req[i] = (|ent_ready[i]) && (ctl_r[i].out_cnt != '1);
    end
  end

  // Other work of every MSHR
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic no_deliveries;
      no_deliveries = ctl_r[i].out_cnt == '0;
      list_empty[i] = 1'b1;
      for (int e = 0; e < MERGE_DEPTH; e++) begin
        if (ctl_r[i].ent[e].state != ENT_FREE) begin
          list_empty[i] = 1'b0;
        end
      end
      o_fill_req[i] = ctl_r[i].phase == PH_FILL && !ctl_r[i].fill_issued
                   && !(info_r[i].write && ctl_r[i].wrow_pend) && !ctl_r[i].commit_pend;
      // A resend waits for older deliveries so that no attempt count can wrap under them
      o_rd_req[i] = ctl_r[i].phase == PH_SEND && !info_r[i].device && !ctl_r[i].queued
                 && no_deliveries && !ctl_r[i].squash_pend;
      o_dm_req[i] = ctl_r[i].phase == PH_SEND && info_r[i].device && !ctl_r[i].queued;
      o_ev_req[i] = ctl_r[i].phase == PH_EVICT && !ctl_r[i].queued;
      // A fill whose MSHR owes nothing more frees in the cycle the tag pipeline reports it done
      fill_done_now[i] = i_fill_done_valid && i_fill_done_idx == MSHR_W'(i);
      o_settled[i] = list_empty[i] && no_deliveries && !ctl_r[i].wrow_pend
                  && !ctl_r[i].commit_pend && !ctl_r[i].squash_pend;
      o_free_now[i] = (ctl_r[i].phase == PH_DONE || fill_done_now[i]) && o_settled[i]
                   && !(cmd_merge && i_cmd.idx == MSHR_W'(i));
    end
  end

  // Check host messages
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic waiting;
      waiting = ctl_r[i].phase == PH_WAIT && !info_r[i].device;
      o_go_ok[i] = i_go_sel[i] && waiting && !ctl_r[i].go_in;
      o_data_ok[i] = i_data_sel[i] && waiting && o_expect_data[i] && !ctl_r[i].data_in;
    end
    for (int i = 0; i < MSHRS; i++) begin
      dm_ok[i] = i_dm_idx == MSHR_W'(i) && ctl_r[i].phase == PH_WAIT && info_r[i].device
              && !ctl_r[i].data_in;
    end
    o_dm_ok = |dm_ok;
  end

  // Attempt events
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      logic go_nxt;
      logic data_nxt;
      e_retry[i] = o_go_ok[i] && i_go_retry;
      e_dm_data[i] = i_dm_pop && dm_ok[i] && !i_dm_err;
      o_dm_err[i] = i_dm_pop && dm_ok[i] && i_dm_err;
      go_nxt = ctl_r[i].go_in || (o_go_ok[i] && !e_retry[i]);
      data_nxt = ctl_r[i].data_in || o_data_ok[i] || !o_expect_data[i];
      e_end_good[i] = ctl_r[i].phase == PH_WAIT && !info_r[i].device && !e_retry[i]
                   && ((o_go_ok[i] && !e_retry[i]) || o_data_ok[i]) && go_nxt && data_nxt;
      e_end_poisoned[i] = e_end_good[i] && ctl_r[i].poisoned;
      e_end_good[i] = e_end_good[i] && !ctl_r[i].poisoned;
      e_squash[i] = i_snp_poison[i] || (e_retry[i] && !ctl_r[i].poisoned);
    end
  end

  // Set where any lower bit is set, in log2 levels, so that each MSHR sees at once whether it is
  // the lowest candidate
  function automatic logic [MSHRS-1:0] any_below(input logic [MSHRS-1:0] value);
    logic [MSHRS-1:0] acc;
    acc = value << 1;
    for (int shift = 1; shift < MSHRS; shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  // Pick one commit and one squash per cycle, the lowest MSHR first
  always_comb begin
    commit_pick = '0;
    squash_pick = '0;
    for (int i = 0; i < MSHRS; i++) begin
      // A walker miss has no requester, so it has no speculation ID to commit or squash
      commit_cand[i] = ctl_r[i].commit_pend || (e_end_good[i] && !info_r[i].walk);
      squash_cand[i] = ctl_r[i].squash_pend || (e_squash[i] && !info_r[i].walk);
    end
    commit_first = commit_cand & ~any_below(commit_cand);
    squash_first = squash_cand & ~any_below(squash_cand);
    for (int i = 0; i < MSHRS; i++) begin
      if (commit_first[i]) begin
        commit_pick = commit_pick | MSHR_W'(i);
      end
      if (squash_first[i]) begin
        squash_pick = squash_pick | MSHR_W'(i);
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

  assign o_end_good = e_end_good;

  assign o_commit_valid = commit_valid_r;
  assign o_commit_idx = commit_idx_r;
  assign o_squash_valid = squash_valid_r;
  assign o_squash_idx = squash_idx_r;

  // Next state of every MSHR
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      ctl_t c;
      logic dlv_now;
      logic dlv_spec;
      logic byp_now;
      logic pop_now;
      logic drop_spec;
      logic [ATTEMPT_W-1:0] attempt_inc;
      logic [OUT_CNT_W-1:0] cnt_add;
      c = ctl_r[i];
      attempt_inc = ctl_r[i].attempt + 1'b1;

      // Deliveries decided now, each from this MSHR's own first requester; the count steps are
      // formed from the register ahead of the select
      dlv_now = i_dlv_load && i_dlv_sel[i];
      dlv_spec = !ctl_r[i].ent[o_ent_first[i]].write && !ctl_r[i].err && !o_epoch_go[i];
      byp_now = i_byp_fire && i_byp_sel[i];
      pop_now = i_dlv_pop && i_dlv_pop_idx == MSHR_W'(i);
      if (dlv_now) begin
        c.ent[o_ent_first[i]].state = dlv_spec ? ENT_SPEC : ENT_FREE;
      end
      if (byp_now) begin
        c.ent[o_ent_wait[i]].state = o_epoch_go[i] ? ENT_FREE : ENT_SPEC;
      end
      cnt_add = ctl_r[i].out_cnt + OUT_CNT_W'(dlv_now) + OUT_CNT_W'(byp_now);
      c.out_cnt = cnt_add;

      // Merge a reader
      if (cmd_merge && i_cmd.idx == MSHR_W'(i)) begin
        c.ent[ent_free[i]].state = ENT_WAIT;
        c.ent[ent_free[i]].write = 1'b0;
        c.ent[ent_free[i]].port  = i_cmd.port;
        c.ent[ent_free[i]].slot  = i_cmd.slot;
      end

      // Request issue
      if (i_queued[i]) begin
        c.queued = 1'b1;
      end
      if (i_sent[i]) begin
        c.phase  = PH_WAIT;
        c.queued = 1'b0;
      end
      if (i_ev_accepted[i]) begin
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
      if (o_data_ok[i]) begin
        c.data_in = 1'b1;
      end
      if (o_go_ok[i]) begin
        c.go_in   = !e_retry[i];
        c.go_kind = i_go_kind;
      end

      // Device-memory data is final on arrival
      if (e_dm_data[i]) begin
        c.data_in = 1'b1;
        c.go_in   = 1'b1;
        c.phase   = PH_FILL;
      end
      if (o_dm_err[i]) begin
        c.err   = 1'b1;
        c.phase = PH_DONE;
      end

      // Attempt end, retry and poison
      if (i_snp_drop_ev[i]) begin
        c.ev_drop = 1'b1;
      end
      drop_spec = 1'b0;
      if (e_end_good[i]) begin
        c.phase   = PH_FILL;
        drop_spec = 1'b1;
        // A walker installs only the tag of the S line it upgrades, and nothing otherwise
        if (info_r[i].walk && !c.upgrade) begin
          c.phase = PH_DONE;
        end
      end
      if (e_end_poisoned[i]) begin
        c.phase    = (c.go_kind == GO_S || c.ev_drop) ? PH_SEND : PH_EVICT;
        c.go_in    = 1'b0;
        c.data_in  = 1'b0;
        c.poisoned = 1'b0;
        c.ev_drop  = 1'b0;
      end
      // A snoop never poisons in the cycle of a GO, so the attempt steps at most once
      if (e_retry[i]) begin
        if (!c.poisoned) begin
          c.attempt = attempt_inc;
        end
        c.phase    = PH_BACKOFF;
        c.backoff  = BACKOFF_W'(RETRY_BACKOFF - 1);
        c.go_in    = 1'b0;
        c.data_in  = 1'b0;
        c.poisoned = 1'b0;
        drop_spec  = 1'b1;
      end
      if (i_snp_poison[i]) begin
        c.poisoned = 1'b1;
        c.attempt  = attempt_inc;
        drop_spec  = 1'b1;
      end
      if (i_snp_unupgrade[i] || (cmd_unupgrade && i_cmd.idx == MSHR_W'(i))) begin
        c.upgrade = 1'b0;
      end
      if (i_snp_cancel_ev[i]) begin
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
      c.commit_pend = commit_cand[i] && !commit_first[i];
      c.squash_pend = squash_cand[i] && !squash_first[i];

      // Fill
      if (i_fill_sel[i]) begin
        c.fill_issued = 1'b1;
      end
      if (fill_done_now[i]) begin
        c.phase = PH_DONE;
      end
      if (i_wrow_done && i_wrow_done_idx == MSHR_W'(i)) begin
        c.wrow_pend = 1'b0;
      end

      // Free
      if (o_free_now[i]) begin
        c.phase = PH_IDLE;
      end

      // Allocate
      if (cmd_alloc && i_cmd.idx == MSHR_W'(i)) begin
        // A host miss can be queued for the read lane in its allocation cycle
        c.queued      = i_alloc_queued;
        c.upgrade     = i_cmd.upgrade;
        c.data_in     = 1'b0;
        c.poisoned    = 1'b0;
        c.ev_drop     = 1'b0;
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
        c.ent[0].state = i_cmd.walk ? ENT_FREE : ENT_WAIT;
        c.ent[0].write = i_cmd.write;
        c.ent[0].port  = i_cmd.port;
        c.ent[0].slot  = i_cmd.slot;
      end

      ctl_nxt[i] = c;

      // Count the pop of the delivery output last, because the crossbar's ready comes late
      if (pop_now && !(cmd_alloc && i_cmd.idx == MSHR_W'(i))) begin
        ctl_nxt[i].out_cnt = cnt_add - 1'b1;
      end
    end
  end

  // Table storage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r <= '0;
    end else begin
      ctl_r <= ctl_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_alloc) begin
      info_r[i_cmd.idx].line   <= i_cmd.line;
      info_r[i_cmd.idx].way    <= i_cmd.way;
      info_r[i_cmd.idx].device <= i_cmd.device;
      info_r[i_cmd.idx].to_device <= i_cmd.to_device;
      info_r[i_cmd.idx].walk <= i_cmd.walk;
      info_r[i_cmd.idx].rd_op  <= i_cmd.rd_op;
      info_r[i_cmd.idx].write  <= i_cmd.write;
      info_r[i_cmd.idx].mask   <= i_cmd.write ? i_cmd.strb : '0;
    end
  end

  assign o_ctl  = ctl_r;
  assign o_info = info_r;

`ifndef SYNTHESIS
  a_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_alloc |-> ctl_r[i_cmd.idx].phase == PH_IDLE);
  a_queued_at_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_queued |-> cmd_alloc && !i_cmd.device && !i_queued[i_cmd.idx]);
  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_merge |-> ctl_r[i_cmd.idx].phase != PH_IDLE && !o_list_full[i_cmd.idx]);
  a_unupgrade_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_unupgrade |-> ctl_r[i_cmd.idx].phase != PH_IDLE && info_r[i_cmd.idx].line == i_cmd.line);
  a_merge_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_merge |-> !i_cmd.write);
  a_one_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_go_sel));
  a_one_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_data_sel));
  a_fill_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done_valid |-> ctl_r[i_fill_done_idx].phase == PH_FILL
                          && ctl_r[i_fill_done_idx].fill_issued);
  a_dlv_from_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dlv_pop |-> ctl_r[i_dlv_pop_idx].out_cnt != '0);
  a_one_attempt_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (e_retry & i_snp_poison) == '0);
  a_no_poisoned_end_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (e_end_good & e_end_poisoned) == '0);

  // Walker misses: host-bias ownership reads with no requester and no merge
  a_walk_cmd_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd.walk |-> i_cmd.op == MCMD_ALLOC && !i_cmd.write && !i_cmd.device
                                  && !i_cmd.to_device && i_cmd.rd_op == REQ_RD_OWN_NODATA);
  a_to_device_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_alloc && i_cmd.to_device |-> !i_cmd.device);
  a_no_merge_into_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_merge |-> !info_r[i_cmd.idx].walk);
  for (genvar i = 0; i < MSHRS; i++) begin : g_free
    // Frees only once the fill is installed and every delivery is recorded
    a_free_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_now[i] |-> (ctl_r[i].phase == PH_DONE
                         || (ctl_r[i].phase == PH_FILL && ctl_r[i].fill_issued && fill_done_now[i]))
                        && ctl_r[i].out_cnt == '0 && list_empty[i]);
    a_free_goes_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_now[i] |=> ctl_r[i].phase == PH_IDLE);
  end

  for (genvar i = 0; i < MSHRS; i++) begin : g_walk
    a_walk_no_requester :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_r[i].phase != PH_IDLE && info_r[i].walk |-> ctl_r[i].out_cnt == '0 && list_empty[i]);
    a_walk_fill_upgrade :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_req[i] && info_r[i].walk |-> ctl_r[i].upgrade);
    a_walk_no_spec_events :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_r[i].walk && ctl_r[i].phase != PH_IDLE |-> !commit_cand[i] && !squash_cand[i]);
  end
`endif

endmodule

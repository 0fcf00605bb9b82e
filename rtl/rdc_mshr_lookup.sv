// MSHR lookups of one miss tracker slice: tag pipeline CAM and snoop check

module rdc_mshr_lookup
  import rdc_pkg::*;
  import rdc_mshr_pkg::*;
(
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
    input  logic      [      SET_W-1:0] i_rsv_set,
    output logic      [   NUM_WAYS-1:0] o_rsv_ways,

    // Allocation of this cycle
    input logic                   i_alloc_valid,
    input logic [     MSHR_W-1:0] i_alloc_idx,
    input logic [BANK_LINE_W-1:0] i_alloc_line,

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
    output logic [MSHRS-1:0] o_snp_drop_ev
);

  logic     [ MSHRS-1:0] cam_match;
  logic     [ MSHRS-1:0] line_match_r;
  logic     [ MSHRS-1:0] snp_match;
  logic                  snp_hit;
  logic     [MSHR_W-1:0] snp_idx;

  // Fields of the snooped MSHR
  phase_e                s_phase;
  logic                  s_device;
  logic                  s_poisoned;
  logic                  s_upgrade;
  logic                  s_go_in;
  go_kind_e              s_go_kind;
  logic                  s_ev_drop;
  logic                  s_go_now;
  logic                  s_ev_presented;
  logic                  s_ev_accepted;

  // Snoop outcome before the valid
  logic                  poison;
  logic                  unupgrade;
  logic                  cancel_ev;
  logic                  drop_ev;

  // Tag pipeline lookup
  always_comb begin
    o_cam = '0;
    o_rsv_ways = '0;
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
      if (i_active[i] && i_info[i].line[SET_W-1:0] == i_rsv_set) begin
        o_rsv_ways[i_info[i].way] = 1'b1;
      end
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

`ifndef SYNTHESIS
  a_one_line_cam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_match));
  a_one_line_snp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_chk_valid |-> $onehot0(snp_match));
`endif

endmodule

// Fill buffer read scheduling of one miss tracker slice

module rdc_mshr_read
  import rdc_pkg::*;
  import rdc_mshr_pkg::*;
#(
    parameter int DLV_DEPTH = 3,
    localparam int USED_W = $clog2(DLV_DEPTH + 3)
) (
    input logic i_clk,
    input logic i_rst_n,

    // MSHR state and status
    input ctl_t  [MSHRS-1:0]                i_ctl,
    input info_t [MSHRS-1:0]                i_info,
    input logic  [MSHRS-1:0]                i_epoch_go,
    input logic  [MSHRS-1:0]                i_expect_data,
    input logic  [MSHRS-1:0][NUM_PORTS-1:0] i_spec_full,
    input logic  [MSHRS-1:0][    ENT_W-1:0] i_ent_first,
    input logic  [MSHRS-1:0][    ENT_W-1:0] i_ent_wait,
    input logic  [MSHRS-1:0]                i_ent_wait_any,
    input logic  [MSHRS-1:0]                i_dlv_req,
    input logic  [MSHRS-1:0]                i_fill_req,
    input logic  [MSHRS-1:0]                i_commit_pend,

    // Host messages registered at the slice and their effect
    input logic                  i_go_valid,
    input go_kind_e              i_go_kind,
    input logic                  i_go_retry,
    input logic                  i_go_other,
    input logic                  i_data_valid,
    input logic     [ MSHRS-1:0] i_data_sel,
    input logic     [MSHR_W-1:0] i_data_idx,
    input logic     [ MSHRS-1:0] i_go_ok,
    input logic     [ MSHRS-1:0] i_data_ok,
    input logic     [ MSHRS-1:0] i_end_good,

    // Fill buffer state
    input logic              i_op_free,
    input logic [USED_W-1:0] i_dlv_used,
    input logic              i_dlv_landing,
    input logic              i_fill_busy,

    // Delivery straight from arriving data
    output logic o_byp_fire,
    output dlv_t o_byp_dlv,

    // Read operation: the payload follows o_op_fill_sel, the loads are decided late
    output logic              o_load_fill,
    output logic              o_load_dlv,
    output logic [ MSHRS-1:0] o_dlv_grant,
    output logic              o_op_fill_sel,
    output logic [MSHR_W-1:0] o_op_idx,
    output logic              o_op_need_w,
    output logic              o_op_need_h,
    output dlv_t              o_op_dlv,

    // Mask and fill of the MSHR in the fill buffer's operation register
    input  logic  [MSHR_W-1:0] i_op_busy_idx,
    output logic  [STRB_W-1:0] o_op_mask,
    output fill_t              o_op_fill,

    // Fill issue, from the fill buffer or straight from arriving data
    output logic              o_direct_fill,
    output fill_t             o_direct_info,
    output logic  [MSHRS-1:0] o_fill_sel
);

  logic [ MSHRS-1:0] fill_req_r;
  logic [ MSHRS-1:0] dlv_req_r;
  logic [ MSHRS-1:0] fill_grant;
  logic [MSHR_W-1:0] fill_pick;
  logic [MSHR_W-1:0] dlv_pick;
  logic [ ENT_W-1:0] dlv_ent;
  logic              fill_sel;
  logic [ MSHRS-1:0] byp_can;

  // Deliver to the first waiting reader from the arriving data, selected one-hot by its tag
  always_comb begin
    logic spec;
    spec = 1'b0;
    o_byp_dlv = '0;
    for (int i = 0; i < MSHRS; i++) begin
      logic [PORT_W-1:0] port;
      port = i_ctl[i].ent[i_ent_wait[i]].port;
      byp_can[i] = i_data_ok[i] && i_ent_wait_any[i] && !i_info[i].write && !i_ctl[i].poisoned
                && !(i_go_ok[i] && i_go_retry) && (i_epoch_go[i] || !i_spec_full[i][port]);
      if (i_data_sel[i]) begin
        spec                    = spec | !i_epoch_go[i];
        o_byp_dlv.port          = o_byp_dlv.port | port;
        o_byp_dlv.slot          = o_byp_dlv.slot | i_ctl[i].ent[i_ent_wait[i]].slot;
        o_byp_dlv.epoch.attempt = o_byp_dlv.epoch.attempt | i_ctl[i].attempt;
      end
    end
    o_byp_fire         = (|byp_can) && i_dlv_used < USED_W'(DLV_DEPTH) && !i_dlv_landing;
    o_byp_dlv.kind     = RES_READ;
    o_byp_dlv.resp     = AXI_RESP_OKAY;
    o_byp_dlv.spec     = spec;
    o_byp_dlv.mshr     = i_data_idx;
    o_byp_dlv.epoch.go = !spec;
  end

  // Pick the next fill buffer read, fills first, from the requests of the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_req_r <= '0;
      dlv_req_r  <= '0;
    end else begin
      fill_req_r <= i_fill_req;
      dlv_req_r  <= i_dlv_req;
    end
  end

  rdc_rr_arb #(
      .N(MSHRS),
      .ADVANCE_ONLY_ON_GRANT(1'b1)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fill_req_r),
      .i_advance  (o_load_fill),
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
      .i_advance  (o_load_dlv),
      .o_grant    (o_dlv_grant),
      .o_grant_idx(dlv_pick)
  );

  // Choose the kind of operation from registers only, so that the payload mux starts early. A pick
  // that turns out stale leaves the port idle for a cycle. The delivery credits count arriving host
  // data as a delivery, whether or not it goes straight out, to keep the data check off this path.
  always_comb begin
    fill_sel = (|fill_req_r) && !i_fill_busy;
    o_load_fill = i_op_free && fill_sel && (|(fill_grant & i_fill_req));
    o_load_dlv  = i_op_free && !fill_sel && (|(o_dlv_grant & i_dlv_req))
               && (i_dlv_used + USED_W'(i_data_valid)) < USED_W'(DLV_DEPTH);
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
    o_direct_fill = i_data_valid && (|(i_data_sel & i_end_good)) && !i_info[i_data_idx].write
                 && !i_go_other && !(|i_commit_pend) && !i_fill_busy && !(|fill_req_r);
    o_direct_info = fill_of(i_data_idx, i_info, i_go_valid ? i_go_kind : i_ctl[i_data_idx].go_kind);
    o_fill_sel = '0;
    if (o_direct_fill) begin
      o_fill_sel = i_data_sel;
    end else if (o_load_fill) begin
      o_fill_sel = fill_grant;
    end
  end

  // Build the read operation
  always_comb begin
    logic ent_write;
    logic d_err;
    logic op_spec;
    dlv_ent = i_ent_first[dlv_pick];
    ent_write = i_ctl[dlv_pick].ent[dlv_ent].write;
    d_err = i_ctl[dlv_pick].err;

    op_spec = !ent_write && !d_err && !i_epoch_go[dlv_pick];
    o_op_dlv.port = i_ctl[dlv_pick].ent[dlv_ent].port;
    o_op_dlv.slot = i_ctl[dlv_pick].ent[dlv_ent].slot;
    o_op_dlv.kind = ent_write ? RES_WRITE : RES_READ;
    o_op_dlv.resp = d_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    o_op_dlv.spec = op_spec;
    o_op_dlv.mshr = dlv_pick;
    o_op_dlv.epoch.attempt = i_ctl[dlv_pick].attempt;
    o_op_dlv.epoch.go = i_epoch_go[dlv_pick];


    o_op_fill_sel = fill_sel;
    if (fill_sel) begin
      o_op_idx    = fill_pick;
      o_op_need_w = i_info[fill_pick].write;
      o_op_need_h = i_expect_data[fill_pick];
    end else begin
      o_op_idx    = dlv_pick;
      o_op_need_w = !ent_write && !d_err && i_info[dlv_pick].write;
      o_op_need_h = !ent_write && !d_err && i_expect_data[dlv_pick];
    end
  end

  // Read the mask and the fill of the operation a cycle after its pick
  always_comb begin
    o_op_mask = i_info[i_op_busy_idx].mask;
    o_op_fill = fill_of(i_op_busy_idx, i_info, i_ctl[i_op_busy_idx].go_kind);
  end

`ifndef SYNTHESIS
  a_direct_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_direct_fill |-> !o_load_fill);
  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_load_fill && o_load_dlv));
  a_walk_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_dlv |-> !i_info[dlv_pick].walk);
  a_one_fill_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fill_sel));
`endif

endmodule

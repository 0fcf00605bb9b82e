// Host home agent

module rdc_host_agent
  import rdc_pkg::LINE_ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::HOST_TAG_W;
  import rdc_pkg::SNP_ID_W;
  import rdc_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Device request, read lane
    input  logic                   i_req_rd_valid,
    output logic                   o_req_rd_ready,
    input  logic [            1:0] i_req_rd_opcode,
    input  logic [LINE_ADDR_W-1:0] i_req_rd_addr,
    input  logic [ HOST_TAG_W-1:0] i_req_rd_tag,
    // Device request, evict lane
    input  logic                   i_req_ev_valid,
    output logic                   o_req_ev_ready,
    input  logic                   i_req_ev_opcode,
    input  logic [LINE_ADDR_W-1:0] i_req_ev_addr,
    input  logic [     DATA_W-1:0] i_req_ev_data,
    // Host response
    output logic                   o_rsp_go_valid,
    output logic [ HOST_TAG_W-1:0] o_rsp_go_tag,
    output logic [            1:0] o_rsp_go_kind,
    output logic                   o_rsp_data_valid,
    output logic [ HOST_TAG_W-1:0] o_rsp_data_tag,
    output logic [     DATA_W-1:0] o_rsp_data,
    input  logic                   i_rsp_ready,
    // Host snoop
    output logic                   o_snp_valid,
    input  logic                   i_snp_ready,
    output logic [            1:0] o_snp_opcode,
    output logic [LINE_ADDR_W-1:0] o_snp_addr,
    output logic [   SNP_ID_W-1:0] o_snp_id,
    // Device snoop response
    input  logic                   i_snprsp_valid,
    output logic                   o_snprsp_ready,
    input  logic [            1:0] i_snprsp_opcode,
    input  logic [   SNP_ID_W-1:0] i_snprsp_id,
    input  logic [     DATA_W-1:0] i_snprsp_data
);

  rdc_host_pkg::rdc_host_model model = new();
  longint cycle = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n && !reset_ending) begin
      // Clear once, so that requests queued during reset go out after it
      if (!model.in_reset) model.reset_state();
      model.in_reset = 1'b1;
      o_req_rd_ready <= 1'b0;
      o_req_ev_ready <= 1'b0;
      o_rsp_go_valid <= 1'b0;
      o_rsp_data_valid <= 1'b0;
      o_snp_valid <= 1'b0;
      o_snprsp_ready <= 1'b0;
    end else begin
      int data_tag;
      int go_tag;
      bit data_lane_busy;
      bit go_lane_busy;
      model.in_reset = 1'b0;

      // Retire host responses sent last cycle, data ahead of GO
      data_lane_busy = 1'b0;
      go_lane_busy   = 1'b0;
      if (o_rsp_data_valid) begin
        if (i_rsp_ready !== 1'b1) begin
          tb_error("host response channel not ready outside reset");
          data_lane_busy = 1'b1;
        end else if (!model.sending_data_raw) begin
          model.data_delivered(model.sending_data_tag, o_rsp_data);
        end
      end
      if (o_rsp_go_valid) begin
        if (i_rsp_ready !== 1'b1) begin
          go_lane_busy = 1'b1;
        end else if (!model.sending_go_raw) begin
          model.go_delivered(model.sending_go_tag, o_rsp_go_kind);
        end
      end

      // Take a snoop handshake, ordered after a GO of the same cycle
      if (o_snp_valid && i_snp_ready) begin
        model.snoop_accepted(model.presented_snoop, i_req_rd_valid, i_req_rd_addr);
        model.presented_snoop = -1;
      end

      // Take device requests and snoop responses
      if (i_req_rd_valid && o_req_rd_ready) begin
        model.request_accepted(i_req_rd_opcode, i_req_rd_addr, i_req_rd_tag);
      end
      if (i_req_ev_valid && o_req_ev_ready) begin
        model.evict_accepted(i_req_ev_opcode, i_req_ev_addr, i_req_ev_data);
      end
      if (i_snprsp_valid && o_snprsp_ready) begin
        model.snoop_answered(i_snprsp_opcode, i_snprsp_id, i_snprsp_data);
      end

      // Run the host cores
      model.core_step();

      // Drive the data lane
      if (!data_lane_busy) begin
        model.sending_data_raw = 1'b0;
        data_tag = -1;
        if (model.raw_data_tag_q.size() > 0) begin
          model.sending_data_raw = 1'b1;
          o_rsp_data_valid <= 1'b1;
          o_rsp_data_tag <= model.raw_data_tag_q.pop_front();
          o_rsp_data <= model.raw_data_q.pop_front();
        end else begin
          data_tag = model.pick_data();
          if (data_tag >= 0) begin
            model.plan_gap_snoop(data_tag);
            o_rsp_data_valid <= 1'b1;
            o_rsp_data_tag <= HOST_TAG_W'(data_tag);
            o_rsp_data <= host_mem_read(model.attempts[data_tag].line);
          end else begin
            o_rsp_data_valid <= 1'b0;
          end
        end
        model.sending_data_tag = data_tag;
      end else begin
        data_tag = model.sending_data_tag;
      end

      // Drive the GO lane
      if (!go_lane_busy) begin
        model.sending_go_raw = 1'b0;
        go_tag = -1;
        if (model.raw_go_q.size() > 0) begin
          logic [HOST_TAG_W+1:0] raw;
          raw = model.raw_go_q.pop_front();
          model.sending_go_raw = 1'b1;
          o_rsp_go_valid <= 1'b1;
          o_rsp_go_tag   <= raw[HOST_TAG_W-1:0];
          o_rsp_go_kind  <= raw[HOST_TAG_W+1:HOST_TAG_W];
        end else begin
          go_tag = model.pick_go(data_tag);
          if (go_tag >= 0) begin
            o_rsp_go_valid <= 1'b1;
            o_rsp_go_tag   <= HOST_TAG_W'(go_tag);
            o_rsp_go_kind  <= model.go_kind_for(go_tag);
          end else begin
            o_rsp_go_valid <= 1'b0;
          end
        end
        model.sending_go_tag = go_tag;
      end

      // Drive the snoop lane, holding a presented snoop until accepted
      if (model.presented_snoop < 0) begin
        model.presented_snoop = model.pick_snoop();
        if (model.presented_snoop >= 0) begin
          model.snoop_tx_q[model.presented_snoop].id = model.take_snoop_id();
          o_snp_valid <= 1'b1;
          o_snp_opcode <= model.snoop_tx_q[model.presented_snoop].opcode;
          o_snp_addr <= model.snoop_tx_q[model.presented_snoop].line;
          o_snp_id <= model.snoop_tx_q[model.presented_snoop].id;
        end else begin
          o_snp_valid <= 1'b0;
        end
      end

      // Randomize request and snoop-response readiness
      o_req_rd_ready <= model.chance(model.rd_ready_percent);
      o_req_ev_ready <= model.chance(model.ev_ready_percent);
      o_snprsp_ready <= model.chance(model.snprsp_ready_percent);
    end
  end

  // The host response channel is never back-pressured outside reset
  logic rst_seen_high;
  always @(posedge i_clk) rst_seen_high <= i_rst_n;

  a_rsp_ready :
  assert property (@(posedge i_clk) (i_rst_n && rst_seen_high) |-> i_rsp_ready === 1'b1)
  else tb_error("o_rsp_ready low outside reset");

  // Device outputs hold until their handshake
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_rd_valid && !o_req_rd_ready) |=>
    (i_req_rd_valid && $stable(
      i_req_rd_opcode
  ) && $stable(
      i_req_rd_addr
  ) && $stable(
      i_req_rd_tag
  )))
  else tb_error("read lane request changed before its handshake");

  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_ev_valid && !o_req_ev_ready) |=>
    (i_req_ev_valid && $stable(
      i_req_ev_opcode
  ) && $stable(
      i_req_ev_addr
  ) && (i_req_ev_opcode == EV_CLEAN || $stable(
      i_req_ev_data
  ))))
  else tb_error("evict lane request changed before its handshake");

  a_snprsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_snprsp_valid && !o_snprsp_ready) |=>
    (i_snprsp_valid && $stable(
      i_snprsp_opcode
  ) && $stable(
      i_snprsp_id
  ) && (i_snprsp_opcode != RSP_FWD_M || $stable(
      i_snprsp_data
  ))))
  else tb_error("snoop response changed before its handshake");

  a_controls_known :
  assert property (@(posedge i_clk) (i_rst_n && rst_seen_high) |-> !$isunknown(
      {i_req_rd_valid, i_req_ev_valid, i_snprsp_valid, i_snp_ready, i_rsp_ready}
  ))
  else tb_error("host port control signal unknown outside reset");

endmodule

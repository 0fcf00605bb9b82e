// Lookup engine model for one AXI4 port

module rdc_lookup_bfm
  import rdc_pkg::ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::STRB_W;
  import rdc_pkg::SPEC_ID_W;
  import rdc_pkg::RUSER_W;
  import rdc_tb_pkg::*;
  import rdc_lookup_pkg::MAX_BEATS;
#(
    parameter int PORT = 0,
    parameter int ID_W = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Read address
    output logic                 o_arvalid,
    input  logic                 i_arready,
    output logic [     ID_W-1:0] o_arid,
    output logic [   ADDR_W-1:0] o_araddr,
    output logic [          7:0] o_arlen,
    output logic [          2:0] o_arsize,
    output logic [          1:0] o_arburst,
    // Read data
    input  logic                 i_rvalid,
    output logic                 o_rready,
    input  logic [     ID_W-1:0] i_rid,
    input  logic [   DATA_W-1:0] i_rdata,
    input  logic [          1:0] i_rresp,
    input  logic                 i_rlast,
    input  logic [  RUSER_W-1:0] i_ruser,
    // Write address
    output logic                 o_awvalid,
    input  logic                 i_awready,
    output logic [     ID_W-1:0] o_awid,
    output logic [   ADDR_W-1:0] o_awaddr,
    output logic [          7:0] o_awlen,
    output logic [          2:0] o_awsize,
    output logic [          1:0] o_awburst,
    // Write data
    output logic                 o_wvalid,
    input  logic                 i_wready,
    output logic [   DATA_W-1:0] o_wdata,
    output logic [   STRB_W-1:0] o_wstrb,
    output logic                 o_wlast,
    // Write response
    input  logic                 i_bvalid,
    output logic                 o_bready,
    input  logic [     ID_W-1:0] i_bid,
    input  logic [          1:0] i_bresp,
    // Commit and squash
    input  logic                 i_spec_valid,
    input  logic                 i_spec_squash,
    input  logic [SPEC_ID_W-1:0] i_spec_id
);

  rdc_lookup_pkg::rdc_lookup_model #(ID_W) model = new(PORT);
  longint cycle = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n && !reset_ending) begin
      // Clear once, so that requests queued during reset go out after it
      if (!model.in_reset) model.reset_state();
      model.in_reset = 1'b1;
      o_arvalid <= 1'b0;
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_rready  <= 1'b0;
      o_bready  <= 1'b0;
    end else begin
      model.in_reset = 1'b0;

      // Sample handshakes of the last cycle
      if (i_rvalid) begin
        foreach (model.reads_open[position]) begin
          if (model.reads_open[position].id == i_rid) begin
            if (model.txns[model.reads_open[position].handle].first_rvalid_cycle < 0 &&
                !model.reads_open[position].replay) begin
              model.txns[model.reads_open[position].handle].first_rvalid_cycle = cycle;
            end
            break;
          end
        end
      end
      if (i_rvalid && o_rready) model.read_beat(i_rid, i_rdata, i_rresp, i_rlast, i_ruser);
      if (i_spec_valid) model.spec_event(i_spec_squash, i_spec_id);
      if (o_arvalid && i_arready) begin
        model.ar_accepted(model.ar_current);
        model.ar_presenting = 1'b0;
      end
      if (o_awvalid && i_awready) begin
        model.aw_accepted(model.aw_current);
        model.aw_presenting = 1'b0;
      end
      if (o_wvalid && i_wready) begin
        int handle;
        handle = int'(model.w_current / MAX_BEATS);
        if (model.w_current % MAX_BEATS == longint'(model.txns[handle].len))
          model.txns[handle].w_done = 1'b1;
        model.w_presenting = 1'b0;
      end
      if (i_bvalid && o_bready) model.write_response(i_bid, i_bresp);

      // Present the next AR, replays first
      if (!model.ar_presenting && !model.chance(model.ar_idle_percent)) begin
        if (model.replay_q.size() > 0) begin
          model.ar_current = model.replay_q.pop_front();
          model.ar_presenting = 1'b1;
        end else if (model.ar_q.size() > 0 && model.reads_in_flight < model.max_reads) begin
          model.ar_current = model.ar_q.pop_front();
          model.ar_presenting = 1'b1;
        end
      end
      o_arvalid <= model.ar_presenting;
      if (model.ar_presenting) begin
        o_arid <= model.ar_current.id;
        o_araddr <= model.ar_current.addr;
        o_arlen <= model.ar_current.len;
        o_arsize <= model.ar_current.size;
        o_arburst <= model.ar_current.burst;
      end

      // Present the next AW
      if (!model.aw_presenting && model.aw_q.size() > 0 && model.writes_in_flight < model.max_writes && !model.chance(
              model.aw_idle_percent
          )) begin
        model.aw_current = model.aw_q.pop_front();
        model.aw_presenting = 1'b1;
      end
      o_awvalid <= model.aw_presenting;
      if (model.aw_presenting) begin
        o_awid <= model.txns[model.aw_current].id;
        o_awaddr <= model.txns[model.aw_current].addr;
        o_awlen <= model.txns[model.aw_current].len;
        o_awsize <= model.txns[model.aw_current].size;
        o_awburst <= model.txns[model.aw_current].burst;
      end

      // Present the next W beat of an accepted AW
      if (!model.w_presenting && model.w_q.size() > 0 && !model.chance(model.w_idle_percent)) begin
        model.w_current = model.w_q.pop_front();
        model.w_presenting = 1'b1;
      end
      o_wvalid <= model.w_presenting;
      if (model.w_presenting) begin
        o_wdata <= model.write_data[model.w_current];
        o_wstrb <= model.write_strobe[model.w_current];
        o_wlast <= (model.w_current % MAX_BEATS) == longint'(model.txns[int'(model.w_current/MAX_BEATS)].len);
      end

      // Randomize response readiness
      o_rready <= model.chance(model.rready_percent);
      o_bready <= model.chance(model.bready_percent);
    end
  end

  // Response channel checks
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rvalid && !o_rready) |=>
    (i_rvalid && $stable(
      i_rid
  ) && $stable(
      i_rdata
  ) && $stable(
      i_rresp
  ) && $stable(
      i_rlast
  ) && $stable(
      i_ruser
  )))
  else tb_error($sformatf("port %0d R changed before its handshake", PORT));

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bvalid && !o_bready) |=>
    (i_bvalid && $stable(
      i_bid
  ) && $stable(
      i_bresp
  )))
  else tb_error($sformatf("port %0d B changed before its handshake", PORT));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arready, i_rvalid, i_awready, i_wready, i_bvalid, i_spec_valid}
  ))
  else tb_error($sformatf("port %0d control signal unknown", PORT));

endmodule

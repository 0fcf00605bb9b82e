// Port and bank crossbar

module rdc_dispatch
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Port requests
    input  logic      [NUM_PORTS-1:0][NUM_BANKS-1:0] i_port_req_valid,
    input  bank_req_t [NUM_PORTS-1:0][NUM_BANKS-1:0] i_port_req,
    output logic      [NUM_PORTS-1:0][NUM_BANKS-1:0] o_port_grant,
    input  logic      [NUM_PORTS-1:0]                i_port_cancel,
    input  logic      [NUM_PORTS-1:0]                i_port_wdata_valid,
    input  wdata_t    [NUM_PORTS-1:0]                i_port_wdata,

    // Bank requests
    output logic      [NUM_BANKS-1:0] o_bank_req_valid,
    output bank_req_t [NUM_BANKS-1:0] o_bank_req,
    input  logic      [NUM_BANKS-1:0] i_bank_req_ready,
    output logic      [NUM_BANKS-1:0] o_bank_cancel,
    output wdata_t    [NUM_BANKS-1:0] o_bank_wdata,

    // Pipeline results
    input logic      [NUM_BANKS-1:0]             i_bank_res_valid,
    input bank_res_t [NUM_BANKS-1:0]             i_bank_res,
    input logic      [NUM_BANKS-1:0][DATA_W-1:0] i_bank_res_data,

    // Deliveries from the miss tracker
    input  logic [NUM_BANKS-1:0]             i_dlv_valid,
    input  dlv_t [NUM_BANKS-1:0]             i_dlv,
    input  logic [NUM_BANKS-1:0][DATA_W-1:0] i_dlv_data,
    output logic [NUM_BANKS-1:0]             o_dlv_ready,

    // Speculation IDs
    input  logic   [NUM_PORTS-1:0]                i_spec_avail,
    input  logic   [NUM_PORTS-1:0][SPEC_ID_W-1:0] i_spec_id,
    output logic   [NUM_PORTS-1:0]                o_spec_alloc_valid,
    output logic   [NUM_PORTS-1:0][  GMSHR_W-1:0] o_spec_alloc_mshr,
    output epoch_t [NUM_PORTS-1:0]                o_spec_alloc_epoch,

    // Current epoch of every MSHR
    input epoch_t [NUM_BANKS-1:0][MSHRS-1:0] i_epoch,

    // Slot results to the ports
    output logic      [NUM_PORTS-1:0]             o_port_res_valid,
    output port_res_t [NUM_PORTS-1:0]             o_port_res,
    output logic      [NUM_PORTS-1:0][DATA_W-1:0] o_port_res_data
);

  localparam int DLV_WAIT_LIMIT = 8;
  localparam int DLV_WAIT_W = $clog2(DLV_WAIT_LIMIT + 1);

  logic      [   BANK_W-1:0]                                diag_r;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                match_req;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                grant;
  logic      [NUM_BANKS-1:0]                                bank_taken;
  logic      [NUM_BANKS-1:0][ NUM_PORTS-1:0][NUM_BANKS-1:0] wave_grant;
  logic      [NUM_BANKS-1:0][ NUM_PORTS-1:0]                wave_port_used;
  logic      [NUM_BANKS-1:0][ NUM_BANKS-1:0]                wave_bank_used;
  logic      [   BANK_W-1:0]                                cell_bank;
  logic      [NUM_PORTS-1:0]                                hole;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                grant_r;
  logic      [NUM_BANKS-1:0][    PORT_W-1:0]                wdata_sel_r;
  logic      [NUM_BANKS-1:0]                                wdata_due_r;

  // Result crossbar
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                pipe_hit;
  logic      [NUM_PORTS-1:0]                                pipe_valid;
  port_res_t [NUM_BANKS-1:0]                                pipe_form;
  port_res_t [NUM_BANKS-1:0]                                dlv_form;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                dlv_req;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                dlv_mask_r;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0][NUM_BANKS-1:0] dlv_beats;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                dlv_pick;
  logic      [NUM_PORTS-1:0][ NUM_BANKS-1:0]                dlv_grant;
  logic      [NUM_PORTS-1:0]                                dlv_any;
  logic      [NUM_PORTS-1:0]                                dlv_valid;
  logic      [NUM_PORTS-1:0][DLV_WAIT_W-1:0]                dlv_wait_r;
  logic      [NUM_PORTS-1:0]                                hole_last_r;
  logic      [NUM_BANKS-1:0]                                dlv_held;
  epoch_t    [NUM_BANKS-1:0]                                dlv_epoch;
  logic      [NUM_BANKS-1:0]                                dlv_go_now;
  logic      [NUM_BANKS-1:0]                                dlv_final_r;
  logic      [NUM_BANKS-1:0]                                dlv_spec;

  // Bank of a port's cell on a step of the wavefront, as an unsigned index
  function automatic logic [BANK_W-1:0] wave_bank(input int port, input int first, input int step);
    return BANK_W'(port + first + step);
  endfunction

  // Match ports to banks with a wrapped wavefront; the first diagonal rotates every cycle.
  // Build the wavefront once for each first diagonal and select it with the register, so
  // that every wavefront is fixed logic and the bank readies pass four small steps.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        match_req[p][b] = i_port_req_valid[p][b] && i_bank_req_ready[b] && !hole[p];
      end
    end
    cell_bank = '0;
    wave_grant = '0;
    wave_port_used = '0;
    wave_bank_used = '0;
    for (int first = 0; first < NUM_BANKS; first++) begin
      for (int step = 0; step < NUM_BANKS; step++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          cell_bank = wave_bank(p, first, step);
          if (match_req[p][cell_bank] && !wave_port_used[first][p]
              && !wave_bank_used[first][cell_bank]) begin
            wave_grant[first][p][cell_bank] = 1'b1;
            wave_port_used[first][p] = 1'b1;
            wave_bank_used[first][cell_bank] = 1'b1;
          end
        end
      end
    end
    grant = wave_grant[diag_r];
    bank_taken = wave_bank_used[diag_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_r <= '0;
    end else begin
      diag_r <= diag_r + 1'b1;
    end
  end

  assign o_port_grant = grant;

  // Route each granted request to its bank, tagged with the port
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_req_valid[b] = bank_taken[b];
      o_bank_req[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant[p][b]) begin
          o_bank_req[b] = i_port_req[p][b];
          o_bank_req[b].port = PORT_W'(p);
        end
      end
    end
  end

  // Steer each port's cancel to the bank that granted it in the cycle before. The cancel
  // and the grant both come from registers, so the bank sees one AND-OR level.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
    end else begin
      grant_r <= grant;
    end
  end

  always_comb begin
    o_bank_cancel = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_bank_cancel |= i_port_cancel[p] ? grant_r[p] : '0;
    end
  end

  // Route write data one cycle behind its grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_sel_r <= '0;
      wdata_due_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wdata_due_r[b] <= 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (grant[p][b]) begin
            wdata_sel_r[b] <= PORT_W'(p);
            wdata_due_r[b] <= i_port_req[p][b].write;
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_wdata[b] = i_port_wdata[wdata_sel_r[b]];
    end
  end

  // Mark a held speculative delivery final once its own attempt has GO. The flag is taken
  // from the cycle before, so that the epoch select stays out of the arbiter. It stays
  // right because a held delivery is stable and keeps its MSHR busy, and an attempt with
  // GO can no longer be poisoned or retried.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      dlv_epoch[b]  = i_epoch[b][i_dlv[b].mshr];
      dlv_go_now[b] = dlv_epoch[b].go && (dlv_epoch[b].attempt == i_dlv[b].epoch.attempt);
      dlv_spec[b]   = i_dlv[b].spec && !dlv_final_r[b];
    end
  end

  assign dlv_held = i_dlv_valid & ~o_dlv_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlv_final_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        dlv_final_r[b] <= dlv_held[b] && i_dlv[b].spec && dlv_go_now[b];
      end
    end
  end

  // Give pipeline results priority and pick one delivery per port otherwise
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        pipe_hit[p][b] = i_bank_res_valid[b] && (i_bank_res[b].port == PORT_W'(p));
        dlv_req[p][b] = i_dlv_valid[b] && (i_dlv[b].port == PORT_W'(p)) && (!dlv_spec[b] || i_spec_avail[p]);
      end
      pipe_valid[p] = |pipe_hit[p];
      dlv_any[p]    = |dlv_req[p];
    end
  end

  // Pick round robin, starting above the bank taken last. Each bank's rank against
  // every other comes from the mask register alone, and a pipeline result of the port
  // only gates the pick, so the bank results meet the deliveries one gate before the
  // outputs.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int other = 0; other < NUM_BANKS; other++) begin
          dlv_beats[p][b][other] = (dlv_mask_r[p][other] && !dlv_mask_r[p][b])
                                   || ((dlv_mask_r[p][other] == dlv_mask_r[p][b]) && (other < b));
        end
        dlv_pick[p][b] = dlv_req[p][b] && !(|(dlv_req[p] & dlv_beats[p][b]));
      end
      dlv_grant[p] = pipe_valid[p] ? '0 : dlv_pick[p];
    end
  end

  // Move the start above the bank taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlv_mask_r <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!pipe_valid[p] && (|dlv_req[p])) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            dlv_mask_r[p][b] <= |(dlv_pick[p] & ((NUM_BANKS'(1) << b) - 1'b1));
          end
        end
      end
    end
  end

  // Put every bank result and delivery in the form of a port result
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      pipe_form[b] = '0;
      pipe_form[b].bank = BANK_W'(b);
      pipe_form[b].slot = i_bank_res[b].slot;
      pipe_form[b].kind = i_bank_res[b].kind;
      pipe_form[b].resp = i_bank_res[b].resp;
      pipe_form[b].wait_kind = i_bank_res[b].wait_kind;
      pipe_form[b].wait_key = i_bank_res[b].wait_key;
      dlv_form[b] = '0;
      dlv_form[b].bank = BANK_W'(b);
      dlv_form[b].slot = i_dlv[b].slot;
      dlv_form[b].kind = i_dlv[b].kind;
      dlv_form[b].resp = i_dlv[b].resp;
      dlv_form[b].wait_kind = WAIT_NOW;
    end
  end

  // Select with the one-hot pipeline hits and delivery grants, which are disjoint, so
  // that every result and data bit passes one AND-OR level
  always_comb begin
    o_dlv_ready = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      dlv_valid[p] = |dlv_grant[p];
      o_dlv_ready |= dlv_grant[p];

      o_port_res_valid[p] = pipe_valid[p] || dlv_any[p];
      o_port_res[p] = '0;
      o_port_res_data[p] = '0;
      o_spec_alloc_valid[p] = 1'b0;
      o_spec_alloc_mshr[p] = '0;
      o_spec_alloc_epoch[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pipe_hit[p][b]) begin
          o_port_res[p] = o_port_res[p] | pipe_form[b];
          o_port_res_data[p] = o_port_res_data[p] | i_bank_res_data[b];
        end
        if (dlv_grant[p][b]) begin
          o_port_res[p] = o_port_res[p] | dlv_form[b];
          o_port_res[p].ruser = o_port_res[p].ruser | (dlv_spec[b] ? {1'b1, i_spec_id[p]} : '0);
          o_port_res_data[p] = o_port_res_data[p] | i_dlv_data[b];
          o_spec_alloc_valid[p] = o_spec_alloc_valid[p] | dlv_spec[b];
          o_spec_alloc_mshr[p] = o_spec_alloc_mshr[p] | {BANK_W'(b), i_dlv[b].mshr};
          o_spec_alloc_epoch[p] = o_spec_alloc_epoch[p] | i_dlv[b].epoch;
        end
      end
    end
  end

  // Skip every other grant of a port whose deliveries have lost to its pipeline
  // results for DLV_WAIT_LIMIT cycles, until they drain. Each skipped grant (C1)
  // leaves the port's result path free four cycles later (C5).
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hole[p] = (dlv_wait_r[p] == DLV_WAIT_W'(DLV_WAIT_LIMIT)) && !hole_last_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlv_wait_r  <= '0;
      hole_last_r <= '0;
    end else begin
      hole_last_r <= hole;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!(|dlv_req[p])) begin
          dlv_wait_r[p] <= '0;
        end else if (!dlv_valid[p] && (dlv_wait_r[p] != DLV_WAIT_W'(DLV_WAIT_LIMIT))) begin
          dlv_wait_r[p] <= dlv_wait_r[p] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0][   BANK_W-1:0] dlv_bank;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] grant_by_bank;
  logic [NUM_PORTS-1:0]                grant_write;
  logic [NUM_PORTS-1:0]                grant_write_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      dlv_bank[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        dlv_bank[p] |= dlv_grant[p][b] ? BANK_W'(b) : '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_write[p] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        grant_write[p] |= grant[p][b] && i_port_req[p][b].write;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    grant_write_r <= grant_write;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        grant_by_bank[b][p] = grant[p][b];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_result_select_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (pipe_hit[p] == '0) || (dlv_grant[p] == '0));
    a_delivery_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_valid[p] |-> dlv_grant[p][dlv_bank[p]]);
    a_delivery_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dlv_grant[p]));
    a_delivery_any :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|dlv_req[p]) |-> (|dlv_pick[p]));
    a_delivery_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (dlv_any[p] && !pipe_valid[p]) == dlv_valid[p]);
    a_port_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[p]));
    a_grant_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[p] & ~i_port_req_valid[p]) == '0);
    a_one_pipe_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pipe_hit[p]));
    a_cancel_after_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_port_cancel[p] |-> $onehot(grant_r[p]));
    a_cancel_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_port_cancel[p] |-> !grant_write_r[p]);
    a_spec_alloc_avail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spec_alloc_valid[p] |-> i_spec_avail[p]);
  end
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_bank_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_by_bank[b]));
    a_bank_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_req_valid[b] |-> i_bank_req_ready[b]);
    a_wdata_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wdata_due_r[b] |-> i_port_wdata_valid[wdata_sel_r[b]]);
    a_dlv_ready_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dlv_ready[b] |-> i_dlv_valid[b]);
    a_dlv_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_held[b] |=> i_dlv_valid[b]);
    a_dlv_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_held[b] |=> $stable(i_dlv[b]));
    a_final_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dlv_final_r[b] |-> i_dlv_valid[b] && i_dlv[b].spec);
    a_final_go_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dlv_final_r[b] |-> dlv_go_now[b]);
  end
`endif

endmodule

// Port wake-up of parked requests

module rdc_port_wake
  import rdc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Wake events of every bank
    input wake_t [NUM_BANKS-1:0] i_wake,

    // Parked slots and their wait conditions
    input logic       [SLOTS-1:0]                 i_parked,
    input logic       [SLOTS-1:0][    BANK_W-1:0] i_bank,
    input wait_e      [SLOTS-1:0]                 i_wait_kind,
    input logic       [SLOTS-1:0][    MSHR_W-1:0] i_wait_key,
    input logic       [SLOTS-1:0][WAKE_KEY_W-1:0] i_line_key,
    input logic       [SLOTS-1:0]                 i_claim,
    input claim_age_t [SLOTS-1:0]                 i_age,

    // Registered park result
    input  logic                   i_park_valid,
    input  logic  [    BANK_W-1:0] i_park_bank,
    input  wait_e                  i_park_kind,
    input  logic  [    MSHR_W-1:0] i_park_key,
    input  logic  [WAKE_KEY_W-1:0] i_park_line_key,
    output logic                   o_park_wake,

    // Parked slots that go back to dispatch, other than MSHR claimants
    output logic [SLOTS-1:0] o_slot_wake,

    // Oldest parked MSHR claimant of each bank, of this port and of every port
    output logic       [NUM_BANKS-1:0]                o_oldest_valid,
    output claim_age_t [NUM_BANKS-1:0]                o_oldest_age,
    input  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] i_oldest_valid,
    input  claim_age_t [NUM_PORTS-1:0][NUM_BANKS-1:0] i_oldest_age,

    // Claimant of each bank woken by a grant
    output logic [NUM_BANKS-1:0]             o_claim_wake,
    output logic [NUM_BANKS-1:0][SLOT_W-1:0] o_claim_slot
);

  localparam int WAKE_HISTORY = 4;

  wake_t      [NUM_BANKS-1:0]             wake_hist_r  [WAKE_HISTORY];
  wake_t      [NUM_BANKS-1:0]             wake_now;
  wake_t                                  park_window;
  logic                                   park_line;

  // Grants of free MSHRs and the claimants they wake
  logic       [NUM_BANKS-1:0][ SLOTS-1:0] elig;
  logic       [NUM_BANKS-1:0][SLOT_W-1:0] oldest_slot;
  logic       [NUM_BANKS-1:0]             claim_seen;
  logic       [NUM_PORTS-1:0]             match_valid;
  claim_age_t [NUM_PORTS-1:0]             match_age;
  logic       [NUM_PORTS-1:0][PORT_W-1:0] match_port;
  logic       [NUM_BANKS-1:0][PORT_W-1:0] winner;
  logic       [NUM_BANKS-1:0]             woke_valid_r;
  logic       [NUM_BANKS-1:0][SLOT_W-1:0] woke_slot_r;

  // A request waiting for its line is woken by a wake of the same line key: a
  // phase change, or an op of its bank that took or flushed the line. MSHR
  // claimants are woken one at a time by grants below, not by these events.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic wait_hit(input wait_e kind, input logic [MSHR_W-1:0] key,
                                    input logic [WAKE_KEY_W-1:0] line_key, input wake_t wake);
    case (kind)
      WAIT_NOW:     return 1'b1;
      WAIT_MSHR:    return wake.mshr[key];
      WAIT_WBB_ANY: return wake.wbb_any;
      WAIT_WBB:     return wake.wbb[key[WBB_W-1:0]];
      WAIT_HOLD:    return wake.hold;
      WAIT_LINE:    return wake.hold || (wake.line && (wake.line_key == line_key));
      default:      return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep the wake events of the last cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < WAKE_HISTORY; h++) begin
        wake_hist_r[h] <= '0;
      end
    end else begin
      wake_hist_r[0] <= i_wake;
      for (int h = 1; h < WAKE_HISTORY; h++) begin
        wake_hist_r[h] <= wake_hist_r[h-1];
      end
    end
  end

  // Wake the other parked slots on their events of the cycle before
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wake_now[b] = wake_hist_r[0][b];
    end
    for (int s = 0; s < SLOTS; s++) begin
      o_slot_wake[s] = i_parked[s] &&
          wait_hit(i_wait_kind[s], i_wait_key[s], i_line_key[s], wake_now[i_bank[s]]);
    end
  end

  // A park is decided in C3 from state seen in C2 and reaches the slot table in C6, so a
  // wake in C2 to C5 of the request must still count: check four cycles of history. A
  // wake in C6 finds the slot parked in C7.
  always_comb begin
    park_window = '0;
    park_line   = 1'b0;
    for (int h = 0; h < WAKE_HISTORY; h++) begin
      park_window = park_window | wake_hist_r[h][i_park_bank];
      park_line |= wake_hist_r[h][i_park_bank].line &&
                   (wake_hist_r[h][i_park_bank].line_key == i_park_line_key);
    end
    // Line keys are compared one event at a time, not ORed
    park_window.line = park_line;
    park_window.line_key = i_park_line_key;
    o_park_wake = i_park_valid && wait_hit(i_park_kind, i_park_key, i_park_line_key, park_window);
  end

  // Search each bank's parked claimants for the oldest. The claimant woken in this
  // cycle is left out at once, so the report is fresh three cycles after a wake.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        elig[b][s] = i_parked[s] && i_claim[s] && (i_wait_kind[s] == WAIT_MSHR_ANY)
                     && (i_bank[s] == BANK_W'(b))
                     && !(woke_valid_r[b] && (woke_slot_r[b] == SLOT_W'(s)));
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_oldest
    rdc_port_oldest u_oldest (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_elig (elig[b]),
        .i_age  (i_age),
        .o_valid(o_oldest_valid[b]),
        .o_age  (o_oldest_age[b]),
        .o_slot (oldest_slot[b])
    );
  end

  // Play a fixed tournament over the reports of every port: neighbours first,
  // then the winners, the lower port keeping a tie. Every port plays it on the
  // same registered reports, so exactly one port wins each grant.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      claim_seen[b] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        claim_seen[b] |= i_oldest_valid[p][b];
        match_valid[p] = i_oldest_valid[p][b];
        match_age[p]   = i_oldest_age[p][b];
        match_port[p]  = PORT_W'(p);
      end
      for (int width = NUM_PORTS / 2; width >= 1; width = width / 2) begin
        for (int p = 0; p < width; p++) begin
          if (claim_second_wins(
                  match_valid[2*p], match_age[2*p], match_valid[2*p+1], match_age[2*p+1]
              )) begin
            match_valid[p] = match_valid[2*p+1];
            match_age[p]   = match_age[2*p+1];
            match_port[p]  = match_port[2*p+1];
          end else begin
            match_valid[p] = match_valid[2*p];
            match_age[p]   = match_age[2*p];
            match_port[p]  = match_port[2*p];
          end
        end
      end
      winner[b] = match_port[0];
    end
  end

  // Wake this port's oldest claimant when it wins a grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      woke_valid_r <= '0;
      woke_slot_r  <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        woke_valid_r[b] <= i_wake[b].mshr_grant && claim_seen[b] && (winner[b] == PORT_W'(PORT));
        woke_slot_r[b]  <= oldest_slot[b];
      end
    end
  end

  assign o_claim_wake = woke_valid_r;
  assign o_claim_slot = woke_slot_r;

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_claim_woken_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      woke_valid_r[b] |-> i_parked[woke_slot_r[b]] && i_claim[woke_slot_r[b]]
                          && i_wait_kind[woke_slot_r[b]] == WAIT_MSHR_ANY
                          && i_bank[woke_slot_r[b]] == BANK_W'(b));
    a_report_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_oldest_valid[b] |-> i_parked[oldest_slot[b]] && i_claim[oldest_slot[b]]
                            && i_wait_kind[oldest_slot[b]] == WAIT_MSHR_ANY
                            && i_bank[oldest_slot[b]] == BANK_W'(b)
                            && i_age[oldest_slot[b]].stamp == o_oldest_age[b].stamp);
    a_own_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oldest_valid[PORT][b] == o_oldest_valid[b]
      && (!o_oldest_valid[b] || i_oldest_age[PORT][b] == o_oldest_age[b]));
    a_grant_claimant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake[b].mshr_grant |-> claim_seen[b]);
    a_winner_reported :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_seen[b] |-> i_oldest_valid[winner[b]][b]);
  end
`endif

endmodule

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
    input logic  [SLOTS-1:0]                 i_parked,
    input logic  [SLOTS-1:0][    BANK_W-1:0] i_bank,
    input wait_e [SLOTS-1:0]                 i_wait_kind,
    input logic  [SLOTS-1:0][    MSHR_W-1:0] i_wait_key,
    input logic  [SLOTS-1:0][WAKE_KEY_W-1:0] i_line_key,
    input logic  [SLOTS-1:0]                 i_claim,
    input logic  [SLOTS-1:0][     AGE_W-1:0] i_age,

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
    output logic [NUM_BANKS-1:0]                           o_oldest_valid,
    output logic [NUM_BANKS-1:0][    AGE_W-1:0]            o_oldest_age,
    input  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]            i_oldest_valid,
    input  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][AGE_W-1:0] i_oldest_age,

    // Claimant of each bank woken by a freed MSHR
    output logic [NUM_BANKS-1:0]             o_claim_wake,
    output logic [NUM_BANKS-1:0][SLOT_W-1:0] o_claim_slot
);

  localparam int WAKE_HISTORY = 4;
  localparam int QUIET_LIMIT = 15;
  localparam int QUIET_W = $clog2(QUIET_LIMIT + 1);
  localparam int TOKEN_MAX = 63;
  localparam int TOKEN_W = $clog2(TOKEN_MAX + 1);
  localparam int SPARE_HOLD = 8;
  localparam int WAKE_GAP = 3;
  localparam int GAP_W = $clog2(WAKE_GAP);
  localparam int RETRY_HOLD = 32;
  localparam int HOLD_W = $clog2(RETRY_HOLD + 1);

  wake_t [NUM_BANKS-1:0]                      wake_hist_r   [WAKE_HISTORY];
  wake_t [NUM_BANKS-1:0]                      wake_now;
  wake_t                                      park_window;
  logic                                       park_line;

  // Freed MSHRs and the claimants they wake
  logic  [NUM_BANKS-1:0][     SLOTS-1:0]      elig;
  logic  [NUM_BANKS-1:0][    SLOT_W-1:0]      oldest_slot;
  logic  [NUM_BANKS-1:0][ NUM_PORTS-1:0]      win;
  logic  [NUM_BANKS-1:0]                      claim_seen;
  logic  [NUM_BANKS-1:0]                      fallback;
  logic  [NUM_BANKS-1:0][           1:0]      arrive;
  logic  [NUM_BANKS-1:0]                      consume;
  logic  [NUM_BANKS-1:0][   TOKEN_W-1:0]      spare_recent;
  logic  [NUM_BANKS-1:0][   TOKEN_W+1:0]      token_sum;
  logic  [NUM_BANKS-1:0][   TOKEN_W-1:0]      token_r;
  logic  [NUM_BANKS-1:0][SPARE_HOLD-1:0][1:0] arrive_hist_r;
  logic  [NUM_BANKS-1:0][     GAP_W-1:0]      gap_r;
  logic  [NUM_BANKS-1:0][    HOLD_W-1:0]      hold_r;
  logic  [NUM_BANKS-1:0][   QUIET_W-1:0]      quiet_r;
  logic  [NUM_BANKS-1:0]                      woke_valid_r;
  logic  [NUM_BANKS-1:0][    SLOT_W-1:0]      woke_slot_r;

  // A request waiting for its line is woken by a wake of the same line key: a
  // phase change, or an op of its bank that took or flushed the line. MSHR
  // claimants are woken one at a time below, not by these events.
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
  // cycle is left out at once, so the report is fresh WAKE_GAP cycles after a wake.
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

  // Pick the oldest claimant of every port; equal stamps go to the lower port.
  // Every port decides from the same registered reports and wake events, so
  // all of them agree on the one claimant that a token wakes.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      claim_seen[b] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        claim_seen[b] |= i_oldest_valid[p][b];
        win[b][p] = i_oldest_valid[p][b];
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (q < p) begin
            win[b][p] &= !i_oldest_valid[q][b] || age_older(i_oldest_age[p][b], i_oldest_age[q][b]);
          end else if (q > p) begin
            win[b][p] &= !i_oldest_valid[q][b] ||
                !age_older(i_oldest_age[q][b], i_oldest_age[p][b]);
          end
        end
      end
    end
  end

  // Count one token for every freed MSHR and every pass. A bank with claimants and no
  // token for 16 cycles also wakes one, because a woken claimant that merges or hits
  // may leave its MSHR free with no event to follow. While no claimant is reported,
  // only the tokens of the last SPARE_HOLD cycles are kept: they cover a park that
  // is still on its way to the slot table. The reports may miss a claimant in the
  // WAKE_GAP cycles after a wake, so neither rule looks at them then.
  //
  // A claimant that the fallback woke most likely finds no MSHR and parks again, and
  // it stays the oldest. Tokens therefore wait RETRY_HOLD cycles after such a wake,
  // so that a freed MSHR does not go to a younger claimant while it is on its way.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      fallback[b] = quiet_r[b] == QUIET_W'(QUIET_LIMIT);
      arrive[b] = 2'(i_wake[b].mshr_any) + 2'(i_wake[b].mshr_pass);
      consume[b] = claim_seen[b] && (((token_r[b] != '0) && (hold_r[b] == '0)) || fallback[b])
                   && (gap_r[b] == '0);
      spare_recent[b] = '0;
      for (int h = 0; h < SPARE_HOLD - 1; h++) begin
        spare_recent[b] += TOKEN_W'(arrive_hist_r[b][h]);
      end
      if (claim_seen[b] || (gap_r[b] != '0)) begin
        token_sum[b] = (TOKEN_W + 2)'(token_r[b]) + (TOKEN_W + 2)'(arrive[b])
                       - (TOKEN_W + 2)'(consume[b] && (token_r[b] != '0));
      end else begin
        token_sum[b] = (TOKEN_W + 2)'((token_r[b] < spare_recent[b]) ? token_r[b] : spare_recent[b])
                       + (TOKEN_W + 2)'(arrive[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r       <= '0;
      arrive_hist_r <= '0;
      gap_r         <= '0;
      hold_r        <= '0;
      quiet_r       <= '0;
      woke_valid_r  <= '0;
      woke_slot_r   <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        token_r[b] <= (token_sum[b] > (TOKEN_W + 2)'(TOKEN_MAX)) ? TOKEN_W'(TOKEN_MAX)
                                                                 : TOKEN_W'(token_sum[b]);
        arrive_hist_r[b] <= {arrive_hist_r[b][SPARE_HOLD-2:0], arrive[b]};
        if (consume[b]) begin
          gap_r[b] <= GAP_W'(WAKE_GAP - 1);
        end else if (gap_r[b] != '0) begin
          gap_r[b] <= gap_r[b] - 1'b1;
        end
        if (consume[b] && (token_r[b] == '0)) begin
          hold_r[b] <= HOLD_W'(RETRY_HOLD);
        end else if (hold_r[b] != '0) begin
          hold_r[b] <= hold_r[b] - 1'b1;
        end
        if ((!claim_seen[b] && (gap_r[b] == '0)) || (arrive[b] != '0) || (token_r[b] != '0)
            || consume[b]) begin
          quiet_r[b] <= '0;
        end else if (!fallback[b]) begin
          quiet_r[b] <= quiet_r[b] + 1'b1;
        end
        woke_valid_r[b] <= consume[b] && win[b][PORT];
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
                            && i_age[oldest_slot[b]] == o_oldest_age[b]);
    a_own_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oldest_valid[PORT][b] == o_oldest_valid[b]
      && (!o_oldest_valid[b] || i_oldest_age[PORT][b] == o_oldest_age[b]));
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        win[b]
    ) && (claim_seen[b] == (win[b] != '0)));
    a_wake_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) consume[b] |=> !consume[b]);
  end
`endif

endmodule

// Port wake-up of parked requests

module rdc_port_wake
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Wake events of every bank
    input wake_t [NUM_BANKS-1:0] i_wake,

    // Parked slots and their wait conditions
    input logic  [SLOTS-1:0]             i_parked,
    input logic  [SLOTS-1:0][BANK_W-1:0] i_bank,
    input wait_e [SLOTS-1:0]             i_wait_kind,
    input logic  [SLOTS-1:0][MSHR_W-1:0] i_wait_key,
    input logic  [SLOTS-1:0][WAKE_KEY_W-1:0] i_line_key,

    // Registered park result
    input  logic               i_park_valid,
    input  logic  [SLOT_W-1:0] i_park_slot,
    input  logic  [BANK_W-1:0] i_park_bank,
    input  wait_e              i_park_kind,
    input  logic  [MSHR_W-1:0] i_park_key,
    input  logic  [WAKE_KEY_W-1:0] i_park_line_key,
    output logic               o_park_wake,

    // Parked slots that go back to dispatch
    output logic [SLOTS-1:0] o_slot_wake,

    // Banks with requests parked for want of an MSHR
    output logic [NUM_BANKS-1:0] o_bank_parked
);

  localparam int WAKE_HISTORY = 4;
  localparam int QUIET_LIMIT = 15;
  localparam int QUIET_W = $clog2(QUIET_LIMIT + 1);
  localparam int COUNT_W = $clog2(SLOTS + 1);

  wake_t [NUM_BANKS-1:0]                   wake_hist_r  [WAKE_HISTORY];
  logic  [NUM_BANKS-1:0][WAKE_HISTORY-1:0] spare_hist_r;
  logic  [NUM_BANKS-1:0][  WAKE_HISTORY:0] spare_window;
  logic  [NUM_BANKS-1:0][  WAKE_HISTORY:0] spare_take;
  wake_t [NUM_BANKS-1:0]                   wake_now;
  wake_t                                   park_window;
  logic                                    park_line;
  logic                                    park_spare;
  logic                                    park_any;

  // Queues of requests parked for want of an MSHR
  logic  [NUM_BANKS-1:0]                   token;
  logic  [NUM_BANKS-1:0]                   spare;
  logic  [NUM_BANKS-1:0]                   any_push;
  logic  [NUM_BANKS-1:0]                   any_pop;
  logic  [NUM_BANKS-1:0]                   any_empty;
  logic  [NUM_BANKS-1:0]                   any_full;
  logic  [NUM_BANKS-1:0][      SLOT_W-1:0] any_head;
  logic  [NUM_BANKS-1:0][     COUNT_W-1:0] any_count;
  logic  [NUM_BANKS-1:0][     QUIET_W-1:0] quiet_r;
  logic  [NUM_BANKS-1:0]                   woke_valid_r;
  logic  [NUM_BANKS-1:0][      SLOT_W-1:0] woke_slot_r;
  logic  [    SLOTS-1:0]                   any_wake;

  // A request waiting for its line is woken by a wake of the same line key: a
  // phase change, or an op of its bank that took or flushed the line
  function automatic logic wait_hit(input wait_e kind, input logic [MSHR_W-1:0] key,
                                    input logic [WAKE_KEY_W-1:0] line_key, input wake_t wake);
    case (kind)
      WAIT_NOW:      return 1'b1;
      WAIT_MSHR_ANY: return wake.mshr_any;
      WAIT_MSHR:     return wake.mshr[key];
      WAIT_WBB_ANY:  return wake.wbb_any;
      WAIT_WBB:      return wake.wbb[key[WBB_W-1:0]];
      WAIT_HOLD:     return wake.hold;
      WAIT_LINE:     return wake.hold || (wake.line && (wake.line_key == line_key));
      default:       return 1'b0;
    endcase
  endfunction

  // Keep the wake events of the last cycles, and the freed MSHRs that no request took
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < WAKE_HISTORY; h++) begin
        wake_hist_r[h] <= '0;
      end
      spare_hist_r <= '0;
    end else begin
      wake_hist_r[0] <= i_wake;
      for (int h = 1; h < WAKE_HISTORY; h++) begin
        wake_hist_r[h] <= wake_hist_r[h-1];
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        spare_hist_r[b] <= spare_window[b][WAKE_HISTORY-1:0] & ~spare_take[b][WAKE_HISTORY-1:0];
      end
    end
  end

  // Give each freed MSHR to one parked request of the bank, oldest first. A bank with
  // parked requests and no wake for 16 cycles also wakes one, because a woken
  // request that merges or hits leaves its MSHR free and no wake may follow.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      token[b] = i_wake[b].mshr_any || (quiet_r[b] == QUIET_W'(QUIET_LIMIT));
      any_pop[b] = token[b] && !any_empty[b];
      spare[b] = i_wake[b].mshr_any && any_empty[b];
      any_push[b] = i_park_valid && (i_park_kind == WAIT_MSHR_ANY) && !o_park_wake
                    && (i_park_bank == BANK_W'(b));
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_any
    rdc_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(SLOTS)
    ) u_any_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (any_push[b]),
        .i_data (i_park_slot),
        .o_full (any_full[b]),
        .i_pop  (any_pop[b]),
        .o_data (any_head[b]),
        .o_empty(any_empty[b]),
        .o_count(any_count[b])
    );
  end

  assign o_bank_parked = ~any_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r      <= '0;
      woke_valid_r <= '0;
      woke_slot_r  <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        quiet_r[b] <= (any_empty[b] || any_pop[b]) ? '0 : quiet_r[b] + 1'b1;
      end
      woke_valid_r <= any_pop;
      woke_slot_r  <= any_head;
    end
  end

  always_comb begin
    any_wake = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      any_wake |= woke_valid_r[b] ? (SLOTS'(1) << woke_slot_r[b]) : '0;
    end
  end

  // Wake the other parked slots on their events of the cycle before
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wake_now[b] = wake_hist_r[0][b];
      wake_now[b].mshr_any = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      o_slot_wake[s] = any_wake[s] ||
          (i_parked[s] && wait_hit(i_wait_kind[s], i_wait_key[s], i_line_key[s],
                                   wake_now[i_bank[s]]));
    end
  end

  // A park is decided in C3 from state seen in C2 and reaches the slot table in C6, so a
  // wake in C2 to C5 of the request must still count: check four cycles of history. A
  // wake in C6 finds the slot parked in C7. A freed MSHR that no queued request took
  // wakes one request that parks for want of an MSHR, the oldest freed first.
  always_comb begin
    park_window = '0;
    park_line   = 1'b0;
    for (int h = 0; h < WAKE_HISTORY; h++) begin
      park_window = park_window | wake_hist_r[h][i_park_bank];
      park_line |= wake_hist_r[h][i_park_bank].line &&
                   (wake_hist_r[h][i_park_bank].line_key == i_park_line_key);
    end
    // Line keys are compared one event at a time, not ORed
    park_window.line     = park_line;
    park_window.line_key = i_park_line_key;
    park_any   = i_park_valid && (i_park_kind == WAIT_MSHR_ANY);
    spare_take = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      spare_window[b] = {spare_hist_r[b], spare[b]};
      for (int h = 0; h <= WAKE_HISTORY; h++) begin
        if (park_any && (i_park_bank == BANK_W'(b)) && spare_window[b][h]) begin
          spare_take[b] = (WAKE_HISTORY + 1)'(1) << h;
        end
      end
    end
    park_spare = |spare_window[i_park_bank];
    park_window.mshr_any = park_spare;
    o_park_wake = wait_hit(i_park_kind, i_park_key, i_park_line_key, park_window);
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_any_woken_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      woke_valid_r[b] |-> i_parked[woke_slot_r[b]] && i_wait_kind[woke_slot_r[b]] == WAIT_MSHR_ANY
                          && i_bank[woke_slot_r[b]] == BANK_W'(b));
    a_any_pushed_parks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) any_push[b] |-> !any_full[b]);
    a_any_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) any_count[b] <= COUNT_W'(SLOTS));
  end

  a_any_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(any_push));
`endif

endmodule

// Event counters of the register block

module rdc_regs_cnt
  import rdc_pkg::*;
#(
    parameter int CNT_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input logic i_cnt_en,
    input logic i_cnt_clear,

    // Events
    input bank_evt_t [NUM_BANKS-1:0] i_bank_evt,
    input logic      [NUM_PORTS-1:0] i_squash_evt,
    input logic      [NUM_BANKS-1:0] i_retry_evt,

    // Counts as read
    output logic [NUM_PORTS-1:0][CNT_W-1:0] o_hit_cnt,
    output logic [NUM_PORTS-1:0][CNT_W-1:0] o_miss_cnt,
    output logic [    CNT_W-1:0]            o_squash_cnt,
    output logic [    CNT_W-1:0]            o_retry_cnt
);

  // Counter layout: hits of each port, misses of each port, squashes, retries
  localparam int COUNTERS = 2 * NUM_PORTS + 2;
  localparam int SQUASH_CNT = 2 * NUM_PORTS;
  localparam int RETRY_CNT = 2 * NUM_PORTS + 1;
  localparam int EVT_W = $clog2(NUM_BANKS + 1);
  localparam int LO_W = CNT_W / 2;
  localparam int HI_W = CNT_W - LO_W;

  logic [COUNTERS-1:0][EVT_W-1:0] inc_nxt;
  logic [COUNTERS-1:0][EVT_W-1:0] inc_r;
  logic [COUNTERS-1:0][ LO_W-1:0] lo_r;
  logic [COUNTERS-1:0][ LO_W-1:0] lo_seen_r;
  logic [COUNTERS-1:0]            carry_r;
  logic [COUNTERS-1:0][ HI_W-1:0] hi_r;
  logic [COUNTERS-1:0][CNT_W-1:0] value;

  // Count set bits of an event vector
  function automatic logic [EVT_W-1:0] count_events(input logic [NUM_BANKS-1:0] events);
    logic [EVT_W-1:0] total;
    total = '0;
    for (int i = 0; i < NUM_BANKS; i++) begin
      total = total + EVT_W'(events[i]);
    end
    return total;
  endfunction

  // Gather the increments of a cycle
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_BANKS-1:0] hits;
      logic [NUM_BANKS-1:0] misses;
      for (int b = 0; b < NUM_BANKS; b++) begin
        hits[b]   = i_bank_evt[b].hit[p];
        misses[b] = i_bank_evt[b].miss[p];
      end
      inc_nxt[p]           = count_events(hits);
      inc_nxt[NUM_PORTS+p] = count_events(misses);
    end
    inc_nxt[SQUASH_CNT] = count_events(i_squash_evt);
    inc_nxt[RETRY_CNT]  = count_events(i_retry_evt);
  end

  // Count in two halves
  // The upper half adds the carry of the lower half one cycle later, to keep
  // the 32-bit carry chain out of one cycle. Reads take the lower half of the
  // cycle before, so that both halves show the same count.
  // A clear drops the pending increment too, so a count restarts with the
  // events of the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cnt_clear) begin
      inc_r     <= '0;
      lo_r      <= '0;
      lo_seen_r <= '0;
      carry_r   <= '0;
      hi_r      <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        inc_r[c]              <= i_cnt_en ? inc_nxt[c] : '0;
        {carry_r[c], lo_r[c]} <= (LO_W + 1)'(lo_r[c]) + (LO_W + 1)'(inc_r[c]);
        lo_seen_r[c]          <= lo_r[c];
        hi_r[c]               <= hi_r[c] + HI_W'(carry_r[c]);
      end
    end
  end

  // Drive the counts
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      value[c] = {hi_r[c], lo_seen_r[c]};
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_hit_cnt[p]  = value[p];
      o_miss_cnt[p] = value[NUM_PORTS+p];
    end
    o_squash_cnt = value[SQUASH_CNT];
    o_retry_cnt  = value[RETRY_CNT];
  end

`ifndef SYNTHESIS
  // Counts move only forward, by at most one cycle of events
  for (genvar c = 0; c < COUNTERS; c++) begin : g_chk
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cnt_clear && !$past(
        i_cnt_clear
    ) |=> (CNT_W'(value[c] - $past(
        value[c]
    )) <= CNT_W'(NUM_BANKS)));
    a_clear_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_clear |=> value[c] == '0);
  end
`endif

endmodule

// Ownership unit

module rdc_own
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic  [HDM_BASE_W-1:0] i_hdm_base,
    input logic                   i_commit,
    input bias_e [   REGIONS-1:0] i_bias_shadow,

    // Bias lookups
    input  logic  [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] i_bank_line,
    output bias_e [  NUM_BANKS-1:0]                  o_bank_bias,
    input  logic  [LINE_ADDR_W-1:0]                  i_snp_line,
    output bias_e                                    o_snp_bias,

    // Live table for register reads
    output bias_e [REGIONS-1:0] o_bias_live,

    output logic o_busy,

    // Operations
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      i_op_start,
    input  op_cmd_t                   i_op_cmd,
    input  logic      [NUM_BANKS-1:0] i_walk_done,
    input  logic      [NUM_BANKS-1:0] i_snap_busy,
    input  logic      [NUM_BANKS-1:0] i_mshr_match_busy,
    input  logic      [NUM_BANKS-1:0] i_wbb_match_busy,
    input  logic      [NUM_BANKS-1:0] i_wbb_walk_busy,
    input  logic                      i_dm_wr_err,
    /* verilator lint_on UNUSEDSIGNAL */
    output walk_ctl_t                 o_walk,
    output logic                      o_op_done,
    output logic                      o_op_fail
);

  assign o_walk    = '0;
  assign o_op_done = 1'b0;
  assign o_op_fail = 1'b0;


  // Line address fields: region is address bits [28:21], window base [51:29]
  localparam int REGION_LSB = 21 - LINE_OFFSET_W;
  localparam int REGION_ADDR_W = LINE_ADDR_W - REGION_LSB;

  typedef bias_e [REGIONS-1:0] bias_table_t;

  bias_table_t                bias_r;
  bias_table_t                bias_nxt;

  // Single-entry write port into the live table
  logic                       entry_wr_valid;
  logic        [REGION_W-1:0] entry_wr_region;
  bias_e                      entry_wr_bias;

  // The block has no flip sequencer or range walker, so the entry write port
  // stays idle and no operation is ever in progress.
  assign entry_wr_valid  = 1'b0;
  assign entry_wr_region = '0;
  assign entry_wr_bias   = BIAS_HOST;
  assign o_busy          = 1'b0;

  // Bias of one region address (line address bits above the region index)
  function automatic bias_e region_bias(input logic [REGION_ADDR_W-1:0] region_addr,
                                        input logic [HDM_BASE_W-1:0] base,
                                        input bias_table_t table_bias);
    if (region_addr[REGION_W+:HDM_BASE_W] == base) begin
      return table_bias[region_addr[REGION_W-1:0]];
    end
    return BIAS_HOST;
  endfunction

  // Bits below the region index do not affect the bias
  logic unused_line_bits;
  always_comb begin
    unused_line_bits = ^i_snp_line[REGION_LSB-1:0];
    for (int b = 0; b < NUM_BANKS; b++) begin
      unused_line_bits ^= ^i_bank_line[b][REGION_LSB-1:0];
    end
  end

  // Look up bank and snoop lines
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_bias[b] = region_bias(i_bank_line[b][REGION_LSB+:REGION_ADDR_W], i_hdm_base, bias_r);
    end
    o_snp_bias = region_bias(i_snp_line[REGION_LSB+:REGION_ADDR_W], i_hdm_base, bias_r);
  end

  assign o_bias_live = bias_r;

  // Update live table
  always_comb begin
    bias_nxt = bias_r;
    if (i_commit) begin
      bias_nxt = i_bias_shadow;
    end
    if (entry_wr_valid) begin
      bias_nxt[entry_wr_region] = entry_wr_bias;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_r <= {REGIONS{BIAS_HOST}};
    end else begin
      bias_r <= bias_nxt;
    end
  end

`ifndef SYNTHESIS
  // A commit is refused while an operation runs, so it never meets an entry write
  a_commit_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !o_busy);
  a_commit_no_entry_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && entry_wr_valid));
  a_commit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_commit));
  a_live_table_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && !entry_wr_valid |=> bias_r == $past(
      i_bias_shadow
  ));
  a_live_table_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit && !entry_wr_valid |=> $stable(
      bias_r
  ));
`endif

endmodule

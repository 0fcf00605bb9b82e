// Data merge and results of the tag pipeline

module rdc_tag_bank_result
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decision of the op in C3
    input logic                   i_res_valid,
    input bank_res_t              i_res,
    input logic                   i_data_rd,
    input logic                   i_byp_c5,
    input logic                   i_byp_c6,
    input wdata_t                 i_wdata,
    input logic                   i_vict_data,
    input logic                   i_snp_res_valid,
    input snp_res_t               i_snp_res,
    input logic                   i_snp_wbb_data,
    input logic                   i_fill_done,
    input logic      [MSHR_W-1:0] i_mshr,
    input bank_evt_t              i_evt,

    // Merge write of the op in C4
    input logic i_c4_rmw,

    // Data read in C4, and writeback-buffer data for a snoop
    input logic [DATA_W-1:0] i_data_rdata,
    input logic [DATA_W-1:0] i_wbb_snp_data,

    // Outputs in C4
    output logic      [DATA_W-1:0] o_mshr_wdata,
    output logic                   o_fill_done_valid,
    output logic      [MSHR_W-1:0] o_fill_done_idx,
    output bank_evt_t              o_evt,

    // Outputs in C5
    output logic                   o_res_valid,
    output bank_res_t              o_res,
    output logic      [DATA_W-1:0] o_res_data,
    output logic                   o_snp_res_valid,
    output snp_res_t               o_snp_res,
    output logic      [DATA_W-1:0] o_snp_res_data,
    output logic                   o_vict_data_valid,
    output logic      [DATA_W-1:0] o_vict_data,

    // Line for the merge write in C6
    output logic [DATA_W-1:0] o_c5_data
);

  // Data read and merge (C4)
  logic      [MSHR_W-1:0] c4_mshr_r;
  logic                   c4_data_rd_r;
  logic                   c4_byp_c5_r;
  logic                   c4_byp_c6_r;
  wdata_t                 c4_wdata_r;
  logic                   c4_res_valid_r;
  bank_res_t              c4_res_r;
  logic                   c4_vict_data_r;
  logic                   c4_snp_valid_r;
  snp_res_t               c4_snp_res_r;
  logic                   c4_snp_wbb_r;
  logic                   c4_fill_done_r;
  bank_evt_t              c4_evt_r;
  logic      [DATA_W-1:0] c4_rdata;
  logic      [DATA_W-1:0] c4_line;

  // Result (C5) and RMW write (C6)
  logic                   c5_vict_data_r;
  logic      [DATA_W-1:0] c5_data_r;
  logic                   c5_res_valid_r;
  bank_res_t              c5_res_r;
  logic                   c5_snp_valid_r;
  snp_res_t               c5_snp_res_r;
  logic      [DATA_W-1:0] c6_data_r;

  // ---------------------------------------------------------------------------
  // C4: data read, merge
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_data_rd_r   <= 1'b0;
      c4_res_valid_r <= 1'b0;
      c4_vict_data_r <= 1'b0;
      c4_snp_valid_r <= 1'b0;
      c4_snp_wbb_r   <= 1'b0;
      c4_fill_done_r <= 1'b0;
      c4_evt_r       <= '0;
    end else begin
      c4_data_rd_r   <= i_data_rd;
      c4_res_valid_r <= i_res_valid;
      c4_vict_data_r <= i_vict_data;
      c4_snp_valid_r <= i_snp_res_valid;
      c4_snp_wbb_r   <= i_snp_wbb_data;
      c4_fill_done_r <= i_fill_done;
      c4_evt_r       <= i_evt;
    end
  end

  always_ff @(posedge i_clk) begin
    c4_mshr_r    <= i_mshr;
    c4_byp_c5_r  <= i_byp_c5;
    c4_byp_c6_r  <= i_byp_c6;
    c4_wdata_r   <= i_wdata;
    c4_res_r     <= i_res;
    c4_snp_res_r <= i_snp_res;
  end

  // Merge the write bytes of an RMW into the line read
  always_comb begin
    c4_rdata = i_data_rdata;
    if (c4_byp_c5_r) begin
      c4_rdata = c5_data_r;
    end else if (c4_byp_c6_r) begin
      c4_rdata = c6_data_r;
    end
  end

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      c4_line[b*8+:8] = (i_c4_rmw && c4_wdata_r.strb[b]) ? c4_wdata_r.data[b*8+:8] :
                                                           c4_rdata[b*8+:8];
    end
  end

  assign o_mshr_wdata      = c4_wdata_r.data;
  assign o_fill_done_valid = c4_fill_done_r;
  assign o_fill_done_idx   = c4_mshr_r;
  assign o_evt             = c4_evt_r;

  // ---------------------------------------------------------------------------
  // C5: results; C6: RMW write data
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c5_vict_data_r <= 1'b0;
      c5_res_valid_r <= 1'b0;
      c5_snp_valid_r <= 1'b0;
    end else begin
      c5_vict_data_r <= c4_vict_data_r;
      c5_res_valid_r <= c4_res_valid_r;
      c5_snp_valid_r <= c4_snp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c5_res_r     <= c4_res_r;
    c5_snp_res_r <= c4_snp_res_r;
    c6_data_r    <= c5_data_r;
    if (c4_data_rd_r) begin
      c5_data_r <= c4_line;
    end else if (c4_snp_wbb_r) begin
      c5_data_r <= i_wbb_snp_data;
    end
  end

  assign o_res_valid = c5_res_valid_r;
  assign o_res = c5_res_r;
  assign o_res_data = c5_data_r;
  assign o_snp_res_valid = c5_snp_valid_r;
  assign o_snp_res = c5_snp_res_r;
  assign o_snp_res_data = c5_data_r;
  assign o_vict_data_valid = c5_vict_data_r;
  assign o_vict_data = c5_data_r;
  assign o_c5_data = c5_data_r;

endmodule

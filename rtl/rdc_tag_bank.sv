// Tag pipeline of one bank

module rdc_tag_bank
  import rdc_pkg::*;
  import rdc_tag_bank_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    output logic                               o_init_done,
    input  logic [NUM_PARTS-1:0][NUM_WAYS-1:0] i_way_mask,

    // Port requests
    input  logic      i_req_valid,
    input  bank_req_t i_req,
    output logic      o_req_ready,
    input  wdata_t    i_wdata,
    // Cancel of the port read granted in the cycle before, now in C2
    input  logic      i_req_cancel,

    // Pipeline results
    output logic                   o_res_valid,
    output bank_res_t              o_res,
    output logic      [DATA_W-1:0] o_res_data,

    // Region bias lookup
    output logic  [LINE_ADDR_W-1:0] o_bias_line,
    input  bias_e                   i_bias,

    // Miss tracker lookup and commands
    output logic      [BANK_LINE_W-1:0] o_cam_line,
    input  mshr_cam_t                   i_cam,
    input  logic      [      MSHRS-1:0] i_way_held,
    input  logic                        i_mshr_free_avail,
    input  logic      [     MSHR_W-1:0] i_mshr_free_idx,
    input  logic                        i_mshr_waiting,
    input  logic                        i_mshr_claimant,
    input  logic      [ MSHR_CNT_W-1:0] i_mshr_free_count,
    output logic                        o_wake_mshr_grant,
    output logic                        o_mshr_cmd_valid,
    output mshr_cmd_t                   o_mshr_cmd,
    output logic      [     DATA_W-1:0] o_mshr_wdata,

    // Fills
    input  logic               i_fill_valid,
    input  fill_t              i_fill,
    input  logic  [DATA_W-1:0] i_fill_data,
    output logic               o_fill_ready,
    output logic               o_fill_done_valid,
    output logic  [MSHR_W-1:0] o_fill_done_idx,

    // Writeback buffer lookup and victims
    output logic     [BANK_LINE_W-1:0] o_wbb_cam_line,
    input  wbb_cam_t                   i_wbb_cam,
    input  logic                       i_wbb_free_avail,
    input  logic     [      WBB_W-1:0] i_wbb_free_idx,
    output logic                       o_vict_valid,
    output vict_t                      o_vict,
    output logic                       o_vict_data_valid,
    output logic     [      WBB_W-1:0] o_vict_data_idx,
    output logic     [     DATA_W-1:0] o_vict_data,
    output logic                       o_wbb_snp_valid,
    output logic     [      WBB_W-1:0] o_wbb_snp_idx,
    output snp_op_e                    o_wbb_snp_op,
    input  logic     [     DATA_W-1:0] i_wbb_snp_data,

    // Snoop operations
    input  logic                  i_snp_valid,
    input  snp_op_t               i_snp,
    output logic                  o_snp_ready,
    output logic                  o_snp_res_valid,
    output snp_res_t              o_snp_res,
    output logic     [DATA_W-1:0] o_snp_res_data,

    // Data array
    output logic                o_data_en,
    output logic                o_data_we,
    output logic [NUM_WAYS-1:0] o_data_way_en,
    output logic [   SET_W-1:0] o_data_set,
    output logic [  DATA_W-1:0] o_data_wdata,
    input  logic [  DATA_W-1:0] i_data_rdata,

    // Counter events
    output bank_evt_t o_evt,

    // Ownership walk
    input  walk_ctl_t i_walk,
    input  logic      i_walk_mshr_avail,
    input  logic      i_walk_wbb_avail,
    output logic      o_walk_done,
    output logic      o_wake_hold,

    // Wake of the requests of one line, by the port's line key
    output logic                  o_wake_line,
    output logic [WAKE_KEY_W-1:0] o_wake_line_key,

    // Lines of snoops not yet answered, and of the snoop being accepted
    input logic [     SNOOPS-1:0]                  i_snp_pend_valid,
    input logic [     SNOOPS-1:0][LINE_ADDR_W-1:0] i_snp_pend_line,
    input logic                                    i_snp_new_valid,
    input logic [LINE_ADDR_W-1:0]                  i_snp_new_line
);

  // Issue and tag read (C1, C2)
  logic                         take_walk;
  logic                         c2_valid_r;
  op_t                          c2_op_r;
  logic       [   NUM_WAYS-1:0] c2_mask_r;
  tag_row_t                     tag_rrow;
  logic       [   NUM_WAYS-1:0] c2_hit;
  logic       [      WAY_W-1:0] c2_hit_way;
  wdata_t                       c2_wdata;
  logic                         c2_hold;
  logic                         c2_port;
  logic                         c2_fill;
  logic                         c2_walk;
  logic                         c2_seq_a;
  logic                         c2_leq_a;
  logic                         c2_seq_b;
  logic                         c2_leq_b;

  // Ownership walk
  logic                         walk_want;
  logic                         walk_force;
  logic       [BANK_LINE_W-1:0] walk_line;
  logic                         walk_set_mode;
  walk_op_e                     walk_op;
  logic       [   NUM_WAYS-1:0] c2_walk_next;
  logic       [   NUM_WAYS-1:0] walk_snap;
  logic                         walk_wbb_wait;
  logic                         c3_line_match_r;
  logic                         walk_snooped;
  logic                         walk_flush;
  logic                         flush_req;
  logic                         c4_take_valid;
  logic       [BANK_LINE_W-1:0] c4_take_line;

  // Data-array way (C2)
  logic       [   NUM_WAYS-1:0] c2_eligible;
  logic       [   NUM_WAYS-1:0] c2_row_valid;
  logic       [      WAY_W-1:0] c2_vic_way;
  logic       [   NUM_WAYS-1:0] c2_vic_way_en;
  logic       [   NUM_WAYS-1:0] c2_rsv_ways;
  logic       [   NUM_WAYS-1:0] c3_read_way_en_r;
  logic                         c3_direct_write_r;
  logic       [      WAY_W-1:0] c3_walk_way_r;
  logic                         c3_walk_found_r;
  logic       [   NUM_WAYS-1:0] c3_walk_sel_r;

  // Decide (C3)
  logic                         c3_valid_r;
  // Only the kind, line, way and MSHR of the op in C3 are used here
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                          c3_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wdata_t                       c3_wdata_r;
  logic                         dec_res_valid;
  bank_res_t                    dec_res;
  logic                         dec_data_en;
  logic                         dec_data_we;
  logic       [      WAY_W-1:0] dec_data_way;
  logic                         dec_data_rd;
  logic                         dec_byp_c5;
  logic                         dec_byp_c6;
  logic                         dec_vict_data;
  logic                         dec_snp_valid;
  snp_res_t                     dec_snp_res;
  logic                         dec_snp_wbb;
  logic                         dec_fill_done;
  bank_evt_t                    dec_evt;

  // Ops in flight (C4 to C6)
  logic                         c4_slot_r;
  logic                         c4_tag_we_r;
  logic       [      SET_W-1:0] c4_set_r;
  tag_row_t                     c4_row_r;
  logic       [   NUM_WAYS-1:0] c4_tag_way_en_r;
  tag_entry_t                   c4_tag_entry_r;
  logic                         c4_rmw_r;
  logic       [      WAY_W-1:0] c4_data_way_r;
  logic                         c4_cmd_valid_r;
  mshr_cmd_t                    c4_cmd_r;
  logic                         c4_rsv_alloc_r;
  logic       [   NUM_WAYS-1:0] c4_rsv_way_en_r;
  logic                         c4_vict_valid_r;
  vict_t                        c4_vict_r;
  logic                         c4_walk_r;
  logic                         c4_walk_advance_r;
  logic       [   NUM_WAYS-1:0] c4_walk_sel_r;
  logic       [   NUM_WAYS-1:0] c4_walk_rest_r;
  logic                         c4_line_match_r;
  logic                         c5_rmw_r;
  logic       [      SET_W-1:0] c5_set_r;
  logic       [      WAY_W-1:0] c5_data_way_r;
  logic       [      WBB_W-1:0] c5_vict_idx_r;
  logic       [     DATA_W-1:0] c5_data_r;
  logic                         c6_rmw_r;

  // ---------------------------------------------------------------------------
  // C1: issue; C2: tag read and compare
  // ---------------------------------------------------------------------------

  rdc_tag_bank_lookup #(
      .BANK(BANK)
  ) u_lookup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .i_way_mask      (i_way_mask),
      .i_req_valid     (i_req_valid),
      .i_req           (i_req),
      .o_req_ready     (o_req_ready),
      .i_wdata         (i_wdata),
      .i_fill_valid    (i_fill_valid),
      .i_fill          (i_fill),
      .i_fill_data     (i_fill_data),
      .o_fill_ready    (o_fill_ready),
      .i_snp_valid     (i_snp_valid),
      .i_snp           (i_snp),
      .o_snp_ready     (o_snp_ready),
      .i_walk_want     (walk_want),
      .i_walk_force    (walk_force),
      .i_walk_line     (walk_line),
      .i_walk_flush    (walk_flush),
      .o_take_walk     (take_walk),
      .i_walk_phase    (i_walk.phase),
      .o_bias_line     (o_bias_line),
      .i_bias          (i_bias),
      .o_cam_line      (o_cam_line),
      .o_wbb_cam_line  (o_wbb_cam_line),
      .o_c2_valid      (c2_valid_r),
      .o_c2_op         (c2_op_r),
      .o_c2_mask       (c2_mask_r),
      .o_c2_row        (tag_rrow),
      .o_c2_hit        (c2_hit),
      .o_c2_hit_way    (c2_hit_way),
      .o_c2_wdata      (c2_wdata),
      .o_c2_hold       (c2_hold),
      .o_c2_port       (c2_port),
      .o_c2_fill       (c2_fill),
      .o_c2_walk       (c2_walk),
      .o_c2_seq_a      (c2_seq_a),
      .o_c2_leq_a      (c2_leq_a),
      .o_c2_seq_b      (c2_seq_b),
      .o_c2_leq_b      (c2_leq_b),
      .i_c3_line       (c3_op_r.line),
      .i_c4_slot       (c4_slot_r),
      .i_c4_tag_we     (c4_tag_we_r),
      .i_c4_set        (c4_set_r),
      .i_c4_row        (c4_row_r),
      .i_c4_tag_way_en (c4_tag_way_en_r),
      .i_c4_tag_entry  (c4_tag_entry_r)
  );

  rdc_tag_bank_walk #(
      .BANK(BANK)
  ) u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_walk           (i_walk),
      .o_want           (walk_want),
      .o_force          (walk_force),
      .i_issue          (take_walk),
      .o_line           (walk_line),
      .o_set_walk       (walk_set_mode),
      .o_flush          (walk_flush),
      .o_op             (walk_op),
      .i_outcome_valid  (c4_walk_r),
      .i_outcome_advance(c4_walk_advance_r),
      .i_outcome_sel    (c4_walk_sel_r),
      .i_outcome_rest   (c4_walk_rest_r),
      .i_wbb_wait       (walk_wbb_wait),
      .i_walk_wbb_avail (i_walk_wbb_avail),
      .i_row            (tag_rrow),
      .i_line           (c2_op_r.line),
      .o_cand           (c2_walk_next),
      .o_snap           (walk_snap),
      .o_line_match     (c3_line_match_r),
      .i_flush_req      (flush_req),
      .i_flush_line     (c3_op_r.line),
      .i_wbb_free_avail (i_wbb_free_avail),
      .i_take_valid     (c4_take_valid),
      .i_take_line      (c4_take_line),
      .o_wake_line      (o_wake_line),
      .o_wake_line_key  (o_wake_line_key),
      .i_snp_pend_valid (i_snp_pend_valid),
      .i_snp_pend_line  (i_snp_pend_line),
      .i_snp_new_valid  (i_snp_new_valid),
      .i_snp_new_line   (i_snp_new_line),
      .o_snooped        (walk_snooped),
      .o_walk_done      (o_walk_done),
      .o_wake_hold      (o_wake_hold)
  );

  // ---------------------------------------------------------------------------
  // C2: ways reserved by pending fills, kept from the bank's own allocations
  // ---------------------------------------------------------------------------

  rdc_tag_bank_rsv u_rsv (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC)),
      .i_alloc_rsv    (c4_rsv_alloc_r),
      .i_alloc_idx    (c4_cmd_r.idx),
      .i_alloc_set    (c4_set_r),
      .i_alloc_way_en (c4_rsv_way_en_r),
      .i_fill_done    (o_fill_done_valid),
      .i_fill_done_idx(o_fill_done_idx),
      .i_way_held     (i_way_held),
      .i_set          (c2_op_r.line[SET_W-1:0]),
      .o_ways         (c2_rsv_ways)
  );

  // ---------------------------------------------------------------------------
  // C2: data-array access of the op, registered at the macros
  // ---------------------------------------------------------------------------

  // The way is chosen from the row with the tag write of the op in C4. The op
  // in C3 is still deciding, so where it can change the choice C3 checks the
  // way read and replays the op.
  rdc_tag_bank_array u_array (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(c2_valid_r),
      .i_port(c2_port),
      .i_fill(c2_fill),
      .i_walk(c2_walk),
      .i_flush(c2_op_r.flush),
      .i_write(c2_op_r.write),
      .i_tag_only(c2_op_r.tag_only),
      .i_fill_way(c2_op_r.way),
      .i_set(c2_op_r.line[SET_W-1:0]),
      .i_wdata(c2_wdata),
      // A device-bias hit of a device-to-host region is decided in C3 and
      // must not be written from C2, so every write there takes the merge path
      .i_hold(c2_hold || (i_bias == BIAS_TO_HOST)),
      .i_mask(c2_mask_r),
      .i_row(tag_rrow),
      .i_hit(c2_hit),
      .i_rsv_ways(c2_rsv_ways),
      .i_walk_cand(c2_walk_next),
      .i_walk_snap(walk_snap),
      .i_seq_a(c2_seq_a),
      .i_leq_a(c2_leq_a),
      .i_ahead_valid(c3_valid_r),
      .i_ahead_fill(c3_valid_r && (c3_op_r.kind == OP_FILL)),
      .i_ahead_way(c3_op_r.way),
      .i_seq_b(c2_seq_b),
      .i_leq_b(c2_leq_b),
      .i_c4_tag_we(c4_tag_we_r),
      .i_c4_tag_way_en(c4_tag_way_en_r),
      .i_c4_tag_entry(c4_tag_entry_r),
      .i_c4_walk_acts(c4_line_match_r &&
                      walk_acts(c4_tag_entry_r.state, c4_tag_entry_r.device, walk_op)),
      .i_c4_alloc(c4_rsv_alloc_r),
      .i_c4_alloc_way_en(c4_rsv_way_en_r),
      .i_c4_rmw(c4_rmw_r),
      .i_c4_data_way(c4_data_way_r),
      .i_rmw_write(c5_rmw_r),
      .i_rmw_set(c5_set_r),
      .i_rmw_way(c5_data_way_r),
      .i_rmw_data(c5_data_r),
      .o_eligible(c2_eligible),
      .o_row_valid(c2_row_valid),
      .i_vic_way(c2_vic_way),
      .i_vic_way_en(c2_vic_way_en),
      .o_read_way_en(c3_read_way_en_r),
      .o_direct_write(c3_direct_write_r),
      .o_walk_way(c3_walk_way_r),
      .o_walk_found(c3_walk_found_r),
      .o_walk_sel(c3_walk_sel_r),
      .o_data_en(o_data_en),
      .o_data_we(o_data_we),
      .o_data_way_en(o_data_way_en),
      .o_data_set(o_data_set),
      .o_data_wdata(o_data_wdata)
  );

  // ---------------------------------------------------------------------------
  // C3: decide, with the tag writes, commands and victims in flight
  // ---------------------------------------------------------------------------

  rdc_tag_bank_resolve #(
      .BANK(BANK)
  ) u_resolve (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_way_mask       (i_way_mask),
      .i_c2_valid       (c2_valid_r),
      .i_c2_op          (c2_op_r),
      .i_c2_mask        (c2_mask_r),
      .i_c2_row         (tag_rrow),
      .i_c2_hit         (c2_hit),
      .i_c2_hit_way     (c2_hit_way),
      .i_c2_wdata       (c2_wdata),
      .i_c2_hold        (c2_hold),
      .i_c2_cancel      (i_req_cancel),
      .i_c2_seq_a       (c2_seq_a),
      .i_c2_leq_a       (c2_leq_a),
      .i_c2_seq_b       (c2_seq_b),
      .i_c2_leq_b       (c2_leq_b),
      .i_c2_eligible    (c2_eligible),
      .i_c2_row_valid   (c2_row_valid),
      .o_c2_vic_way     (c2_vic_way),
      .o_c2_vic_way_en  (c2_vic_way_en),
      .i_cam            (i_cam),
      .i_rsv_ways       (c2_rsv_ways),
      .i_wbb_cam        (i_wbb_cam),
      .i_bias           (i_bias),
      .i_read_way_en    (c3_read_way_en_r),
      .i_direct_write   (c3_direct_write_r),
      .i_walk_way       (c3_walk_way_r),
      .i_walk_found     (c3_walk_found_r),
      .i_walk_sel       (c3_walk_sel_r),
      .i_walk_snap      (walk_snap),
      .i_mshr_free_avail(i_mshr_free_avail),
      .i_mshr_free_idx  (i_mshr_free_idx),
      .i_wbb_free_avail (i_wbb_free_avail),
      .i_wbb_free_idx   (i_wbb_free_idx),
      .i_mshr_waiting   (i_mshr_waiting),
      .i_mshr_claimant  (i_mshr_claimant),
      .i_mshr_free_count(i_mshr_free_count),
      .o_wake_mshr_grant(o_wake_mshr_grant),
      .i_walk_phase     (i_walk.phase),
      .i_walk_base      (i_walk.base),
      .i_walk_mask      (i_walk.mask),
      .i_walk_set       (walk_set_mode),
      .i_walk_op        (walk_op),
      .i_walk_mshr_avail(i_walk_mshr_avail),
      .i_walk_wbb_avail (i_walk_wbb_avail),
      .i_walk_snooped   (walk_snooped),
      .i_line_match     (c3_line_match_r),
      .o_c4_walk        (c4_walk_r),
      .o_c4_walk_advance(c4_walk_advance_r),
      .o_c4_walk_sel    (c4_walk_sel_r),
      .o_c4_walk_rest   (c4_walk_rest_r),
      .o_c4_line_match  (c4_line_match_r),
      .o_wbb_wait       (walk_wbb_wait),
      .o_flush_req      (flush_req),
      .o_c4_take_valid  (c4_take_valid),
      .o_c4_take_line   (c4_take_line),
      .o_c3_valid       (c3_valid_r),
      .o_c3_op          (c3_op_r),
      .o_c3_wdata       (c3_wdata_r),
      .o_res_valid      (dec_res_valid),
      .o_res            (dec_res),
      .o_data_en        (dec_data_en),
      .o_data_we        (dec_data_we),
      .o_data_way       (dec_data_way),
      .o_data_rd        (dec_data_rd),
      .o_byp_c5         (dec_byp_c5),
      .o_byp_c6         (dec_byp_c6),
      .o_vict_data      (dec_vict_data),
      .o_snp_res_valid  (dec_snp_valid),
      .o_snp_res        (dec_snp_res),
      .o_snp_wbb_data   (dec_snp_wbb),
      .o_fill_done      (dec_fill_done),
      .o_evt            (dec_evt),
      .o_wbb_snp_valid  (o_wbb_snp_valid),
      .o_wbb_snp_idx    (o_wbb_snp_idx),
      .o_wbb_snp_op     (o_wbb_snp_op),
      .o_c4_slot        (c4_slot_r),
      .o_c4_tag_we      (c4_tag_we_r),
      .o_c4_set         (c4_set_r),
      .o_c4_row         (c4_row_r),
      .o_c4_tag_way_en  (c4_tag_way_en_r),
      .o_c4_tag_entry   (c4_tag_entry_r),
      .o_c4_rmw         (c4_rmw_r),
      .o_c4_data_way    (c4_data_way_r),
      .o_c4_cmd_valid   (c4_cmd_valid_r),
      .o_c4_cmd         (c4_cmd_r),
      .o_c4_rsv_alloc   (c4_rsv_alloc_r),
      .o_c4_rsv_way_en  (c4_rsv_way_en_r),
      .o_c4_vict_valid  (c4_vict_valid_r),
      .o_c4_vict        (c4_vict_r),
      .o_c5_rmw         (c5_rmw_r),
      .o_c5_set         (c5_set_r),
      .o_c5_data_way    (c5_data_way_r),
      .o_c5_vict_idx    (c5_vict_idx_r),
      .o_c6_rmw         (c6_rmw_r)
  );

  assign o_mshr_cmd_valid = c4_cmd_valid_r;
  assign o_mshr_cmd       = c4_cmd_r;
  assign o_vict_valid     = c4_vict_valid_r;
  assign o_vict           = c4_vict_r;
  assign o_vict_data_idx  = c5_vict_idx_r;

  // ---------------------------------------------------------------------------
  // C4: data read and merge; C5: results
  // ---------------------------------------------------------------------------

  rdc_tag_bank_result u_result (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_res_valid      (dec_res_valid),
      .i_res            (dec_res),
      .i_data_rd        (dec_data_rd),
      .i_byp_c5         (dec_byp_c5),
      .i_byp_c6         (dec_byp_c6),
      .i_wdata          (c3_wdata_r),
      .i_vict_data      (dec_vict_data),
      .i_snp_res_valid  (dec_snp_valid),
      .i_snp_res        (dec_snp_res),
      .i_snp_wbb_data   (dec_snp_wbb),
      .i_fill_done      (dec_fill_done),
      .i_mshr           (c3_op_r.mshr),
      .i_evt            (dec_evt),
      .i_c4_rmw         (c4_rmw_r),
      .i_data_rdata     (i_data_rdata),
      .i_wbb_snp_data   (i_wbb_snp_data),
      .o_mshr_wdata     (o_mshr_wdata),
      .o_fill_done_valid(o_fill_done_valid),
      .o_fill_done_idx  (o_fill_done_idx),
      .o_evt            (o_evt),
      .o_res_valid      (o_res_valid),
      .o_res            (o_res),
      .o_res_data       (o_res_data),
      .o_snp_res_valid  (o_snp_res_valid),
      .o_snp_res        (o_snp_res),
      .o_snp_res_data   (o_snp_res_data),
      .o_vict_data_valid(o_vict_data_valid),
      .o_vict_data      (o_vict_data),
      .o_c5_data        (c5_data_r)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One data array access per cycle
  a_data_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c6_rmw_r |-> !c3_valid_r);

  // The registered array access is exactly the decided one
  a_data_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_data_en |-> c3_valid_r && o_data_en && (o_data_way_en == (NUM_WAYS'(1) << dec_data_way)) &&
      (o_data_we == dec_data_we));
  a_data_write_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_we && !c6_rmw_r |-> dec_data_en && dec_data_we);
  a_data_rmw_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c6_rmw_r |-> o_data_en && o_data_we);
`endif

endmodule

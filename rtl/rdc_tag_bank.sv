// Tag pipeline of one bank

module rdc_tag_bank
  import rdc_pkg::*;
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

    // Pipeline results
    output logic                   o_res_valid,
    output bank_res_t              o_res,
    output logic      [DATA_W-1:0] o_res_data,

    // Region bias lookup
    output logic  [LINE_ADDR_W-1:0] o_bias_line,
    input  bias_e                   i_bias,

    // Miss tracker lookup and commands
    output logic      [BANK_LINE_W-1:0] o_cam_line,
    // The write, upgrade, poisoned and device status do not change a decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_cam_t                   i_cam,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [      SET_W-1:0] o_rsv_set,
    input  logic      [   NUM_WAYS-1:0] i_rsv_ways,
    input  logic                        i_mshr_free_avail,
    input  logic      [     MSHR_W-1:0] i_mshr_free_idx,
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
    output logic              o_data_en,
    output logic              o_data_we,
    output logic [ SET_W-1:0] o_data_set,
    output logic [ WAY_W-1:0] o_data_way,
    output logic [DATA_W-1:0] o_data_wdata,
    input  logic [DATA_W-1:0] i_data_rdata,

    // Counter events
    output bank_evt_t o_evt,

    // Ownership walk
    input  walk_ctl_t i_walk,
    input  logic      i_walk_mshr_avail,
    input  logic      i_walk_wbb_avail,
    output logic      o_walk_done,
    output logic      o_wake_hold
);

  typedef enum logic [1:0] {
    OP_PORT  = 2'd0,
    OP_FILL  = 2'd1,
    OP_SNOOP = 2'd2,
    OP_WALK  = 2'd3
  } op_kind_e;

  // One pipeline operation; fields unused by its kind are zero
  typedef struct packed {
    op_kind_e               kind;
    logic [BANK_LINE_W-1:0] line;
    logic [PORT_W-1:0]      port;
    logic [SLOT_W-1:0]      slot;
    logic                   write;
    logic [MSHR_W-1:0]      mshr;
    logic [WAY_W-1:0]       way;
    line_state_e            state;
    logic                   device;
    logic                   tag_only;
    logic [SNOOP_W-1:0]     tracker;
    snp_op_e                snp;
  } op_t;

  typedef tag_entry_t [NUM_WAYS-1:0] tag_row_t;

  // Lines a set walk acts on
  function automatic logic walk_acts(input line_state_e state, input walk_op_e op);
    return (state != LINE_I) && ((op != WALK_FLUSH) || (state == LINE_M));
  endfunction

  // Reset walk
  logic                                       init_r;
  logic       [      SET_W-1:0]               init_set_r;

  // Ownership walk
  logic                                       walk_want;
  logic                                       walk_force;
  logic       [BANK_LINE_W-1:0]               walk_line;
  logic                                       walk_set_mode;
  walk_op_e                                   walk_op;
  logic                                       c3_line_match_r;
  logic                                       walk_hold_done;
  logic                                       c2_hold;
  logic                                       c2_urgent;
  logic                                       walk_blocked;
  logic       [      WAY_W-1:0]               c3_walk_way_r;
  logic                                       c3_walk_found_r;
  logic                                       walk_mshr_ok;
  logic                                       walk_wbb_ok;
  logic                                       dec_walk_advance;
  logic                                       c4_walk_r;
  logic                                       c4_walk_advance_r;
  logic                                       c4_line_match_r;
  logic                                       c5_walk_alloc_r;
  logic                                       c5_walk_vict_r;

  // Issue (C1)
  logic                                       slot_busy;
  logic                                       take_fill;
  logic                                       take_snp;
  logic                                       take_req;
  logic                                       take_walk;
  logic                                       issue;
  op_t                                        c1_op;

  // Tag SRAM
  logic                                       tag_ce;
  logic                                       tag_we;
  logic       [      SET_W-1:0]               tag_addr;
  tag_row_t                                   tag_wrow;
  tag_row_t                                   tag_rrow;

  // Tag read and compare (C2)
  logic                                       c2_valid_r;
  op_t                                        c2_op_r;
  logic       [     DATA_W-1:0]               c2_fill_data_r;
  logic       [   NUM_WAYS-1:0]               c2_hit;
  logic       [      WAY_W-1:0]               c2_hit_way;
  wdata_t                                     c2_wdata;
  logic                                       c2_seq_a_r;
  logic                                       c2_leq_a_r;
  logic                                       c2_seq_b_r;
  logic                                       c2_leq_b_r;
  logic                                       c2_seq_a;
  logic                                       c2_leq_a;
  logic                                       c2_seq_b;
  logic                                       c2_leq_b;
  logic       [   NUM_WAYS-1:0]               c2_row_valid;
  logic       [   NUM_WAYS-1:0]               c2_mask_r;
  logic       [   NUM_WAYS-1:0]               c2_eligible;
  logic       [      WAY_W-1:0]               c2_vic_way;
  logic       [   NUM_WAYS-1:0]               c2_walk_next;

  // Decide (C3)
  logic                                       c3_valid_r;
  op_t                                        c3_op_r;
  tag_row_t                                   c3_row_r;
  logic       [   NUM_WAYS-1:0]               c3_hit_r;
  logic       [      WAY_W-1:0]               c3_hit_way_r;
  logic                                       c3_mshr_hit_r;
  logic       [     MSHR_W-1:0]               c3_mshr_idx_r;
  logic                                       c3_merge_blocked_r;
  logic       [   NUM_WAYS-1:0]               c3_rsv_r;
  wbb_cam_t                                   c3_wbb_r;
  bias_e                                      c3_bias_r;
  logic                                       c3_hold_r;
  logic                                       c3_urgent_r;
  logic                                       c3_mshr_walk_r;
  logic                                       c3_mshr_upgrade_r;
  logic       [   NUM_WAYS-1:0]               c3_mask_r;
  logic       [  NUM_PARTS-1:0][NUM_WAYS-1:0] mask_last_r;
  logic                                       mask_chg_r;
  logic                                       mask_moved;
  logic       [      WAY_W-1:0]               c3_read_way_r;
  logic                                       c3_direct_write_r;
  logic                                       vic_read_ok;
  logic                                       c3_seq_a_r;
  logic                                       c3_leq_a_r;
  logic                                       c3_seq_b_r;
  logic                                       c3_leq_b_r;
  wdata_t                                     c3_wdata_r;
  logic                                       a_tag;
  logic                                       b_tag;
  tag_row_t                                   row;
  logic       [   NUM_WAYS-1:0]               hit_b;
  logic       [   NUM_WAYS-1:0]               hit;
  logic                                       hit_any;
  logic       [      WAY_W-1:0]               hit_way;
  logic                                       own_a_mshr;
  logic                                       own_b_mshr;
  logic                                       own_mshr;
  logic       [     MSHR_W-1:0]               own_mshr_idx;
  logic                                       mshr_upgrade;
  logic                                       own_a_wbb;
  logic                                       own_b_wbb;
  logic                                       own_wbb;
  logic       [      WBB_W-1:0]               own_wbb_idx;
  logic                                       mshr_stale;
  logic                                       mshr_free;
  logic                                       wbb_stale;
  logic                                       wbb_free;
  logic       [   NUM_WAYS-1:0]               rsv;
  logic       [   NUM_WAYS-1:0]               row_valid;
  logic       [   NUM_WAYS-1:0]               eligible;
  logic                                       vic_found;
  logic       [      WAY_W-1:0]               vic_way;
  logic                                       a_rmw;
  logic                                       b_rmw;
  logic                                       rmw_pending;
  tag_entry_t                                 fill_entry;

  // Decision
  logic                                       dec_res_valid;
  bank_res_t                                  dec_res;
  logic                                       dec_tag_we;
  logic       [      WAY_W-1:0]               dec_tag_way;
  tag_entry_t                                 dec_tag_entry;
  logic                                       dec_data_en;
  logic                                       dec_data_we;
  logic                                       dec_data_rd;
  logic       [      WAY_W-1:0]               dec_data_way;
  logic                                       dec_rmw;
  logic                                       dec_byp_c5;
  logic                                       dec_byp_c6;
  logic                                       dec_cmd_valid;
  mshr_cmd_t                                  dec_cmd;
  logic                                       dec_vict_valid;
  vict_t                                      dec_vict;
  logic                                       dec_vict_data;
  logic                                       dec_snp_valid;
  snp_res_t                                   dec_snp_res;
  logic                                       dec_snp_wbb;
  logic                                       dec_touch;
  logic       [      WAY_W-1:0]               dec_touch_way;
  logic                                       dec_fill_done;
  bank_evt_t                                  dec_evt;

  // Data read and merge (C4)
  logic       [      SET_W-1:0]               c4_set_r;
  logic       [     MSHR_W-1:0]               c4_mshr_r;
  logic                                       c4_slot_r;
  logic                                       c4_tag_we_r;
  logic       [      WAY_W-1:0]               c4_tag_way_r;
  tag_entry_t                                 c4_tag_entry_r;
  tag_row_t                                   c4_row_r;
  logic                                       c4_rmw_r;
  logic                                       c4_data_rd_r;
  logic       [      WAY_W-1:0]               c4_data_way_r;
  logic                                       c4_byp_c5_r;
  logic                                       c4_byp_c6_r;
  wdata_t                                     c4_wdata_r;
  logic                                       c4_res_valid_r;
  bank_res_t                                  c4_res_r;
  logic                                       c4_cmd_valid_r;
  mshr_cmd_t                                  c4_cmd_r;
  logic                                       c4_vict_valid_r;
  vict_t                                      c4_vict_r;
  logic                                       c4_vict_data_r;
  logic                                       c4_snp_valid_r;
  snp_res_t                                   c4_snp_res_r;
  logic                                       c4_snp_wbb_r;
  logic                                       c4_fill_done_r;
  bank_evt_t                                  c4_evt_r;
  logic       [     DATA_W-1:0]               c4_rdata;
  logic       [     DATA_W-1:0]               c4_line;

  // Result (C5) and RMW write (C6)
  logic                                       c5_tag_we_r;
  logic       [      WAY_W-1:0]               c5_tag_way_r;
  tag_entry_t                                 c5_tag_entry_r;
  logic                                       c5_rmw_r;
  logic       [      WAY_W-1:0]               c5_data_way_r;
  logic       [      SET_W-1:0]               c5_set_r;
  logic                                       c5_cmd_valid_r;
  logic                                       c5_alloc_r;
  logic                                       c5_upgrade_r;
  logic       [     MSHR_W-1:0]               c5_cmd_idx_r;
  logic       [      WAY_W-1:0]               c5_cmd_way_r;
  logic                                       c5_vict_valid_r;
  logic       [      WBB_W-1:0]               c5_vict_idx_r;
  logic                                       c5_vict_data_r;
  logic       [     DATA_W-1:0]               c5_data_r;
  logic                                       c5_res_valid_r;
  bank_res_t                                  c5_res_r;
  logic                                       c5_snp_valid_r;
  snp_res_t                                   c5_snp_res_r;
  logic                                       c6_rmw_r;
  logic       [     DATA_W-1:0]               c6_data_r;

  // ---------------------------------------------------------------------------
  // Reset walk
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r     <= 1'b1;
      init_set_r <= '0;
    end else if (init_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == SET_W'(NUM_SETS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_r;

  // ---------------------------------------------------------------------------
  // C1: issue
  // ---------------------------------------------------------------------------

  // An op in C4 that writes its tag row, or whose RMW writes the data array in
  // C6, takes this cycle's issue slot. Both flags are registered.
  assign slot_busy = c4_slot_r;

  // A walk op takes an idle slot, or goes ahead of port requests once forced
  assign o_fill_ready = !init_r && !slot_busy;
  assign o_snp_ready = !init_r && !slot_busy && !i_fill_valid;
  assign o_req_ready = !init_r && !slot_busy && !i_fill_valid && !i_snp_valid && !walk_force;

  assign take_fill = i_fill_valid && o_fill_ready;
  assign take_snp = i_snp_valid && o_snp_ready;
  assign take_req = i_req_valid && o_req_ready;
  assign take_walk    = walk_want && !init_r && !slot_busy && !i_fill_valid && !i_snp_valid &&
                        !i_req_valid;
  assign issue = take_fill || take_snp || take_req || take_walk;

  // Select fill, snoop, walk or port request
  always_comb begin
    c1_op = '0;
    if (i_fill_valid) begin
      c1_op.kind     = OP_FILL;
      c1_op.line     = {i_fill.tag, i_fill.set};
      c1_op.mshr     = i_fill.idx;
      c1_op.way      = i_fill.way;
      c1_op.state    = i_fill.state;
      c1_op.device   = i_fill.device;
      c1_op.tag_only = i_fill.tag_only;
    end else if (i_snp_valid) begin
      c1_op.kind    = OP_SNOOP;
      c1_op.line    = i_snp.line[LINE_ADDR_W-1:BANK_W];
      c1_op.tracker = i_snp.tracker;
      c1_op.snp     = i_snp.op;
    end else if (take_walk) begin
      c1_op.kind = OP_WALK;
      c1_op.line = walk_line;
    end else begin
      c1_op.kind  = OP_PORT;
      c1_op.line  = i_req.line[LINE_ADDR_W-1:BANK_W];
      c1_op.port  = i_req.port;
      c1_op.slot  = i_req.slot;
      c1_op.write = i_req.write;
    end
  end

  // Tag SRAM port: walk, C4 row write, or C1 read
  always_comb begin
    tag_ce = issue;
    tag_we = 1'b0;
    tag_addr = c1_op.line[SET_W-1:0];
    tag_wrow = c4_row_r;
    tag_wrow[c4_tag_way_r] = c4_tag_entry_r;
    if (init_r) begin
      tag_ce   = 1'b1;
      tag_we   = 1'b1;
      tag_addr = init_set_r;
      tag_wrow = '0;
    end else if (c4_tag_we_r) begin
      tag_ce   = 1'b1;
      tag_we   = 1'b1;
      tag_addr = c4_set_r;
    end
  end

  rdc_sram_sp #(
      .ROWS (NUM_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_sram (
      .i_clk  (i_clk),
      .i_ce   (tag_ce),
      .i_we   (tag_we),
      .i_addr (tag_addr),
      .i_wdata(tag_wrow),
      .o_rdata(tag_rrow)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      c2_op_r <= c1_op;
      c2_mask_r <= i_way_mask[i_req.part];
      // Compare with the ops that will be in C3 and C4 when this one is in C2
      c2_seq_a_r <= c1_op.line[SET_W-1:0] == c2_op_r.line[SET_W-1:0];
      c2_leq_a_r <= c1_op.line == c2_op_r.line;
      c2_seq_b_r <= c1_op.line[SET_W-1:0] == c3_op_r.line[SET_W-1:0];
      c2_leq_b_r <= c1_op.line == c3_op_r.line;
    end
    if (take_fill) begin
      c2_fill_data_r <= i_fill_data;
    end
  end

  // ---------------------------------------------------------------------------
  // C2: tag compare and lookups in the other units
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      c2_hit[w] = (tag_rrow[w].state != LINE_I) &&
                  (tag_rrow[w].tag == c2_op_r.line[BANK_LINE_W-1:SET_W]);
    end
  end

  always_comb begin
    c2_hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (c2_hit[w]) begin
        c2_hit_way = WAY_W'(w);
      end
    end
  end

  assign o_cam_line = c2_op_r.line;
  assign o_rsv_set = c2_op_r.line[SET_W-1:0];
  assign o_wbb_cam_line = c2_op_r.line;
  assign o_bias_line = {c2_op_r.line, BANK};

  // Holds: the device-to-host flip holds its region until the set is done,
  // the host-to-device flip holds it while misses drain
  assign c2_hold = ((i_bias == BIAS_TO_HOST) &&
                    ((i_walk.phase != PHASE_WALK) || !walk_hold_done)) ||
                   ((i_bias == BIAS_TO_DEVICE) &&
                    ((i_walk.phase == PHASE_SNAP) || (i_walk.phase == PHASE_DRAIN)));
  assign c2_urgent = (i_bias == BIAS_TO_HOST) && (i_walk.phase == PHASE_WALK) && !walk_hold_done;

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
      .o_op             (walk_op),
      .i_outcome_valid  (c4_walk_r),
      .i_outcome_advance(c4_walk_advance_r),
      .i_row            (tag_rrow),
      .i_line           (c2_op_r.line),
      .o_cand           (c2_walk_next),
      .o_line_match     (c3_line_match_r),
      .i_hold_set       (c2_op_r.line[SET_W-1:0]),
      .o_hold_done      (walk_hold_done),
      .i_urgent_valid   (c3_valid_r && (c3_op_r.kind == OP_PORT) && c3_urgent_r),
      .i_urgent_set     (c3_op_r.line[SET_W-1:0]),
      .o_walk_done      (o_walk_done),
      .o_wake_hold      (o_wake_hold)
  );

  // Fill data rides the write-data path
  always_comb begin
    c2_wdata = i_wdata;
    if (c2_op_r.kind == OP_FILL) begin
      c2_wdata.data = c2_fill_data_r;
      c2_wdata.strb = '1;
    end else if (!c2_op_r.write) begin
      c2_wdata.strb = '0;
    end
  end


  // ---------------------------------------------------------------------------
  // C2: data-array access of the op, registered at the macros
  // ---------------------------------------------------------------------------

  // The way is chosen from the row with the tag write of the op in C4. The op
  // in C3 is still deciding, so where it can change the choice C3 checks the
  // way read and replays the op.
  assign c2_seq_a = c2_seq_a_r;
  assign c2_leq_a = c2_leq_a_r;
  assign c2_seq_b = c2_seq_b_r;
  assign c2_leq_b = c2_leq_b_r;

  rdc_tag_bank_array u_array (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(c2_valid_r),
      .i_port(c2_op_r.kind == OP_PORT),
      .i_fill(c2_op_r.kind == OP_FILL),
      .i_walk(c2_op_r.kind == OP_WALK),
      .i_write(c2_op_r.write),
      .i_tag_only(c2_op_r.tag_only),
      .i_fill_way(c2_op_r.way),
      .i_set(c2_op_r.line[SET_W-1:0]),
      .i_wdata(c2_wdata),
      .i_hold(c2_hold),
      .i_mask(c2_mask_r),
      .i_row(tag_rrow),
      .i_hit(c2_hit),
      .i_rsv_ways(i_rsv_ways),
      .i_walk_cand(c2_walk_next),
      .i_seq_a(c2_seq_a),
      .i_leq_a(c2_leq_a),
      .i_ahead_valid(c3_valid_r),
      .i_ahead_fill(c3_valid_r && (c3_op_r.kind == OP_FILL)),
      .i_ahead_way(c3_op_r.way),
      .i_seq_b(c2_seq_b),
      .i_leq_b(c2_leq_b),
      .i_c4_tag_we(c4_tag_we_r),
      .i_c4_tag_way(c4_tag_way_r),
      .i_c4_tag_entry(c4_tag_entry_r),
      .i_c4_walk_acts(c4_line_match_r && walk_acts(c4_tag_entry_r.state, walk_op)),
      .i_c4_alloc    (c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC) &&
                      (!c4_cmd_r.walk || c4_cmd_r.upgrade)),
      .i_c4_alloc_way(c4_cmd_r.way),
      .i_c4_rmw(c4_rmw_r),
      .i_c4_data_way(c4_data_way_r),
      .i_rmw_write(c5_rmw_r),
      .i_rmw_set(c5_set_r),
      .i_rmw_way(c5_data_way_r),
      .i_rmw_data(c5_data_r),
      .o_eligible(c2_eligible),
      .o_row_valid(c2_row_valid),
      .i_vic_way(c2_vic_way),
      .o_read_way(c3_read_way_r),
      .o_direct_write(c3_direct_write_r),
      .o_walk_way(c3_walk_way_r),
      .o_walk_found(c3_walk_found_r),
      .o_data_en(o_data_en),
      .o_data_we(o_data_we),
      .o_data_set(o_data_set),
      .o_data_way(o_data_way),
      .o_data_wdata(o_data_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
    end else begin
      c3_valid_r <= c2_valid_r;
    end
  end

  // Stage registers, with same-set and same-line flags against the two ops ahead
  always_ff @(posedge i_clk) begin
    c3_op_r <= c2_op_r;
    c3_mask_r <= c2_mask_r;
    c3_row_r <= tag_rrow;
    c3_hit_r <= c2_hit;
    c3_hit_way_r <= c2_hit_way;
    c3_mshr_hit_r <= i_cam.hit;
    c3_mshr_idx_r <= i_cam.idx;
    c3_merge_blocked_r <= i_cam.full ||
                          (i_cam.spec_full[c2_op_r.port] && i_cam.has_data && !i_cam.go);
    c3_rsv_r <= i_rsv_ways;
    c3_wbb_r <= i_wbb_cam;
    c3_bias_r <= i_bias;
    c3_hold_r <= c2_hold;
    c3_urgent_r <= c2_urgent;
    c3_mshr_walk_r <= i_cam.walk;
    c3_mshr_upgrade_r <= i_cam.upgrade;
    c3_seq_a_r <= c2_seq_a;
    c3_leq_a_r <= c2_leq_a;
    c3_seq_b_r <= c2_seq_b;
    c3_leq_b_r <= c2_leq_b;
    c3_wdata_r <= c2_wdata;
  end

  // ---------------------------------------------------------------------------
  // C3: decide
  // ---------------------------------------------------------------------------

  // Apply the tag writes of the ops in C4 (a) and C5 (b), older first. Each
  // writer changes one way, and a non-invalid entry it writes always holds its
  // own line, so a same-line flag from C2 gives the hit.
  assign a_tag = c4_tag_we_r && c3_seq_a_r;
  assign b_tag = c5_tag_we_r && c3_seq_b_r;

  always_comb begin
    row   = c3_row_r;
    hit_b = c3_hit_r;
    if (b_tag) begin
      row[c5_tag_way_r]   = c5_tag_entry_r;
      hit_b[c5_tag_way_r] = c3_leq_b_r && (c5_tag_entry_r.state != LINE_I);
    end
    hit = hit_b;
    if (a_tag) begin
      row[c4_tag_way_r] = c4_tag_entry_r;
      hit[c4_tag_way_r] = c3_leq_a_r && (c4_tag_entry_r.state != LINE_I);
    end
  end

  assign hit_any = |hit;

  always_comb begin
    hit_way = c3_hit_way_r;
    if (a_tag && hit[c4_tag_way_r]) begin
      hit_way = c4_tag_way_r;
    end else if (b_tag && hit[c5_tag_way_r]) begin
      hit_way = c5_tag_way_r;
    end
  end

  // Own MSHR commands not yet in the lookup
  assign own_a_mshr = c4_cmd_valid_r && c3_leq_a_r;
  assign own_b_mshr = c5_cmd_valid_r && c3_leq_b_r;
  assign own_mshr = own_a_mshr || own_b_mshr;
  assign own_mshr_idx = own_a_mshr ? c4_cmd_r.idx : c5_cmd_idx_r;

  // An S upgrade of this line, own allocations in C4 and C5 included
  assign mshr_upgrade = (own_a_mshr && (c4_cmd_r.op == MCMD_ALLOC) && c4_cmd_r.upgrade) ||
                        (own_b_mshr && c5_upgrade_r) || (c3_mshr_hit_r && c3_mshr_upgrade_r);

  // Own victims not yet in the buffer lookup: this line sat in the victim way
  assign own_a_wbb = c4_vict_valid_r && c3_seq_a_r && hit_b[c4_tag_way_r];
  assign own_b_wbb = c5_vict_valid_r && c3_seq_b_r && c3_hit_r[c5_tag_way_r];
  assign own_wbb = own_a_wbb || own_b_wbb;
  assign own_wbb_idx = own_a_wbb ? c4_vict_r.idx : c5_vict_idx_r;

  // Free entries; the C4 op's allocation may not have left the free index yet
  assign mshr_stale = c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC) &&
                      (c4_cmd_r.idx == i_mshr_free_idx);
  assign mshr_free = i_mshr_free_avail && !mshr_stale;
  assign wbb_stale = c4_vict_valid_r && (c4_vict_r.idx == i_wbb_free_idx);
  assign wbb_free = i_wbb_free_avail && !wbb_stale;

  // Reserved ways, own in-flight allocations included. A walker miss that is
  // not an upgrade reserves no way.
  always_comb begin
    rsv = c3_rsv_r;
    if (c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC) && (!c4_cmd_r.walk || c4_cmd_r.upgrade) &&
        c3_seq_a_r) begin
      rsv[c4_cmd_r.way] = 1'b1;
    end
    if (c5_alloc_r && c3_seq_b_r) begin
      rsv[c5_cmd_way_r] = 1'b1;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      row_valid[w] = row[w].state != LINE_I;
    end
  end

  // The mask was taken at issue. A commit that has changed it since replays
  // the miss, so every victim is chosen under the live mask.
  assign mask_moved = (i_way_mask != mask_last_r) || mask_chg_r;
  assign eligible   = c3_mask_r & ~rsv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_last_r <= '0;
      mask_chg_r  <= 1'b1;
    end else begin
      mask_last_r <= i_way_mask;
      mask_chg_r  <= i_way_mask != mask_last_r;
    end
  end

  // Set walk: the way was picked in C2 with the op in C5 applied. The op in
  // C4 may have changed the set since, so the set is walked again.
  assign walk_blocked = c3_seq_a_r &&
                        (c4_tag_we_r || (c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC)));

  // Walker quota, counting the walker's own commands not yet seen by the units
  assign walk_mshr_ok = i_walk_mshr_avail && !(c4_cmd_valid_r && c4_cmd_r.walk) && !c5_walk_alloc_r;
  assign walk_wbb_ok = i_walk_wbb_avail && !(c4_vict_valid_r && c4_vict_r.walk) && !c5_walk_vict_r;

  rdc_tag_bank_victim u_victim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_set          (c3_op_r.line[SET_W-1:0]),
      .i_next_set     (c2_op_r.line[SET_W-1:0]),
      .i_eligible     (eligible),
      .i_valid        (row_valid),
      .o_found        (vic_found),
      .o_way          (vic_way),
      .i_next_eligible(c2_eligible),
      .i_next_valid   (c2_row_valid),
      .o_next_way     (c2_vic_way),
      .i_touch        (dec_touch),
      .i_touch_way    (dec_touch_way)
  );

  // Pending RMW writes of the ops in C4 and C5
  assign a_rmw = c4_rmw_r && c3_seq_a_r;
  assign b_rmw = c5_rmw_r && c3_seq_b_r;
  assign rmw_pending = (a_rmw && (c4_data_way_r == hit_way)) ||
                       (b_rmw && (c5_data_way_r == hit_way));

  assign fill_entry = '{
          pad: '0,
          device: c3_op_r.device,
          state: c3_op_r.state,
          tag: c3_op_r.line[BANK_LINE_W-1:SET_W]
      };

  rdc_tag_bank_decide u_decide (
      .i_port_op      (c3_valid_r && (c3_op_r.kind == OP_PORT)),
      .i_fill_op      (c3_valid_r && (c3_op_r.kind == OP_FILL)),
      .i_snp_op       (c3_valid_r && (c3_op_r.kind == OP_SNOOP)),
      .i_walk_op      (c3_valid_r && (c3_op_r.kind == OP_WALK)),
      .i_line         (c3_op_r.line),
      .i_port         (c3_op_r.port),
      .i_slot         (c3_op_r.slot),
      .i_write        (c3_op_r.write),
      .i_strb         (c3_wdata_r.strb),
      .i_snp          (c3_op_r.snp),
      .i_tracker      (c3_op_r.tracker),
      .i_fill_way     (c3_op_r.way),
      .i_fill_entry   (fill_entry),
      .i_fill_tag_only(c3_op_r.tag_only),
      .i_row          (row),
      .i_hit          (hit_any),
      .i_hit_way      (hit_way),
      .i_rmw_pending  (rmw_pending),
      .i_direct_write (c3_direct_write_r),
      .i_vic_read_ok  (vic_read_ok),
      .i_mask_moved   (mask_moved),
      .i_mshr_hit     (c3_mshr_hit_r),
      .i_mshr_idx     (c3_mshr_idx_r),
      .i_merge_blocked(c3_merge_blocked_r),
      .i_own_mshr     (own_mshr),
      .i_own_mshr_idx (own_mshr_idx),
      .i_wbb          (c3_wbb_r),
      .i_own_wbb      (own_wbb),
      .i_own_wbb_idx  (own_wbb_idx),
      .i_bias         (c3_bias_r),
      .i_hold         (c3_hold_r),
      .i_mshr_walk    (c3_mshr_walk_r),
      .i_mshr_upgrade (mshr_upgrade),
      .i_walk_set     (walk_set_mode),
      .i_walk_kind    (walk_op),
      .i_walk_found   (c3_walk_found_r),
      .i_walk_way     (c3_walk_way_r),
      .i_walk_blocked (walk_blocked),
      .i_walk_mshr_ok (walk_mshr_ok),
      .i_walk_wbb_ok  (walk_wbb_ok),
      .i_mshr_free    (mshr_free),
      .i_mshr_stale   (mshr_stale),
      .i_mshr_free_idx(i_mshr_free_idx),
      .i_wbb_free     (wbb_free),
      .i_wbb_stale    (wbb_stale),
      .i_wbb_free_idx (i_wbb_free_idx),
      .i_vic_found    (vic_found),
      .i_vic_way      (vic_way),
      .o_res_valid    (dec_res_valid),
      .o_res          (dec_res),
      .o_tag_we       (dec_tag_we),
      .o_tag_way      (dec_tag_way),
      .o_tag_entry    (dec_tag_entry),
      .o_data_en      (dec_data_en),
      .o_data_we      (dec_data_we),
      .o_data_way     (dec_data_way),
      .o_rmw          (dec_rmw),
      .o_cmd_valid    (dec_cmd_valid),
      .o_cmd          (dec_cmd),
      .o_vict_valid   (dec_vict_valid),
      .o_vict         (dec_vict),
      .o_vict_data    (dec_vict_data),
      .o_snp_res_valid(dec_snp_valid),
      .o_snp_res      (dec_snp_res),
      .o_snp_wbb_data (dec_snp_wbb),
      .o_wbb_snp_valid(o_wbb_snp_valid),
      .o_wbb_snp_idx  (o_wbb_snp_idx),
      .o_touch        (dec_touch),
      .o_touch_way    (dec_touch_way),
      .o_fill_done    (dec_fill_done),
      .o_walk_advance (dec_walk_advance),
      .o_evt          (dec_evt)
  );

  assign o_wbb_snp_op = c3_op_r.snp;

  // Reads of a line whose RMW write is still pending take the merged line
  assign dec_data_rd  = dec_data_en && !dec_data_we;
  assign dec_byp_c5   = a_rmw && (c4_data_way_r == c3_read_way_r);
  assign dec_byp_c6   = b_rmw && (c5_data_way_r == c3_read_way_r);

  // ---------------------------------------------------------------------------
  // C4: tag write, data read, merge
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_slot_r       <= 1'b0;
      c4_tag_we_r     <= 1'b0;
      c4_rmw_r        <= 1'b0;
      c4_data_rd_r    <= 1'b0;
      c4_res_valid_r  <= 1'b0;
      c4_cmd_valid_r  <= 1'b0;
      c4_vict_valid_r <= 1'b0;
      c4_vict_data_r  <= 1'b0;
      c4_snp_valid_r  <= 1'b0;
      c4_snp_wbb_r    <= 1'b0;
      c4_fill_done_r  <= 1'b0;
      c4_evt_r        <= '0;
      c4_walk_r       <= 1'b0;
    end else begin
      c4_slot_r       <= dec_tag_we || dec_rmw;
      c4_tag_we_r     <= dec_tag_we;
      c4_rmw_r        <= dec_rmw;
      c4_data_rd_r    <= dec_data_rd;
      c4_res_valid_r  <= dec_res_valid;
      c4_cmd_valid_r  <= dec_cmd_valid;
      c4_vict_valid_r <= dec_vict_valid;
      c4_vict_data_r  <= dec_vict_data;
      c4_snp_valid_r  <= dec_snp_valid;
      c4_snp_wbb_r    <= dec_snp_wbb;
      c4_fill_done_r  <= dec_fill_done;
      c4_evt_r        <= dec_evt;
      c4_walk_r       <= c3_valid_r && (c3_op_r.kind == OP_WALK);
    end
  end

  always_ff @(posedge i_clk) begin
    c4_set_r          <= c3_op_r.line[SET_W-1:0];
    c4_mshr_r         <= c3_op_r.mshr;
    c4_row_r          <= row;
    c4_tag_way_r      <= dec_tag_way;
    c4_tag_entry_r    <= dec_tag_entry;
    c4_data_way_r     <= dec_data_way;
    c4_byp_c5_r       <= dec_byp_c5;
    c4_byp_c6_r       <= dec_byp_c6;
    c4_wdata_r        <= c3_wdata_r;
    c4_res_r          <= dec_res;
    c4_cmd_r          <= dec_cmd;
    c4_vict_r         <= dec_vict;
    c4_snp_res_r      <= dec_snp_res;
    c4_walk_advance_r <= dec_walk_advance;
    c4_line_match_r   <= c3_line_match_r;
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
      c4_line[b*8+:8] = (c4_rmw_r && c4_wdata_r.strb[b]) ? c4_wdata_r.data[b*8+:8] :
                                                           c4_rdata[b*8+:8];
    end
  end

  assign o_mshr_cmd_valid  = c4_cmd_valid_r;
  assign o_mshr_cmd        = c4_cmd_r;
  assign o_mshr_wdata      = c4_wdata_r.data;
  assign o_vict_valid      = c4_vict_valid_r;
  assign o_vict            = c4_vict_r;
  assign o_fill_done_valid = c4_fill_done_r;
  assign o_fill_done_idx   = c4_mshr_r;
  assign o_evt             = c4_evt_r;

  // ---------------------------------------------------------------------------
  // C5: results; C6: RMW write
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c5_tag_we_r     <= 1'b0;
      c5_rmw_r        <= 1'b0;
      c5_cmd_valid_r  <= 1'b0;
      c5_alloc_r      <= 1'b0;
      c5_upgrade_r    <= 1'b0;
      c5_vict_valid_r <= 1'b0;
      c5_vict_data_r  <= 1'b0;
      c5_res_valid_r  <= 1'b0;
      c5_snp_valid_r  <= 1'b0;
      c5_walk_alloc_r <= 1'b0;
      c5_walk_vict_r  <= 1'b0;
      c6_rmw_r        <= 1'b0;
    end else begin
      c5_tag_we_r <= c4_tag_we_r;
      c5_rmw_r <= c4_rmw_r;
      c5_cmd_valid_r <= c4_cmd_valid_r;
      c5_alloc_r      <= c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC) &&
                         (!c4_cmd_r.walk || c4_cmd_r.upgrade);
      c5_upgrade_r <= c4_cmd_valid_r && (c4_cmd_r.op == MCMD_ALLOC) && c4_cmd_r.upgrade;
      c5_walk_alloc_r <= c4_cmd_valid_r && c4_cmd_r.walk;
      c5_walk_vict_r <= c4_vict_valid_r && c4_vict_r.walk;
      c5_vict_valid_r <= c4_vict_valid_r;
      c5_vict_data_r <= c4_vict_data_r;
      c5_res_valid_r <= c4_res_valid_r;
      c5_snp_valid_r <= c4_snp_valid_r;
      c6_rmw_r <= c5_rmw_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c5_tag_way_r   <= c4_tag_way_r;
    c5_tag_entry_r <= c4_tag_entry_r;
    c5_data_way_r  <= c4_data_way_r;
    c5_set_r       <= c4_set_r;
    c5_cmd_idx_r   <= c4_cmd_r.idx;
    c5_cmd_way_r   <= c4_cmd_r.way;
    c5_vict_idx_r  <= c4_vict_r.idx;
    c5_res_r       <= c4_res_r;
    c5_snp_res_r   <= c4_snp_res_r;
    c6_data_r      <= c5_data_r;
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
  assign o_vict_data_idx = c5_vict_idx_r;
  assign o_vict_data = c5_data_r;

  // The way read in C3 must be the one the decision uses
  assign vic_read_ok = vic_way == c3_read_way_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Handshakes
  a_req_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> o_req_ready);
  a_req_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> line_bank(
      i_req.line
  ) == BANK);
  a_fill_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill
  ));
  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snp_valid && !o_snp_ready |=> i_snp_valid && $stable(
      i_snp
  ));
  a_snp_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_valid |-> line_bank(
      i_snp.line
  ) == BANK);
  a_no_issue_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !issue);

  // One tag SRAM access and one data array access per cycle
  a_tag_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c4_tag_we_r |-> !issue);
  a_data_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c6_rmw_r |-> !c3_valid_r);

  // The registered array access is exactly the decided one
  a_data_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_data_en |-> c3_valid_r && o_data_en && (o_data_way == dec_data_way) &&
      (o_data_we == dec_data_we));
  a_data_write_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_we && !c6_rmw_r |-> dec_data_en && dec_data_we);
  a_data_rmw_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c6_rmw_r |-> o_data_en && o_data_we);

  // Allocation uses free, unreserved resources
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC) |-> i_mshr_free_avail);
  a_alloc_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC) && !dec_cmd.upgrade && !dec_cmd.walk |->
      eligible[dec_cmd.way]);
  a_vict_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_vict_valid |-> i_wbb_free_avail);
  a_merge_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_MERGE) |-> !dec_cmd.write);

  // A line sits in at most one way
  a_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c3_valid_r |-> $onehot0(hit));

  // Fill targets a reserved way
  a_fill_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_FILL) |-> c3_rsv_r[c3_op_r.way]);

  // Ways in range left in the set after the bypass, compared afresh
  logic c3_walk_op;
  logic [NUM_WAYS-1:0] chk_left;

  assign c3_walk_op = c3_valid_r && (c3_op_r.kind == OP_WALK);

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      chk_left[w] = walk_acts(row[w].state, walk_op) && !rsv[w] &&
          walk_match({row[w].tag, c3_op_r.line[SET_W-1:0], BANK}, i_walk.base, i_walk.mask);
    end
  end

  // A set is done only when no line in range is left, and the walk picks the first
  a_walk_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && walk_set_mode && dec_walk_advance |-> chk_left == '0);
  a_walk_way_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && walk_set_mode |-> c3_read_way_r == c3_walk_way_r);
  a_walk_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_walk_op && walk_set_mode && c3_walk_found_r && !walk_blocked |-> chk_left[c3_walk_way_r]);

  // Walker resources stay within the quota, own commands in flight included
  a_walk_mshr_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && dec_cmd.walk |-> i_walk_mshr_avail && !(c4_cmd_valid_r && c4_cmd_r.walk) &&
      !c5_walk_alloc_r);
  a_walk_wbb_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_vict_valid && dec_vict.walk |-> i_walk_wbb_avail && !(c4_vict_valid_r && c4_vict_r.walk) &&
      !c5_walk_vict_r);

  // Walker resources come from walk ops only, and port requests never merge into them
  a_walk_cmd_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid |-> dec_cmd.walk == c3_walk_op);
  a_walk_vict_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_vict_valid |-> dec_vict.walk == c3_walk_op);
  a_no_walk_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_MERGE) |-> !c3_mshr_walk_r);
  a_walk_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c3_walk_op |-> !dec_res_valid);

  // Holds only in flipping regions, and host-to-device misses only in TO_DEVICE
  a_hold_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_res_valid && (dec_res.wait_kind == WAIT_HOLD) |->
      (c3_bias_r == BIAS_TO_HOST) || (c3_bias_r == BIAS_TO_DEVICE));
  a_hold_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c2_valid_r && (c2_op_r.kind == OP_PORT) && (i_bias == BIAS_TO_DEVICE) &&
       (i_walk.phase == PHASE_WALK)) |=> !c3_hold_r);
  a_to_device_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_cmd_valid && (dec_cmd.op == MCMD_ALLOC) && !dec_cmd.walk |->
      dec_cmd.to_device == (c3_bias_r == BIAS_TO_DEVICE));

  // A tag-only fill leaves the data array alone
  a_tag_only_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_op_r.kind == OP_FILL) && c3_op_r.tag_only |-> !dec_data_en);
`endif

endmodule

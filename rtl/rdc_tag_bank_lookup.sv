// Issue and tag read of the tag pipeline

module rdc_tag_bank_lookup
  import rdc_pkg::*;
  import rdc_tag_bank_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    output logic                               o_init_done,
    input  logic [NUM_PARTS-1:0][NUM_WAYS-1:0] i_way_mask,

    // Port requests, fills and snoops
    input  logic                   i_req_valid,
    input  bank_req_t              i_req,
    output logic                   o_req_ready,
    input  wdata_t                 i_wdata,
    input  logic                   i_fill_valid,
    input  fill_t                  i_fill,
    input  logic      [DATA_W-1:0] i_fill_data,
    output logic                   o_fill_ready,
    input  logic                   i_snp_valid,
    input  snp_op_t                i_snp,
    output logic                   o_snp_ready,

    // Ownership walk
    input  logic                          i_walk_want,
    input  logic                          i_walk_force,
    input  logic        [BANK_LINE_W-1:0] i_walk_line,
    input  logic                          i_walk_flush,
    output logic                          o_take_walk,
    input  walk_phase_e                   i_walk_phase,

    // Region bias and lookups in the other units
    output logic  [LINE_ADDR_W-1:0] o_bias_line,
    input  bias_e                   i_bias,
    output logic  [BANK_LINE_W-1:0] o_cam_line,
    output logic  [BANK_LINE_W-1:0] o_wbb_cam_line,

    // Op in C2
    output logic                    o_c2_valid,
    output op_t                     o_c2_op,
    output logic     [NUM_WAYS-1:0] o_c2_mask,
    output tag_row_t                o_c2_row,
    output logic     [NUM_WAYS-1:0] o_c2_hit,
    output logic     [   WAY_W-1:0] o_c2_hit_way,
    output wdata_t                  o_c2_wdata,
    output logic                    o_c2_hold,
    output logic                    o_c2_port,
    output logic                    o_c2_fill,
    output logic                    o_c2_walk,
    output logic                    o_c2_seq_a,
    output logic                    o_c2_leq_a,
    output logic                    o_c2_seq_b,
    output logic                    o_c2_leq_b,

    // Op in C3, and the tag row write of the op in C4
    input logic       [BANK_LINE_W-1:0] i_c3_line,
    input logic                         i_c4_slot,
    input logic                         i_c4_tag_we,
    input logic       [      SET_W-1:0] i_c4_set,
    input tag_row_t                     i_c4_row,
    input logic       [   NUM_WAYS-1:0] i_c4_tag_way_en,
    input tag_entry_t                   i_c4_tag_entry
);

  // Reset walk
  logic                    init_r;
  logic     [   SET_W-1:0] init_set_r;

  // Issue (C1)
  logic                    slot_free;
  logic                    claim_fill_r;
  logic                    claim_snp_r;
  logic                    claimed;
  logic                    take_fill;
  logic                    take_snp;
  logic                    walk_go;
  logic                    take_walk;
  logic                    issue;
  op_t                     claim_op;
  op_t                     port_op;
  op_t                     c1_op;
  logic [BANK_LINE_W-1:0]  port_line;

  // Tag SRAM
  logic                    tag_ce;
  logic                    tag_we;
  logic     [   SET_W-1:0] tag_addr;
  tag_row_t                tag_wrow;
  tag_row_t                tag_rrow;

  // Tag read and compare (C2)
  logic                    c2_valid_r;
  op_t                     c2_op_r;
  logic     [  DATA_W-1:0] c2_fill_data_r;
  logic     [NUM_WAYS-1:0] c2_hit;
  logic     [   WAY_W-1:0] c2_hit_way;
  wdata_t                  c2_wdata;
  logic                    c2_seq_a_r;
  logic                    c2_leq_a_r;
  logic                    c2_seq_b_r;
  logic                    c2_port_r;
  logic                    c2_fill_r;
  logic                    c2_walk_r;
  logic                    c2_leq_b_r;
  logic     [NUM_WAYS-1:0] c2_mask_r;
  logic                    c2_hold;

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
  assign slot_free = !init_r && !i_c4_slot;

  // Fills and snoops claim the slot of the next cycle, so that every ready
  // leaves registers. A valid holds until it is taken, so a claimer is still
  // there when its slot comes. A forced walk op or demand flush drops
  // o_req_ready through the walker's registers.
  assign claimed      = claim_fill_r || claim_snp_r;
  assign o_fill_ready = slot_free && claim_fill_r;
  assign o_snp_ready  = slot_free && claim_snp_r;
  assign o_req_ready  = slot_free && !claimed && !i_walk_force;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_fill_r <= 1'b0;
      claim_snp_r  <= 1'b0;
    end else begin
      claim_fill_r <= i_fill_valid && !take_fill;
      claim_snp_r  <= i_snp_valid && !take_snp && !(i_fill_valid && !take_fill);
    end
  end

  // A walk op that is not forced takes a slot that no port request wants. The
  // request valid only chooses between the port request and the op picked
  // from registers, and loads the C2 valid.
  assign take_fill = o_fill_ready;
  assign take_snp  = o_snp_ready;
  assign walk_go   = slot_free && !claimed && i_walk_want;
  assign take_walk = walk_go && !i_req_valid;
  assign issue     = take_fill || take_snp || walk_go || i_req_valid;
  assign o_take_walk = take_walk;

  // Select the claimer: fill, snoop, else the walk op
  always_comb begin
    claim_op = '0;
    if (claim_fill_r) begin
      claim_op.kind     = OP_FILL;
      claim_op.line     = {i_fill.tag, i_fill.set};
      claim_op.mshr     = i_fill.idx;
      claim_op.way      = i_fill.way;
      claim_op.state    = i_fill.state;
      claim_op.device   = i_fill.device;
      claim_op.tag_only = i_fill.tag_only;
    end else if (claim_snp_r) begin
      claim_op.kind    = OP_SNOOP;
      claim_op.line    = i_snp.line[LINE_ADDR_W-1:BANK_W];
      claim_op.tracker = i_snp.tracker;
      claim_op.snp     = i_snp.op;
    end else begin
      claim_op.kind  = OP_WALK;
      claim_op.line  = i_walk_line;
      claim_op.flush = i_walk_flush;
    end
  end

  assign port_line = i_req.line[LINE_ADDR_W-1:BANK_W];

  always_comb begin
    port_op         = '0;
    port_op.kind    = OP_PORT;
    port_op.line    = port_line;
    port_op.port    = i_req.port;
    port_op.slot    = i_req.slot;
    port_op.write   = i_req.write;
    port_op.granted = i_req.mshr_grant;
  end

  assign c1_op = i_req_valid ? port_op : claim_op;

  // Tag SRAM port: walk, C4 row write, or C1 read
  always_comb begin
    tag_ce   = issue;
    tag_we   = 1'b0;
    tag_addr = c1_op.line[SET_W-1:0];
    tag_wrow = i_c4_row;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (i_c4_tag_way_en[w]) begin
        tag_wrow[w] = i_c4_tag_entry;
      end
    end
    if (init_r) begin
      tag_ce   = 1'b1;
      tag_we   = 1'b1;
      tag_addr = init_set_r;
      tag_wrow = '0;
    end else if (i_c4_tag_we) begin
      tag_ce   = 1'b1;
      tag_we   = 1'b1;
      tag_addr = i_c4_set;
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
      c2_port_r  <= 1'b0;
      c2_fill_r  <= 1'b0;
      c2_walk_r  <= 1'b0;
    end else begin
      c2_valid_r <= issue;
      c2_port_r  <= i_req_valid;
      c2_fill_r  <= take_fill;
      c2_walk_r  <= take_walk;
    end
  end

  // Load the op whether or not it issues, so that the late request valid
  // reaches no enable. Compare both choices with the ops that will be in C3
  // and C4 when this one is in C2, and let the valid pick the result.
  always_ff @(posedge i_clk) begin
    c2_op_r    <= c1_op;
    c2_mask_r  <= i_way_mask[i_req.part];
    c2_seq_a_r <= i_req_valid ? (port_line[SET_W-1:0] == c2_op_r.line[SET_W-1:0]) :
                                (claim_op.line[SET_W-1:0] == c2_op_r.line[SET_W-1:0]);
    c2_leq_a_r <= i_req_valid ? (port_line == c2_op_r.line) : (claim_op.line == c2_op_r.line);
    c2_seq_b_r <= i_req_valid ? (port_line[SET_W-1:0] == i_c3_line[SET_W-1:0]) :
                                (claim_op.line[SET_W-1:0] == i_c3_line[SET_W-1:0]);
    c2_leq_b_r <= i_req_valid ? (port_line == i_c3_line) : (claim_op.line == i_c3_line);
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
  assign o_wbb_cam_line = c2_op_r.line;
  assign o_bias_line = {c2_op_r.line, BANK};

  // Holds: the device-to-host flip holds its region in the snapshot phase,
  // while its device-memory misses drain; in the walk and drain phases a
  // request waits only for its own line (decided in C3). The host-to-device
  // flip holds its region while its misses drain.
  assign c2_hold = ((i_bias == BIAS_TO_HOST) &&
                    (i_walk_phase != PHASE_WALK) && (i_walk_phase != PHASE_DRAIN)) ||
                   ((i_bias == BIAS_TO_DEVICE) &&
                    ((i_walk_phase == PHASE_SNAP) || (i_walk_phase == PHASE_DRAIN)));

  // Fill data rides the write-data path
  always_comb begin
    c2_wdata = i_wdata;
    if (c2_fill_r) begin
      c2_wdata.data = c2_fill_data_r;
      c2_wdata.strb = '1;
    end else if (!c2_op_r.write) begin
      c2_wdata.strb = '0;
    end
  end

  assign o_c2_valid   = c2_valid_r;
  assign o_c2_op      = c2_op_r;
  assign o_c2_mask    = c2_mask_r;
  assign o_c2_row     = tag_rrow;
  assign o_c2_hit     = c2_hit;
  assign o_c2_hit_way = c2_hit_way;
  assign o_c2_wdata   = c2_wdata;
  assign o_c2_hold    = c2_hold;
  assign o_c2_port    = c2_port_r;
  assign o_c2_fill    = c2_fill_r;
  assign o_c2_walk    = c2_walk_r;
  assign o_c2_seq_a   = c2_seq_a_r;
  assign o_c2_leq_a   = c2_leq_a_r;
  assign o_c2_seq_b   = c2_seq_b_r;
  assign o_c2_leq_b   = c2_leq_b_r;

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
  // A claimed slot finds its claimer still valid
  a_fill_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_fill_r |-> i_fill_valid);
  a_snp_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_snp_r |-> i_snp_valid);
  a_no_issue_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !issue);

  // One tag SRAM access per cycle
  a_tag_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_c4_tag_we |-> !issue);
`endif

endmodule

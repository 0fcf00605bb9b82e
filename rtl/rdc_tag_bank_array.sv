// Data-array access of the tag pipeline

module rdc_tag_bank_array
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Op in C2
    input logic                      i_valid,
    input logic                      i_port,
    input logic                      i_fill,
    input logic                      i_walk,
    input logic                      i_flush,
    input logic                      i_write,
    input logic                      i_tag_only,
    input logic       [   WAY_W-1:0] i_fill_way,
    input logic       [   SET_W-1:0] i_set,
    input wdata_t                    i_wdata,
    input logic                      i_hold,
    input logic       [NUM_WAYS-1:0] i_mask,
    input tag_entry_t [NUM_WAYS-1:0] i_row,
    input logic       [NUM_WAYS-1:0] i_hit,
    input logic       [NUM_WAYS-1:0] i_rsv_ways,
    input logic       [NUM_WAYS-1:0] i_walk_cand,
    input logic       [NUM_WAYS-1:0] i_walk_snap,

    // Op in C3, same set and same line
    input logic             i_seq_a,
    input logic             i_leq_a,
    input logic             i_ahead_valid,
    input logic             i_ahead_fill,
    input logic [WAY_W-1:0] i_ahead_way,

    // Op in C4, same set and same line, and its writes
    input logic                      i_seq_b,
    input logic                      i_leq_b,
    input logic                      i_c4_tag_we,
    input logic       [NUM_WAYS-1:0] i_c4_tag_way_en,
    input tag_entry_t                i_c4_tag_entry,
    input logic                      i_c4_walk_acts,
    input logic                      i_c4_alloc,
    input logic       [NUM_WAYS-1:0] i_c4_alloc_way_en,
    input logic                      i_c4_rmw,
    input logic       [   WAY_W-1:0] i_c4_data_way,

    // Merge write of the op in C5, made in its C6
    input logic              i_rmw_write,
    input logic [ SET_W-1:0] i_rmw_set,
    input logic [ WAY_W-1:0] i_rmw_way,
    input logic [DATA_W-1:0] i_rmw_data,

    // Row and hits with the tag write of the op in C4, for the decide stage
    output tag_entry_t [NUM_WAYS-1:0] o_row,
    output logic       [NUM_WAYS-1:0] o_hit,

    // Early victim choice
    output logic [NUM_WAYS-1:0] o_eligible,
    output logic [NUM_WAYS-1:0] o_row_valid,
    input  logic [   WAY_W-1:0] i_vic_way,
    input  logic [NUM_WAYS-1:0] i_vic_way_en,

    // For the decide stage
    output logic [NUM_WAYS-1:0] o_read_way_en,
    output logic                o_direct_write,
    output logic [   WAY_W-1:0] o_walk_way,
    output logic                o_walk_found,
    output logic [NUM_WAYS-1:0] o_walk_sel,

    // Data macros
    output logic                o_data_en,
    output logic                o_data_we,
    output logic [NUM_WAYS-1:0] o_data_way_en,
    output logic [   SET_W-1:0] o_data_set,
    output logic [  DATA_W-1:0] o_data_wdata
);

  tag_entry_t [NUM_WAYS-1:0] row;
  logic       [NUM_WAYS-1:0] hit;
  logic                      fill_ahead;
  logic                      hit_any;
  logic       [   WAY_W-1:0] hit_way;
  logic       [NUM_WAYS-1:0] rsv;
  logic       [NUM_WAYS-1:0] walk_cand;
  logic       [   WAY_W-1:0] walk_way;
  logic       [   WAY_W-1:0] way;
  logic                      direct_write;
  logic                      we;
  logic       [NUM_WAYS-1:0] op_way_en;
  logic       [NUM_WAYS-1:0] way_en;

  // Row and hits with the tag write of the op in C4
  always_comb begin
    row = i_row;
    hit = i_hit;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (i_c4_tag_we && i_seq_b && i_c4_tag_way_en[w]) begin
        row[w] = i_c4_tag_entry;
        hit[w] = i_leq_b && (i_c4_tag_entry.state != LINE_I);
      end
    end
  end

  assign o_row = row;
  assign o_hit = hit;

  // A fill of this line in C3 makes it hit in the fill way
  assign fill_ahead = i_ahead_fill && i_leq_a;
  assign hit_any = (|hit) || fill_ahead;

  always_comb begin
    hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (hit[w]) begin
        hit_way = WAY_W'(w);
      end
    end
    if (fill_ahead) begin
      hit_way = i_ahead_way;
    end
  end

  // Victim and walk ways without the op in C3
  always_comb begin
    rsv = i_rsv_ways;
    if (i_c4_alloc && i_seq_b) begin
      rsv = rsv | i_c4_alloc_way_en;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      o_row_valid[w] = row[w].state != LINE_I;
    end
  end

  assign o_eligible = i_mask & ~rsv;

  always_comb begin
    walk_cand = i_walk_cand;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (i_c4_tag_we && i_seq_b && i_c4_tag_way_en[w]) begin
        walk_cand[w] = i_c4_walk_acts && i_walk_snap[w];
      end
    end
    walk_cand = walk_cand & ~rsv;
    walk_way  = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (walk_cand[w]) begin
        walk_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    if (i_fill) begin
      way = i_fill_way;
    end else if (i_walk && !i_flush) begin
      way = walk_way;
    end else begin
      way = hit_any ? hit_way : i_vic_way;
    end
  end

  // Write only when C3 is bound to make the same write
  assign direct_write = i_port && i_write && (&i_wdata.strb) && !i_hold && (|hit) &&
                        !(i_ahead_valid && i_seq_a) &&
                        (row[hit_way].state inside {LINE_E, LINE_M}) &&
                        !(i_c4_rmw && i_seq_b && (i_c4_data_way == hit_way));
  assign we = (i_fill && !i_tag_only) || direct_write;

  // A demand flush reads the way of its line like a port read.
  // The same way one-hot, so that the macro enables and the read select of
  // the data bank leave registers. Every source but the victim is decoded
  // from a register, and a line hits in at most one way.
  always_comb begin
    op_way_en = '0;
    if (i_fill) begin
      op_way_en[i_fill_way] = 1'b1;
    end else if (i_walk && !i_flush) begin
      op_way_en = walk_cand & (~walk_cand + 1'b1);
      if (walk_cand == '0) begin
        op_way_en[0] = 1'b1;
      end
    end else if (fill_ahead) begin
      op_way_en[i_ahead_way] = 1'b1;
    end else if (|hit) begin
      op_way_en = hit;
    end else begin
      op_way_en = i_vic_way_en;
    end
  end

  always_comb begin
    way_en = '0;
    if (i_rmw_write) begin
      way_en[i_rmw_way] = 1'b1;
    end else if (i_valid) begin
      way_en = op_way_en;
    end
  end

  // Macro inputs; the C6 merge write uses the slot left empty at issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_data_en     <= 1'b0;
      o_data_we     <= 1'b0;
      o_data_way_en <= '0;
    end else begin
      o_data_en     <= i_rmw_write || i_valid;
      o_data_we     <= i_rmw_write || (i_valid && we);
      o_data_way_en <= way_en;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data_set     <= i_rmw_write ? i_rmw_set : i_set;
    o_data_wdata   <= i_rmw_write ? i_rmw_data : i_wdata.data;
    o_read_way_en  <= op_way_en;
    o_walk_way     <= walk_way;
    o_walk_found   <= |walk_cand;
    o_walk_sel     <= walk_cand;
    o_direct_write <= direct_write;
  end

`ifndef SYNTHESIS
  // The merge write never meets an op in C2
  a_rmw_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_write |-> !i_valid);
  // The one-hot way is the way chosen
  logic [WAY_W-1:0] read_way_r;

  always_ff @(posedge i_clk) begin
    read_way_r <= way;
  end

  a_way_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |=> o_read_way_en == (NUM_WAYS'(1) << read_way_r));
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_port, i_fill, i_walk}));
`endif

endmodule

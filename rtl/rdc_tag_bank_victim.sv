// Pseudo-LRU and victim choice of one bank

module rdc_tag_bank_victim
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Victim choice for the set in the decide stage, and the set one stage
    // behind, whose recency is read a cycle early. The same-set flags compare
    // each with the op one stage ahead of it, which made the held update.
    input  logic [   SET_W-1:0] i_set,
    input  logic [   SET_W-1:0] i_next_set,
    input  logic                i_same_set,
    input  logic                i_next_same_set,
    input  logic [NUM_WAYS-1:0] i_eligible,
    input  logic [NUM_WAYS-1:0] i_valid,
    output logic                o_found,
    output logic [   WAY_W-1:0] o_way,
    output logic [NUM_WAYS-1:0] o_way_en,

    // Early choice for the set behind, without the update of the op ahead
    input  logic [NUM_WAYS-1:0] i_next_eligible,
    input  logic [NUM_WAYS-1:0] i_next_valid,
    output logic [   WAY_W-1:0] o_next_way,
    output logic [NUM_WAYS-1:0] o_next_way_en,

    // Recency update of the same set
    input logic             i_touch,
    input logic [WAY_W-1:0] i_touch_way
);

  localparam int TREE_W = NUM_WAYS - 1;
  localparam int NODES = 2 * NUM_WAYS - 1;

  logic [NUM_SETS-1:0][TREE_W-1:0] tree_r;
  logic                            touch_r;
  logic [   SET_W-1:0]             touch_set_r;
  logic [  TREE_W-1:0]             touch_base_r;
  logic [   WAY_W-1:0]             touch_way_r;
  logic [  TREE_W-1:0]             touch_tree;
  logic                            touch_hit;
  logic [  TREE_W-1:0]             next_tree;
  logic [  TREE_W-1:0]             read_tree_r;
  logic [  TREE_W-1:0]             tree;

  // Read the recency of the next set a cycle early. The held update is
  // written at the end of this cycle, so it is taken from the hold.
  assign next_tree = (touch_r && i_next_same_set) ? touch_tree : tree_r[i_next_set];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_tree_r <= '0;
    end else begin
      read_tree_r <= next_tree;
    end
  end

  // Recency of the set, with the update held from the op ahead
  assign touch_hit = touch_r && i_same_set;
  assign tree = touch_hit ? touch_tree : read_tree_r;

  // Lowest eligible invalid way, else follow the tree, skipping subtrees with
  // no eligible way (leaves at NUM_WAYS-1 and up)
  function automatic logic [WAY_W-1:0] pick(input logic [TREE_W-1:0] recency,
                                            input logic [NUM_WAYS-1:0] eligible,
                                            input logic [NUM_WAYS-1:0] valid);
    logic [NUM_WAYS-1:0] invalid;
    logic [NODES-1:0] any;
    int node;
    logic go_right;
    invalid = eligible & ~valid;
    any = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      any[TREE_W+w] = eligible[w];
    end
    for (int n = TREE_W - 1; n >= 0; n--) begin
      any[n] = any[2*n+1] | any[2*n+2];
    end
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      go_right = any[2*node+2] && (!any[2*node+1] || recency[node]);
      node = go_right ? 2 * node + 2 : 2 * node + 1;
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (invalid[w]) begin
        node = TREE_W + w;
      end
    end
    return WAY_W'(node - TREE_W);
  endfunction

  // The same choice as a one-hot vector, each way from the turns on its path
  function automatic logic [NUM_WAYS-1:0] pick_en(input logic [TREE_W-1:0] recency,
                                                  input logic [NUM_WAYS-1:0] eligible,
                                                  input logic [NUM_WAYS-1:0] valid);
    logic [NUM_WAYS-1:0] invalid;
    logic [NODES-1:0] any;
    logic [TREE_W-1:0] right;
    logic [NUM_WAYS-1:0] way_en;
    invalid = eligible & ~valid;
    any = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      any[TREE_W+w] = eligible[w];
    end
    for (int n = TREE_W - 1; n >= 0; n--) begin
      any[n] = any[2*n+1] | any[2*n+2];
    end
    for (int n = 0; n < TREE_W; n++) begin
      right[n] = any[2*n+2] && (!any[2*n+1] || recency[n]);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_en[w] = 1'b1;
      for (int level = 0; level < WAY_W; level++) begin
        way_en[w] &= right[(1<<level)-1+(w>>(WAY_W-level))] == w[WAY_W-1-level];
      end
    end
    if (invalid != '0) begin
      way_en = invalid & (~invalid + 1'b1);
    end
    return way_en;
  endfunction

  assign o_found = |i_eligible;
  assign o_way = pick(tree, i_eligible, i_valid);
  assign o_way_en = pick_en(tree, i_eligible, i_valid);
  assign o_next_way = pick(next_tree, i_next_eligible, i_next_valid);
  assign o_next_way_en = pick_en(next_tree, i_next_eligible, i_next_valid);

  // Point every node on the path away from the touched way
  function automatic logic [TREE_W-1:0] touched(input logic [TREE_W-1:0] recency,
                                                input logic [WAY_W-1:0] way);
    logic [TREE_W-1:0] result;
    result = recency;
    for (int level = 0; level < WAY_W; level++) begin
      result[(1<<level)-1+(int'(way)>>(WAY_W-level))] = !way[WAY_W-1-level];
    end
    return result;
  endfunction

  // Apply the held update in the cycle after the touch, off the decide path
  assign touch_tree = touched(touch_base_r, touch_way_r);

  // Write the update one cycle late. This keeps the decode of 256 rows off
  // the decide path, and the op behind reads the held update through
  // touch_hit, so every victim choice is the same as with a direct write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_r <= 1'b0;
    end else begin
      touch_r <= i_touch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_touch) begin
      touch_set_r  <= i_set;
      touch_base_r <= tree;
      touch_way_r  <= i_touch_way;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_r <= '0;
    end else if (touch_r) begin
      tree_r[touch_set_r] <= touch_tree;
    end
  end

`ifndef SYNTHESIS
  a_next_way_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {next_tree, i_next_eligible, i_next_valid}
  ) |-> o_next_way_en == (NUM_WAYS'(1) << o_next_way));

  // The same-set flags stand for the compare with the held update's set
  a_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      touch_r && i_touch |-> i_same_set == (touch_set_r == i_set));
  a_next_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_touch && $past(
      touch_r
  ) |-> $past(
      i_next_same_set
  ) == ($past(
      touch_set_r
  ) == i_set));
`endif

endmodule

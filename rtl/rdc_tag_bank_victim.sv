// Pseudo-LRU and victim choice of one bank

module rdc_tag_bank_victim
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Victim choice for the set in the decide stage
    input  logic [   SET_W-1:0] i_set,
    input  logic [NUM_WAYS-1:0] i_eligible,
    input  logic [NUM_WAYS-1:0] i_valid,
    output logic                o_found,
    output logic [   WAY_W-1:0] o_way,

    // Recency update of the same set
    input logic             i_touch,
    input logic [WAY_W-1:0] i_touch_way
);

  localparam int TREE_W = NUM_WAYS - 1;
  localparam int NODES = 2 * NUM_WAYS - 1;

  logic [NUM_SETS-1:0][TREE_W-1:0] tree_r;
  logic [  TREE_W-1:0]             tree;
  logic [  TREE_W-1:0]             tree_nxt;
  logic [NUM_WAYS-1:0]             invalid;
  logic [   WAY_W-1:0]             invalid_way;
  logic [   NODES-1:0]             any;
  logic [   WAY_W-1:0]             lru_way;

  assign tree = tree_r[i_set];

  // Lowest eligible invalid way
  assign invalid = i_eligible & ~i_valid;

  always_comb begin
    invalid_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (invalid[w]) begin
        invalid_way = WAY_W'(w);
      end
    end
  end

  // Eligible ways under every tree node, leaves at NUM_WAYS-1 and up
  always_comb begin
    any = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      any[TREE_W+w] = i_eligible[w];
    end
    for (int n = TREE_W - 1; n >= 0; n--) begin
      any[n] = any[2*n+1] | any[2*n+2];
    end
  end

  // Follow the tree, skipping subtrees with no eligible way
  always_comb begin
    int   node;
    logic go_right;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      go_right = any[2*node+2] && (!any[2*node+1] || tree[node]);
      node = go_right ? 2 * node + 2 : 2 * node + 1;
    end
    lru_way = WAY_W'(node - TREE_W);
  end

  assign o_found = |i_eligible;
  assign o_way   = (|invalid) ? invalid_way : lru_way;

  // Point every node on the path away from the touched way
  always_comb begin
    tree_nxt = tree;
    for (int level = 0; level < WAY_W; level++) begin
      tree_nxt[(1<<level)-1+(int'(i_touch_way)>>(WAY_W-level))] = !i_touch_way[WAY_W-1-level];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_r <= '0;
    end else if (i_touch) begin
      tree_r[i_set] <= tree_nxt;
    end
  end

endmodule

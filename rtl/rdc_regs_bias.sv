// Live bias words for register reads

module rdc_regs_bias
  import rdc_pkg::*;
#(
    parameter int WORD_W  = 32,
    parameter int INDEX_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Live table of the ownership unit
    input bias_e [REGIONS-1:0] i_bias_live,

    // Shadow table and flip command
    input logic [ REGIONS-1:0] i_bias_target,
    input logic [REGION_W-1:0] i_flip_region,
    input logic                i_flip_target,
    input logic                i_flip_start,

    // Commit and operation events
    input logic i_commit,
    input logic i_op_start,
    input logic i_op_done,

    // Word of the read
    input  logic [INDEX_W-1:0] i_index,
    output logic [ WORD_W-1:0] o_word
);

  localparam int BIAS_PER_WORD = WORD_W / $bits(bias_e);

  bias_e [ REGIONS-1:0] live_r;
  bias_e [ REGIONS-1:0] view;
  logic                 commit_d_r;
  logic                 flip_change_d_r;
  logic                 flip_change;
  logic                 flip_differs_r;
  logic                 op_flip_r;
  logic  [REGION_W-1:0] op_region_r;
  logic                 op_target_r;

  // Copy the live table
  // The copy is one cycle old. The live table changes only at a commit, which
  // the read takes from the shadow in the commit cycle and the cycle after,
  // and at the end of a flip, which it takes from the recorded flip in the
  // cycle of the done pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= {REGIONS{BIAS_HOST}};
    end else begin
      live_r <= i_bias_live;
    end
  end

  // Note whether the starting flip changes its region
  // The shadow registers hold from the COMMIT write into the commit cycle, so
  // the compare is taken one cycle ahead.
  always_ff @(posedge i_clk) begin
    flip_differs_r <= (i_flip_target != i_bias_target[i_flip_region]);
  end

  assign flip_change = i_op_start && i_flip_start && flip_differs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_d_r      <= 1'b0;
      flip_change_d_r <= 1'b0;
      op_flip_r       <= 1'b0;
      op_region_r     <= '0;
      op_target_r     <= 1'b0;
    end else begin
      commit_d_r      <= i_commit;
      flip_change_d_r <= flip_change;
      if (i_op_start) begin
        op_flip_r   <= i_flip_start;
        op_region_r <= i_flip_region;
        op_target_r <= i_flip_target;
      end
    end
  end

  // Build the table as a read sees it
  // In the commit cycle and the cycle after, a read shows the committed
  // table: shadow codes, and the transitional state of a flip that starts.
  // The flip target is in the shadow entry from the cycle after, and the
  // flip registers cannot change in between. Every entry is built ahead of
  // the address, so that the address only selects the word.
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      logic trans_here;
      trans_here = (REGION_W'(r) == i_flip_region) && (i_commit ? flip_change : flip_change_d_r);
      if (i_commit || commit_d_r) begin
        view[r] = bias_e'({trans_here, trans_here ? i_flip_target : i_bias_target[r]});
      end else if (i_op_done && op_flip_r && (REGION_W'(r) == op_region_r)) begin
        view[r] = op_target_r ? BIAS_DEVICE : BIAS_HOST;
      end else begin
        view[r] = live_r[r];
      end
    end
  end

  // Select the word
  assign o_word = view[i_index*BIAS_PER_WORD+:BIAS_PER_WORD];

`ifndef SYNTHESIS
  // The word matches the live table
  logic [WORD_W-1:0] live_word;
  always_comb begin
    for (int i = 0; i < BIAS_PER_WORD; i++) begin
      live_word[2*i+:2] = i_bias_live[{i_index, (REGION_W-INDEX_W)'(i)}];
    end
  end

  a_word_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |-> o_word == live_word);
  a_flip_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> flip_change == (i_op_start && i_flip_start
                                 && (i_flip_target != i_bias_target[i_flip_region])));
  a_flip_registers_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> $stable(
      {i_flip_region, i_flip_target}
  ));
`endif

endmodule

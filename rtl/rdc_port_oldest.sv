// Oldest MSHR claimant of one bank

module rdc_port_oldest
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Parked claimants of the bank and the stamps of every slot
    input logic       [SLOTS-1:0] i_elig,
    input claim_age_t [SLOTS-1:0] i_age,

    // Oldest claimant, two cycles behind the slot table
    output logic                    o_valid,
    output claim_age_t              o_age,
    output logic       [SLOT_W-1:0] o_slot
);

  localparam int GROUPS = 8;
  localparam int GROUP_SIZE = SLOTS / GROUPS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int MEMBER_W = $clog2(GROUP_SIZE);

  typedef struct packed {
    logic                valid;
    claim_age_t          age;
    logic [MEMBER_W-1:0] member;
  } cand_t;

  cand_t      [GROUP_SIZE-1:0]              member_level;
  cand_t      [    GROUPS-1:0]              group_best;
  cand_t      [    GROUPS-1:0]              group_r;
  cand_t      [    GROUPS-1:0]              group_level;
  logic       [    GROUPS-1:0][GROUP_W-1:0] group_index;
  cand_t                                    best;
  logic       [   GROUP_W-1:0]              best_group;
  logic                                     valid_r;
  claim_age_t                               age_r;
  logic       [    SLOT_W-1:0]              slot_r;

  // Find the oldest of each group of eight slots
  always_comb begin
    member_level = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int m = 0; m < GROUP_SIZE; m++) begin
        member_level[m].valid  = i_elig[g*GROUP_SIZE+m];
        member_level[m].age    = i_age[g*GROUP_SIZE+m];
        member_level[m].member = MEMBER_W'(m);
      end
      for (int width = GROUP_SIZE / 2; width >= 1; width = width / 2) begin
        for (int m = 0; m < width; m++) begin
          member_level[m] = claim_second_wins(
            member_level[2*m].valid,
            member_level[2*m].age,
            member_level[2*m+1].valid,
            member_level[2*m+1].age
          ) ? member_level[2*m+1] : member_level[2*m];
        end
      end
      group_best[g] = member_level[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else begin
      group_r <= group_best;
    end
  end

  // Drop a group's oldest that has been woken since, then find the oldest group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_level[g] = group_r[g];
      group_level[g].valid = group_r[g].valid && i_elig[g*GROUP_SIZE+int'(group_r[g].member)];
      group_index[g] = GROUP_W'(g);
    end
    for (int width = GROUPS / 2; width >= 1; width = width / 2) begin
      for (int g = 0; g < width; g++) begin
        if (claim_second_wins(
                group_level[2*g].valid,
                group_level[2*g].age,
                group_level[2*g+1].valid,
                group_level[2*g+1].age
            )) begin
          group_level[g] = group_level[2*g+1];
          group_index[g] = group_index[2*g+1];
        end else begin
          group_level[g] = group_level[2*g];
          group_index[g] = group_index[2*g];
        end
      end
    end
    best = group_level[0];
    best_group = group_index[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      age_r   <= '0;
      slot_r  <= '0;
    end else begin
      valid_r <= best.valid;
      age_r   <= best.age;
      slot_r  <= {best_group, best.member};
    end
  end

  assign o_valid = valid_r;
  assign o_age   = age_r;
  assign o_slot  = slot_r;

endmodule

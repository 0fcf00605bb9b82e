// Request issue of one miss tracker slice

module rdc_mshr_issue
  import rdc_pkg::*;
  import rdc_mshr_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host miss allocated now, and whether it goes straight to the read lane register
    input  logic                      i_alloc_valid,
    input  logic    [     MSHR_W-1:0] i_alloc_idx,
    input  logic    [BANK_LINE_W-1:0] i_alloc_line,
    input  req_rd_e                   i_alloc_op,
    output logic                      o_alloc_queued,

    // Requests of every MSHR
    input info_t [MSHRS-1:0] i_info,
    input logic  [MSHRS-1:0] i_rd_req,
    input logic  [MSHRS-1:0] i_dm_req,
    input logic  [MSHRS-1:0] i_ev_req,

    // Snoop check of this cycle
    input logic             i_ev_hold,
    input logic [MSHRS-1:0] i_ev_cancel,

    // Issue progress of every MSHR
    output logic [MSHRS-1:0] o_queued,
    output logic [MSHRS-1:0] o_sent,
    output logic [MSHRS-1:0] o_ev_shown,
    output logic [MSHRS-1:0] o_ev_waiting,
    output logic [MSHRS-1:0] o_ev_accepted,

    // Host read lane, taken when presented
    output logic    o_rd_valid,
    output req_rd_t o_rd,
    input  logic    i_rd_take,

    // Device-memory reads
    output logic   o_dm_rd_valid,
    output dm_rd_t o_dm_rd,
    input  logic   i_dm_rd_ready,

    // CleanEvict after a poisoned GO-E or GO-M
    output logic    o_ev_valid,
    output req_ev_t o_ev,
    input  logic    i_ev_take,
    input  logic    i_ev_done
);

  // Requests of the previous cycle, checked against the current ones at the pick
  logic    [ MSHRS-1:0] rd_req_r;
  logic    [ MSHRS-1:0] dm_req_r;
  logic    [ MSHRS-1:0] ev_req_r;

  // Host read lane register
  logic                 rd_valid_r;
  logic    [MSHR_W-1:0] rd_idx_r;
  req_rd_t              rd_r;
  logic                 rd_free;
  logic                 rd_load;
  logic                 rd_direct;
  logic                 rd_pick_valid;
  logic    [MSHR_W-1:0] rd_pick;

  // Device-memory read register
  logic                 dm_valid_r;
  dm_rd_t               dm_r;
  logic                 dm_free;
  logic                 dm_load;
  logic                 dm_issued;
  logic                 dm_pick_valid;
  logic    [MSHR_W-1:0] dm_pick;

  // CleanEvict register, one in flight per slice
  logic                 ev_valid_r;
  logic    [MSHR_W-1:0] ev_idx_r;
  req_ev_t              ev_r;
  logic                 ev_wait_r;
  logic    [MSHR_W-1:0] ev_wait_idx_r;
  logic                 ev_free;
  logic                 ev_load;
  logic                 ev_pick_valid;
  logic    [MSHR_W-1:0] ev_pick;

  // Pick from registered requests into a register, so that the lane registers read the table
  // with a select from a flop. The current requests only gate the valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r <= '0;
      dm_req_r <= '0;
      ev_req_r <= '0;
    end else begin
      rd_req_r <= i_rd_req & ~o_queued;
      dm_req_r <= i_dm_req & ~o_queued;
      ev_req_r <= i_ev_req & ~o_queued;
    end
  end

  // Host read lane; a stale pick is dropped when the register frees
  rdc_mshr_pick u_rd_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (rd_req_r),
      .i_take (rd_free),
      .o_valid(rd_pick_valid),
      .o_idx  (rd_pick)
  );

  assign rd_free = !rd_valid_r || i_rd_take;
  assign rd_load = rd_free && rd_pick_valid && i_rd_req[rd_pick];

  // Present a new host miss straight from its allocation when the register is empty and no older
  // request waits for the lane. The take of this cycle is left out to keep the host lane's snoop
  // check off this path.
  assign rd_direct = i_alloc_valid && !rd_valid_r && !(|rd_req_r) && !rd_pick_valid;
  assign o_alloc_queued = rd_direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else if (rd_load || rd_direct) begin
      rd_valid_r <= 1'b1;
    end else if (i_rd_take) begin
      rd_valid_r <= 1'b0;
    end
  end

  // Take the pick whenever the register frees, so that the enables wait only for the registered
  // requests; the valid alone follows the check against the current ones
  always_ff @(posedge i_clk) begin
    if (rd_direct) begin
      rd_idx_r  <= i_alloc_idx;
      rd_r.op   <= i_alloc_op;
      rd_r.line <= {i_alloc_line, BANK};
      rd_r.tag  <= {1'b0, BANK, i_alloc_idx};
    end else if (rd_free) begin
      rd_idx_r  <= rd_pick;
      rd_r.op   <= i_info[rd_pick].rd_op;
      rd_r.line <= {i_info[rd_pick].line, BANK};
      rd_r.tag  <= {1'b0, BANK, rd_pick};
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd = rd_r;

  // Device-memory reads
  rdc_mshr_pick u_dm_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (dm_req_r),
      .i_take (dm_free),
      .o_valid(dm_pick_valid),
      .o_idx  (dm_pick)
  );

  assign dm_issued = dm_valid_r && i_dm_rd_ready;
  assign dm_free   = !dm_valid_r || dm_issued;
  assign dm_load   = dm_free && dm_pick_valid && i_dm_req[dm_pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dm_valid_r <= 1'b0;
    end else if (dm_load) begin
      dm_valid_r <= 1'b1;
    end else if (dm_issued) begin
      dm_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dm_free) begin
      dm_r.idx  <= dm_pick;
      dm_r.line <= {i_info[dm_pick].line, BANK};
    end
  end

  assign o_dm_rd_valid = dm_valid_r;
  assign o_dm_rd = dm_r;

  // CleanEvict: nothing is loaded while a snoop check may be cancelling it, and the pick is kept
  rdc_mshr_pick u_ev_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (ev_req_r),
      .i_take (ev_free),
      .o_valid(ev_pick_valid),
      .o_idx  (ev_pick)
  );

  assign ev_free = !ev_valid_r && !ev_wait_r && !i_ev_hold;
  assign ev_load = ev_free && ev_pick_valid && i_ev_req[ev_pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r    <= 1'b0;
      ev_wait_r     <= 1'b0;
      ev_wait_idx_r <= '0;
    end else begin
      if (ev_load) begin
        ev_valid_r <= 1'b1;
      end else if (i_ev_cancel[ev_idx_r]) begin
        ev_valid_r <= 1'b0;
      end else if (i_ev_take) begin
        ev_valid_r <= 1'b0;
        ev_wait_r  <= 1'b1;
      end
      // No CleanEvict is loaded while one waits, so the index can follow the presented one
      if (ev_valid_r) begin
        ev_wait_idx_r <= ev_idx_r;
      end
      if (i_ev_done) begin
        ev_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_free) begin
      ev_idx_r  <= ev_pick;
      ev_r.op   <= REQ_CLEAN_EVICT;
      ev_r.line <= {i_info[ev_pick].line, BANK};
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev = ev_r;

  // Progress of every MSHR
  always_comb begin
    o_queued      = '0;
    o_sent        = '0;
    o_ev_shown    = '0;
    o_ev_waiting  = '0;
    o_ev_accepted = '0;
    if (rd_load) begin
      o_queued[rd_pick] = 1'b1;
    end
    if (dm_load) begin
      o_queued[dm_pick] = 1'b1;
    end
    if (ev_load) begin
      o_queued[ev_pick] = 1'b1;
    end
    if (i_rd_take) begin
      o_sent[rd_idx_r] = 1'b1;
    end
    if (dm_issued) begin
      o_sent[dm_r.idx] = 1'b1;
    end
    if (ev_wait_r) begin
      o_ev_waiting[ev_wait_idx_r]  = 1'b1;
      o_ev_accepted[ev_wait_idx_r] = i_ev_done;
    end
    if (ev_valid_r) begin
      o_ev_shown[ev_idx_r] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_rd_direct_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_direct |-> !rd_load);
  a_rd_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> rd_valid_r);
  a_ev_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_take |-> ev_valid_r);
  a_ev_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_done |-> ev_wait_r);
  a_ev_cancel_unpresented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_valid_r && i_ev_cancel[ev_idx_r] |-> !i_ev_take);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_take |=> o_rd_valid && $stable(
      o_rd
  ));
  a_dm_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dm_rd_valid && !i_dm_rd_ready |=> o_dm_rd_valid && $stable(
      o_dm_rd
  ));
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_take && !i_ev_cancel[ev_idx_r] |=> o_ev_valid && $stable(
      o_ev
  ));
`endif

endmodule

// Random stimulus for the speculation ID property harness

module rdc_spec_port_fv_tb;

  import rdc_pkg::*;

  localparam int CYCLES = 6000;

  logic                               clk;
  logic                               rst_n;
  logic                               alloc_valid;
  logic   [  GMSHR_W-1:0]             alloc_mshr;
  epoch_t                             alloc_epoch;
  logic                               rbeat_valid;
  logic   [SPEC_ID_W-1:0]             rbeat_id;
  logic   [NUM_BANKS-1:0]             commit_valid;
  logic   [NUM_BANKS-1:0][MSHR_W-1:0] commit_idx;
  logic   [NUM_BANKS-1:0]             squash_valid;
  logic   [NUM_BANKS-1:0][MSHR_W-1:0] squash_idx;
  epoch_t [NUM_BANKS-1:0][ MSHRS-1:0] epoch;
  logic   [SPEC_ID_W-1:0]             watch;

  rdc_spec_port_fv u_fv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_alloc_valid (alloc_valid),
      .i_alloc_mshr  (alloc_mshr),
      .i_alloc_epoch (alloc_epoch),
      .i_rbeat_valid (rbeat_valid),
      .i_rbeat_id    (rbeat_id),
      .i_commit_valid(commit_valid),
      .i_commit_idx  (commit_idx),
      .i_squash_valid(squash_valid),
      .i_squash_idx  (squash_idx),
      .i_epoch       (epoch),
      .i_watch       (watch)
  );

  int squashes = 0;
  int commits = 0;
  int watched = 0;
  int passes = 0;

  // Count the events seen
  always @(posedge clk) begin
    if (rst_n && u_fv.spec_valid) begin
      squashes += int'(u_fv.spec_squash);
      commits += int'(!u_fv.spec_squash);
      watched += int'(u_fv.w_emit);
      passes += int'(u_fv.w_pass);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Move the epochs of MSHRs 0 and 1 of banks 0 and 1 at random, with their
  // outcomes; allocate, send R beats and watch a few IDs
  initial begin
    int beats;
    int pick;
    rst_n        = 1'b0;
    alloc_valid  = 1'b0;
    alloc_mshr   = '0;
    alloc_epoch  = '0;
    rbeat_valid  = 1'b0;
    rbeat_id     = '0;
    commit_valid = '0;
    commit_idx   = '0;
    squash_valid = '0;
    squash_idx   = '0;
    epoch        = '0;
    watch        = SPEC_ID_W'($urandom_range(3));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      commit_valid = '0;
      squash_valid = '0;
      for (int b = 0; b < 2; b++) begin
        commit_idx[b] = MSHR_W'($urandom_range(1));
        squash_idx[b] = MSHR_W'($urandom_range(1));
        if ($urandom_range(5) == 0) begin
          squash_valid[b] = 1'b1;
          epoch[b][squash_idx[b]].attempt = epoch[b][squash_idx[b]].attempt + 1'b1;
          epoch[b][squash_idx[b]].go = 1'b0;
        end
        if (($urandom_range(
                5
            ) == 0) && !(squash_valid[b] && (squash_idx[b] == commit_idx[b]))) begin
          commit_valid[b] = 1'b1;
          epoch[b][commit_idx[b]].go = 1'b1;
        end
      end

      alloc_valid = u_fv.id_avail && ($urandom_range(2) != 0);
      alloc_mshr  = {BANK_W'($urandom_range(1)), MSHR_W'($urandom_range(1))};
      alloc_epoch = epoch[alloc_mshr[GMSHR_W-1-:BANK_W]][alloc_mshr[MSHR_W-1:0]];
      if ($urandom_range(3) == 0) begin
        alloc_epoch.attempt = alloc_epoch.attempt - 1'b1;
      end
      alloc_epoch.go = 1'b0;

      beats = 0;
      for (int i = 0; i < SPEC_IDS; i++) begin
        beats += int'(u_fv.busy_r[i] && !u_fv.beat_r[i]);
      end
      rbeat_valid = (beats != 0) && ($urandom_range(1) == 0);
      if (rbeat_valid) begin
        pick = $urandom_range(beats - 1);
        for (int i = 0; i < SPEC_IDS; i++) begin
          if (u_fv.busy_r[i] && !u_fv.beat_r[i]) begin
            if (pick == 0) begin
              rbeat_id = SPEC_ID_W'(i);
            end
            pick--;
          end
        end
      end
    end
    $display(
        "rdc_spec_port_fv_tb: %0d squashes, %0d commits, %0d of the watched ID, %0d ahead of it",
        squashes, commits, watched, passes);
    if ((squashes == 0) || (commits == 0) || (watched == 0) || (passes == 0)) begin
      $display("FAIL rdc_spec_port_fv_tb: an event kind never occurred");
    end else begin
      $display("PASS rdc_spec_port_fv_tb: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule

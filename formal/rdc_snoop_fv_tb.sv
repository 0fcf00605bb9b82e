// Random stimulus for the snoop engine property harness

module rdc_snoop_fv_tb;

  import rdc_pkg::*;

  localparam int CYCLES = 8000;
  localparam int LINES = 6;
  localparam int FILL_IDXS = 4;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   init_done;
  logic                                   snp_valid;
  logic     [            1:0]             snp_opcode;
  logic     [LINE_ADDR_W-1:0]             snp_addr;
  logic     [   SNP_ID_W-1:0]             snp_id;
  logic                                   snprsp_ready;
  bias_e                                  bias;
  snp_chk_t [  NUM_BANKS-1:0]             chk;
  logic     [  NUM_BANKS-1:0]             op_ready;
  logic     [  NUM_BANKS-1:0]             res_valid;
  snp_res_t [  NUM_BANKS-1:0]             res;
  logic     [  NUM_BANKS-1:0][DATA_W-1:0] res_data;
  logic     [  NUM_BANKS-1:0]             fill_done_valid;
  logic     [  NUM_BANKS-1:0][MSHR_W-1:0] fill_done_idx;
  wake_t    [  NUM_BANKS-1:0]             wake;

  int                                     responses = 0;
  int                                     forwards = 0;
  int                                     retries = 0;
  int                                     ordered = 0;
  int                                     full = 0;
  int                                     passed = 0;
  int                                     idle = 0;
  logic     [    SNOOP_W-1:0]             watch;

  rdc_snoop_fv #(
      .WATCH_BIT(301),
      .PROGRESS (1'b1)
  ) u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_done      (init_done),
      .i_snp_valid      (snp_valid),
      .i_snp_opcode     (snp_opcode),
      .i_snp_addr       (snp_addr),
      .i_snp_id         (snp_id),
      .i_snprsp_ready   (snprsp_ready),
      .i_bias           (bias),
      .i_chk            (chk),
      .i_op_ready       (op_ready),
      .i_res_valid      (res_valid),
      .i_res            (res),
      .i_res_data       (res_data),
      .i_fill_done_valid(fill_done_valid),
      .i_fill_done_idx  (fill_done_idx),
      .i_wake           (wake),
      .i_watch          (watch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count the events seen
  always @(posedge clk) begin
    if (rst_n) begin
      responses += int'(u_fv.rsp_take);
      forwards += int'(u_fv.rsp_take && (u_fv.snprsp_opcode == RSP_FWD_M));
      full += int'(u_fv.count_r == SNOOPS);
      passed += int'(u_fv.g_progress.w_pass);
      if (int'(u_fv.g_progress.w_idle_r) > idle) begin
        idle = int'(u_fv.g_progress.w_idle_r);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        retries += int'(res_valid[b] && res[b].retry);
        ordered += int'(u_fv.op_valid[b] && op_ready[b] && (u_fv.older_of(
            u_fv.op[b].tracker
        ) != '0));
      end
    end
  end

  // Drive the host and the banks within the contract
  initial begin
    rst_n           = 1'b0;
    init_done       = 1'b0;
    snp_valid       = 1'b0;
    snp_opcode      = '0;
    snp_addr        = '0;
    snp_id          = '0;
    snprsp_ready    = 1'b0;
    bias            = BIAS_HOST;
    chk             = '0;
    op_ready        = '0;
    res_valid       = '0;
    res             = '0;
    res_data        = '0;
    fill_done_valid = '0;
    fill_done_idx   = '0;
    wake            = '0;
    watch           = SNOOP_W'($urandom_range(SNOOPS - 1));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Host side, with long response stalls now and then to fill the queue
      init_done    = ($urandom_range(49) != 0);
      snp_valid    = ($urandom_range(3) == 0);
      snp_opcode   = ($urandom_range(29) == 0) ? 2'd3 : 2'($urandom_range(2));
      snp_addr     = LINE_ADDR_W'($urandom_range(LINES - 1)) * LINE_ADDR_W'(5);
      snp_id       = SNP_ID_W'($urandom);
      snprsp_ready = ((cycle % 400) < 300) && ($urandom_range(3) != 0);
      bias         = ($urandom_range(19) == 0) ? BIAS_DEVICE : bias_e'(2 * $urandom_range(1));

      // Bank side: check answers, operation handshakes and results
      for (int b = 0; b < NUM_BANKS; b++) begin
        int pick;
        chk[b].action =
            snp_chk_e'(($urandom_range(9) == 0) ? $urandom_range(7) : $urandom_range(4));
        chk[b].rsp = snp_rsp_e'($urandom_range(1));
        chk[b].idx = MSHR_W'($urandom_range(FILL_IDXS - 1));
        op_ready[b] = ($urandom_range(2) != 0);
        fill_done_valid[b] = ($urandom_range(2) == 0);
        fill_done_idx[b] = MSHR_W'($urandom_range(FILL_IDXS - 1));
        wake[b] = '0;
        wake[b].wbb_any = ($urandom_range(9) == 0);
        if ($urandom_range(2) == 0) begin
          wake[b].mshr[$urandom_range(FILL_IDXS-1)] = 1'b1;
        end
        res_data[b] = {16{$urandom}};
        res_valid[b] = 1'b0;
        pick = -1;
        for (int k = 0; k < SNOOPS; k++) begin
          int slot;
          slot = (k + cycle) % SNOOPS;
          if (u_fv.op_out_r[slot] && (line_bank(u_fv.line_r[slot]) == BANK_W'(b))) begin
            pick = slot;
          end
        end
        if ((pick >= 0) && ($urandom_range(1) == 0)) begin
          res_valid[b]   = 1'b1;
          res[b].tracker = SNOOP_W'(pick);
          res[b].retry   = ($urandom_range(3) == 0);
          res[b].rsp     = snp_rsp_e'($urandom_range(2));
        end
      end
    end
    $display(
        "rdc_snoop_fv_tb: %0d responses, %0d forwarded, %0d retries, %0d held behind an older snoop, %0d cycles full, %0d passed the watched tracker, %0d idle",
        responses, forwards, retries, ordered, full, passed, idle);
    if ((responses == 0) || (forwards == 0) || (retries == 0) || (ordered == 0) || (full == 0)
        || (passed == 0)) begin
      $display("FAIL rdc_snoop_fv_tb: an event kind never occurred");
    end else begin
      $display("PASS rdc_snoop_fv_tb: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule

// Register block and ownership unit testbench

module rdc_regs_tb;
  import rdc_pkg::*;

  // Register map as specified
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] HDM_BASE_LO = 12'h010;
  localparam logic [11:0] HDM_BASE_HI = 12'h014;
  localparam logic [11:0] PORT_PART = 12'h018;
  localparam logic [11:0] WALK_QUOTA = 12'h01C;
  localparam logic [11:0] WAY_MASK0 = 12'h020;
  localparam logic [11:0] FLIP_CMD = 12'h040;
  localparam logic [11:0] RANGE_BASE_LO = 12'h044;
  localparam logic [11:0] RANGE_BASE_HI = 12'h048;
  localparam logic [11:0] RANGE_CMD = 12'h04C;
  localparam logic [11:0] COMMIT = 12'h050;
  localparam logic [11:0] ERR_STATUS = 12'h060;
  localparam logic [11:0] ERR_ADDR_LO = 12'h064;
  localparam logic [11:0] ERR_ADDR_HI = 12'h068;
  localparam logic [11:0] IRQ_EN = 12'h070;
  localparam logic [11:0] IRQ_STATUS = 12'h074;
  localparam logic [11:0] HIT_P0 = 12'h080;
  localparam logic [11:0] MISS_P0 = 12'h090;
  localparam logic [11:0] SQUASH = 12'h0A0;
  localparam logic [11:0] RETRY = 12'h0A4;
  localparam logic [11:0] BIAS0 = 12'h100;

  localparam logic [31:0] ERR_PROTOCOL = 32'h1;
  localparam logic [31:0] ERR_REFUSED = 32'h2;
  localparam logic [31:0] ERR_DM_READ = 32'h4;
  localparam logic [31:0] ERR_DM_WRITE = 32'h8;
  localparam logic [31:0] START = 32'h8000_0000;
  localparam logic [31:0] INIT_DONE = 32'h1;
  localparam logic [31:0] BUSY = 32'h2;
  localparam logic [31:0] OP_FAIL = 32'h4;
  localparam logic [31:0] OP_DONE = 32'h10;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset_value;
    logic [31:0] rw_mask;
  } reg_info_t;

  logic                                          clk;
  logic                                          rst_n;
  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic      [  APB_ADDR_W-1:0]                  paddr;
  logic      [  APB_DATA_W-1:0]                  pwdata;
  logic      [APB_DATA_W/8-1:0]                  pstrb;
  logic                                          pready;
  logic      [  APB_DATA_W-1:0]                  prdata;
  logic                                          pslverr;
  cfg_t                                          cfg;
  logic                                          commit;
  bias_e     [     REGIONS-1:0]                  bias_shadow;
  bias_e     [     REGIONS-1:0]                  bias_live;
  logic                                          init_done;
  logic                                          busy;
  logic                                          own_busy;
  logic                                          proto_err;
  logic                                          dm_rd_err;
  logic      [ LINE_ADDR_W-1:0]                  dm_rd_err_line;
  logic                                          dm_wr_err;
  logic      [ LINE_ADDR_W-1:0]                  dm_wr_err_line;
  bank_evt_t [   NUM_BANKS-1:0]                  bank_evt;
  logic      [   NUM_PORTS-1:0]                  squash_evt;
  logic      [   NUM_BANKS-1:0]                  retry_evt;
  logic                                          irq;
  logic      [   NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_line;
  bias_e     [   NUM_BANKS-1:0]                  bank_bias;
  logic      [ LINE_ADDR_W-1:0]                  snp_line;
  bias_e                                         snp_bias;
  logic                                          op_start;
  op_cmd_t                                       op_cmd;
  logic                                          op_done;
  logic                                          op_fail;
  walk_ctl_t                                     walk;
  logic      [   NUM_BANKS-1:0]                  walk_done;
  logic      [   NUM_BANKS-1:0]                  snap_busy;
  logic      [   NUM_BANKS-1:0]                  drain_busy;

  int                                            errors;
  int                                            commits;
  int                                            starts;
  op_cmd_t                                       last_cmd;

  rdc_regs u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (psel),
      .i_apb_penable   (penable),
      .i_apb_pwrite    (pwrite),
      .i_apb_paddr     (paddr),
      .i_apb_pwdata    (pwdata),
      .i_apb_pstrb     (pstrb),
      .i_apb_pprot     (3'b000),
      .o_apb_pready    (pready),
      .o_apb_prdata    (prdata),
      .o_apb_pslverr   (pslverr),
      .o_cfg           (cfg),
      .o_commit        (commit),
      .o_bias_shadow   (bias_shadow),
      .i_bias_live     (bias_live),
      .i_init_done     (init_done),
      .i_busy          (busy || own_busy),
      .i_proto_err     (proto_err),
      .i_dm_rd_err     (dm_rd_err),
      .i_dm_rd_err_line(dm_rd_err_line),
      .i_dm_wr_err     (dm_wr_err),
      .i_dm_wr_err_line(dm_wr_err_line),
      .i_bank_evt      (bank_evt),
      .i_squash_evt    (squash_evt),
      .i_retry_evt     (retry_evt),
      .o_irq           (irq),
      .o_op_start      (op_start),
      .o_op_cmd        (op_cmd),
      .i_op_done       (op_done),
      .i_op_fail       (op_fail)
  );

  // The ownership unit runs the operations; the testbench plays the banks
  rdc_own u_own (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hdm_base       (cfg.hdm_base),
      .i_commit         (commit),
      .i_bias_shadow    (bias_shadow),
      .i_bank_line      (bank_line),
      .o_bank_bias      (bank_bias),
      .i_snp_line       (snp_line),
      .o_snp_bias       (snp_bias),
      .o_bias_live      (bias_live),
      .o_busy           (own_busy),
      .i_op_start       (op_start),
      .i_op_cmd         (op_cmd),
      .i_walk_done      (walk_done),
      .i_snap_busy      (snap_busy),
      .i_mshr_match_busy(drain_busy),
      .i_wbb_match_busy (drain_busy),
      .i_wbb_walk_busy  (drain_busy),
      .i_dm_wr_err      (dm_wr_err),
      .o_walk           (walk),
      .o_op_done        (op_done),
      .o_op_fail        (op_fail)
  );

  // Banks clear their walk done level at the start and finish one cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_done <= '1;
    end else if (walk.start) begin
      walk_done <= '0;
    end else begin
      walk_done <= '1;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count commit pulses
  always @(posedge clk) begin
    if (rst_n && commit) begin
      commits <= commits + 1;
    end
  end

  // Record operation starts
  always @(posedge clk) begin
    if (rst_n && op_start) begin
      starts   <= starts + 1;
      last_cmd <= op_cmd;
    end
  end

  // Checks
  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // APB master: one transfer, idle before and after, returns past the last edge
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (pready) begin
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic want_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    apb_transfer(1'b1, addr, data, strb, rdata, err);
    check_eq(64'(err), 64'(want_err), $sformatf("PSLVERR of write to 0x%03h", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic want_err = 1'b0);
    logic err;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    check_eq(64'(err), 64'(want_err), $sformatf("PSLVERR of read of 0x%03h", addr));
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    apb_read(addr, data);
    check_eq(64'(data), 64'(want), $sformatf("read of 0x%03h", addr));
  endtask

  // The live copy changes at the end of the cycle after the COMMIT write
  task automatic do_commit();
    apb_write(COMMIT, 32'h1);
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    idle(3);
    rst_n <= 1'b1;
  endtask

  // Register table: offset, reset value, writable bits
  function automatic reg_info_t info(input logic [11:0] addr, input logic [31:0] reset_value,
                                     input logic [31:0] rw_mask);
    reg_info_t result;
    result.addr        = addr;
    result.reset_value = reset_value;
    result.rw_mask     = rw_mask;
    return result;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(
      input logic [HDM_BASE_W-1:0] base, input logic [REGION_W-1:0] region, input logic [14:0] low);
    return {base, region, low};
  endfunction

  // Live codes of one BIAS word when only HOST and DEVICE are present
  function automatic logic [31:0] bias_word(input logic [REGIONS-1:0] device, input int w);
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < 16; i++) begin
      word[2*i] = device[16*w+i];
    end
    return word;
  endfunction

  reg_info_t regs[$];

  initial begin
    regs.push_back(info(ID, 32'h5244_4348, 32'h0));
    regs.push_back(info(VERSION, 32'h0001_0000, 32'h0));
    regs.push_back(info(CTRL, 32'h1, 32'h1));
    regs.push_back(info(STATUS, 32'h0, 32'h0));
    regs.push_back(info(HDM_BASE_LO, 32'h0, 32'hE000_0000));
    regs.push_back(info(HDM_BASE_HI, 32'h0, 32'h000F_FFFF));
    regs.push_back(info(PORT_PART, 32'h0, 32'h0000_7777));
    regs.push_back(info(WALK_QUOTA, 32'h2, 32'h7));
    for (int n = 0; n < NUM_PARTS; n++) begin
      regs.push_back(info(WAY_MASK0 + 12'(4 * n), 32'hFFFF, 32'hFFFF));
    end
    regs.push_back(info(FLIP_CMD, 32'h0, 32'h8000_01FF));
    regs.push_back(info(RANGE_BASE_LO, 32'h0, 32'hFFFF_FFC0));
    regs.push_back(info(RANGE_BASE_HI, 32'h0, 32'h000F_FFFF));
    regs.push_back(info(RANGE_CMD, 32'h0, 32'h8000_033F));
    regs.push_back(info(COMMIT, 32'h0, 32'h0));
    regs.push_back(info(ERR_STATUS, 32'h0, 32'h0));
    regs.push_back(info(ERR_ADDR_LO, 32'h0, 32'h0));
    regs.push_back(info(ERR_ADDR_HI, 32'h0, 32'h0));
    regs.push_back(info(IRQ_EN, 32'h0, 32'h1F));
    regs.push_back(info(IRQ_STATUS, 32'h0, 32'h0));
    for (int p = 0; p < NUM_PORTS; p++) begin
      regs.push_back(info(HIT_P0 + 12'(4 * p), 32'h0, 32'h0));
      regs.push_back(info(MISS_P0 + 12'(4 * p), 32'h0, 32'h0));
    end
    regs.push_back(info(SQUASH, 32'h0, 32'h0));
    regs.push_back(info(RETRY, 32'h0, 32'h0));
  end

  // Reset values, then each register written with ones, zeros and a pattern
  task automatic test_reset_and_access();
    logic [31:0] pattern;
    $display("test: reset values and register access");
    foreach (regs[i]) begin
      read_check(regs[i].addr, regs[i].reset_value);
    end
    read_check(STATUS, 32'h0);
    for (int w = 0; w < 16; w++) begin
      read_check(BIAS0 + 12'(4 * w), 32'h0);
    end
    foreach (regs[i]) begin
      if (regs[i].addr == COMMIT) begin
        continue;
      end
      pattern = $urandom();
      apb_write(regs[i].addr, 32'hFFFF_FFFF);
      read_check(regs[i].addr, regs[i].reset_value & ~regs[i].rw_mask | regs[i].rw_mask);
      apb_write(regs[i].addr, pattern);
      read_check(regs[i].addr, regs[i].reset_value & ~regs[i].rw_mask | pattern & regs[i].rw_mask);
      apb_write(regs[i].addr, regs[i].reset_value);
      read_check(regs[i].addr, regs[i].reset_value);
    end

    // Byte strobes
    apb_write(WAY_MASK0 + 12'h4, 32'h0000_1234, 4'b0001);
    read_check(WAY_MASK0 + 12'h4, 32'h0000_FF34);
    apb_write(WAY_MASK0 + 12'h4, 32'h0000_5600, 4'b0010);
    read_check(WAY_MASK0 + 12'h4, 32'h0000_5634);
    apb_write(WAY_MASK0 + 12'h4, 32'h0000_0000, 4'b1100);
    read_check(WAY_MASK0 + 12'h4, 32'h0000_5634);
    apb_write(WAY_MASK0 + 12'h4, 32'h0000_FFFF);
    apb_write(RANGE_CMD, 32'hFFFF_FFFF, 4'b0010);
    read_check(RANGE_CMD, 32'h0000_0300);
    apb_write(RANGE_CMD, 32'h0);
  endtask

  // Unmapped and unaligned addresses answer PSLVERR and change nothing
  task automatic test_unmapped();
    logic [11:0] holes[14] = '{
        12'h054,
        12'h058,
        12'h05C,
        12'h06C,
        12'h078,
        12'h07C,
        12'h0A8,
        12'h0FC,
        12'h140,
        12'h1FC,
        12'h200,
        12'hFFC,
        12'h021,
        12'h002
    };
    logic [31:0] data;
    $display("test: unmapped addresses");
    foreach (holes[i]) begin
      apb_read(holes[i], data, 1'b1);
      check_eq(64'(data), 64'h0, $sformatf("read data of unmapped 0x%03h", holes[i]));
      apb_write(holes[i], 32'h0, 4'hF, 1'b1);
    end
    read_check(WAY_MASK0, 32'hFFFF);
    read_check(ID, 32'h5244_4348);
  endtask

  // Shadow copies reach o_cfg only at an accepted commit
  task automatic test_shadow_commit();
    cfg_t cfg_before;
    int   commits_before;
    $display("test: shadow and live configuration");
    cfg_before = cfg;
    apb_write(HDM_BASE_LO, 32'hA000_0000);
    apb_write(HDM_BASE_HI, 32'h000A_BCDE);
    apb_write(PORT_PART, 32'h0000_5321);
    apb_write(WALK_QUOTA, 32'h0);
    for (int n = 0; n < NUM_PARTS; n++) begin
      apb_write(WAY_MASK0 + 12'(4 * n), 32'(16'h1 << n));
    end
    idle(2);
    check(cfg == cfg_before, "o_cfg changed before a commit");

    // Refused while the reset walk runs
    commits_before = commits;
    do_commit();
    idle(2);
    check(cfg == cfg_before, "o_cfg changed on a commit during the reset walk");
    check_eq(64'(commits), 64'(commits_before), "commit pulse during the reset walk");
    read_check(ERR_STATUS, ERR_REFUSED);
    apb_write(ERR_STATUS, ERR_REFUSED);
    read_check(ERR_STATUS, 32'h0);

    // Accepted
    init_done <= 1'b1;
    read_check(STATUS, 32'h1);
    do_commit();
    check_eq(64'(commits), 64'(commits_before + 1), "commit pulses");
    check_eq(64'(cfg.hdm_base), 64'({20'hABCDE, 3'd5}), "live HDM base");
    check_eq(64'(cfg.port_part), 64'({3'd5, 3'd3, 3'd2, 3'd1}), "live partitions");
    check_eq(64'(cfg.walk_quota), 64'h1, "live walk quota, 0 taken as 1");
    for (int n = 0; n < NUM_PARTS; n++) begin
      check_eq(64'(cfg.way_mask[n]), 64'(16'h1 << n), $sformatf("live way mask %0d", n));
    end
    read_check(ERR_STATUS, 32'h0);
    read_check(WALK_QUOTA, 32'h0);

    // Quota above 4 is taken as 4
    apb_write(WALK_QUOTA, 32'h7);
    do_commit();
    check_eq(64'(cfg.walk_quota), 64'h4, "live walk quota, 7 taken as 4");
    apb_write(WALK_QUOTA, 32'h3);
    do_commit();
    check_eq(64'(cfg.walk_quota), 64'h3, "live walk quota 3");

    // COMMIT without bit 0 or without its byte strobe does nothing
    commits_before = commits;
    cfg_before = cfg;
    apb_write(PORT_PART, 32'h0000_0000);
    apb_write(COMMIT, 32'h0000_0002);
    apb_write(COMMIT, 32'h0000_0001, 4'b1110);
    idle(2);
    check(cfg == cfg_before, "o_cfg changed without a commit");
    check_eq(64'(commits), 64'(commits_before), "commit pulse without COMMIT bit 0");
    read_check(ERR_STATUS, 32'h0);
    do_commit();
    check_eq(64'(cfg.port_part), 64'h0, "live partitions cleared");
  endtask

  // Every refusal reason leaves o_cfg alone and sets REFUSED
  task automatic expect_refused(input string why);
    cfg_t cfg_before;
    int   commits_before;
    int   starts_before;
    cfg_before     = cfg;
    commits_before = commits;
    starts_before  = starts;
    do_commit();
    idle(2);
    check(cfg == cfg_before, $sformatf("o_cfg changed on a commit refused for %s", why));
    check_eq(64'(commits), 64'(commits_before), $sformatf("commit pulse, refused for %s", why));
    check_eq(64'(starts), 64'(starts_before), $sformatf("operation start, refused for %s", why));
    read_check(ERR_STATUS, ERR_REFUSED);
    apb_write(ERR_STATUS, ERR_REFUSED);
  endtask

  task automatic test_refused();
    $display("test: refused commits");
    apb_write(PORT_PART, 32'h0000_7777);

    busy <= 1'b1;
    expect_refused("busy");
    busy <= 1'b0;

    apb_write(WAY_MASK0 + 12'h8, 32'h0);
    expect_refused("an empty way mask");
    apb_write(WAY_MASK0 + 12'h8, 32'hFFFF);

    apb_write(FLIP_CMD, START | 32'h105);
    apb_write(RANGE_CMD, START | 32'h10C);
    expect_refused("both START bits");
    read_check(FLIP_CMD, START | 32'h105);
    read_check(RANGE_CMD, START | 32'h10C);
    apb_write(FLIP_CMD, 32'h0);
    apb_write(RANGE_CMD, 32'h0);

    do_commit();
    check_eq(64'(cfg.port_part), 64'hFFF, "commit accepted after the refusals");
    read_check(ERR_STATUS, 32'h0);
  endtask

  // Bias table: shadow target bits, live codes, lookups in and out of the window
  task automatic test_bias();
    logic [HDM_BASE_W-1:0] base;
    logic [HDM_BASE_W-1:0] other;
    logic [   REGIONS-1:0] device;
    logic [          31:0] word;
    $display("test: bias table and lookups");
    base   = cfg.hdm_base;
    other  = base ^ 23'h40_0001;
    device = '0;
    for (int w = 0; w < 16; w++) begin
      word = $urandom();
      apb_write(BIAS0 + 12'(4 * w), word);
      for (int i = 0; i < 16; i++) begin
        device[16*w+i] = word[2*i];
      end
    end
    for (int r = 0; r < REGIONS; r++) begin
      check_eq(64'(bias_shadow[r]), device[r] ? 64'(BIAS_DEVICE) : 64'(BIAS_HOST), $sformatf(
               "shadow bias %0d", r));
      check_eq(64'(bias_live[r]), 64'(BIAS_HOST), $sformatf("live bias %0d cfg_before commit", r));
    end
    read_check(BIAS0 + 12'h10, 32'h0);
    do_commit();
    for (int w = 0; w < 16; w++) begin
      read_check(BIAS0 + 12'(4 * w), bias_word(device, w));
    end

    // Lookups of every region inside the window and of its neighbours outside
    for (int r = 0; r < REGIONS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_line[b] = make_line(b[0] ? other : base, REGION_W'(r), 15'($urandom()));
      end
      snp_line = make_line(base, REGION_W'(r), 15'($urandom()));
      #1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        check_eq(64'(bank_bias[b]), (!b[0] && device[r]) ? 64'(BIAS_DEVICE) : 64'(BIAS_HOST),
                 $sformatf("bank %0d bias of region %0d", b, r));
      end
      check_eq(64'(snp_bias), device[r] ? 64'(BIAS_DEVICE) : 64'(BIAS_HOST), $sformatf(
               "snoop bias of region %0d", r));
    end

    // HDM base may not move while a live entry is not HOST
    apb_write(HDM_BASE_HI, 32'h0000_0001);
    if (device != '0) begin
      expect_refused("an HDM base change with device regions");
    end
    apb_write(HDM_BASE_LO, {base[2:0], 29'h0});
    apb_write(HDM_BASE_HI, 32'(base[HDM_BASE_W-1:3]));
    for (int w = 0; w < 16; w++) begin
      apb_write(BIAS0 + 12'(4 * w), 32'hFFFF_FFFF, 4'b0001);
    end
    do_commit();
    for (int w = 0; w < 16; w++) begin
      device[16*w+:4] = 4'hF;
      read_check(BIAS0 + 12'(4 * w), bias_word(device, w));
    end
    for (int w = 0; w < 16; w++) begin
      apb_write(BIAS0 + 12'(4 * w), 32'h0);
    end
    do_commit();
    read_check(BIAS0, 32'h0);
    apb_write(HDM_BASE_HI, 32'h0000_0001);
    do_commit();
    check_eq(64'(cfg.hdm_base), 64'(8 | base[2:0]), "HDM base moved with no device region");
    bank_line[0] = make_line(cfg.hdm_base, 8'h0, 15'h0);
    #1;
    check_eq(64'(bank_bias[0]), 64'(BIAS_HOST), "bias after clearing the table");
  endtask


  // COMMIT write followed at once by a read whose setup phase is the next
  // cycle; samples the commit pulse and o_cfg around the write
  task automatic commit_then_read(input logic [11:0] raddr, output logic [31:0] data,
                                  output logic [2:0] commit_seen, output cfg_t cfg_next,
                                  output cfg_t cfg_after);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= COMMIT;
    pwdata  <= 32'h1;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    check(pready && !pslverr, "COMMIT write response");
    commit_seen[0] = commit;
    @(posedge clk);
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= raddr;
    pwdata  <= 32'h0;
    pstrb   <= 4'h0;
    @(negedge clk);
    commit_seen[1] = commit;
    cfg_next       = cfg;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    commit_seen[2] = commit;
    cfg_after      = cfg;
    check(pready && !pslverr, $sformatf("read of 0x%03h right after COMMIT", raddr));
    data = prdata;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
  endtask

  // Commit with a STATUS read right behind it; returns the STATUS value
  task automatic commit_status(output logic [31:0] status);
    logic [2:0] seen;
    cfg_t       cfg_next;
    cfg_t       cfg_after;
    commit_then_read(STATUS, status, seen, cfg_next, cfg_after);
  endtask

  task automatic wait_not_busy(input string what);
    logic [31:0] data;
    for (int i = 0; i < 100; i++) begin
      apb_read(STATUS, data);
      if (!data[1]) begin
        return;
      end
    end
    errors++;
    $error("%s: STATUS.BUSY still 1", what);
  endtask

  // The live copy changes one cycle after the COMMIT write, and the commit
  // takes nothing from the APB inputs of its own cycle
  task automatic test_commit_timing();
    logic [31:0] data;
    logic [ 2:0] seen;
    cfg_t        cfg_before;
    cfg_t        cfg_next;
    cfg_t        cfg_after;
    $display("test: registered commit timing");
    apb_write(PORT_PART, 32'h0000_2143);
    apb_write(WAY_MASK0 + 12'h1C, 32'h0000_0F0F);
    cfg_before = cfg;
    commit_then_read(STATUS, data, seen, cfg_next, cfg_after);
    check_eq(64'(seen), 64'b010, "commit pulse only in the cycle after the COMMIT write");
    check(cfg_next == cfg_before, "o_cfg changed in the cycle after the COMMIT write");
    check_eq(64'(cfg_after.port_part), 64'({3'd2, 3'd1, 3'd4, 3'd3}),
             "live partitions two cycles after the COMMIT write");
    check_eq(64'(cfg_after.way_mask[7]), 64'h0F0F, "live way mask 7 after the commit");
    check_eq(64'(data), 64'(INIT_DONE), "STATUS right after a commit that starts nothing");
    read_check(ERR_STATUS, 32'h0);

    // A refused commit shows nothing busy either
    apb_write(WAY_MASK0 + 12'h1C, 32'h0);
    cfg_before = cfg;
    commit_then_read(STATUS, data, seen, cfg_next, cfg_after);
    check_eq(64'(seen), 64'b000, "commit pulse of a refused commit");
    check(cfg_after == cfg_before, "o_cfg changed by a refused commit");
    check_eq(64'(data), 64'(INIT_DONE), "STATUS right after a refused commit");
    read_check(ERR_STATUS, ERR_REFUSED);
    apb_write(ERR_STATUS, ERR_REFUSED);

    // Flags and the live table read right after the COMMIT write show its outcome
    commit_then_read(ERR_STATUS, data, seen, cfg_next, cfg_after);
    check_eq(64'(data), 64'(ERR_REFUSED), "ERR_STATUS right after a refused commit");
    apb_write(ERR_STATUS, ERR_REFUSED);
    commit_then_read(IRQ_STATUS, data, seen, cfg_next, cfg_after);
    check_eq(64'(data), 64'(ERR_REFUSED), "IRQ_STATUS right after a refused commit");
    apb_write(ERR_STATUS, ERR_REFUSED);
    apb_write(WAY_MASK0 + 12'h1C, 32'hFFFF);
    apb_write(BIAS0 + 12'h14, 32'h5555_1555);
    commit_then_read(BIAS0 + 12'h14, data, seen, cfg_next, cfg_after);
    check_eq(64'(seen), 64'b010, "commit pulse of a bias commit");
    check_eq(64'(data), 64'h5555_1555, "BIAS5 right after its commit");
    read_check(BIAS0 + 12'h14, 32'h5555_1555);
    apb_write(BIAS0 + 12'h14, 32'h0);
    commit_then_read(BIAS0 + 12'h14, data, seen, cfg_next, cfg_after);
    check_eq(64'(data), 64'h0, "BIAS5 right after clearing it");
    apb_write(PORT_PART, 32'h0);
    do_commit();
    check(cfg.way_mask[7] == 16'hFFFF && cfg.port_part == '0, "configuration restored");
    read_check(ERR_STATUS, 32'h0);
  endtask

  // Flips started by FLIP_CMD.START, with the interrupt at the end
  task automatic test_flip();
    logic [31:0] data;
    logic [ 2:0] seen;
    cfg_t        cfg_next;
    cfg_t        cfg_after;
    int          starts_before;
    $display("test: flips");
    apb_write(IRQ_EN, OP_DONE);
    snap_busy <= '1;
    apb_write(FLIP_CMD, START | 32'h123);
    read_check(FLIP_CMD, START | 32'h123);
    starts_before = starts;
    commit_status(data);
    check_eq(64'(data), 64'(INIT_DONE | BUSY), "STATUS right after the COMMIT that starts a flip");
    check_eq(64'(starts), 64'(starts_before + 1), "flip start pulses");
    check_eq(64'(last_cmd.flip), 64'h1, "flip command kind");
    check_eq(64'(last_cmd.region), 64'h23, "flip region");
    check_eq(64'(last_cmd.target), 64'h1, "flip target");
    check_eq(64'(last_cmd.base), 64'({cfg.hdm_base, 8'h23, 15'h0}), "flip base line");

    // START clears, region and target stay, the shadow entry takes the target
    read_check(FLIP_CMD, 32'h123);
    check_eq(64'(bias_shadow[8'h23]), 64'(BIAS_DEVICE), "shadow entry of the flipped region");
    read_check(STATUS, INIT_DONE | BUSY);
    read_check(BIAS0 + 12'h8, 32'h0000_00C0);

    // A commit during the flip is refused and the interrupt waits for the end
    expect_refused("a running flip");
    read_check(IRQ_STATUS, 32'h0);
    check(!irq, "interrupt before the flip ends");

    snap_busy <= '0;
    wait_not_busy("flip to device");
    read_check(IRQ_STATUS, OP_DONE);
    check(irq, "no interrupt at the end of the flip");
    read_check(STATUS, INIT_DONE);
    read_check(BIAS0 + 12'h8, 32'h0000_0040);
    read_check(ERR_STATUS, 32'h0);

    // IRQ_STATUS: error bits ignore writes, OP_DONE is W1C
    apb_write(IRQ_STATUS, 32'h0000_000F);
    read_check(IRQ_STATUS, OP_DONE);
    apb_write(IRQ_STATUS, OP_DONE, 4'b1110);
    read_check(IRQ_STATUS, OP_DONE);
    apb_write(IRQ_STATUS, OP_DONE);
    read_check(IRQ_STATUS, 32'h0);
    idle(1);
    check(!irq, "interrupt after clearing OP_DONE");

    // A later commit keeps the flipped bias
    do_commit();
    read_check(BIAS0 + 12'h8, 32'h0000_0040);
    check_eq(64'(starts), 64'(starts_before + 1), "start pulse from a plain commit");

    // Flip back to host
    apb_write(FLIP_CMD, START | 32'h023);
    snap_busy <= '1;
    commit_then_read(BIAS0 + 12'h8, data, seen, cfg_next, cfg_after);
    check_eq(64'(data), 64'h0000_0080, "BIAS2 right after the COMMIT of a flip to host");
    read_check(STATUS, INIT_DONE | BUSY);
    read_check(BIAS0 + 12'h8, 32'h0000_0080);
    check_eq(64'(bias_shadow[8'h23]), 64'(BIAS_HOST), "shadow entry after a flip to host");
    snap_busy <= '0;
    wait_not_busy("flip to host");
    read_check(BIAS0 + 12'h8, 32'h0000_0000);
    read_check(IRQ_STATUS, OP_DONE);
    apb_write(IRQ_STATUS, OP_DONE);

    // A flip to the bias the region has ends at once, and still reports done
    apb_write(FLIP_CMD, START | 32'h023);
    commit_status(data);
    check_eq(64'(data), 64'(INIT_DONE | BUSY),
             "STATUS right after the COMMIT of a flip to the same bias");
    apb_write(FLIP_CMD, START | 32'h023);
    commit_then_read(FLIP_CMD, data, seen, cfg_next, cfg_after);
    check_eq(64'(data), 64'h023, "FLIP_CMD right after the COMMIT of a flip");
    idle(2);
    read_check(STATUS, INIT_DONE);
    read_check(IRQ_STATUS, OP_DONE);
    read_check(BIAS0 + 12'h8, 32'h0000_0000);
    apb_write(IRQ_STATUS, OP_DONE);
    apb_write(IRQ_EN, 32'h0);
    check_eq(64'(starts), 64'(starts_before + 4), "flip start pulses");
  endtask

  // Range operations started by RANGE_CMD.START, size clamped to 6..52
  task automatic test_range();
    logic [           31:0] data;
    logic [            2:0] seen;
    cfg_t                   cfg_next;
    cfg_t                   cfg_after;
    logic [LINE_ADDR_W-1:0] base;
    int                     sizes         [7] = '{0, 5, 6, 30, 52, 53, 63};
    int                     want;
    int                     starts_before;
    $display("test: range operations");
    apb_write(RANGE_BASE_LO, 32'hDEAD_BEFF);
    apb_write(RANGE_BASE_HI, 32'hFFFA_5A5A);
    read_check(RANGE_BASE_LO, 32'hDEAD_BEC0);
    read_check(RANGE_BASE_HI, 32'h000A_5A5A);
    base = {20'hA5A5A, 26'(32'hDEAD_BEC0 >> 6)};
    foreach (sizes[i]) begin
      logic [1:0] op;
      op            = 2'(i + 1);
      want          = (sizes[i] < 6) ? 6 : (sizes[i] > 52) ? 52 : sizes[i];
      starts_before = starts;
      apb_write(RANGE_CMD, START | (32'(op) << 8) | 32'(sizes[i]));
      commit_status(data);
      check_eq(64'(data), 64'(INIT_DONE | BUSY), $sformatf(
               "STATUS right after the COMMIT of range operation %0d", op));
      check_eq(64'(starts), 64'(starts_before + 1), "range start pulses");
      check_eq(64'(last_cmd.flip), 64'h0, "range command kind");
      check_eq(64'(last_cmd.base), 64'(base), "range base line");
      check_eq(64'(last_cmd.log2), 64'(want), $sformatf("range size of LOG2 %0d", sizes[i]));
      check_eq(64'(last_cmd.range_op), 64'(op), "range operation");
      read_check(RANGE_CMD, (32'(op) << 8) | 32'(sizes[i]));
      wait_not_busy("range operation");
      read_check(IRQ_STATUS, OP_DONE);
      read_check(STATUS, INIT_DONE);
      apb_write(IRQ_STATUS, OP_DONE);
    end

    // START reads 0 from the cycle after the COMMIT write
    apb_write(RANGE_CMD, START | 32'h0214);
    commit_then_read(RANGE_CMD, data, seen, cfg_next, cfg_after);
    check_eq(64'(data), 64'h0214, "RANGE_CMD right after the COMMIT of a range operation");
    wait_not_busy("range operation");
    apb_write(IRQ_STATUS, OP_DONE);
    for (int w = 0; w < 16; w++) begin
      read_check(BIAS0 + 12'(4 * w), 32'h0);
    end
    apb_write(RANGE_CMD, 32'h0);
  endtask

  // START bits at a refused commit stay set and start nothing
  task automatic test_start_refused();
    logic [31:0] data;
    int          starts_before;
    $display("test: refused starts");
    starts_before = starts;
    apb_write(FLIP_CMD, START | 32'h1FF);
    apb_write(RANGE_CMD, START | 32'h0120);
    commit_status(data);
    check_eq(64'(data), 64'(INIT_DONE), "STATUS after a commit with both START bits");
    read_check(ERR_STATUS, ERR_REFUSED);
    read_check(FLIP_CMD, START | 32'h1FF);
    read_check(RANGE_CMD, START | 32'h0120);
    check_eq(64'(bias_shadow[8'hFF]), 64'(BIAS_HOST), "shadow entry after a refused flip");
    apb_write(ERR_STATUS, ERR_REFUSED);
    apb_write(RANGE_CMD, 32'h0);

    // Refused during the reset walk
    init_done <= 1'b0;
    commit_status(data);
    check_eq(64'(data), 64'h0, "STATUS of a flip refused during the reset walk");
    read_check(ERR_STATUS, ERR_REFUSED);
    read_check(FLIP_CMD, START | 32'h1FF);
    read_check(BIAS0 + 12'h3C, 32'h0);
    init_done <= 1'b1;
    apb_write(ERR_STATUS, ERR_REFUSED);
    apb_write(FLIP_CMD, 32'h0);
    read_check(IRQ_STATUS, 32'h0);
    check_eq(64'(starts), 64'(starts_before), "start pulses of refused commits");
  endtask

  // A flip in the commit that moves the window uses the new base
  task automatic test_flip_new_base();
    logic [31:0] data;
    logic [HDM_BASE_W-1:0] base;
    $display("test: flip with a new window base");
    base = {20'h12345, 3'd2};
    apb_write(HDM_BASE_LO, 32'h4000_0000);
    apb_write(HDM_BASE_HI, 32'h0001_2345);
    apb_write(FLIP_CMD, START | 32'h107);
    commit_status(data);
    check_eq(64'(data), 64'(INIT_DONE | BUSY), "STATUS right after the COMMIT");
    check_eq(64'(cfg.hdm_base), 64'(base), "live window base");
    check_eq(64'(last_cmd.base), 64'({base, 8'h07, 15'h0}), "flip base under the new window");
    wait_not_busy("flip with a new window base");
    bank_line[0] = {base, 8'h07, 15'h1234};
    bank_line[1] = {base ^ 23'h4, 8'h07, 15'h1234};
    #1;
    check_eq(64'(bank_bias[0]), 64'(BIAS_DEVICE), "bias after the flip in the new window");
    check_eq(64'(bank_bias[1]), 64'(BIAS_HOST), "bias outside the new window");

    // The base may not move while the region is device
    apb_write(HDM_BASE_HI, 32'h0);
    expect_refused("a window move with a device region");
    apb_write(HDM_BASE_HI, 32'h0001_2345);
    apb_write(FLIP_CMD, START | 32'h007);
    do_commit();
    wait_not_busy("flip back to host");
    read_check(BIAS0, 32'h0);
    read_check(IRQ_STATUS, OP_DONE);
    apb_write(IRQ_STATUS, OP_DONE);
  endtask

  // Device-memory write errors during an operation show in STATUS.OP_FAIL
  task automatic test_op_fail();
    logic [31:0] data;
    logic [LINE_ADDR_W-1:0] line;
    $display("test: operation failure");
    line = 46'h1234_5678_9AB;
    snap_busy <= '1;
    apb_write(FLIP_CMD, START | 32'h140);
    do_commit();
    pulse_errors(1'b0, 1'b0, '0, 1'b1, line);
    read_check(STATUS, INIT_DONE | BUSY);
    snap_busy <= '0;
    wait_not_busy("flip with a write error");
    read_check(STATUS, INIT_DONE | OP_FAIL);
    read_check(ERR_STATUS, ERR_DM_WRITE);
    read_err_addr(line);
    read_check(IRQ_STATUS, OP_DONE | ERR_DM_WRITE);
    apb_write(ERR_STATUS, ERR_DM_WRITE);
    apb_write(IRQ_STATUS, OP_DONE);

    // A plain commit keeps it, the next start clears it
    do_commit();
    read_check(STATUS, INIT_DONE | OP_FAIL);
    apb_write(FLIP_CMD, START | 32'h040);
    commit_status(data);
    check_eq(64'(data), 64'(INIT_DONE | BUSY), "STATUS right after the COMMIT of the next flip");
    wait_not_busy("clean flip");
    read_check(STATUS, INIT_DONE);
    read_check(BIAS0 + 12'h10, 32'h0);

    // An error with no operation running does not count
    pulse_errors(1'b0, 1'b0, '0, 1'b1, line);
    read_check(STATUS, INIT_DONE);
    apb_write(ERR_STATUS, ERR_DM_WRITE);
    apb_write(IRQ_STATUS, OP_DONE);
    read_check(IRQ_STATUS, 32'h0);
  endtask

  // Errors, captured address, W1C and the interrupt
  task automatic pulse_errors(input logic proto, input logic rd,
                              input logic [LINE_ADDR_W-1:0] rd_line, input logic wr,
                              input logic [LINE_ADDR_W-1:0] wr_line);
    @(posedge clk);
    proto_err      <= proto;
    dm_rd_err      <= rd;
    dm_rd_err_line <= rd_line;
    dm_wr_err      <= wr;
    dm_wr_err_line <= wr_line;
    @(posedge clk);
    proto_err <= 1'b0;
    dm_rd_err <= 1'b0;
    dm_wr_err <= 1'b0;
  endtask

  task automatic read_err_addr(input logic [LINE_ADDR_W-1:0] want);
    read_check(ERR_ADDR_LO, {want[25:0], 6'h0});
    read_check(ERR_ADDR_HI, 32'(want[45:26]));
  endtask

  task automatic test_errors_irq();
    logic [LINE_ADDR_W-1:0] first;
    logic [LINE_ADDR_W-1:0] second;
    $display("test: error flags, captured address and interrupt");
    first  = 46'({$urandom(), $urandom()});
    second = 46'({$urandom(), $urandom()});
    idle(1);
    check(!irq, "interrupt with nothing enabled");

    pulse_errors(1'b1, 1'b0, '0, 1'b0, '0);
    read_check(ERR_STATUS, ERR_PROTOCOL);
    read_check(IRQ_STATUS, ERR_PROTOCOL);
    check(!irq, "interrupt while the source is disabled");
    apb_write(IRQ_EN, ERR_PROTOCOL);
    idle(1);
    check(irq, "no interrupt for an enabled source");
    apb_write(ERR_STATUS, ERR_REFUSED);
    read_check(ERR_STATUS, ERR_PROTOCOL);
    apb_write(ERR_STATUS, ERR_PROTOCOL);
    read_check(ERR_STATUS, 32'h0);
    idle(1);
    check(!irq, "interrupt after W1C");

    // First device-memory error address is kept
    apb_write(IRQ_EN, 32'h1F);
    pulse_errors(1'b0, 1'b0, '0, 1'b1, first);
    pulse_errors(1'b0, 1'b1, second, 1'b0, '0);
    read_check(ERR_STATUS, ERR_DM_READ | ERR_DM_WRITE);
    read_err_addr(first);
    check(irq, "no interrupt for device-memory errors");
    apb_write(ERR_STATUS, ERR_DM_WRITE);
    pulse_errors(1'b0, 1'b1, second, 1'b0, '0);
    read_err_addr(first);
    apb_write(ERR_STATUS, ERR_DM_READ);
    read_check(ERR_STATUS, 32'h0);
    idle(1);
    check(!irq, "interrupt after clearing every flag");

    // Read and write error in one cycle: the read address is taken
    pulse_errors(1'b0, 1'b1, second, 1'b1, first);
    read_check(ERR_STATUS, ERR_DM_READ | ERR_DM_WRITE);
    read_err_addr(second);

    // A set in the cycle of its W1C wins
    fork
      apb_write(ERR_STATUS, ERR_DM_READ | ERR_DM_WRITE);
      begin
        idle(1);
        pulse_errors(1'b0, 1'b1, first, 1'b0, '0);
      end
    join
    read_check(ERR_STATUS, ERR_DM_READ);
    read_err_addr(first);
    apb_write(ERR_STATUS, ERR_DM_READ);
    apb_write(IRQ_EN, 32'h0);
    read_check(ERR_STATUS, 32'h0);
    idle(1);
    check(!irq, "interrupt at the end of the error test");
  endtask

  // Counters follow the event pulses
  task automatic run_events(input int cycles, input logic counting,
                            inout int unsigned hit[NUM_PORTS], inout int unsigned miss[NUM_PORTS],
                            inout int unsigned squash, inout int unsigned retry);
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_evt[b].hit  <= 4'($urandom());
        bank_evt[b].miss <= 4'($urandom());
      end
      squash_evt <= 4'($urandom());
      retry_evt  <= 4'($urandom());
      @(negedge clk);
      if (counting) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            hit[p] += bank_evt[b].hit[p];
            miss[p] += bank_evt[b].miss[p];
          end
        end
        squash += $countones(squash_evt);
        retry += $countones(retry_evt);
      end
    end
    @(posedge clk);
    bank_evt   <= '0;
    squash_evt <= '0;
    retry_evt  <= '0;
    idle(3);
  endtask

  task automatic read_counters(input int unsigned hit[NUM_PORTS],
                               input int unsigned miss[NUM_PORTS], input int unsigned squash,
                               input int unsigned retry);
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_check(HIT_P0 + 12'(4 * p), hit[p]);
      read_check(MISS_P0 + 12'(4 * p), miss[p]);
    end
    read_check(SQUASH, squash);
    read_check(RETRY, retry);
  endtask

  task automatic test_counters();
    int unsigned hit[NUM_PORTS];
    int unsigned miss[NUM_PORTS];
    int unsigned squash;
    int unsigned retry;
    $display("test: event counters");
    hit    = '{default: 0};
    miss   = '{default: 0};
    squash = 0;
    retry  = 0;
    run_events(50, 1'b1, hit, miss, squash, retry);
    read_counters(hit, miss, squash, retry);

    // Writes to counters are ignored
    apb_write(HIT_P0, 32'h0);
    read_check(HIT_P0, hit[0]);

    // Stopped while CNT_EN is 0
    apb_write(CTRL, 32'h0);
    run_events(20, 1'b0, hit, miss, squash, retry);
    read_counters(hit, miss, squash, retry);
    apb_write(CTRL, 32'h1);
    run_events(10, 1'b1, hit, miss, squash, retry);
    read_counters(hit, miss, squash, retry);

    // CNT_CLR clears every counter and keeps counting
    apb_write(CTRL, 32'h3);
    read_check(CTRL, 32'h1);
    hit    = '{default: 0};
    miss   = '{default: 0};
    squash = 0;
    retry  = 0;
    read_counters(hit, miss, squash, retry);
    run_events(30, 1'b1, hit, miss, squash, retry);
    read_counters(hit, miss, squash, retry);
  endtask

  // Back-to-back transfers without an idle cycle
  task automatic test_back_to_back();
    logic [31:0] data;
    $display("test: back-to-back transfers");
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= WAY_MASK0 + 12'hC;
    pwdata  <= 32'h0000_A5A5;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    penable <= 1'b0;
    pwrite  <= 1'b0;
    pstrb   <= 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    data = prdata;
    check(pready && !pslverr, "back-to-back read response");
    check_eq(64'(data), 64'h0000_A5A5, "read right after a write");
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_write(WAY_MASK0 + 12'hC, 32'hFFFF);
  endtask

  // Reset in the middle: everything returns to its reset value
  task automatic test_reset_again();
    $display("test: reset after use");
    apb_write(IRQ_EN, 32'h3);
    pulse_errors(1'b1, 1'b0, '0, 1'b0, '0);
    init_done <= 1'b0;
    rst_n     <= 1'b0;
    idle(3);

    // Read STATUS with its setup phase in the first cycle after reset
    @(posedge clk);
    rst_n   <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= ID;
    @(negedge clk);
    check(!pready, "PREADY in the first cycle after reset");
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    check(pready && !pslverr, "transfer started in the first cycle after reset");
    check_eq(64'(prdata), 64'h5244_4348, "ID read in the first cycle after reset");
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    foreach (regs[i]) begin
      read_check(regs[i].addr, regs[i].reset_value);
    end
    check(cfg.way_mask == '1 && cfg.hdm_base == '0 && cfg.port_part == '0 && cfg.walk_quota == 3'd2,
          "o_cfg reset values");
    check(bias_live == '0, "live bias reset value");
    check(!own_busy, "ownership unit busy");
    check(!irq, "interrupt after reset");
  endtask

  initial begin
    errors         = 0;
    commits        = 0;
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    init_done      = 1'b0;
    busy           = 1'b0;
    proto_err      = 1'b0;
    dm_rd_err      = 1'b0;
    dm_rd_err_line = '0;
    dm_wr_err      = 1'b0;
    dm_wr_err_line = '0;
    bank_evt       = '0;
    squash_evt     = '0;
    retry_evt      = '0;
    bank_line      = '0;
    snp_line       = '0;
    snap_busy      = '0;
    drain_busy     = '0;
    starts         = 0;
    last_cmd       = '0;
    reset_dut();

    test_reset_and_access();
    test_unmapped();
    test_shadow_commit();
    test_refused();
    test_bias();
    test_commit_timing();
    test_flip();
    test_range();
    test_start_refused();
    test_flip_new_base();
    test_op_fail();
    test_errors_irq();
    test_counters();
    test_back_to_back();
    test_reset_again();

    idle(2);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 1_000_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

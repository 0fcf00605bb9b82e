// APB4 register block

module rdc_regs
  import rdc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // Live configuration and commit
    output cfg_t                o_cfg,
    output logic                o_commit,
    output bias_e [REGIONS-1:0] o_bias_shadow,
    input  bias_e [REGIONS-1:0] i_bias_live,

    // Status
    input logic i_init_done,
    input logic i_busy,

    // Errors
    input logic                   i_proto_err,
    input logic                   i_dm_rd_err,
    input logic [LINE_ADDR_W-1:0] i_dm_rd_err_line,
    input logic                   i_dm_wr_err,
    input logic [LINE_ADDR_W-1:0] i_dm_wr_err_line,

    // Counter events
    input bank_evt_t [NUM_BANKS-1:0] i_bank_evt,
    input logic      [NUM_PORTS-1:0] i_squash_evt,
    input logic      [NUM_BANKS-1:0] i_retry_evt,

    output logic o_irq,

    // Flip and range operations
    output logic    o_op_start,
    output op_cmd_t o_op_cmd,
    input  logic    i_op_done,
    input  logic    i_op_fail
);

  // Widths
  localparam int STRB_BYTES = APB_DATA_W / 8;
  localparam int WORD_LSB = $clog2(STRB_BYTES);
  localparam int INDEX_W = 4;
  localparam int PAGE_BYTES = 256;
  localparam int PAGE_WORD_W = $clog2(PAGE_BYTES) - WORD_LSB;
  localparam int PART_IDX_W = $clog2(NUM_PARTS);
  localparam int BIAS_PER_WORD = APB_DATA_W / $bits(bias_e);
  localparam int CNT_W = 32;
  localparam int QUOTA_W = 3;
  localparam int LOG2_W = 6;
  localparam int RANGE_OP_W = 2;
  localparam int ERR_W = 4;
  localparam int IRQ_W = 5;
  localparam int HDM_LO_LSB = 29;
  localparam int HDM_LO_W = APB_DATA_W - HDM_LO_LSB;
  localparam int HDM_HI_W = HDM_BASE_W - HDM_LO_W;
  localparam int LINE_LO_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int LINE_HI_W = LINE_ADDR_W - LINE_LO_W;

  // Constant registers
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5244_4348;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HDM_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_HDM_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_PART = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_WALK_QUOTA = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK7 = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLIP_CMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_RANGE_BASE_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_RANGE_BASE_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_RANGE_CMD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIT_P0 = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIT_P3 = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISS_P0 = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISS_P3 = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SQUASH = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIAS0 = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIAS15 = 12'h13C;

  // Word range of the way masks in the register page
  localparam logic [PAGE_WORD_W-1:0] WAY_MASK_FIRST = ADDR_WAY_MASK0[WORD_LSB+:PAGE_WORD_W];
  localparam logic [PAGE_WORD_W-1:0] WAY_MASK_LAST = ADDR_WAY_MASK7[WORD_LSB+:PAGE_WORD_W];

  // Field positions
  localparam int CTRL_CNT_EN = 0;
  localparam int CTRL_CNT_CLR = 1;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_OP_FAIL = 2;
  localparam int PORT_PART_STRIDE = 4;
  localparam int FLIP_REGION_LSB = 0;
  localparam int FLIP_TARGET = 8;
  localparam int CMD_START = 31;
  localparam int RANGE_LOG2_LSB = 0;
  localparam int RANGE_OP_LSB = 8;
  localparam int COMMIT_BIT = 0;
  localparam int ERR_PROTOCOL = 0;
  localparam int ERR_REFUSED = 1;
  localparam int ERR_DM_READ = 2;
  localparam int ERR_DM_WRITE = 3;
  localparam int IRQ_OP_DONE = 4;

  localparam cfg_t CFG_RESET = '{hdm_base: '0, port_part: '0, way_mask: '1, walk_quota: 3'd2};

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_STATUS,
    REG_HDM_BASE_LO,
    REG_HDM_BASE_HI,
    REG_PORT_PART,
    REG_WALK_QUOTA,
    REG_WAY_MASK,
    REG_FLIP_CMD,
    REG_RANGE_BASE_LO,
    REG_RANGE_BASE_HI,
    REG_RANGE_CMD,
    REG_COMMIT,
    REG_ERR_STATUS,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_IRQ_EN,
    REG_IRQ_STATUS,
    REG_HIT,
    REG_MISS,
    REG_SQUASH,
    REG_RETRY,
    REG_BIAS
  } reg_e;

  typedef struct packed {
    reg_e               sel;
    logic [INDEX_W-1:0] index;
  } reg_dec_t;

  // APB phases
  logic                                  ready_r;
  logic                                  apb_capture;
  logic                                  apb_done;
  logic                                  apb_wr;
  reg_dec_t                              dec;
  reg_dec_t                              dec_r;
  logic     [ APB_DATA_W-1:0]            rd_data;
  logic     [ APB_DATA_W-1:0]            rd_low;
  logic     [ APB_DATA_W-1:0]            prdata_r;
  logic                                  pslverr_r;
  logic     [ APB_DATA_W-1:0]            wmask;

  // Control
  logic                                  cnt_en_r;
  logic                                  cnt_en_nxt;
  logic                                  cnt_clear;

  // Shadow configuration
  cfg_t                                  cfg_sh_r;
  cfg_t                                  cfg_sh_nxt;
  logic     [   REGION_W-1:0]            flip_region_sh_r;
  logic     [   REGION_W-1:0]            flip_region_sh_nxt;
  logic                                  flip_target_sh_r;
  logic                                  flip_target_sh_nxt;
  logic                                  flip_start_sh_r;
  logic                                  flip_start_sh_nxt;
  logic     [LINE_ADDR_W-1:0]            range_base_sh_r;
  logic     [LINE_ADDR_W-1:0]            range_base_sh_nxt;
  logic     [     LOG2_W-1:0]            range_log2_sh_r;
  logic     [     LOG2_W-1:0]            range_log2_sh_nxt;
  logic     [ RANGE_OP_W-1:0]            range_op_sh_r;
  logic     [ RANGE_OP_W-1:0]            range_op_sh_nxt;
  logic                                  range_start_sh_r;
  logic                                  range_start_sh_nxt;
  logic     [    REGIONS-1:0]            bias_target_sh_r;
  logic     [    REGIONS-1:0]            bias_target_sh_nxt;

  // Commit
  logic                                  commit_write;
  logic                                  commit_refused;

  // Errors and interrupt
  logic     [      ERR_W-1:0]            err_r;
  logic     [      ERR_W-1:0]            err_nxt;
  logic     [      ERR_W-1:0]            err_set;
  logic     [      ERR_W-1:0]            err_clr;
  logic     [LINE_ADDR_W-1:0]            err_line_r;
  logic     [LINE_ADDR_W-1:0]            err_line_nxt;
  logic                                  dm_err_held;
  logic     [      IRQ_W-1:0]            irq_en_r;
  logic     [      IRQ_W-1:0]            irq_en_nxt;
  logic     [      IRQ_W-1:0]            irq_src_nxt;
  logic                                  op_done_r;
  logic                                  op_done_nxt;
  logic                                  irq_r;

  // Counters
  logic     [  NUM_PORTS-1:0][CNT_W-1:0] hit_cnt;
  logic     [  NUM_PORTS-1:0][CNT_W-1:0] miss_cnt;
  logic     [      CNT_W-1:0]            squash_cnt;
  logic     [      CNT_W-1:0]            retry_cnt;

  // Register images
  logic     [ APB_DATA_W-1:0]            ctrl_image;
  logic     [ APB_DATA_W-1:0]            status_image;
  logic     [ APB_DATA_W-1:0]            hdm_lo_image;
  logic     [ APB_DATA_W-1:0]            hdm_hi_image;
  logic     [ APB_DATA_W-1:0]            port_part_image;
  logic     [ APB_DATA_W-1:0]            walk_quota_image;
  logic     [ APB_DATA_W-1:0]            way_mask_wr_image;
  logic     [ APB_DATA_W-1:0]            flip_image;
  logic     [ APB_DATA_W-1:0]            range_lo_image;
  logic     [ APB_DATA_W-1:0]            range_hi_image;
  logic     [ APB_DATA_W-1:0]            range_cmd_image;
  logic     [ APB_DATA_W-1:0]            err_image;
  logic     [ APB_DATA_W-1:0]            err_lo_image;
  logic     [ APB_DATA_W-1:0]            err_hi_image;
  logic     [ APB_DATA_W-1:0]            irq_en_image;
  logic     [ APB_DATA_W-1:0]            irq_status_image;
  logic     [ APB_DATA_W-1:0]            bias_image;
  logic     [      ERR_W-1:0]            err_view;

  // Protection type does not restrict any register
  logic                                  unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

  // Decode a byte address
  function automatic reg_dec_t decode(input logic [APB_ADDR_W-1:0] addr);
    reg_dec_t result;
    result.sel   = REG_NONE;
    result.index = addr[WORD_LSB+:INDEX_W];
    if (addr[WORD_LSB-1:0] == '0) begin
      case (addr) inside
        ADDR_ID:                           result.sel = REG_ID;
        ADDR_VERSION:                      result.sel = REG_VERSION;
        ADDR_CTRL:                         result.sel = REG_CTRL;
        ADDR_STATUS:                       result.sel = REG_STATUS;
        ADDR_HDM_BASE_LO:                  result.sel = REG_HDM_BASE_LO;
        ADDR_HDM_BASE_HI:                  result.sel = REG_HDM_BASE_HI;
        ADDR_PORT_PART:                    result.sel = REG_PORT_PART;
        ADDR_WALK_QUOTA:                   result.sel = REG_WALK_QUOTA;
        [ADDR_WAY_MASK0 : ADDR_WAY_MASK7]: result.sel = REG_WAY_MASK;
        ADDR_FLIP_CMD:                     result.sel = REG_FLIP_CMD;
        ADDR_RANGE_BASE_LO:                result.sel = REG_RANGE_BASE_LO;
        ADDR_RANGE_BASE_HI:                result.sel = REG_RANGE_BASE_HI;
        ADDR_RANGE_CMD:                    result.sel = REG_RANGE_CMD;
        ADDR_COMMIT:                       result.sel = REG_COMMIT;
        ADDR_ERR_STATUS:                   result.sel = REG_ERR_STATUS;
        ADDR_ERR_ADDR_LO:                  result.sel = REG_ERR_ADDR_LO;
        ADDR_ERR_ADDR_HI:                  result.sel = REG_ERR_ADDR_HI;
        ADDR_IRQ_EN:                       result.sel = REG_IRQ_EN;
        ADDR_IRQ_STATUS:                   result.sel = REG_IRQ_STATUS;
        [ADDR_HIT_P0 : ADDR_HIT_P3]:       result.sel = REG_HIT;
        [ADDR_MISS_P0 : ADDR_MISS_P3]:     result.sel = REG_MISS;
        ADDR_SQUASH:                       result.sel = REG_SQUASH;
        ADDR_RETRY:                        result.sel = REG_RETRY;
        [ADDR_BIAS0 : ADDR_BIAS15]:        result.sel = REG_BIAS;
        default:                           result.sel = REG_NONE;
      endcase
    end
    return result;
  endfunction

  // Replace the bytes selected by the write mask
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_word,
                                                  input logic [APB_DATA_W-1:0] new_word,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // APB handshake
  // The decode and the read data are captured in the setup phase (and in a
  // wait state), so nothing from the APB address reaches the outputs or the
  // write enables combinationally.
  assign apb_capture   = i_apb_psel && !(i_apb_penable && ready_r);
  assign apb_done      = i_apb_psel && i_apb_penable && ready_r;
  assign apb_wr        = apb_done && i_apb_pwrite;
  assign dec           = decode(i_apb_paddr);

  assign o_apb_pready  = ready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  always_comb begin
    for (int i = 0; i < STRB_BYTES; i++) begin
      wmask[8*i+:8] = {8{i_apb_pstrb[i]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r   <= 1'b0;
      dec_r     <= '{sel: REG_NONE, index: '0};
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      ready_r   <= 1'b1;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      if (apb_capture) begin
        dec_r     <= dec;
        pslverr_r <= (dec.sel == REG_NONE);
        if (!i_apb_pwrite) begin
          prdata_r <= rd_data;
        end
      end
    end
  end

  // Build register images
  always_comb begin
    ctrl_image                         = '0;
    ctrl_image[CTRL_CNT_EN]            = cnt_en_r;

    status_image                       = '0;
    status_image[STATUS_INIT_DONE]     = i_init_done;
    status_image[STATUS_BUSY]          = i_busy || o_op_start;
    status_image[STATUS_OP_FAIL]       = i_op_fail && !o_op_start;

    hdm_lo_image                       = '0;
    hdm_lo_image[HDM_LO_LSB+:HDM_LO_W] = cfg_sh_r.hdm_base[HDM_LO_W-1:0];
    hdm_hi_image                       = APB_DATA_W'(cfg_sh_r.hdm_base[HDM_LO_W+:HDM_HI_W]);

    port_part_image                    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_part_image[PORT_PART_STRIDE*p+:PART_W] = cfg_sh_r.port_part[p];
    end

    walk_quota_image = APB_DATA_W'(cfg_sh_r.walk_quota);
    way_mask_wr_image = APB_DATA_W'(cfg_sh_r.way_mask[dec_r.index[PART_IDX_W-1:0]]);

    flip_image = '0;
    flip_image[FLIP_REGION_LSB+:REGION_W] = flip_region_sh_r;
    flip_image[FLIP_TARGET] = flip_target_sh_r;
    flip_image[CMD_START] = flip_start_sh_r && !o_commit;

    range_lo_image = '0;
    range_lo_image[LINE_OFFSET_W+:LINE_LO_W] = range_base_sh_r[LINE_LO_W-1:0];
    range_hi_image = APB_DATA_W'(range_base_sh_r[LINE_LO_W+:LINE_HI_W]);

    range_cmd_image = '0;
    range_cmd_image[RANGE_LOG2_LSB+:LOG2_W] = range_log2_sh_r;
    range_cmd_image[RANGE_OP_LSB+:RANGE_OP_W] = range_op_sh_r;
    range_cmd_image[CMD_START] = range_start_sh_r && !o_commit;

    err_view = err_r;
    err_view[ERR_REFUSED] = err_r[ERR_REFUSED] || commit_refused;
    err_image = APB_DATA_W'(err_view);
    err_lo_image = '0;
    err_lo_image[LINE_OFFSET_W+:LINE_LO_W] = err_line_r[LINE_LO_W-1:0];
    err_hi_image = APB_DATA_W'(err_line_r[LINE_LO_W+:LINE_HI_W]);

    irq_en_image = APB_DATA_W'(irq_en_r);
    irq_status_image = APB_DATA_W'(err_view);
    irq_status_image[IRQ_OP_DONE] = op_done_r;
  end

  // Build the live bias word of a read
  rdc_regs_bias #(
      .WORD_W (APB_DATA_W),
      .INDEX_W(INDEX_W)
  ) u_bias (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bias_live  (i_bias_live),
      .i_bias_target(bias_target_sh_r),
      .i_flip_region(flip_region_sh_r),
      .i_flip_target(flip_target_sh_r),
      .i_flip_start (flip_start_sh_r),
      .i_commit     (o_commit),
      .i_op_start   (o_op_start),
      .i_op_done    (i_op_done),
      .i_index      (dec.index),
      .o_word       (bias_image)
  );

  // Select read data
  // The mux is indexed by the word address itself, with the page and the
  // byte offset checked beside it, so that the register decode stays off
  // the read path. It covers exactly the readable registers of the decode.
  always_comb begin
    logic [PAGE_WORD_W-1:0] word;
    logic [ APB_ADDR_W-1:0] page;
    word = i_apb_paddr[WORD_LSB+:PAGE_WORD_W];
    page = i_apb_paddr & ~APB_ADDR_W'(PAGE_BYTES - 1);
    unique case (word) inside
      ADDR_ID[WORD_LSB+:PAGE_WORD_W]: rd_low = ID_VALUE;
      ADDR_VERSION[WORD_LSB+:PAGE_WORD_W]: rd_low = VERSION_VALUE;
      ADDR_CTRL[WORD_LSB+:PAGE_WORD_W]: rd_low = ctrl_image;
      ADDR_STATUS[WORD_LSB+:PAGE_WORD_W]: rd_low = status_image;
      ADDR_HDM_BASE_LO[WORD_LSB+:PAGE_WORD_W]: rd_low = hdm_lo_image;
      ADDR_HDM_BASE_HI[WORD_LSB+:PAGE_WORD_W]: rd_low = hdm_hi_image;
      ADDR_PORT_PART[WORD_LSB+:PAGE_WORD_W]: rd_low = port_part_image;
      ADDR_WALK_QUOTA[WORD_LSB+:PAGE_WORD_W]: rd_low = walk_quota_image;
      [WAY_MASK_FIRST : WAY_MASK_LAST]:
      rd_low = APB_DATA_W'(cfg_sh_r.way_mask[word[PART_IDX_W-1:0]]);
      ADDR_FLIP_CMD[WORD_LSB+:PAGE_WORD_W]: rd_low = flip_image;
      ADDR_RANGE_BASE_LO[WORD_LSB+:PAGE_WORD_W]: rd_low = range_lo_image;
      ADDR_RANGE_BASE_HI[WORD_LSB+:PAGE_WORD_W]: rd_low = range_hi_image;
      ADDR_RANGE_CMD[WORD_LSB+:PAGE_WORD_W]: rd_low = range_cmd_image;
      ADDR_ERR_STATUS[WORD_LSB+:PAGE_WORD_W]: rd_low = err_image;
      ADDR_ERR_ADDR_LO[WORD_LSB+:PAGE_WORD_W]: rd_low = err_lo_image;
      ADDR_ERR_ADDR_HI[WORD_LSB+:PAGE_WORD_W]: rd_low = err_hi_image;
      ADDR_IRQ_EN[WORD_LSB+:PAGE_WORD_W]: rd_low = irq_en_image;
      ADDR_IRQ_STATUS[WORD_LSB+:PAGE_WORD_W]: rd_low = irq_status_image;
      [ADDR_HIT_P0[WORD_LSB+:PAGE_WORD_W] : ADDR_HIT_P3[WORD_LSB+:PAGE_WORD_W]]:
      rd_low = hit_cnt[word[PORT_W-1:0]];
      [ADDR_MISS_P0[WORD_LSB+:PAGE_WORD_W] : ADDR_MISS_P3[WORD_LSB+:PAGE_WORD_W]]:
      rd_low = miss_cnt[word[PORT_W-1:0]];
      ADDR_SQUASH[WORD_LSB+:PAGE_WORD_W]: rd_low = squash_cnt;
      ADDR_RETRY[WORD_LSB+:PAGE_WORD_W]: rd_low = retry_cnt;
      default: rd_low = '0;
    endcase

    rd_data = '0;
    if (i_apb_paddr[WORD_LSB-1:0] == '0) begin
      if (page == '0) begin
        rd_data = rd_low;
      end else if ((i_apb_paddr >= ADDR_BIAS0) && (i_apb_paddr <= ADDR_BIAS15)) begin
        rd_data = bias_image;
      end
    end
  end

  // Write control and shadow registers
  always_comb begin
    logic [APB_DATA_W-1:0] word;
    word               = '0;
    cnt_en_nxt         = cnt_en_r;
    cnt_clear          = 1'b0;
    cfg_sh_nxt         = cfg_sh_r;
    flip_region_sh_nxt = flip_region_sh_r;
    flip_target_sh_nxt = flip_target_sh_r;
    flip_start_sh_nxt  = flip_start_sh_r;
    range_base_sh_nxt  = range_base_sh_r;
    range_log2_sh_nxt  = range_log2_sh_r;
    range_op_sh_nxt    = range_op_sh_r;
    range_start_sh_nxt = range_start_sh_r;
    bias_target_sh_nxt = bias_target_sh_r;
    irq_en_nxt         = irq_en_r;
    if (apb_wr) begin
      unique case (dec_r.sel)
        REG_CTRL: begin
          word       = merge(ctrl_image, i_apb_pwdata, wmask);
          cnt_en_nxt = word[CTRL_CNT_EN];
          cnt_clear  = i_apb_pwdata[CTRL_CNT_CLR] && wmask[CTRL_CNT_CLR];
        end
        REG_HDM_BASE_LO: begin
          word                              = merge(hdm_lo_image, i_apb_pwdata, wmask);
          cfg_sh_nxt.hdm_base[HDM_LO_W-1:0] = word[HDM_LO_LSB+:HDM_LO_W];
        end
        REG_HDM_BASE_HI: begin
          word                                    = merge(hdm_hi_image, i_apb_pwdata, wmask);
          cfg_sh_nxt.hdm_base[HDM_LO_W+:HDM_HI_W] = word[HDM_HI_W-1:0];
        end
        REG_PORT_PART: begin
          word = merge(port_part_image, i_apb_pwdata, wmask);
          for (int p = 0; p < NUM_PORTS; p++) begin
            cfg_sh_nxt.port_part[p] = word[PORT_PART_STRIDE*p+:PART_W];
          end
        end
        REG_WALK_QUOTA: begin
          word                  = merge(walk_quota_image, i_apb_pwdata, wmask);
          cfg_sh_nxt.walk_quota = word[QUOTA_W-1:0];
        end
        REG_WAY_MASK: begin
          word = merge(way_mask_wr_image, i_apb_pwdata, wmask);
          cfg_sh_nxt.way_mask[dec_r.index[PART_IDX_W-1:0]] = word[NUM_WAYS-1:0];
        end
        REG_FLIP_CMD: begin
          word               = merge(flip_image, i_apb_pwdata, wmask);
          flip_region_sh_nxt = word[FLIP_REGION_LSB+:REGION_W];
          flip_target_sh_nxt = word[FLIP_TARGET];
          flip_start_sh_nxt  = word[CMD_START];
        end
        REG_RANGE_BASE_LO: begin
          word                             = merge(range_lo_image, i_apb_pwdata, wmask);
          range_base_sh_nxt[LINE_LO_W-1:0] = word[LINE_OFFSET_W+:LINE_LO_W];
        end
        REG_RANGE_BASE_HI: begin
          word                                    = merge(range_hi_image, i_apb_pwdata, wmask);
          range_base_sh_nxt[LINE_LO_W+:LINE_HI_W] = word[LINE_HI_W-1:0];
        end
        REG_RANGE_CMD: begin
          word               = merge(range_cmd_image, i_apb_pwdata, wmask);
          range_log2_sh_nxt  = word[RANGE_LOG2_LSB+:LOG2_W];
          range_op_sh_nxt    = word[RANGE_OP_LSB+:RANGE_OP_W];
          range_start_sh_nxt = word[CMD_START];
        end
        REG_IRQ_EN: begin
          word       = merge(irq_en_image, i_apb_pwdata, wmask);
          irq_en_nxt = word[IRQ_W-1:0];
        end
        // Only bit 0 of each entry is stored: the shadow holds a target bias
        REG_BIAS: begin
          for (int i = 0; i < BIAS_PER_WORD; i++) begin
            if (wmask[2*i]) begin
              bias_target_sh_nxt[dec_r.index*BIAS_PER_WORD+i] = i_apb_pwdata[2*i];
            end
          end
        end
        default: begin
        end
      endcase
    end

    // Clear the START bit of a started operation, and give a flipped
    // region its target so that a later commit keeps it
    if (o_commit) begin
      flip_start_sh_nxt  = 1'b0;
      range_start_sh_nxt = 1'b0;
      if (flip_start_sh_r) begin
        bias_target_sh_nxt[flip_region_sh_r] = flip_target_sh_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_en_r         <= 1'b1;
      cfg_sh_r         <= CFG_RESET;
      flip_region_sh_r <= '0;
      flip_target_sh_r <= 1'b0;
      flip_start_sh_r  <= 1'b0;
      range_base_sh_r  <= '0;
      range_log2_sh_r  <= '0;
      range_op_sh_r    <= '0;
      range_start_sh_r <= 1'b0;
      bias_target_sh_r <= '0;
      irq_en_r         <= '0;
    end else begin
      cnt_en_r         <= cnt_en_nxt;
      cfg_sh_r         <= cfg_sh_nxt;
      flip_region_sh_r <= flip_region_sh_nxt;
      flip_target_sh_r <= flip_target_sh_nxt;
      flip_start_sh_r  <= flip_start_sh_nxt;
      range_base_sh_r  <= range_base_sh_nxt;
      range_log2_sh_r  <= range_log2_sh_nxt;
      range_op_sh_r    <= range_op_sh_nxt;
      range_start_sh_r <= range_start_sh_nxt;
      bias_target_sh_r <= bias_target_sh_nxt;
      irq_en_r         <= irq_en_nxt;
    end
  end

  // Shadow bias table
  always_comb begin
    for (int i = 0; i < REGIONS; i++) begin
      o_bias_shadow[i] = bias_target_sh_r[i] ? BIAS_DEVICE : BIAS_HOST;
    end
  end

  // Decide and apply the commit
  assign commit_write = apb_wr && (dec_r.sel == REG_COMMIT) && wmask[COMMIT_BIT] &&
      i_apb_pwdata[COMMIT_BIT];

  rdc_regs_commit u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit_write(commit_write),
      .i_cfg_shadow  (cfg_sh_r),
      .i_flip_region (flip_region_sh_r),
      .i_flip_target (flip_target_sh_r),
      .i_flip_start  (flip_start_sh_r),
      .i_range_base  (range_base_sh_r),
      .i_range_log2  (range_log2_sh_r),
      .i_range_op    (range_op_sh_r),
      .i_range_start (range_start_sh_r),
      .i_init_done   (i_init_done),
      .i_busy        (i_busy),
      .i_bias_live   (i_bias_live),
      .o_commit      (o_commit),
      .o_refused     (commit_refused),
      .o_op_start    (o_op_start),
      .o_op_cmd      (o_op_cmd),
      .o_cfg         (o_cfg)
  );

  // Collect errors
  always_comb begin
    err_set               = '0;
    err_set[ERR_PROTOCOL] = i_proto_err;
    err_set[ERR_REFUSED]  = commit_refused;
    err_set[ERR_DM_READ]  = i_dm_rd_err;
    err_set[ERR_DM_WRITE] = i_dm_wr_err;

    err_clr               = '0;
    if (apb_wr && (dec_r.sel == REG_ERR_STATUS)) begin
      err_clr = i_apb_pwdata[ERR_W-1:0] & wmask[ERR_W-1:0];
    end
    err_nxt = (err_r & ~err_clr) | err_set;

    // Keep the first device-memory error address until both flags are cleared
    dm_err_held = err_r[ERR_DM_READ] && !err_clr[ERR_DM_READ] ||
        err_r[ERR_DM_WRITE] && !err_clr[ERR_DM_WRITE];
    err_line_nxt = err_line_r;
    if (!dm_err_held) begin
      if (i_dm_rd_err) begin
        err_line_nxt = i_dm_rd_err_line;
      end else if (i_dm_wr_err) begin
        err_line_nxt = i_dm_wr_err_line;
      end
    end

    // Operation done: a set in the cycle of its W1C wins
    op_done_nxt = op_done_r;
    if (apb_wr && (dec_r.sel == REG_IRQ_STATUS) && wmask[IRQ_OP_DONE] &&
        i_apb_pwdata[IRQ_OP_DONE]) begin
      op_done_nxt = 1'b0;
    end
    if (i_op_done) begin
      op_done_nxt = 1'b1;
    end
    irq_src_nxt              = IRQ_W'(err_nxt);
    irq_src_nxt[IRQ_OP_DONE] = op_done_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r      <= '0;
      err_line_r <= '0;
      op_done_r  <= 1'b0;
      irq_r      <= 1'b0;
    end else begin
      err_r      <= err_nxt;
      err_line_r <= err_line_nxt;
      op_done_r  <= op_done_nxt;
      irq_r      <= |(irq_src_nxt & irq_en_nxt);
    end
  end

  assign o_irq = irq_r;

  // Count events
  rdc_regs_cnt #(
      .CNT_W(CNT_W)
  ) u_cnt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cnt_en    (cnt_en_r),
      .i_cnt_clear (cnt_clear),
      .i_bank_evt  (i_bank_evt),
      .i_squash_evt(i_squash_evt),
      .i_retry_evt (i_retry_evt),
      .o_hit_cnt   (hit_cnt),
      .o_miss_cnt  (miss_cnt),
      .o_squash_cnt(squash_cnt),
      .o_retry_cnt (retry_cnt)
  );

`ifndef SYNTHESIS
  // APB master protocol
  a_enable_needs_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !(i_apb_penable && o_apb_pready) |=>
      $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || ($stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))));

  // Slave responses
  a_error_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apb_pslverr |-> i_apb_psel && i_apb_penable);
  a_no_unmapped_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_wr && (dec_r.sel == REG_NONE) |-> o_apb_pslverr);

  // Interrupt follows enabled sources
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq == |({op_done_r, err_r} & irq_en_r));

  // No other write completes in the commit cycle
  a_no_write_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit || commit_refused |-> !apb_wr);
  a_start_clears_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_start |=> !flip_start_sh_r && !range_start_sh_r);
`endif

endmodule

// Rosella-DCOH shared types

package rdc_pkg;

  // Geometry
  localparam int NUM_PORTS = 4;
  localparam int NUM_BANKS = 4;
  localparam int NUM_WAYS = 16;
  localparam int NUM_SETS = 256;
  localparam int ADDR_W = 52;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int BANK_W = 2;
  localparam int SET_W = 8;
  localparam int WAY_W = 4;
  localparam int TAG_W = LINE_ADDR_W - BANK_W - SET_W;
  localparam int BANK_LINE_W = TAG_W + SET_W;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;

  // Port front end
  localparam int PORT_W = 2;
  localparam int SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int SPEC_IDS = 64;
  localparam int SPEC_ID_W = 6;
  localparam int RUSER_W = SPEC_ID_W + 1;
  localparam int PART_W = 3;
  localparam int NUM_PARTS = 8;
  localparam int AGE_W = 16;

  // Miss tracker and writeback buffer
  localparam int MSHRS = 32;
  localparam int MSHR_W = 5;
  localparam int MSHR_CNT_W = $clog2(MSHRS + 1);
  localparam int GMSHR_W = BANK_W + MSHR_W;
  localparam int MERGE_DEPTH = 4;
  localparam int SPEC_PER_PORT = 4;
  localparam int ATTEMPT_W = 2;
  localparam int WBBS = 4;
  localparam int WBB_W = 2;
  localparam int RETRY_BACKOFF = 16;
  localparam int DM_WRITE_TRIES = 4;

  // Host coherence port
  localparam int HOST_TAG_W = 8;
  localparam int SNP_ID_W = 8;
  localparam int SNOOPS = 8;
  localparam int SNOOP_W = 3;

  // Device memory port
  localparam int DM_ID_W = 7;

  // Ownership and registers
  localparam int REGIONS = 256;
  localparam int REGION_W = 8;
  localparam int HDM_BASE_W = ADDR_W - 29;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Tag SRAM row: 16 ways of 48 bits in three 256-bit macros
  localparam int TAG_ENTRY_W = 48;
  localparam int TAG_ROW_W = 768;

  // AXI4 encodings
  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;

  // Device line states
  typedef enum logic [1:0] {
    LINE_I = 2'd0,
    LINE_S = 2'd1,
    LINE_E = 2'd2,
    LINE_M = 2'd3
  } line_state_e;

  // Device request channel
  typedef enum logic [1:0] {
    REQ_RD_SHARED     = 2'd0,
    REQ_RD_OWN        = 2'd1,
    REQ_RD_OWN_NODATA = 2'd2
  } req_rd_e;

  typedef enum logic {
    REQ_DIRTY_EVICT = 1'b0,
    REQ_CLEAN_EVICT = 1'b1
  } req_ev_e;

  // Host response channel
  typedef enum logic [1:0] {
    GO_S     = 2'd0,
    GO_E     = 2'd1,
    GO_M     = 2'd2,
    GO_RETRY = 2'd3
  } go_kind_e;

  // Host snoops and device responses
  typedef enum logic [1:0] {
    SNP_INV  = 2'd0,
    SNP_DATA = 2'd1,
    SNP_CUR  = 2'd2
  } snp_op_e;

  typedef enum logic [1:0] {
    RSP_I     = 2'd0,
    RSP_S     = 2'd1,
    RSP_FWD_M = 2'd2
  } snp_rsp_e;

  // Region bias
  typedef enum logic [1:0] {
    BIAS_HOST      = 2'd0,
    BIAS_DEVICE    = 2'd1,
    BIAS_TO_HOST   = 2'd2,
    BIAS_TO_DEVICE = 2'd3
  } bias_e;

  // Address fields
  // Each extractor reads only its own bits of the line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] line_bank(input logic [LINE_ADDR_W-1:0] line);
    return line[BANK_W-1:0];
  endfunction

  function automatic logic [SET_W-1:0] line_set(input logic [LINE_ADDR_W-1:0] line);
    return line[BANK_W+:SET_W];
  endfunction

  function automatic logic [TAG_W-1:0] line_tag(input logic [LINE_ADDR_W-1:0] line);
    return line[BANK_W+SET_W+:TAG_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag entry as stored in the tag SRAM
  typedef struct packed {
    logic [TAG_ENTRY_W-TAG_W-4:0] pad;
    logic                         device;
    line_state_e                  state;
    logic [TAG_W-1:0]             tag;
  } tag_entry_t;

  // Line request from a port to a bank
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [SLOT_W-1:0]      slot;
    logic [LINE_ADDR_W-1:0] line;
    logic                   write;
    logic [PART_W-1:0]      part;
    logic                   mshr_grant;
  } bank_req_t;

  // Write data carried one cycle behind a granted write
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } wdata_t;

  // Wait conditions of a parked request
  typedef enum logic [2:0] {
    WAIT_NOW      = 3'd0,
    WAIT_MSHR_ANY = 3'd1,
    WAIT_MSHR     = 3'd2,
    WAIT_WBB_ANY  = 3'd3,
    WAIT_WBB      = 3'd4,
    WAIT_HOLD     = 3'd5,
    WAIT_LINE     = 3'd6
  } wait_e;

  // Line key of a parked request: the port folds the line into 16 bits, and a
  // bank names a line in its wake events by the same key. Lines that share a
  // key only cost a spurious wake-up.
  localparam int WAKE_KEY_W = 16;

  function automatic logic [WAKE_KEY_W-1:0] line_wake_key(input logic [LINE_ADDR_W-1:0] line);
    return line[WAKE_KEY_W-1:0] ^ line[2*WAKE_KEY_W-1:WAKE_KEY_W]
        ^ WAKE_KEY_W'(line[LINE_ADDR_W-1:2*WAKE_KEY_W]);
  endfunction

  // Acceptance stamp of an MSHR claimant. A slot is marked old once its stamp is
  // within AGE_FAR_MARGIN cycles of half the stamp range behind the count, and the
  // mark stays. Stamps without the mark are then less than half the range apart,
  // so their wrapped difference orders them exactly.
  localparam int AGE_FAR_MARGIN_W = 10;

  typedef struct packed {
    logic             old;
    logic [AGE_W-1:0] stamp;
  } claim_age_t;

  function automatic logic age_far(input logic [AGE_W-1:0] now, input logic [AGE_W-1:0] stamp);
    logic [AGE_W-1:0] behind;
    behind = now - stamp;
    return behind[AGE_W-1] || (&behind[AGE_W-2:AGE_FAR_MARGIN_W]);
  endfunction

  // Old claimants rank first; equal ranks are left to the position of the compare
  function automatic logic age_older(input claim_age_t age, input claim_age_t other);
    logic [AGE_W-1:0] ahead;
    ahead = other.stamp - age.stamp;
    return (age.old && !other.old) || (!age.old && !other.old && (ahead != '0) && !ahead[AGE_W-1]);
  endfunction

  // Of two claimant candidates, keep the first unless the second is valid and strictly older
  function automatic logic claim_second_wins(input logic first_valid, input claim_age_t first_age,
                                             input logic second_valid,
                                             input claim_age_t second_age);
    return second_valid && (!first_valid || age_older(second_age, first_age));
  endfunction

  // Result kinds returned to a port slot
  typedef enum logic [1:0] {
    RES_READ  = 2'd0,
    RES_WRITE = 2'd1,
    RES_PARK  = 2'd2
  } res_kind_e;

  // Pipeline result, fixed latency from dispatch, never back-pressured
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
    res_kind_e         kind;
    axi_resp_e         resp;
    wait_e             wait_kind;
    logic [MSHR_W-1:0] wait_key;
  } bank_res_t;

  // MSHR epoch: attempt count and GO seen
  typedef struct packed {
    logic [ATTEMPT_W-1:0] attempt;
    logic                 go;
  } epoch_t;

  // Delivery from a miss tracker slice to a port
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
    res_kind_e         kind;
    axi_resp_e         resp;
    logic              spec;
    logic [MSHR_W-1:0] mshr;
    epoch_t            epoch;
  } dlv_t;

  // Response written into a port slot, with the bank that sent it
  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [SLOT_W-1:0]  slot;
    res_kind_e          kind;
    axi_resp_e          resp;
    logic [RUSER_W-1:0] ruser;
    wait_e              wait_kind;
    logic [MSHR_W-1:0]  wait_key;
  } port_res_t;

  // Wake events of one bank, seen by every port
  typedef struct packed {
    logic             mshr_grant;
    logic [MSHRS-1:0] mshr;
    logic             wbb_any;
    logic [WBBS-1:0]  wbb;
    logic             hold;
    logic                  line;
    logic [WAKE_KEY_W-1:0] line_key;
  } wake_t;

  // Per-MSHR status seen by the tag pipeline lookup
  typedef struct packed {
    logic                 hit;
    logic [MSHR_W-1:0]    idx;
    logic                 write;
    logic                 upgrade;
    logic                 has_data;
    logic                 go;
    logic                 poisoned;
    logic                 full;
    logic [NUM_PORTS-1:0] spec_full;
    logic                 device;
    logic                 walk;
  } mshr_cam_t;

  // Tag pipeline command to the miss tracker slice
  typedef enum logic [1:0] {
    MCMD_ALLOC     = 2'd0,
    MCMD_MERGE     = 2'd1,
    MCMD_UNUPGRADE = 2'd2
  } mshr_op_e;

  typedef struct packed {
    mshr_op_e               op;
    logic [MSHR_W-1:0]      idx;
    logic [BANK_LINE_W-1:0] line;
    logic [WAY_W-1:0]       way;
    logic                   device;
    logic                   upgrade;
    req_rd_e                rd_op;
    logic [PORT_W-1:0]      port;
    logic [SLOT_W-1:0]      slot;
    logic                   write;
    logic [STRB_W-1:0]      strb;
    logic                   walk;
    logic                   to_device;
  } mshr_cmd_t;

  // Fill operation from a miss tracker slice into the tag pipeline
  typedef struct packed {
    logic [MSHR_W-1:0] idx;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [TAG_W-1:0]  tag;
    line_state_e       state;
    logic              device;
    logic              tag_only;
  } fill_t;

  // Victim handed to the writeback buffer
  typedef enum logic [1:0] {
    VICT_DIRTY_EVICT = 2'd0,
    VICT_CLEAN_EVICT = 2'd1,
    VICT_DM_WRITE    = 2'd2
  } vict_kind_e;

  typedef struct packed {
    logic [WBB_W-1:0]       idx;
    logic [BANK_LINE_W-1:0] line;
    vict_kind_e             kind;
    logic                   walk;
  } vict_t;

  // Writeback buffer lookup
  typedef struct packed {
    logic             hit;
    logic [WBB_W-1:0] idx;
    logic             presented;
    vict_kind_e       kind;
  } wbb_cam_t;

  // Snoop action applied by the bank pipeline
  typedef struct packed {
    logic [SNOOP_W-1:0]     tracker;
    logic [LINE_ADDR_W-1:0] line;
    snp_op_e                op;
  } snp_op_t;

  typedef struct packed {
    logic [SNOOP_W-1:0] tracker;
    logic               retry;
    snp_rsp_e           rsp;
  } snp_res_t;

  // Snoop check against the MSHRs, two cycles after acceptance
  typedef enum logic [2:0] {
    SCHK_LOOKUP     = 3'd0,
    SCHK_ANSWERED   = 3'd1,
    SCHK_WAIT_FILL  = 3'd2,
    SCHK_INV_TAGS   = 3'd3,
    SCHK_WAIT_EVICT = 3'd4
  } snp_chk_e;

  typedef struct packed {
    snp_chk_e          action;
    snp_rsp_e          rsp;
    logic [MSHR_W-1:0] idx;
  } snp_chk_t;

  // Device request messages
  typedef struct packed {
    req_rd_e                op;
    logic [LINE_ADDR_W-1:0] line;
    logic [HOST_TAG_W-1:0]  tag;
  } req_rd_t;

  typedef struct packed {
    req_ev_e                op;
    logic [LINE_ADDR_W-1:0] line;
  } req_ev_t;

  // Device-memory requests from one bank
  typedef struct packed {
    logic [MSHR_W-1:0]      idx;
    logic [LINE_ADDR_W-1:0] line;
  } dm_rd_t;

  typedef struct packed {
    logic [WBB_W-1:0]       idx;
    logic [LINE_ADDR_W-1:0] line;
  } dm_wr_t;

  // Live configuration from the register block
  typedef struct packed {
    logic [HDM_BASE_W-1:0]              hdm_base;
    logic [NUM_PORTS-1:0][PART_W-1:0]   port_part;
    logic [NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
    logic [2:0]                         walk_quota;
  } cfg_t;

  // Ownership operations
  typedef enum logic [2:0] {
    WALK_NONE      = 3'd0,
    WALK_TO_HOST   = 3'd1,
    WALK_TO_DEVICE = 3'd2,
    WALK_FLUSH     = 3'd3,
    WALK_INVAL     = 3'd4
  } walk_op_e;

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_SNAP  = 2'd1,
    PHASE_WALK  = 2'd2,
    PHASE_DRAIN = 2'd3
  } walk_phase_e;

  // Operation seen by the banks; a mask bit of 1 is compared against base
  typedef struct packed {
    walk_op_e               op;
    walk_phase_e            phase;
    logic                   snap;
    logic                   start;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] mask;
  } walk_ctl_t;

  // Operation started by a commit
  typedef struct packed {
    logic                   flip;
    logic [REGION_W-1:0]    region;
    logic                   target;
    logic [LINE_ADDR_W-1:0] base;
    logic [5:0]             log2;
    logic [1:0]             range_op;
  } op_cmd_t;

  // Walker resources per bank: WALK_QUOTA 0 is taken as 1, values above WALK_MAX as WALK_MAX
  localparam int WALK_MAX = 4;
  localparam int WALK_CNT_W = $clog2(WALK_MAX + 1);

  function automatic logic [WALK_CNT_W-1:0] walk_limit(input logic [2:0] quota);
    if (quota == '0) begin
      return WALK_CNT_W'(1);
    end else if (int'(quota) > WALK_MAX) begin
      return WALK_CNT_W'(WALK_MAX);
    end
    return WALK_CNT_W'(quota);
  endfunction

  // Line address inside an operation's range: equal to base where the mask bit is 1
  function automatic logic walk_match(input logic [LINE_ADDR_W-1:0] line,
                                      input logic [LINE_ADDR_W-1:0] base,
                                      input logic [LINE_ADDR_W-1:0] mask);
    return ((line ^ base) & mask) == '0;
  endfunction

  // Event counts per cycle for the counters
  typedef struct packed {
    logic [NUM_PORTS-1:0] hit;
    logic [NUM_PORTS-1:0] miss;
  } bank_evt_t;

endpackage

// Test plan cover points

`define RDC_COVER(NAME, PROP) \
  NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) PROP) hits[`"NAME`"]++;

`define RDC_COVER_RESET(NAME, PROP) \
  NAME : cover property (@(posedge i_clk) PROP) hits[`"NAME`"]++;

`define RDC_COVER_PORT(NAME, PROP) \
  NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) PROP) \
    hits[$sformatf("%s_p%0d", `"NAME`", port)]++;

module rdc_cover
  import rdc_pkg::NUM_PORTS;
  import rdc_pkg::ADDR_W;
  import rdc_pkg::LINE_ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::STRB_W;
  import rdc_pkg::SPEC_ID_W;
  import rdc_pkg::RUSER_W;
  import rdc_pkg::HOST_TAG_W;
  import rdc_pkg::SNP_ID_W;
  import rdc_pkg::DM_ID_W;
  import rdc_pkg::APB_ADDR_W;
  import rdc_tb_pkg::REQ_RD_SHARED;
  import rdc_tb_pkg::REQ_RD_OWN;
  import rdc_tb_pkg::REQ_RD_OWN_NO_DATA;
  import rdc_tb_pkg::EV_DIRTY;
  import rdc_tb_pkg::EV_CLEAN;
  import rdc_tb_pkg::GO_S;
  import rdc_tb_pkg::GO_E;
  import rdc_tb_pkg::GO_M;
  import rdc_tb_pkg::GO_RETRY;
  import rdc_tb_pkg::SNP_INV;
  import rdc_tb_pkg::SNP_DATA;
  import rdc_tb_pkg::SNP_CUR;
  import rdc_tb_pkg::RSP_I;
  import rdc_tb_pkg::RSP_S;
  import rdc_tb_pkg::RSP_FWD_M;
#(
    parameter int AXI_ID_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup ports
    input logic [NUM_PORTS-1:0]                i_axi_arvalid,
    input logic [NUM_PORTS-1:0]                i_axi_arready,
    input logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] i_axi_arid,
    input logic [NUM_PORTS-1:0][   ADDR_W-1:0] i_axi_araddr,
    input logic [NUM_PORTS-1:0][          7:0] i_axi_arlen,
    input logic [NUM_PORTS-1:0][          2:0] i_axi_arsize,
    input logic [NUM_PORTS-1:0][          1:0] i_axi_arburst,
    input logic [NUM_PORTS-1:0]                i_axi_rvalid,
    input logic [NUM_PORTS-1:0]                i_axi_rready,
    input logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] i_axi_rid,
    input logic [NUM_PORTS-1:0][          1:0] i_axi_rresp,
    input logic [NUM_PORTS-1:0]                i_axi_rlast,
    input logic [NUM_PORTS-1:0][  RUSER_W-1:0] i_axi_ruser,
    input logic [NUM_PORTS-1:0]                i_axi_awvalid,
    input logic [NUM_PORTS-1:0]                i_axi_awready,
    input logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] i_axi_awid,
    input logic [NUM_PORTS-1:0][   ADDR_W-1:0] i_axi_awaddr,
    input logic [NUM_PORTS-1:0][          7:0] i_axi_awlen,
    input logic [NUM_PORTS-1:0][          2:0] i_axi_awsize,
    input logic [NUM_PORTS-1:0][          1:0] i_axi_awburst,
    input logic [NUM_PORTS-1:0]                i_axi_wvalid,
    input logic [NUM_PORTS-1:0]                i_axi_wready,
    input logic [NUM_PORTS-1:0][   STRB_W-1:0] i_axi_wstrb,
    input logic [NUM_PORTS-1:0]                i_axi_bvalid,
    input logic [NUM_PORTS-1:0]                i_axi_bready,
    input logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] i_axi_bid,
    input logic [NUM_PORTS-1:0][          1:0] i_axi_bresp,
    input logic [NUM_PORTS-1:0]                i_spec_valid,
    input logic [NUM_PORTS-1:0]                i_spec_squash,
    input logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] i_spec_id,

    // Host coherence port
    input logic                   i_req_rd_valid,
    input logic                   i_req_rd_ready,
    input logic [            1:0] i_req_rd_opcode,
    input logic [LINE_ADDR_W-1:0] i_req_rd_addr,
    input logic [ HOST_TAG_W-1:0] i_req_rd_tag,
    input logic                   i_req_ev_valid,
    input logic                   i_req_ev_ready,
    input logic                   i_req_ev_opcode,
    input logic [LINE_ADDR_W-1:0] i_req_ev_addr,
    input logic                   i_rsp_go_valid,
    input logic [ HOST_TAG_W-1:0] i_rsp_go_tag,
    input logic [            1:0] i_rsp_go_kind,
    input logic                   i_rsp_data_valid,
    input logic [ HOST_TAG_W-1:0] i_rsp_data_tag,
    input logic                   i_rsp_ready,
    input logic                   i_snp_valid,
    input logic                   i_snp_ready,
    input logic [            1:0] i_snp_opcode,
    input logic [LINE_ADDR_W-1:0] i_snp_addr,
    input logic                   i_snprsp_valid,
    input logic                   i_snprsp_ready,
    input logic [            1:0] i_snprsp_opcode,

    // Device-memory port
    input logic               i_dm_arvalid,
    input logic               i_dm_arready,
    input logic [DM_ID_W-1:0] i_dm_arid,
    input logic [ ADDR_W-1:0] i_dm_araddr,
    input logic               i_dm_rvalid,
    input logic               i_dm_rready,
    input logic [DM_ID_W-1:0] i_dm_rid,
    input logic [        1:0] i_dm_rresp,
    input logic               i_dm_awvalid,
    input logic               i_dm_awready,
    input logic [DM_ID_W-1:0] i_dm_awid,
    input logic [ ADDR_W-1:0] i_dm_awaddr,
    input logic               i_dm_wvalid,
    input logic               i_dm_wready,
    input logic               i_dm_bvalid,
    input logic               i_dm_bready,
    input logic [DM_ID_W-1:0] i_dm_bid,
    input logic [        1:0] i_dm_bresp,

    // Registers and interrupt
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [          31:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    input logic                  i_apb_pready,
    input logic [          31:0] i_apb_prdata,
    input logic                  i_apb_pslverr,
    input logic                  i_irq
);

  localparam int TAGS = 2 ** HOST_TAG_W;
  localparam int AXI_IDS = 2 ** AXI_ID_W;
  localparam int SPEC_IDS = 2 ** SPEC_ID_W;
  localparam int DM_IDS = 2 ** DM_ID_W;
  localparam int SLOTS = 64;
  localparam int MERGE_LIMIT = 4;
  localparam int SPEC_PER_MISS = 4;
  localparam int SNOOPS = 8;
  localparam int RESET_WALK_CYCLES = 256;
  localparam int DATA_RUN = 16;
  localparam int SQUASH_WINDOW = 16;
  localparam int HELD_WINDOW = 64;
  localparam int COMMIT_WINDOW = 16;
  localparam int WAY_MASKS = 8;
  localparam int REGIONS = 256;
  localparam int WINDOW_W = ADDR_W - 29;
  localparam int REGION_KEY_W = LINE_ADDR_W - 15;

  // Register offsets
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_HDM_BASE_LO = 12'h010;
  localparam logic [11:0] REG_HDM_BASE_HI = 12'h014;
  localparam logic [11:0] REG_PORT_PART = 12'h018;
  localparam logic [11:0] REG_WAY_MASK0 = 12'h020;
  localparam logic [11:0] REG_FLIP_CMD = 12'h040;
  localparam logic [11:0] REG_RANGE_BASE_LO = 12'h044;
  localparam logic [11:0] REG_RANGE_BASE_HI = 12'h048;
  localparam logic [11:0] REG_RANGE_CMD = 12'h04C;
  localparam logic [11:0] REG_COMMIT = 12'h050;
  localparam logic [11:0] REG_ERR_STATUS = 12'h060;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h074;
  localparam logic [11:0] REG_SQUASH = 12'h0A0;
  localparam logic [11:0] REG_RETRY = 12'h0A4;
  localparam logic [11:0] REG_BIAS0 = 12'h100;
  localparam logic [11:0] REG_BIAS_LAST = 12'h13C;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [REGION_KEY_W-1:0] region_key_t;

  typedef enum logic [1:0] {
    RESEND_NONE,
    RESEND_POISON,
    RESEND_RETRY
  } resend_e;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_FLIP,
    OP_RANGE
  } op_e;

  // One read beat of a port, from its AR until its R handshake
  typedef struct {
    line_t line;
    bit supported;
    longint ar_cycle;
    bit after_data_before_go;
  } beat_t;

  // One write burst of a port, until its B
  typedef struct {
    line_t line;
    logic [7:0] len;
    logic [1:0] burst;
  } burst_t;

  // Latest host attempt on a line, kept until the next one
  typedef struct {
    int serial;
    int tag;
    bit go;
    longint go_cycle;
    bit has_first;
    int first_port;
    int first_spec;
    bit first_committed;
    longint first_commit_cycle;
  } line_attempt_t;

  // One snoop between its acceptance and its response
  typedef struct {
    logic [1:0] opcode;
    line_t line;
    bit during_walk;
    bit lane_blocked;
  } snoop_t;

  // Hit counts of the cover properties
  int unsigned hits[string];

  // Host attempts by tag
  bit att_open[TAGS];
  line_t att_line[TAGS];
  logic [1:0] att_opcode[TAGS];
  bit att_go[TAGS];
  logic [1:0] att_go_kind[TAGS];
  bit att_data[TAGS];
  bit att_poisoned[TAGS];
  int att_serial[TAGS];
  int att_requests[TAGS];
  logic [NUM_PORTS-1:0] att_ports[TAGS];
  bit att_was_retried[TAGS];
  resend_e resend_kind[TAGS];
  line_t resend_line[TAGS];
  int line_open_tag[line_t];
  line_attempt_t line_attempt[line_t];
  bit poisoned_grant[line_t];
  bit owned[line_t];
  int open_attempts;
  int next_serial;
  int data_run;
  logic [1:0] data_run_bank;
  bit go_now;
  line_t go_now_line;
  bit data_now;
  line_t data_now_line;

  // Lookup port requests
  beat_t read_q[NUM_PORTS][AXI_IDS][$];
  burst_t write_q[NUM_PORTS][AXI_IDS][$];
  int port_lines[NUM_PORTS];
  int line_reads[logic [LINE_ADDR_W+1:0]];
  int region_requests[region_key_t];
  bit r_in_burst[NUM_PORTS];
  logic [AXI_ID_W-1:0] r_last_id[NUM_PORTS];
  bit ar_first_cycle[NUM_PORTS];

  // Speculative deliveries by port and ID
  bit spec_open[NUM_PORTS][SPEC_IDS];
  line_t spec_line[NUM_PORTS][SPEC_IDS];
  int spec_serial[NUM_PORTS][SPEC_IDS];
  int spec_count[NUM_PORTS];
  int spec_of_serial[int];
  int spec_of_port_serial[longint];
  logic [NUM_PORTS-1:0] squash_ports[int];
  longint squash_cycle[int];

  // Snoops in flight, and lines whose request waited for a snoop response
  snoop_t snoop_q[$];
  longint snoop_held_line[line_t];

  // Lines whose evict was held on the lane, or whose device-memory write has just ended
  bit evict_waited;
  longint evict_held_line[line_t];
  longint dm_written_line[line_t];
  int bank_misses[4];

  // Device-memory transfers
  bit dm_read_open[DM_IDS];
  line_t dm_read_line[DM_IDS];
  int dm_reads;
  int dm_writes;
  line_t dm_write_line[DM_IDS];
  bit dm_write_failed[DM_IDS];
  bit dm_write_open[DM_IDS];

  // Registers as written, and their live copies
  logic [WINDOW_W-1:0] hdm_shadow;
  logic [WINDOW_W-1:0] hdm_live;
  logic [31:0] part_shadow;
  logic [31:0] part_live;
  logic [15:0] mask_shadow[WAY_MASKS];
  logic [15:0] mask_live[WAY_MASKS];
  logic [31:0] flip_cmd;
  logic [31:0] range_lo;
  logic [31:0] range_hi;
  logic [31:0] range_cmd;
  bit bias_shadow[REGIONS];
  bit bias_live[REGIONS];

  // Running operation
  op_e op_kind;
  bit op_busy_seen;
  bit op_to_device;
  region_key_t op_region;

  // Reset and cycle state
  bit rst_prev;
  longint cycle;
  longint since_reset;

  // Events of the coming clock edge
  typedef struct packed {
    logic data_before_go;
    logic go_before_data;
    logic go_data_same_cycle;
    logic host_data_bank_run;
    logic unexpected_go;
    logic unexpected_data;
    logic reads_open_128;
    logic snoops_in_flight_8;
    logic snpinv_rspi;
    logic snpinv_rspfwdm;
    logic snpdata_rspi;
    logic snpdata_rsps;
    logic snpdata_rspfwdm;
    logic snpcur_rspi;
    logic snpcur_rsps;
    logic snpcur_rspfwdm;
    logic spec_after_data_before_go;
    logic spec_ids_full;
    logic spec_per_miss_limit;
    logic squash_two_ports;
    logic merge_two_ports;
    logic merge_four;
    logic merge_over_limit;
    logic merged_first_committed;
    logic read_after_first_commit;
    logic merge_after_go_before_data;
    logic retry_after_spec;
    logic poison_after_spec;
    logic snpinv_same_cycle_go;
    logic snoop_same_cycle_go;
    logic snpinv_after_data;
    logic snpinv_same_cycle_data;
    logic snpinv_before_data;
    logic snpinv_upgrade;
    logic snoop_pending_keep;
    logic snoop_after_go_before_data;
    logic snoop_presented_request;
    logic request_after_snoop;
    logic read_after_held_evict;
    logic dm_read_after_write;
    logic bank_misses_full;
    logic poison_resend;
    logic poison_cleanevict;
    logic retry_resend;
    logic retry_twice;
    logic snoop_presented_dirty_evict;
    logic snoop_presented_clean_evict;
    logic snoop_behind_stalled_evict;
    logic two_snoops_same_line;
    logic flip_to_device;
    logic flip_to_host;
    logic flip_to_device_misses_outstanding;
    logic flip_to_host_misses_outstanding;
    logic flip_no_change;
    logic flip_port_requests_outstanding;
    logic flip_walk_rdownnodata;
    logic flip_region_traffic;
    logic flip_other_traffic;
    logic flip_dm_write;
    logic flip_evict_stalled;
    logic op_dm_write_error;
    logic way_mask_commit;
    logic way_mask_commit_fill_outstanding;
    logic way_mask_shrink_fill_outstanding;
    logic way_mask_one_way;
    logic part_commit_traffic;
    logic range_flush;
    logic range_invalidate;
    logic range_nothing;
    logic range_misses_outstanding;
    logic range_one_line;
    logic range_whole_space;
    logic range_dirty_evict;
    logic range_dm_write;
    logic commit;
    logic commit_refused_busy;
    logic commit_refused_walk;
    logic commit_refused_zero_mask;
    logic commit_refused_both_start;
    logic commit_refused_hdm;
    logic err_protocol;
    logic err_refused;
    logic err_dm_read;
    logic err_dm_write;
    logic counter_clear;
    logic counter_read_nonzero;
    logic apb_partial_strobe;
    logic slots_full;
    logic burst_incr_long;
    logic burst_wrap;
    logic burst_4k_cross;
    logic burst_unsupported;
    logic r_interleave;
    logic rresp_slverr;
    logic bresp_slverr;
    logic dm_write_retry;
    logic reset_port_traffic;
    logic reset_host_traffic;
    logic reset_snoops;
    logic reset_dm_traffic;
    logic reset_operation;
    logic reset_during_walk;
    logic ar_first_cycle_accepted;
    logic snoop_walk_rspi;
  } events_t;

  events_t ev;

  // Address helpers
  function automatic line_t line_of(logic [ADDR_W-1:0] address);
    return address[ADDR_W-1:6];
  endfunction

  function automatic region_key_t region_of(line_t line);
    return line[LINE_ADDR_W-1:15];
  endfunction

  function automatic logic [1:0] bank_of(line_t line);
    return line[1:0];
  endfunction

  // Line of one beat of a burst, for INCR and WRAP of whole lines
  function automatic line_t beat_line(line_t first, logic [7:0] len, logic [1:0] burst, int beat);
    line_t wrap_mask;
    if (burst == 2'd2) begin
      wrap_mask = line_t'(len);
      return (first & ~wrap_mask) | ((first + line_t'(beat)) & wrap_mask);
    end
    return first + line_t'(beat);
  endfunction

  function automatic bit burst_supported(logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    if (size != 3'd6) return 1'b0;
    if (burst == 2'd1) return 1'b1;
    return burst == 2'd2 && (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
  endfunction

  // Region key of a bias table entry in the live window
  function automatic region_key_t window_region(int region);
    return {hdm_live, 8'(region)};
  endfunction

  // Lines of a range operation
  function automatic bit in_range(line_t line);
    int log2_lines;
    line_t mask;
    log2_lines = int'(range_cmd[5:0]);
    if (log2_lines < 6) log2_lines = 6;
    if (log2_lines > 52) log2_lines = 52;
    log2_lines -= 6;
    mask = log2_lines >= LINE_ADDR_W ? '0 : ~((line_t'(1) << log2_lines) - 1);
    return ((line ^ {range_hi[19:0], range_lo[31:6]}) & mask) == '0;
  endfunction

  // Misses open to a region, on the host port or the device-memory port
  function automatic bit misses_to_region(region_key_t region);
    for (int tag = 0; tag < TAGS; tag++) begin
      if (att_open[tag] && region_of(att_line[tag]) == region) return 1'b1;
    end
    for (int id = 0; id < DM_IDS; id++) begin
      if (dm_read_open[id] && region_of(dm_read_line[id]) == region) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit misses_to_range();
    for (int tag = 0; tag < TAGS; tag++) begin
      if (att_open[tag] && in_range(att_line[tag])) return 1'b1;
    end
    for (int id = 0; id < DM_IDS; id++) begin
      if (dm_read_open[id] && in_range(dm_read_line[id])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_port_lines();
    for (int port = 0; port < NUM_PORTS; port++) if (port_lines[port] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit region_busy_live();
    for (int region = 0; region < REGIONS; region++) if (bias_live[region]) return 1'b1;
    return op_kind == OP_FLIP;
  endfunction

  function automatic logic [31:0] apply_strobe(logic [31:0] old_value, logic [31:0] value,
                                               logic [3:0] strobe);
    logic [31:0] result;
    result = old_value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strobe[byte_index]) result[8*byte_index+:8] = value[8*byte_index+:8];
    end
    return result;
  endfunction

  // Count lookup requests by line and by region
  function automatic void count_read_line(int port, line_t line, int step);
    logic [LINE_ADDR_W+1:0] key;
    key = {2'(port), line};
    if (!line_reads.exists(key)) line_reads[key] = 0;
    line_reads[key] += step;
    if (line_reads[key] <= 0) line_reads.delete(key);
  endfunction

  function automatic void count_region(line_t line, int step);
    region_key_t key;
    key = region_of(line);
    if (!region_requests.exists(key)) region_requests[key] = 0;
    region_requests[key] += step;
    if (region_requests[key] <= 0) region_requests.delete(key);
  endfunction

  function automatic int reads_of_line(line_t line, output logic [NUM_PORTS-1:0] ports);
    int total;
    total = 0;
    ports = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [LINE_ADDR_W+1:0] key;
      key = {2'(port), line};
      if (line_reads.exists(key)) begin
        total += line_reads[key];
        ports[port] = 1'b1;
      end
    end
    return total;
  endfunction

  function automatic void count_spec(int port, int serial, int step);
    longint key;
    key = longint'(serial) * NUM_PORTS + longint'(port);
    if (!spec_of_serial.exists(serial)) spec_of_serial[serial] = 0;
    spec_of_serial[serial] += step;
    if (spec_of_serial[serial] <= 0) spec_of_serial.delete(serial);
    if (!spec_of_port_serial.exists(key)) spec_of_port_serial[key] = 0;
    spec_of_port_serial[key] += step;
    if (spec_of_port_serial[key] >= SPEC_PER_MISS) ev.spec_per_miss_limit = 1'b1;
    if (spec_of_port_serial[key] <= 0) spec_of_port_serial.delete(key);
  endfunction

  // Forget everything in flight, as a reset does
  function automatic void clear_state();
    for (int tag = 0; tag < TAGS; tag++) begin
      att_open[tag] = 1'b0;
      att_go[tag] = 1'b0;
      att_data[tag] = 1'b0;
      att_poisoned[tag] = 1'b0;
      att_serial[tag] = -1;
      att_requests[tag] = 0;
      att_ports[tag] = '0;
      att_was_retried[tag] = 1'b0;
      resend_kind[tag] = RESEND_NONE;
    end
    line_open_tag.delete();
    line_attempt.delete();
    poisoned_grant.delete();
    owned.delete();
    open_attempts = 0;
    data_run = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int id = 0; id < AXI_IDS; id++) begin
        read_q[port][id].delete();
        write_q[port][id].delete();
      end
      for (int id = 0; id < SPEC_IDS; id++) spec_open[port][id] = 1'b0;
      port_lines[port] = 0;
      spec_count[port] = 0;
      r_in_burst[port] = 1'b0;
    end
    line_reads.delete();
    region_requests.delete();
    spec_of_serial.delete();
    spec_of_port_serial.delete();
    squash_ports.delete();
    squash_cycle.delete();
    snoop_q.delete();
    snoop_held_line.delete();
    evict_waited = 1'b0;
    evict_held_line.delete();
    dm_written_line.delete();
    for (int bank = 0; bank < 4; bank++) bank_misses[bank] = 0;
    for (int id = 0; id < DM_IDS; id++) begin
      dm_read_open[id] = 1'b0;
      dm_write_failed[id] = 1'b0;
      dm_write_open[id] = 1'b0;
    end
    dm_reads = 0;
    dm_writes = 0;
    hdm_shadow = '0;
    hdm_live = '0;
    part_shadow = '0;
    part_live = '0;
    for (int part = 0; part < WAY_MASKS; part++) begin
      mask_shadow[part] = 16'hffff;
      mask_live[part]   = 16'hffff;
    end
    flip_cmd  = '0;
    range_lo  = '0;
    range_hi  = '0;
    range_cmd = '0;
    for (int region = 0; region < REGIONS; region++) begin
      bias_shadow[region] = 1'b0;
      bias_live[region]   = 1'b0;
    end
    op_kind = OP_NONE;
  endfunction

  // End a host attempt and note what must follow it
  function automatic void end_attempt(int tag);
    att_open[tag] = 1'b0;
    open_attempts--;
    bank_misses[tag[6:5]]--;
    if (line_open_tag.exists(att_line[tag]) && line_open_tag[att_line[tag]] == tag) begin
      line_open_tag.delete(att_line[tag]);
    end
    resend_kind[tag] = RESEND_NONE;
    resend_line[tag] = att_line[tag];
    if (att_go_kind[tag] == GO_RETRY) begin
      resend_kind[tag] = RESEND_RETRY;
    end else if (att_poisoned[tag]) begin
      resend_kind[tag] = RESEND_POISON;
      if (att_go_kind[tag] != GO_S) poisoned_grant[att_line[tag]] = 1'b1;
    end else if (att_go_kind[tag] == GO_E || att_go_kind[tag] == GO_M) begin
      owned[att_line[tag]] = 1'b1;
    end
  endfunction

  function automatic void try_end_attempt(int tag);
    if (att_open[tag] && att_go[tag] && (att_data[tag] || att_opcode[tag] == REQ_RD_OWN_NO_DATA)) begin
      end_attempt(tag);
    end
  endfunction

  // Host GO and data; the data of a GO-Retry comes no later than the GO-Retry
  function automatic void host_responses();
    int go_tag;
    int data_tag;
    bit go_ok;
    bit data_ok;
    go_tag = int'(i_rsp_go_tag);
    data_tag = int'(i_rsp_data_tag);
    go_now = 1'b0;
    data_now = 1'b0;
    go_ok = i_rsp_go_valid && i_rsp_ready && att_open[go_tag] && !att_go[go_tag];
    data_ok = i_rsp_data_valid && i_rsp_ready && att_open[data_tag] && !att_data[data_tag] &&
        att_opcode[data_tag] != REQ_RD_OWN_NO_DATA;
    if (i_rsp_go_valid && i_rsp_ready && !go_ok) ev.unexpected_go = 1'b1;
    if (i_rsp_data_valid && i_rsp_ready && !data_ok) ev.unexpected_data = 1'b1;

    // Data
    if (data_ok) begin
      if (!att_go[data_tag] && !(go_ok && go_tag == data_tag)) ev.data_before_go = 1'b1;
      att_data[data_tag] = 1'b1;
      data_now = 1'b1;
      data_now_line = att_line[data_tag];
    end

    // GO
    if (go_ok) begin
      if (data_ok && data_tag == go_tag) ev.go_data_same_cycle = 1'b1;
      else if (!att_data[go_tag] && att_opcode[go_tag] != REQ_RD_OWN_NO_DATA)
        ev.go_before_data = 1'b1;
      att_go[go_tag] = 1'b1;
      att_go_kind[go_tag] = i_rsp_go_kind;
      go_now = 1'b1;
      go_now_line = att_line[go_tag];
      if (line_attempt.exists(
              att_line[go_tag]
          ) && line_attempt[att_line[go_tag]].serial == att_serial[go_tag]) begin
        line_attempt[att_line[go_tag]].go = 1'b1;
        line_attempt[att_line[go_tag]].go_cycle = cycle;
      end
      if (i_rsp_go_kind == GO_RETRY) begin
        if (spec_of_serial.exists(att_serial[go_tag])) ev.retry_after_spec = 1'b1;
        if (att_was_retried[go_tag]) ev.retry_twice = 1'b1;
        end_attempt(go_tag);
      end else begin
        try_end_attempt(go_tag);
      end
    end
    if (data_ok) try_end_attempt(data_tag);

    // Runs of data for one bank
    if (i_rsp_data_valid && i_rsp_ready) begin
      if (data_run > 0 && data_run_bank == i_rsp_data_tag[6:5]) data_run++;
      else data_run = 1;
      data_run_bank = i_rsp_data_tag[6:5];
      if (data_run == DATA_RUN) ev.host_data_bank_run = 1'b1;
    end else begin
      data_run = 0;
    end
  endfunction

  // Snoop acceptance, after the GO of the same cycle
  function automatic void snoop_accept();
    line_t  line;
    snoop_t entry;
    if (!(i_snp_valid && i_snp_ready)) return;
    line = i_snp_addr;
    foreach (snoop_q[index]) if (snoop_q[index].line == line) ev.two_snoops_same_line = 1'b1;
    entry.opcode = i_snp_opcode;
    entry.line = line;
    entry.during_walk = since_reset < longint'(RESET_WALK_CYCLES);
    entry.lane_blocked = (i_req_rd_valid && !i_req_rd_ready && i_req_rd_addr != line) ||
        (i_req_ev_valid && !i_req_ev_ready && i_req_ev_addr != line);
    snoop_q.push_back(entry);
    if (snoop_q.size() >= SNOOPS) ev.snoops_in_flight_8 = 1'b1;

    // Outstanding read-type request of the line
    if (i_req_rd_valid && !i_req_rd_ready && i_req_rd_addr == line) begin
      ev.snoop_presented_request = 1'b1;
    end
    if (go_now && go_now_line == line) begin
      ev.snoop_same_cycle_go = 1'b1;
      if (i_snp_opcode == SNP_INV) ev.snpinv_same_cycle_go = 1'b1;
    end else if (line_open_tag.exists(line)) begin
      int tag;
      tag = line_open_tag[line];
      if (att_go[tag] && !att_data[tag] && att_opcode[tag] != REQ_RD_OWN_NO_DATA) begin
        ev.snoop_after_go_before_data = 1'b1;
      end else if (!att_go[tag]) begin
        if (i_snp_opcode == SNP_INV) begin
          if (data_now && data_now_line == line) ev.snpinv_same_cycle_data = 1'b1;
          else if (att_data[tag]) ev.snpinv_after_data = 1'b1;
          else ev.snpinv_before_data = 1'b1;
          if (att_opcode[tag] != REQ_RD_SHARED) ev.snpinv_upgrade = 1'b1;
          if (spec_of_serial.exists(att_serial[tag])) ev.poison_after_spec = 1'b1;
          att_poisoned[tag] = 1'b1;
        end else begin
          ev.snoop_pending_keep = 1'b1;
        end
      end
    end

    // Evicts of the line and of its bank
    if (i_req_ev_valid && !i_req_ev_ready) begin
      if (i_req_ev_addr == line) begin
        if (i_req_ev_opcode == EV_DIRTY) ev.snoop_presented_dirty_evict = 1'b1;
        else ev.snoop_presented_clean_evict = 1'b1;
      end else if (owned.exists(line) && bank_of(i_req_ev_addr) == bank_of(line)) begin
        ev.snoop_behind_stalled_evict = 1'b1;
      end
    end
    if (i_snp_opcode != SNP_CUR) owned.delete(line);
  endfunction

  function automatic void snoop_response();
    snoop_t entry;
    if (!(i_snprsp_valid && i_snprsp_ready) || snoop_q.size() == 0) return;
    entry = snoop_q.pop_front();
    case (entry.opcode)
      SNP_INV: begin
        if (i_snprsp_opcode == RSP_I) ev.snpinv_rspi = 1'b1;
        if (i_snprsp_opcode == RSP_FWD_M) ev.snpinv_rspfwdm = 1'b1;
      end
      SNP_DATA: begin
        if (i_snprsp_opcode == RSP_I) ev.snpdata_rspi = 1'b1;
        if (i_snprsp_opcode == RSP_S) ev.snpdata_rsps = 1'b1;
        if (i_snprsp_opcode == RSP_FWD_M) ev.snpdata_rspfwdm = 1'b1;
      end
      default: begin
        if (i_snprsp_opcode == RSP_I) ev.snpcur_rspi = 1'b1;
        if (i_snprsp_opcode == RSP_S) ev.snpcur_rsps = 1'b1;
        if (i_snprsp_opcode == RSP_FWD_M) ev.snpcur_rspfwdm = 1'b1;
      end
    endcase
    if (entry.during_walk && i_snprsp_opcode == RSP_I) ev.snoop_walk_rspi = 1'b1;
    if (entry.lane_blocked) snoop_held_line[entry.line] = cycle;
  endfunction

  // Device requests on the read and evict lanes
  function automatic void device_requests();
    if (i_req_rd_valid && snoop_held_line.exists(i_req_rd_addr)) begin
      if (cycle - snoop_held_line[i_req_rd_addr] <= longint'(HELD_WINDOW)) begin
        ev.request_after_snoop = 1'b1;
      end
      snoop_held_line.delete(i_req_rd_addr);
    end
    if (i_req_ev_valid && snoop_held_line.exists(i_req_ev_addr)) begin
      if (cycle - snoop_held_line[i_req_ev_addr] <= longint'(HELD_WINDOW)) begin
        ev.request_after_snoop = 1'b1;
      end
      snoop_held_line.delete(i_req_ev_addr);
    end
    if (i_req_rd_valid && i_req_rd_ready) begin
      int tag;
      int total;
      logic [NUM_PORTS-1:0] ports;
      line_t line;
      tag  = int'(i_req_rd_tag);
      line = i_req_rd_addr;
      if (resend_kind[tag] != RESEND_NONE && resend_line[tag] == line) begin
        if (resend_kind[tag] == RESEND_POISON) ev.poison_resend = 1'b1;
        else ev.retry_resend = 1'b1;
      end
      if (op_kind == OP_FLIP && op_to_device && i_req_rd_opcode == REQ_RD_OWN_NO_DATA && region_of(
              line
          ) == op_region) begin
        ev.flip_walk_rdownnodata = 1'b1;
      end
      if (!att_open[tag]) begin
        open_attempts++;
        bank_misses[tag[6:5]]++;
        if (bank_misses[tag[6:5]] >= 32) ev.bank_misses_full = 1'b1;
      end
      att_was_retried[tag] = resend_kind[tag] == RESEND_RETRY && resend_line[tag] == line;
      resend_kind[tag] = RESEND_NONE;
      att_open[tag] = 1'b1;
      att_line[tag] = line;
      att_opcode[tag] = i_req_rd_opcode;
      att_go[tag] = 1'b0;
      att_data[tag] = 1'b0;
      att_poisoned[tag] = 1'b0;
      att_serial[tag] = next_serial;
      next_serial++;
      total = reads_of_line(line, ports);
      att_requests[tag] = total;
      att_ports[tag] = ports;
      if ($countones(ports) >= 2) ev.merge_two_ports = 1'b1;
      if (total >= MERGE_LIMIT) ev.merge_four = 1'b1;
      if (total > MERGE_LIMIT) ev.merge_over_limit = 1'b1;
      line_open_tag[line] = tag;
      line_attempt[line] = '{
          serial: att_serial[tag],
          tag: tag,
          go: 1'b0,
          go_cycle: -1,
          has_first: 1'b0,
          first_port: -1,
          first_spec: -1,
          first_committed: 1'b0,
          first_commit_cycle: -1
      };
      if (open_attempts >= 128) ev.reads_open_128 = 1'b1;
    end
    if (i_req_rd_valid && evict_held_line.exists(i_req_rd_addr)) begin
      if (cycle - evict_held_line[i_req_rd_addr] <= longint'(HELD_WINDOW)) begin
        ev.read_after_held_evict = 1'b1;
      end
      evict_held_line.delete(i_req_rd_addr);
    end
    if (i_req_ev_valid && i_req_ev_ready) begin
      line_t line;
      line = i_req_ev_addr;
      if (evict_waited) evict_held_line[line] = cycle;
      if (i_req_ev_opcode == EV_CLEAN && poisoned_grant.exists(line)) begin
        ev.poison_cleanevict = 1'b1;
      end
      poisoned_grant.delete(line);
      owned.delete(line);
      if (op_kind == OP_RANGE && i_req_ev_opcode == EV_DIRTY) ev.range_dirty_evict = 1'b1;
    end
    if (i_req_ev_valid && !i_req_ev_ready && op_kind == OP_FLIP) ev.flip_evict_stalled = 1'b1;
    evict_waited = i_req_ev_valid && !i_req_ev_ready;
  endfunction

  // Device-memory transfers
  function automatic void device_memory();
    if (i_dm_arvalid && i_dm_arready) begin
      if (dm_written_line.exists(line_of(i_dm_araddr))) begin
        if (cycle - dm_written_line[line_of(i_dm_araddr)] <= longint'(HELD_WINDOW)) begin
          ev.dm_read_after_write = 1'b1;
        end
        dm_written_line.delete(line_of(i_dm_araddr));
      end
      if (!dm_read_open[int'(i_dm_arid)]) begin
        dm_reads++;
        bank_misses[i_dm_arid[6:5]]++;
        if (bank_misses[i_dm_arid[6:5]] >= 32) ev.bank_misses_full = 1'b1;
      end
      dm_read_open[int'(i_dm_arid)] = 1'b1;
      dm_read_line[int'(i_dm_arid)] = line_of(i_dm_araddr);
    end
    if (i_dm_rvalid && i_dm_rready) begin
      if (dm_read_open[int'(i_dm_rid)]) begin
        dm_reads--;
        bank_misses[i_dm_rid[6:5]]--;
      end
      dm_read_open[int'(i_dm_rid)] = 1'b0;
    end
    if (i_dm_awvalid && i_dm_awready) begin
      int id;
      id = int'(i_dm_awid);
      if (dm_write_failed[id] && dm_write_line[id] == line_of(i_dm_awaddr)) begin
        ev.dm_write_retry = 1'b1;
      end
      dm_write_failed[id] = 1'b0;
      dm_write_open[id]   = 1'b1;
      dm_write_line[id]   = line_of(i_dm_awaddr);
      dm_writes++;
      if (op_kind == OP_FLIP && !op_to_device) ev.flip_dm_write = 1'b1;
      if (op_kind == OP_RANGE) ev.range_dm_write = 1'b1;
    end
    if (i_dm_bvalid && i_dm_bready) begin
      if (dm_writes > 0) dm_writes--;
      if (!i_dm_bresp[1] && dm_write_open[int'(i_dm_bid)]) begin
        dm_written_line[dm_write_line[int'(i_dm_bid)]] = cycle;
      end
      dm_write_open[int'(i_dm_bid)] = 1'b0;
      if (i_dm_bresp[1]) begin
        dm_write_failed[int'(i_dm_bid)] = 1'b1;
        if (op_kind != OP_NONE) ev.op_dm_write_error = 1'b1;
      end
    end
  endfunction

  // Commit and squash events, ahead of the R beats of the same cycle
  function automatic void spec_events();
    for (int port = 0; port < NUM_PORTS; port++) begin
      int id;
      int serial;
      if (!i_spec_valid[port]) continue;
      id = int'(i_spec_id[port]);
      if (!spec_open[port][id]) continue;
      spec_open[port][id] = 1'b0;
      spec_count[port]--;
      serial = spec_serial[port][id];
      if (serial >= 0) count_spec(port, serial, -1);
      if (i_spec_squash[port] && serial >= 0) begin
        if (!squash_ports.exists(
                serial
            ) || cycle - squash_cycle[serial] > longint'(SQUASH_WINDOW)) begin
          squash_ports[serial] = '0;
          squash_cycle[serial] = cycle;
        end
        if ((squash_ports[serial] & ~(NUM_PORTS'(1) << port)) != '0) ev.squash_two_ports = 1'b1;
        squash_ports[serial][port] = 1'b1;
      end
      if (!i_spec_squash[port] && line_attempt.exists(spec_line[port][id])) begin
        if (line_attempt[spec_line[port][id]].serial == serial &&
            line_attempt[spec_line[port][id]].first_port == port &&
            line_attempt[spec_line[port][id]].first_spec == id) begin
          line_attempt[spec_line[port][id]].first_committed = 1'b1;
          line_attempt[spec_line[port][id]].first_commit_cycle = cycle;
        end
      end
    end
  endfunction

  // AR, R, AW, W and B of the lookup ports
  function automatic void lookup_ports();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_axi_arvalid[port] && i_axi_arready[port]) begin
        line_t first;
        bit supported;
        int id;
        id = int'(i_axi_arid[port]);
        first = line_of(i_axi_araddr[port]);
        supported = burst_supported(i_axi_arlen[port], i_axi_arsize[port], i_axi_arburst[port]);
        if (!supported) ev.burst_unsupported = 1'b1;
        if (supported && i_axi_arburst[port] == 2'd2) ev.burst_wrap = 1'b1;
        if (supported && i_axi_arburst[port] == 2'd1 && i_axi_arlen[port] != 0) begin
          ev.burst_incr_long = 1'b1;
          if (int'(first[5:0]) + int'(i_axi_arlen[port]) > 63) ev.burst_4k_cross = 1'b1;
        end
        if (ar_first_cycle[port]) ev.ar_first_cycle_accepted = 1'b1;
        ar_first_cycle[port] = 1'b0;
        for (int beat = 0; beat <= int'(i_axi_arlen[port]); beat++) begin
          beat_t entry;
          entry.line = supported ? beat_line(first, i_axi_arlen[port], i_axi_arburst[port], beat) :
              first;
          entry.supported = supported;
          entry.ar_cycle = cycle;
          entry.after_data_before_go = 1'b0;
          if (supported && line_attempt.exists(entry.line)) begin
            if (line_attempt[entry.line].first_committed &&
                line_attempt[entry.line].first_port != port &&
                cycle - line_attempt[entry.line].first_commit_cycle <= longint'(COMMIT_WINDOW)) begin
              ev.read_after_first_commit = 1'b1;
            end
          end
          if (supported && line_open_tag.exists(entry.line)) begin
            int tag;
            tag = line_open_tag[entry.line];
            if (att_go[tag] && !att_data[tag] && att_opcode[tag] != REQ_RD_OWN_NO_DATA) begin
              ev.merge_after_go_before_data = 1'b1;
            end
            if (!att_go[tag]) begin
              entry.after_data_before_go = att_data[tag];
              if ((att_ports[tag] & ~(NUM_PORTS'(1) << port)) != '0) ev.merge_two_ports = 1'b1;
              att_ports[tag][port] = 1'b1;
              att_requests[tag]++;
              if (att_requests[tag] == MERGE_LIMIT) ev.merge_four = 1'b1;
              if (att_requests[tag] > MERGE_LIMIT) ev.merge_over_limit = 1'b1;
            end
          end
          read_q[port][id].push_back(entry);
          port_lines[port]++;
          if (supported) count_read_line(port, entry.line, 1);
          count_region(entry.line, 1);
          if (op_kind == OP_FLIP && region_of(entry.line) == op_region) begin
            ev.flip_region_traffic = 1'b1;
          end
        end
      end
      if (i_axi_rvalid[port] && i_axi_rready[port]) begin
        int id;
        beat_t entry;
        id = int'(i_axi_rid[port]);
        if (r_in_burst[port] && i_axi_rid[port] != r_last_id[port]) ev.r_interleave = 1'b1;
        if (i_axi_rresp[port][1]) ev.rresp_slverr = 1'b1;
        r_in_burst[port] = !i_axi_rlast[port];
        r_last_id[port]  = i_axi_rid[port];
        if (read_q[port][id].size() > 0) begin
          entry = read_q[port][id].pop_front();
          port_lines[port]--;
          if (entry.supported) count_read_line(port, entry.line, -1);
          count_region(entry.line, -1);
          if (op_kind == OP_FLIP && region_of(entry.line) != op_region) begin
            ev.flip_other_traffic = 1'b1;
          end

          // First requester of the line's attempt already committed
          if (entry.supported && line_attempt.exists(entry.line)) begin
            if (line_attempt[entry.line].first_committed &&
                line_attempt[entry.line].first_port != port &&
                entry.ar_cycle < line_attempt[entry.line].go_cycle) begin
              ev.merged_first_committed = 1'b1;
            end
          end

          // Speculative delivery
          if (i_axi_ruser[port][RUSER_W-1]) begin
            int spec;
            int serial;
            spec   = int'(i_axi_ruser[port][SPEC_ID_W-1:0]);
            serial = -1;
            if (line_attempt.exists(entry.line)) begin
              serial = line_attempt[entry.line].serial;
              if (!line_attempt[entry.line].has_first) begin
                line_attempt[entry.line].has_first  = 1'b1;
                line_attempt[entry.line].first_port = port;
                line_attempt[entry.line].first_spec = spec;
              end
            end
            if (entry.after_data_before_go) ev.spec_after_data_before_go = 1'b1;
            if (!spec_open[port][spec]) spec_count[port]++;
            spec_open[port][spec]   = 1'b1;
            spec_line[port][spec]   = entry.line;
            spec_serial[port][spec] = serial;
            if (serial >= 0) count_spec(port, serial, 1);
            if (spec_count[port] >= SPEC_IDS) ev.spec_ids_full = 1'b1;
          end
        end
      end
      if (i_axi_awvalid[port] && i_axi_awready[port]) begin
        burst_t entry;
        entry.line  = line_of(i_axi_awaddr[port]);
        entry.len   = i_axi_awlen[port];
        entry.burst = i_axi_awburst[port];
        if (!burst_supported(i_axi_awlen[port], i_axi_awsize[port], i_axi_awburst[port])) begin
          ev.burst_unsupported = 1'b1;
          entry.burst = 2'd0;
        end
        if (ar_first_cycle[port]) ev.ar_first_cycle_accepted = 1'b1;
        ar_first_cycle[port] = 1'b0;
        write_q[port][int'(i_axi_awid[port])].push_back(entry);
        for (int beat = 0; beat <= int'(entry.len); beat++) begin
          line_t line;
          line = entry.burst == 2'd0 ? entry.line :
              beat_line(entry.line, entry.len, entry.burst, beat);
          port_lines[port]++;
          count_region(line, 1);
          if (op_kind == OP_FLIP && region_of(line) == op_region) ev.flip_region_traffic = 1'b1;
        end
      end
      if (i_axi_bvalid[port] && i_axi_bready[port] &&
          write_q[port][int'(i_axi_bid[port])].size() > 0) begin
        burst_t entry;
        if (i_axi_bresp[port][1]) ev.bresp_slverr = 1'b1;
        entry = write_q[port][int'(i_axi_bid[port])].pop_front();
        for (int beat = 0; beat <= int'(entry.len); beat++) begin
          line_t line;
          line = entry.burst == 2'd0 ? entry.line :
              beat_line(entry.line, entry.len, entry.burst, beat);
          port_lines[port]--;
          count_region(line, -1);
        end
      end
      if (i_axi_arvalid[port] && !i_axi_arready[port] && port_lines[port] >= SLOTS) begin
        ev.slots_full = 1'b1;
      end
    end
  endfunction

  // Commit of the shadow registers
  function automatic void commit_write();
    bit zero_mask;
    bit outstanding;
    bit refused;
    zero_mask = 1'b0;
    for (int part = 0; part < WAY_MASKS; part++) if (mask_shadow[part] == '0) zero_mask = 1'b1;
    refused = 1'b1;
    if (since_reset < longint'(RESET_WALK_CYCLES)) ev.commit_refused_walk = 1'b1;
    else if (op_kind != OP_NONE) ev.commit_refused_busy = op_busy_seen;
    else if (zero_mask) ev.commit_refused_zero_mask = 1'b1;
    else if (flip_cmd[31] && range_cmd[31]) ev.commit_refused_both_start = 1'b1;
    else if (hdm_shadow != hdm_live && region_busy_live()) ev.commit_refused_hdm = 1'b1;
    else refused = 1'b0;
    if (refused) return;
    ev.commit   = 1'b1;
    outstanding = open_attempts > 0 || dm_reads > 0;

    // Way masks and partitions
    for (int part = 0; part < WAY_MASKS; part++) begin
      if (mask_shadow[part] != mask_live[part]) begin
        ev.way_mask_commit = 1'b1;
        if (outstanding) ev.way_mask_commit_fill_outstanding = 1'b1;
        if (outstanding && (mask_live[part] & ~mask_shadow[part]) != '0) begin
          ev.way_mask_shrink_fill_outstanding = 1'b1;
        end
        if ($countones(mask_shadow[part]) == 1) ev.way_mask_one_way = 1'b1;
      end
      mask_live[part] = mask_shadow[part];
    end
    if (part_shadow != part_live && any_port_lines()) ev.part_commit_traffic = 1'b1;
    part_live = part_shadow;
    hdm_live  = hdm_shadow;
    for (int region = 0; region < REGIONS; region++) bias_live[region] = bias_shadow[region];

    // Flip
    op_busy_seen = 1'b0;
    if (flip_cmd[31]) begin
      op_kind = OP_FLIP;
      op_to_device = flip_cmd[8];
      op_region = window_region(int'(flip_cmd[7:0]));
      if (flip_cmd[8]) ev.flip_to_device = 1'b1;
      else ev.flip_to_host = 1'b1;
      if (misses_to_region(op_region)) begin
        if (flip_cmd[8]) ev.flip_to_device_misses_outstanding = 1'b1;
        else ev.flip_to_host_misses_outstanding = 1'b1;
      end
      if (bias_live[int'(flip_cmd[7:0])] == flip_cmd[8]) ev.flip_no_change = 1'b1;
      if (region_requests.exists(op_region)) ev.flip_port_requests_outstanding = 1'b1;
      bias_shadow[int'(flip_cmd[7:0])] = flip_cmd[8];
      bias_live[int'(flip_cmd[7:0])] = flip_cmd[8];
      flip_cmd[31] = 1'b0;
    end

    // Range operation
    if (range_cmd[31]) begin
      op_kind = OP_RANGE;
      case (range_cmd[9:8])
        2'd1: ev.range_flush = 1'b1;
        2'd2: ev.range_invalidate = 1'b1;
        default: ev.range_nothing = 1'b1;
      endcase
      if (range_cmd[5:0] <= 6'd6) ev.range_one_line = 1'b1;
      if (range_cmd[5:0] >= 6'd52) ev.range_whole_space = 1'b1;
      if (misses_to_range()) ev.range_misses_outstanding = 1'b1;
      range_cmd[31] = 1'b0;
    end
  endfunction

  // APB accesses
  function automatic void register_access();
    logic [11:0] address;
    if (!(i_apb_psel && i_apb_penable && i_apb_pready)) return;
    address = i_apb_paddr;
    if (i_apb_pslverr) return;
    if (i_apb_pwrite) begin
      if (i_apb_pstrb != 4'hf) ev.apb_partial_strobe = 1'b1;
      case (address)
        REG_CTRL: if (i_apb_pstrb[0] && i_apb_pwdata[1]) ev.counter_clear = 1'b1;
        REG_HDM_BASE_LO: begin
          if (i_apb_pstrb[3]) hdm_shadow[2:0] = i_apb_pwdata[31:29];
        end
        REG_HDM_BASE_HI: begin
          logic [31:0] value;
          value = apply_strobe({12'd0, hdm_shadow[WINDOW_W-1:3]}, i_apb_pwdata, i_apb_pstrb);
          hdm_shadow[WINDOW_W-1:3] = value[19:0];
        end
        REG_PORT_PART: part_shadow = apply_strobe(part_shadow, i_apb_pwdata, i_apb_pstrb);
        REG_FLIP_CMD: flip_cmd = apply_strobe(flip_cmd, i_apb_pwdata, i_apb_pstrb);
        REG_RANGE_BASE_LO: range_lo = apply_strobe(range_lo, i_apb_pwdata, i_apb_pstrb);
        REG_RANGE_BASE_HI: range_hi = apply_strobe(range_hi, i_apb_pwdata, i_apb_pstrb);
        REG_RANGE_CMD: range_cmd = apply_strobe(range_cmd, i_apb_pwdata, i_apb_pstrb);
        REG_COMMIT: if (i_apb_pstrb[0] && i_apb_pwdata[0]) commit_write();
        default: begin
          if (address >= REG_WAY_MASK0 && address < REG_FLIP_CMD) begin
            int part;
            logic [31:0] value;
            part = int'(address[11:2]) - int'(REG_WAY_MASK0[11:2]);
            value = apply_strobe({16'd0, mask_shadow[part]}, i_apb_pwdata, i_apb_pstrb);
            mask_shadow[part] = value[15:0];
          end
          if (address >= REG_BIAS0 && address <= REG_BIAS_LAST) begin
            int word;
            word = int'(address[11:2]) - int'(REG_BIAS0[11:2]);
            for (int entry = 0; entry < 16; entry++) begin
              if (i_apb_pstrb[entry/4]) bias_shadow[16*word+entry] = i_apb_pwdata[2*entry];
            end
          end
        end
      endcase
    end else begin
      case (address)
        REG_STATUS: begin
          if (!i_apb_prdata[1]) op_kind = OP_NONE;
          op_busy_seen = i_apb_prdata[1] && op_kind != OP_NONE;
        end
        REG_ERR_STATUS: begin
          if (i_apb_prdata[0]) ev.err_protocol = 1'b1;
          if (i_apb_prdata[1]) ev.err_refused = 1'b1;
          if (i_apb_prdata[2]) ev.err_dm_read = 1'b1;
          if (i_apb_prdata[3]) ev.err_dm_write = 1'b1;
        end
        REG_IRQ_STATUS: if (i_apb_prdata[4]) op_kind = OP_NONE;
        REG_SQUASH, REG_RETRY: if (i_apb_prdata != '0) ev.counter_read_nonzero = 1'b1;
        default: ;
      endcase
    end
  endfunction

  // Follow the ports between the clock edges. Every port changes just after a rising
  // edge, so the values seen at the falling edge are the ones the next rising edge
  // samples, and the events found here are stable when the cover properties sample them.
  initial begin
    rst_prev = 1'b1;
    cycle = 0;
    since_reset = longint'(RESET_WALK_CYCLES);
    next_serial = 0;
    for (int port = 0; port < NUM_PORTS; port++) ar_first_cycle[port] = 1'b0;
    ev = '0;
    clear_state();
  end

  always @(negedge i_clk) begin
    ev = '0;
    cycle++;
    if (i_rst_n !== 1'b1) begin
      // Note what the reset cut short, then forget it
      if (rst_prev) begin
        ev.reset_port_traffic = any_port_lines();
        ev.reset_host_traffic = open_attempts > 0;
        ev.reset_snoops = snoop_q.size() > 0;
        ev.reset_dm_traffic = dm_reads > 0 || dm_writes > 0;
        ev.reset_operation = op_kind != OP_NONE;
        ev.reset_during_walk = since_reset < longint'(RESET_WALK_CYCLES);
        clear_state();
      end
      rst_prev = 1'b0;
      since_reset = 0;
    end else begin
      if (!rst_prev) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          ar_first_cycle[port] = i_axi_arvalid[port] || i_axi_awvalid[port];
        end
      end else begin
        since_reset++;
      end
      rst_prev = 1'b1;
      host_responses();
      snoop_accept();
      device_requests();
      snoop_response();
      device_memory();
      spec_events();
      lookup_ports();
      register_access();
    end
  end

  // Report the hit cover points at the end of the test
  final begin
    int hit_points;
    hit_points = 0;
    foreach (hits[name]) begin
      if (hits[name] > 0) begin
        $display("COVER %s %0d", name, hits[name]);
        hit_points++;
      end
    end
    $display("COVER summary %0d cover points hit", hit_points);
  end

  // Host coherence port
  `RDC_COVER(cp_req_rdshared, i_req_rd_valid && i_req_rd_ready && i_req_rd_opcode == REQ_RD_SHARED)
  `RDC_COVER(cp_req_rdown, i_req_rd_valid && i_req_rd_ready && i_req_rd_opcode == REQ_RD_OWN)
  `RDC_COVER(cp_req_rdownnodata,
             i_req_rd_valid && i_req_rd_ready && i_req_rd_opcode == REQ_RD_OWN_NO_DATA)
  `RDC_COVER(cp_req_dirtyevict, i_req_ev_valid && i_req_ev_ready && i_req_ev_opcode == EV_DIRTY)
  `RDC_COVER(cp_req_cleanevict, i_req_ev_valid && i_req_ev_ready && i_req_ev_opcode == EV_CLEAN)
  `RDC_COVER(cp_go_s, i_rsp_go_valid && i_rsp_ready && i_rsp_go_kind == GO_S)
  `RDC_COVER(cp_go_e, i_rsp_go_valid && i_rsp_ready && i_rsp_go_kind == GO_E)
  `RDC_COVER(cp_go_m, i_rsp_go_valid && i_rsp_ready && i_rsp_go_kind == GO_M)
  `RDC_COVER(cp_go_retry, i_rsp_go_valid && i_rsp_ready && i_rsp_go_kind == GO_RETRY)
  `RDC_COVER(cp_data_before_go, ev.data_before_go)
  `RDC_COVER(cp_go_before_data, ev.go_before_data)
  `RDC_COVER(cp_go_data_same_cycle, ev.go_data_same_cycle)
  `RDC_COVER(cp_host_data_bank_run, ev.host_data_bank_run)
  `RDC_COVER(cp_unexpected_go, ev.unexpected_go)
  `RDC_COVER(cp_unexpected_data, ev.unexpected_data)
  `RDC_COVER(cp_reads_open_128, ev.reads_open_128)
  `RDC_COVER(cp_bank_misses_full, ev.bank_misses_full)
  `RDC_COVER(cp_req_rd_stalled, i_req_rd_valid && !i_req_rd_ready)
  `RDC_COVER(cp_req_ev_stalled, i_req_ev_valid && !i_req_ev_ready)
  `RDC_COVER(cp_snp_stalled, i_snp_valid && !i_snp_ready)
  `RDC_COVER(cp_snprsp_stalled, i_snprsp_valid && !i_snprsp_ready)
  `RDC_COVER(cp_snp_inv, i_snp_valid && i_snp_ready && i_snp_opcode == SNP_INV)
  `RDC_COVER(cp_snp_data, i_snp_valid && i_snp_ready && i_snp_opcode == SNP_DATA)
  `RDC_COVER(cp_snp_cur, i_snp_valid && i_snp_ready && i_snp_opcode == SNP_CUR)
  `RDC_COVER(cp_snpinv_rspi, ev.snpinv_rspi)
  `RDC_COVER(cp_snpinv_rspfwdm, ev.snpinv_rspfwdm)
  `RDC_COVER(cp_snpdata_rspi, ev.snpdata_rspi)
  `RDC_COVER(cp_snpdata_rsps, ev.snpdata_rsps)
  `RDC_COVER(cp_snpdata_rspfwdm, ev.snpdata_rspfwdm)
  `RDC_COVER(cp_snpcur_rspi, ev.snpcur_rspi)
  `RDC_COVER(cp_snpcur_rsps, ev.snpcur_rsps)
  `RDC_COVER(cp_snpcur_rspfwdm, ev.snpcur_rspfwdm)
  `RDC_COVER(cp_snoops_in_flight_8, ev.snoops_in_flight_8)

  // Speculation and squash
  `RDC_COVER(cp_spec_commit, |(i_spec_valid & ~i_spec_squash))
  `RDC_COVER(cp_spec_squash, |(i_spec_valid & i_spec_squash))
  `RDC_COVER(cp_spec_after_data_before_go, ev.spec_after_data_before_go)
  `RDC_COVER(cp_spec_ids_full, ev.spec_ids_full)
  `RDC_COVER(cp_spec_per_miss_limit, ev.spec_per_miss_limit)
  `RDC_COVER(cp_squash_two_ports, ev.squash_two_ports)
  `RDC_COVER(cp_merge_two_ports, ev.merge_two_ports)
  `RDC_COVER(cp_merge_four, ev.merge_four)
  `RDC_COVER(cp_merge_over_limit, ev.merge_over_limit)
  `RDC_COVER(cp_merged_first_committed, ev.merged_first_committed)
  `RDC_COVER(cp_read_after_first_commit, ev.read_after_first_commit)
  `RDC_COVER(cp_merge_after_go_before_data, ev.merge_after_go_before_data)
  `RDC_COVER(cp_retry_after_spec, ev.retry_after_spec)
  `RDC_COVER(cp_poison_after_spec, ev.poison_after_spec)

  // Snoop races
  `RDC_COVER(cp_snpinv_same_cycle_go, ev.snpinv_same_cycle_go)
  `RDC_COVER(cp_snoop_same_cycle_go, ev.snoop_same_cycle_go)
  `RDC_COVER(cp_snpinv_after_data, ev.snpinv_after_data)
  `RDC_COVER(cp_snpinv_same_cycle_data, ev.snpinv_same_cycle_data)
  `RDC_COVER(cp_snpinv_before_data, ev.snpinv_before_data)
  `RDC_COVER(cp_snpinv_upgrade, ev.snpinv_upgrade)
  `RDC_COVER(cp_snoop_pending_keep, ev.snoop_pending_keep)
  `RDC_COVER(cp_snoop_after_go_before_data, ev.snoop_after_go_before_data)
  `RDC_COVER(cp_snoop_presented_request, ev.snoop_presented_request)
  `RDC_COVER(cp_request_after_snoop, ev.request_after_snoop)
  `RDC_COVER(cp_read_after_held_evict, ev.read_after_held_evict)
  `RDC_COVER(cp_poison_resend, ev.poison_resend)
  `RDC_COVER(cp_poison_cleanevict, ev.poison_cleanevict)
  `RDC_COVER(cp_retry_resend, ev.retry_resend)
  `RDC_COVER(cp_retry_twice, ev.retry_twice)
  `RDC_COVER(cp_snoop_presented_dirty_evict, ev.snoop_presented_dirty_evict)
  `RDC_COVER(cp_snoop_presented_clean_evict, ev.snoop_presented_clean_evict)
  `RDC_COVER(cp_snoop_behind_stalled_evict, ev.snoop_behind_stalled_evict)
  `RDC_COVER(cp_two_snoops_same_line, ev.two_snoops_same_line)

  // Bias flips
  `RDC_COVER(cp_flip_to_device, ev.flip_to_device)
  `RDC_COVER(cp_flip_to_host, ev.flip_to_host)
  `RDC_COVER(cp_flip_to_device_misses_outstanding, ev.flip_to_device_misses_outstanding)
  `RDC_COVER(cp_flip_to_host_misses_outstanding, ev.flip_to_host_misses_outstanding)
  `RDC_COVER(cp_flip_no_change, ev.flip_no_change)
  `RDC_COVER(cp_flip_port_requests_outstanding, ev.flip_port_requests_outstanding)
  `RDC_COVER(cp_flip_walk_rdownnodata, ev.flip_walk_rdownnodata)
  `RDC_COVER(cp_flip_region_traffic, ev.flip_region_traffic)
  `RDC_COVER(cp_flip_other_traffic, ev.flip_other_traffic)
  `RDC_COVER(cp_flip_dm_write, ev.flip_dm_write)
  `RDC_COVER(cp_flip_evict_stalled, ev.flip_evict_stalled)
  `RDC_COVER(cp_op_dm_write_error, ev.op_dm_write_error)

  // Way masks and partitions
  `RDC_COVER(cp_way_mask_commit, ev.way_mask_commit)
  `RDC_COVER(cp_way_mask_commit_fill_outstanding, ev.way_mask_commit_fill_outstanding)
  `RDC_COVER(cp_way_mask_shrink_fill_outstanding, ev.way_mask_shrink_fill_outstanding)
  `RDC_COVER(cp_way_mask_one_way, ev.way_mask_one_way)
  `RDC_COVER(cp_part_commit_traffic, ev.part_commit_traffic)

  // Range operations
  `RDC_COVER(cp_range_flush, ev.range_flush)
  `RDC_COVER(cp_range_invalidate, ev.range_invalidate)
  `RDC_COVER(cp_range_nothing, ev.range_nothing)
  `RDC_COVER(cp_range_misses_outstanding, ev.range_misses_outstanding)
  `RDC_COVER(cp_range_one_line, ev.range_one_line)
  `RDC_COVER(cp_range_whole_space, ev.range_whole_space)
  `RDC_COVER(cp_range_dirty_evict, ev.range_dirty_evict)
  `RDC_COVER(cp_range_dm_write, ev.range_dm_write)

  // Registers and commit
  `RDC_COVER(cp_commit, ev.commit)
  `RDC_COVER(cp_commit_refused_busy, ev.commit_refused_busy)
  `RDC_COVER(cp_commit_refused_walk, ev.commit_refused_walk)
  `RDC_COVER(cp_commit_refused_zero_mask, ev.commit_refused_zero_mask)
  `RDC_COVER(cp_commit_refused_both_start, ev.commit_refused_both_start)
  `RDC_COVER(cp_commit_refused_hdm, ev.commit_refused_hdm)
  `RDC_COVER(cp_err_protocol, ev.err_protocol)
  `RDC_COVER(cp_err_refused, ev.err_refused)
  `RDC_COVER(cp_err_dm_read, ev.err_dm_read)
  `RDC_COVER(cp_err_dm_write, ev.err_dm_write)
  `RDC_COVER(cp_counter_clear, ev.counter_clear)
  `RDC_COVER(cp_counter_read_nonzero, ev.counter_read_nonzero)
  `RDC_COVER(cp_apb_partial_strobe, ev.apb_partial_strobe)
  `RDC_COVER(cp_apb_slverr, i_apb_psel && i_apb_penable && i_apb_pready && i_apb_pslverr)
  `RDC_COVER(cp_irq, !i_irq ##1 i_irq)

  // Lookup ports
  `RDC_COVER(cp_slots_full, ev.slots_full)
  `RDC_COVER(cp_burst_incr_long, ev.burst_incr_long)
  `RDC_COVER(cp_burst_wrap, ev.burst_wrap)
  `RDC_COVER(cp_burst_4k_cross, ev.burst_4k_cross)
  `RDC_COVER(cp_burst_unsupported, ev.burst_unsupported)
  `RDC_COVER(cp_rresp_slverr, ev.rresp_slverr)
  `RDC_COVER(cp_bresp_slverr, ev.bresp_slverr)
  `RDC_COVER(cp_r_interleave, ev.r_interleave)
  `RDC_COVER(cp_r_all_ports, &(i_axi_rvalid & i_axi_rready))

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    `RDC_COVER_PORT(cp_ar_stalled, i_axi_arvalid[port] && !i_axi_arready[port])
    `RDC_COVER_PORT(cp_aw_stalled, i_axi_awvalid[port] && !i_axi_awready[port])
    `RDC_COVER_PORT(cp_w_stalled, i_axi_wvalid[port] && !i_axi_wready[port])
    `RDC_COVER_PORT(cp_r_stalled, i_axi_rvalid[port] && !i_axi_rready[port])
    `RDC_COVER_PORT(cp_b_stalled, i_axi_bvalid[port] && !i_axi_bready[port])
    `RDC_COVER_PORT(cp_spec_delivery,
                    i_axi_rvalid[port] && i_axi_rready[port] && i_axi_ruser[port][RUSER_W-1])
    `RDC_COVER_PORT(cp_full_write,
                    i_axi_wvalid[port] && i_axi_wready[port] && i_axi_wstrb[port] == '1)
    `RDC_COVER_PORT(cp_partial_write,
                    i_axi_wvalid[port] && i_axi_wready[port] && i_axi_wstrb[port] != '1)
    `RDC_COVER_PORT(
        cp_squash_then_commit,
        i_spec_valid[port] && i_spec_squash[port] ##1 i_spec_valid[port] && !i_spec_squash[port])
  end

  // Device-memory port
  `RDC_COVER(cp_dm_read, i_dm_arvalid && i_dm_arready)
  `RDC_COVER(cp_dm_write, i_dm_awvalid && i_dm_awready)
  `RDC_COVER(cp_dm_read_error, i_dm_rvalid && i_dm_rready && i_dm_rresp[1])
  `RDC_COVER(cp_dm_write_error, i_dm_bvalid && i_dm_bready && i_dm_bresp[1])
  `RDC_COVER(cp_dm_write_retry, ev.dm_write_retry)
  `RDC_COVER(cp_dm_read_after_write, ev.dm_read_after_write)
  `RDC_COVER(cp_dm_ar_stalled, i_dm_arvalid && !i_dm_arready)
  `RDC_COVER(cp_dm_aw_stalled, i_dm_awvalid && !i_dm_awready)
  `RDC_COVER(cp_dm_w_stalled, i_dm_wvalid && !i_dm_wready)
  `RDC_COVER(cp_dm_r_stalled, i_dm_rvalid && !i_dm_rready)

  // Reset
  `RDC_COVER_RESET(cp_reset_port_traffic, ev.reset_port_traffic)
  `RDC_COVER_RESET(cp_reset_host_traffic, ev.reset_host_traffic)
  `RDC_COVER_RESET(cp_reset_snoops, ev.reset_snoops)
  `RDC_COVER_RESET(cp_reset_dm_traffic, ev.reset_dm_traffic)
  `RDC_COVER_RESET(cp_reset_operation, ev.reset_operation)
  `RDC_COVER_RESET(cp_reset_during_walk, ev.reset_during_walk)
  `RDC_COVER_RESET(cp_ar_first_cycle, !i_rst_n ##1 i_rst_n && |i_axi_arvalid)
  `RDC_COVER_RESET(cp_aw_first_cycle, !i_rst_n ##1 i_rst_n && |i_axi_awvalid)
  `RDC_COVER_RESET(cp_snoop_first_cycle, !i_rst_n ##1 i_rst_n && i_snp_valid)
  `RDC_COVER_RESET(cp_apb_first_cycle,
                   !i_rst_n ##1 i_rst_n && i_apb_psel ##1 i_apb_psel && i_apb_penable)
  `RDC_COVER(cp_ar_first_cycle_accepted, ev.ar_first_cycle_accepted)
  `RDC_COVER(cp_snoop_walk_rspi, ev.snoop_walk_rspi)

endmodule

`undef RDC_COVER
`undef RDC_COVER_RESET
`undef RDC_COVER_PORT

// Rosella-DCOH reference model

package rdc_ref_pkg;

  // Waive three lint rules for the whole package. The linter reports members
  // of classes reached through handles as unused, the specification ignores
  // the low address bits, and the class is not named after the file.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off DECLFILENAME */

  // API
  //
  //   rdc_ref model = new();
  //
  //   reset and memory
  //     reset_begin()
  //     reset_end()
  //     mem_init(addr, data)
  //     host_write(addr, data, strb)
  //
  //   lookup ports, at each handshake
  //     axi_ar(port, id, addr, len, size, burst)
  //     axi_r(port, id, data, resp, last, ruser)
  //     axi_aw(port, id, addr, len, size, burst)
  //     axi_w(port, data, strb, last)
  //     axi_b(port, id, resp)
  //     spec_event(port, spec_id, squash)
  //
  //   host coherence port, at each handshake
  //     host_rd_present(opcode, line, tag)
  //     host_rd_req(opcode, line, tag)
  //     host_ev_present(opcode, line)
  //     host_ev_req(opcode, line, data)
  //     host_go(tag, kind)
  //     host_data(tag, data)
  //     snoop(opcode, line, id)
  //     snoop_rsp(opcode, id, data)
  //
  //   device-memory port, at each handshake
  //     dm_ar(id, addr)
  //     dm_r(id, data, resp)
  //     dm_aw(id, addr)
  //     dm_w(data, strb, last)
  //     dm_b(id, resp)
  //
  //   registers
  //     apb_write(addr, data, strb, slverr)
  //     apb_read(addr, data, slverr)
  //     check_counters(hit, miss, squash, retry)
  //
  //   end of test
  //     check_end(expect_clean)
  //     report()
  //     error_count
  //
  //   switches
  //     verbose: trace every host message
  //     quiet: count errors into last_error instead of raising them
  //
  //   presented, each cycle valid is high (optional, sharpens the checks)
  //     host_rd_present
  //     host_ev_present
  //
  //   when to call
  //     handshakes: in the cycle of the handshake, with its values
  //     apb_write, apb_read: at the end of the access phase
  //     reset_begin: first cycle with i_rst_n low
  //     reset_end: first cycle with i_rst_n high
  //     host_write: when the host side changes a line's home value
  //
  //   order inside one cycle
  //     host_go and host_data before snoop
  //     host_rd_present and host_ev_present before snoop
  //     host_ev_req before host_rd_req
  //     spec_event before axi_r
  //     dm_b before dm_ar
  //
  //   arguments
  //     addr: byte address, 52 bits
  //     line: line address (byte address bits [51:6]), 46 bits
  //     opcode, kind, resp: encodings of the interface specification

  // Sizes
  localparam int REF_PORTS = 4;
  localparam int REF_SPEC_IDS = 64;
  localparam int REF_LINE_W = 46;
  localparam int REF_ADDR_W = 52;
  localparam int REF_DATA_W = 512;
  localparam int REF_STRB_W = 64;
  localparam int REF_REGIONS = 256;
  localparam int REF_PARTS = 8;
  localparam int REF_HIST_MAX = 64;
  localparam int REF_ATTEMPT_HIST = 64;
  localparam int REF_DM_WRITE_RETRIES = 4;
  localparam int REF_SPEC_PER_MISS = 4;

  // Message encodings
  localparam int REF_RD_SHARED = 0;
  localparam int REF_RD_OWN = 1;
  localparam int REF_RD_OWN_NODATA = 2;
  localparam int REF_DIRTY_EVICT = 0;
  localparam int REF_CLEAN_EVICT = 1;
  localparam int REF_GO_S = 0;
  localparam int REF_GO_E = 1;
  localparam int REF_GO_M = 2;
  localparam int REF_GO_RETRY = 3;
  localparam int REF_SNP_INV = 0;
  localparam int REF_SNP_DATA = 1;
  localparam int REF_SNP_CUR = 2;
  localparam int REF_RSP_I = 0;
  localparam int REF_RSP_S = 1;
  localparam int REF_RSP_FWD_M = 2;
  localparam int REF_RESP_OKAY = 0;
  localparam int REF_RESP_SLVERR = 2;

  // Line states as the host sees them
  localparam int REF_ST_I = 0;
  localparam int REF_ST_S = 1;
  localparam int REF_ST_E = 2;
  localparam int REF_ST_M = 3;

  // Bias codes as read from the bias table
  localparam bit [1:0] REF_BIAS_HOST = 2'd0;
  localparam bit [1:0] REF_BIAS_DEVICE = 2'd1;
  localparam bit [1:0] REF_BIAS_TO_HOST = 2'd2;
  localparam bit [1:0] REF_BIAS_TO_DEVICE = 2'd3;

  // Register offsets
  localparam int REF_REG_ID = 'h000;
  localparam int REF_REG_VERSION = 'h004;
  localparam int REF_REG_CTRL = 'h008;
  localparam int REF_REG_STATUS = 'h00C;
  localparam int REF_REG_HDM_BASE_LO = 'h010;
  localparam int REF_REG_HDM_BASE_HI = 'h014;
  localparam int REF_REG_PORT_PART = 'h018;
  localparam int REF_REG_WALK_QUOTA = 'h01C;
  localparam int REF_REG_WAY_MASK0 = 'h020;
  localparam int REF_REG_FLIP_CMD = 'h040;
  localparam int REF_REG_RANGE_BASE_LO = 'h044;
  localparam int REF_REG_RANGE_BASE_HI = 'h048;
  localparam int REF_REG_RANGE_CMD = 'h04C;
  localparam int REF_REG_COMMIT = 'h050;
  localparam int REF_REG_ERR_STATUS = 'h060;
  localparam int REF_REG_ERR_ADDR_LO = 'h064;
  localparam int REF_REG_ERR_ADDR_HI = 'h068;
  localparam int REF_REG_IRQ_EN = 'h070;
  localparam int REF_REG_IRQ_STATUS = 'h074;
  localparam int REF_REG_HIT0 = 'h080;
  localparam int REF_REG_MISS0 = 'h090;
  localparam int REF_REG_SQUASH = 'h0A0;
  localparam int REF_REG_RETRY = 'h0A4;
  localparam int REF_REG_BIAS0 = 'h100;
  localparam int REF_REG_BIAS_LAST = 'h13C;

  localparam logic [31:0] REF_ID_VALUE = 32'h5244_4348;
  localparam logic [31:0] REF_VERSION_VALUE = 32'h0001_0000;

  typedef bit [REF_LINE_W-1:0] line_t;
  typedef bit [REF_DATA_W-1:0] data_t;
  typedef bit [REF_STRB_W-1:0] strb_t;
  typedef longint unsigned stamp_t;

  localparam stamp_t REF_NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Misses allocated from lookups that saw the region's state before a flip's
  // commit can still be presented this long after it (256 cycles of a 2-unit clock)
  localparam stamp_t REF_OLD_STATE = 512;

  // Byte helpers, kept out of loops to keep the compiled model small
  function automatic bit [7:0] byte_of(input data_t data,
                                       input int index);  /*verilator no_inline_task*/
    return data[8*index+:8];
  endfunction

  function automatic data_t strb_mask(input strb_t strb);  /*verilator no_inline_task*/
    data_t mask;
    for (int b = 0; b < REF_STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic data_t merge_bytes(input data_t old_data, input data_t new_data,
                                        input strb_t strb);  /*verilator no_inline_task*/
    data_t mask = strb_mask(strb);
    return (old_data & ~mask) | (new_data & mask);
  endfunction

  typedef class wr_rec;
  typedef class attempt_rec;
  typedef class line_rec;
  typedef class rd_burst;
  typedef class wr_burst;
  typedef class spec_rec;
  typedef class snoop_rec;
  typedef class dm_rec;
  typedef class limit_check;

  class rdc_ref;

    // Results
    int unsigned error_count;
    string       last_error;
    bit          verbose;
    bit          quiet;

    // Reset and memory
    extern function new();
    extern function void reset_begin();
    extern function void reset_end();
    extern function void mem_init(input logic [REF_ADDR_W-1:0] addr,
                                  input logic [REF_DATA_W-1:0] data);
    extern function void host_write(input logic [REF_ADDR_W-1:0] addr,
                                    input logic [REF_DATA_W-1:0] data,
                                    input logic [REF_STRB_W-1:0] strb);

    // Lookup ports
    extern function void axi_ar(input int port, input int unsigned id,
                                input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                input logic [2:0] size, input logic [1:0] burst);
    extern function void axi_r(input int port, input int unsigned id,
                               input logic [REF_DATA_W-1:0] data, input logic [1:0] resp,
                               input logic last, input logic [6:0] ruser);
    extern function void axi_aw(input int port, input int unsigned id,
                                input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                input logic [2:0] size, input logic [1:0] burst);
    extern function void axi_w(input int port, input logic [REF_DATA_W-1:0] data,
                               input logic [REF_STRB_W-1:0] strb, input logic last);
    extern function void axi_b(input int port, input int unsigned id, input logic [1:0] resp);
    extern function void spec_event(input int port, input logic [5:0] spec_id, input logic squash);

    // Host coherence port
    extern function void host_rd_present(input int opcode, input logic [REF_LINE_W-1:0] line,
                                         input logic [7:0] tag);
    extern function void host_rd_req(input int opcode, input logic [REF_LINE_W-1:0] line,
                                     input logic [7:0] tag);
    extern function void host_ev_present(input int opcode, input logic [REF_LINE_W-1:0] line);
    extern function void host_ev_req(input int opcode, input logic [REF_LINE_W-1:0] line,
                                     input logic [REF_DATA_W-1:0] data);
    extern function void host_go(input logic [7:0] tag, input int kind);
    extern function void host_data(input logic [7:0] tag, input logic [REF_DATA_W-1:0] data);
    extern function void snoop(input int opcode, input logic [REF_LINE_W-1:0] line,
                               input logic [7:0] id);
    extern function void snoop_rsp(input int opcode, input logic [7:0] id,
                                   input logic [REF_DATA_W-1:0] data);

    // Device-memory port
    extern function void dm_ar(input int unsigned id, input logic [REF_ADDR_W-1:0] addr);
    extern function void dm_r(input int unsigned id, input logic [REF_DATA_W-1:0] data,
                              input logic [1:0] resp);
    extern function void dm_aw(input int unsigned id, input logic [REF_ADDR_W-1:0] addr);
    extern function void dm_w(input logic [REF_DATA_W-1:0] data, input logic [REF_STRB_W-1:0] strb,
                              input logic last);
    extern function void dm_b(input int unsigned id, input logic [1:0] resp);

    // Registers
    extern function void apb_write(input int unsigned addr, input logic [31:0] data,
                                   input logic [3:0] strb, input logic slverr);
    extern function void apb_read(input int unsigned addr, input logic [31:0] data,
                                  input logic slverr);
    extern function void check_counters(input int unsigned hit[REF_PORTS],
                                        input int unsigned miss[REF_PORTS],
                                        input int unsigned squash, input int unsigned retry);

    // End of test
    extern function void check_end(input bit expect_clean);
    extern function void report();

    // Lines and attempts
    line_rec            lines                    [     line_t];
    attempt_rec         tags[bit                                [7:0]];

    // Lookup port state
    rd_burst            rd_q                     [  REF_PORTS]         [           $];
    wr_burst            aw_q                     [  REF_PORTS]         [           $];
    wr_burst            b_q                      [  REF_PORTS]         [           $];
    data_t              w_early_data             [  REF_PORTS]         [           $];
    strb_t              w_early_strb             [  REF_PORTS]         [           $];
    bit                 w_early_last             [  REF_PORTS]         [           $];
    stamp_t             w_early_t                [  REF_PORTS]         [           $];
    spec_rec            spec                     [  REF_PORTS]         [REF_SPEC_IDS];

    // Host and device-memory state
    snoop_rec           snoop_q                  [          $];
    dm_rec              dm_rd_out[int unsigned];
    dm_rec              dm_aw_q                  [          $];
    data_t              dm_w_early               [          $];
    dm_rec              dm_wr_out[int unsigned];
    bit                 ev_presented;
    line_t              ev_line;

    // Register state
    bit          [31:0] shadow_reg[int unsigned];
    bit          [31:0] live_reg[int unsigned];
    bit          [ 1:0] bias_live                [REF_REGIONS];
    bit                 bias_shadow              [REF_REGIONS];
    bit                 in_reset;
    bit                 init_seen;
    bit                 op_busy;
    bit                 op_is_flip;
    int                 flip_region;
    bit                 flip_target;
    bit                 refused_flag;
    bit                 protocol_cause;
    bit                 dm_read_cause;
    bit                 dm_write_cause;
    bit                 err_line_valid;
    line_t              err_line;

    // Counts
    int unsigned        line_count               [  REF_PORTS];
    int unsigned        squash_count;
    int unsigned        retry_count;
    int unsigned        n_reads_checked;
    int unsigned        n_commits;
    int unsigned        n_squashes;
    int unsigned        n_writes;
    int unsigned        n_host_reqs;
    int unsigned        n_evicts;
    int unsigned        n_snoops;
    int unsigned        n_dm;

    // Internals
    extern function stamp_t now();
    extern function void fail(input string msg);
    extern function void trace(input string msg);
    extern function line_rec get_line(input line_t line);
    extern function string line_str(input line_t line);
    extern function bit [1:0] bias_of(input line_t line);
    extern function bit is_host_bias(input line_t line);
    extern function bit unsupported(input logic [7:0] len, input logic [2:0] size,
                                    input logic [1:0] burst);
    extern function void burst_lines(input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                     input logic [1:0] burst, ref line_t lines_out[$]);
    extern function bit value_ok(input line_rec ls, input data_t data, input stamp_t dev_lo,
                                 input stamp_t dev_hi, input stamp_t host_lo, input stamp_t host_hi,
                                 input int port, input stamp_t rs, output string why);
    extern function bit byte_ok(input line_rec ls, input int b, input bit [7:0] got,
                                input stamp_t dev_lo, input stamp_t dev_hi, input stamp_t host_lo,
                                input stamp_t host_hi, input int port, input stamp_t rs);
    extern function string byte_why(input line_rec ls, input int b, input bit [7:0] got);
    extern function void check_value(input string what, input line_t line, input data_t data,
                                     input stamp_t dev_lo, input stamp_t dev_hi,
                                     input stamp_t host_lo, input stamp_t host_hi, input int port,
                                     input stamp_t rs);
    extern function void add_write(input line_rec ls, input wr_rec rec);
    extern function void revert_to_home(input line_rec ls);
    extern function void writes_delivered(input line_rec ls, input data_t data);
    extern function bit modified(input line_rec ls);
    extern function void mark_clean(input line_rec ls);
    extern function bit is_mapped(input int unsigned addr);
    extern function bit dm_error_in(input line_rec ls, input stamp_t from);
    extern function bit snoop_pending(input line_t line);
    extern function void set_state(input line_rec ls, input int state);
    extern function void end_attempt(input attempt_rec a);
    extern function void rd_check(input attempt_rec a);
    extern function bit spec_value_ok(input line_rec ls, input attempt_rec a, input spec_rec s,
                                      input int port, output string why);
    extern function void attach_w(input int port, input data_t data, input strb_t strb,
                                  input bit last, input stamp_t t);
    extern function void attach_dm_w(input data_t data);
    extern function void do_commit();
    extern function void op_ended();
    extern function void reset_regs();
    extern function bit [31:0] reg_mask(input int unsigned addr);
    extern function bit [31:0] reg_reset(input int unsigned addr);
    extern function bit is_shadow_reg(input int unsigned addr);

    // Reconfiguration: flips, range operations and line bias
    localparam int OP_NONE = 0;
    localparam int OP_FLIP = 1;
    localparam int OP_FLUSH = 2;
    localparam int OP_INVAL = 3;
    int          op_kind;
    stamp_t      op_start_t;
    line_t       op_base_line;
    line_t       op_line_mask;
    bit          op_owed          [line_t];
    bit          op_owned         [line_t];
    bit          op_lost;
    stamp_t      op_lost_t;
    stamp_t      op_busy_read_t;
    bit          op_fail_sure;
    bit          op_fail_expected;
    bit          op_done_flag;
    bit          op_done_stale;
    int unsigned n_op_writebacks;
    extern function bit in_region(input line_t line, input int region);
    extern function bit in_op_range(input line_t line);
    extern function void op_begin(input bit flip, input bit [1:0] bias_before);
    extern function void op_finish();
    extern function void writeback_seen(input line_rec ls, input string what);
    extern function void flip_rd_check(input attempt_rec a);
    extern function void flip_ev_check(input line_rec ls, input int opcode);
    extern function void flip_dm_check(input line_rec ls);
    extern function void flip_served_check(input line_t line, input stamp_t accept_t,
                                           input string what);
    extern function bit walk_grant(input attempt_rec a);
    extern function bit host_filled(input line_rec ls);
    extern function void flip_go(input attempt_rec a);
    extern function void op_status_read(input logic [31:0] data);
    extern function void op_irq_read(input logic [31:0] data);
    extern function int unsigned dirty_lines(input line_t base, input int log2_bytes);

    // Speculation limits, snoop chains and dirty lines at the end of a test
    attempt_rec spec_attempt[REF_PORTS][REF_SPEC_IDS];
    limit_check limit_checks[$];
    extern function void spec_limit_take(input int port, input int spec_id, input line_t line);
    extern function void spec_limit_give(input int port, input int spec_id, input bit squash);
    extern function void snoop_after_earlier(input snoop_rec s);
    extern function void check_dirty_home();
    extern function int held_state(input line_t line);
    extern function void squash_cause_check(input int port, input logic [5:0] spec_id,
                                            input spec_rec s);

  endclass

  // Write of one line by a port or by the host side
  class wr_rec;
    data_t  data;
    strb_t  strb;
    stamp_t t_start;
    stamp_t t_end;
    stamp_t aw_t;
    int     port;
    bit     host;
    bit     definite;
    bit     delivered;
  endclass

  // One attempt of a read-type request
  class attempt_rec;
    int           opcode;
    bit     [7:0] tag;
    line_t        line;
    stamp_t       req_t;
    bit           accepted;
    bit           upgrade;
    bit           go_seen;
    int           go_kind;
    stamp_t       go_t;
    bit           data_seen;
    stamp_t       data_time;
    data_t        host_data;
    bit           poisoned;
    bit           retried;
    bit           ended;
    bit     [1:0] region_bias;
  endclass

  // Everything known about one line
  class line_rec;
    line_t      line;

    // Values
    bit         base_known;
    data_t      base_data;
    stamp_t     base_t;
    wr_rec      hist           [$];
    bit         home_known;
    data_t      home_data;

    // State as the host sees it
    int         state;
    bit         owe_clean;
    bit         dirty;
    stamp_t     clean_t;
    stamp_t     own_end_t;
    stamp_t     state_t;
    int         wr_inflight;
    bit         wr_since_clean;
    attempt_rec cur;
    attempt_rec attempts       [$];

    // Evicts and device memory
    stamp_t     evict_t;
    int         evict_op;
    stamp_t     dm_done_t;
    stamp_t     dm_err_t       [$];
    int         dm_reads;
    int         dm_writes;
    int         dm_fails;
    data_t      dm_retry_data;

    // Bias of the cached copy and writebacks in flight
    bit         dev_line;
    bit         bias_unsure;
    int         wb_inflight;
  endclass

  // Read burst awaiting R beats
  class rd_burst;
    int unsigned id;
    int          len;
    int          beat;
    bit          unsup;
    stamp_t      rs;
    line_t       lines [$];
  endclass

  // Write burst awaiting W beats and B
  class wr_burst;
    int unsigned id;
    int          len;
    int          beats;
    bit          unsup;
    stamp_t      aw_t;
    line_t       lines    [$];
    wr_rec       recs     [$];
    line_t       rec_lines[$];
  endclass

  // Speculative beat awaiting its event
  class spec_rec;
    bit     valid;
    line_t  line;
    data_t  data;
    stamp_t rs;
    stamp_t tr;
  endclass

  // Snoop awaiting its response, with the state at acceptance
  class snoop_rec;
    int     opcode;
    line_t  line;
    int     id;
    stamp_t t;
    int     state;
    bit     owe_clean;
    bit     dirty;
    bit     pending;
    bit     upgrade;
    bit     device_bias;
    bit     to_device;
  endclass

  // Device-memory transfer
  class dm_rec;
    int unsigned id;
    line_t       line;
    data_t       data;
    stamp_t      t;
  endclass

  // Speculative beats of one line found open together beyond the per-miss
  // limit, judged once every one of them has its event
  class limit_check;
    int    ports[$];
    line_t line;
    int    ids[$];
    bit    resolved[$];
    bit    stale[$];
    string detail;
  endclass

  // ---------------------------------------------------------------------------
  // Construction and reset

  function rdc_ref::new();
    error_count = 0;
    verbose = 0;
    quiet = 0;
    for (int p = 0; p < REF_PORTS; p++) begin
      for (int i = 0; i < REF_SPEC_IDS; i++) spec[p][i] = new();
    end
    reset_regs();
  endfunction

  function void rdc_ref::reset_begin();
    in_reset  = 1;
    init_seen = 0;

    // Drop everything in flight
    tags.delete();
    snoop_q.delete();
    dm_rd_out.delete();
    dm_aw_q.delete();
    dm_w_early.delete();
    dm_wr_out.delete();
    ev_presented = 0;
    limit_checks.delete();
    for (int p = 0; p < REF_PORTS; p++) begin
      rd_q[p].delete();
      aw_q[p].delete();
      b_q[p].delete();
      w_early_data[p].delete();
      w_early_strb[p].delete();
      w_early_last[p].delete();
      w_early_t[p].delete();
      for (int i = 0; i < REF_SPEC_IDS; i++) spec[p][i].valid = 0;
    end

    // Lose the cache contents, dirty lines included
    foreach (lines[l]) begin
      line_rec ls = lines[l];
      ls.hist.delete();
      ls.base_known = ls.home_known;
      ls.base_data = ls.home_data;
      ls.base_t = now();
      ls.state = REF_ST_I;
      ls.owe_clean = 0;
      mark_clean(ls);
      ls.state_t = now();
      ls.wr_inflight = 0;
      ls.cur = null;
      ls.attempts.delete();
      ls.dm_err_t.delete();
      ls.dm_reads = 0;
      ls.dm_writes = 0;
      ls.dm_fails = 0;
      ls.dev_line = 0;
      ls.bias_unsure = 0;
      ls.wb_inflight = 0;
    end

    reset_regs();
  endfunction

  function void rdc_ref::reset_end();
    in_reset = 0;
  endfunction

  function void rdc_ref::reset_regs();
    int unsigned offsets[$];
    offsets = '{
        REF_REG_CTRL,
        REF_REG_HDM_BASE_LO,
        REF_REG_HDM_BASE_HI,
        REF_REG_PORT_PART,
        REF_REG_WALK_QUOTA,
        REF_REG_FLIP_CMD,
        REF_REG_RANGE_BASE_LO,
        REF_REG_RANGE_BASE_HI,
        REF_REG_RANGE_CMD,
        REF_REG_IRQ_EN
    };
    for (int i = 0; i < REF_PARTS; i++) offsets.push_back(REF_REG_WAY_MASK0 + 4 * i);
    shadow_reg.delete();
    live_reg.delete();
    foreach (offsets[i]) begin
      shadow_reg[offsets[i]] = reg_reset(offsets[i]);
      live_reg[offsets[i]]   = reg_reset(offsets[i]);
    end
    for (int r = 0; r < REF_REGIONS; r++) begin
      bias_live[r]   = REF_BIAS_HOST;
      bias_shadow[r] = 0;
    end
    op_busy = 0;
    op_is_flip = 0;
    op_kind = OP_NONE;
    op_owed.delete();
    op_owned.delete();
    op_lost = 0;
    op_fail_expected = 0;
    op_done_flag = 0;
    op_done_stale = 0;
    refused_flag = 0;
    protocol_cause = 0;
    dm_read_cause = 0;
    dm_write_cause = 0;
    err_line_valid = 0;
    for (int p = 0; p < REF_PORTS; p++) line_count[p] = 0;
    squash_count = 0;
    retry_count  = 0;
  endfunction

  function void rdc_ref::mem_init(input logic [REF_ADDR_W-1:0] addr,
                                  input logic [REF_DATA_W-1:0] data);
    line_rec ls = get_line(addr[REF_ADDR_W-1:6]);
    ls.home_known = 1;
    ls.home_data = data;
    ls.base_known = 1;
    ls.base_data = data;
    ls.base_t = now();
    ls.hist.delete();
  endfunction

  function void rdc_ref::host_write(input logic [REF_ADDR_W-1:0] addr,
                                    input logic [REF_DATA_W-1:0] data,
                                    input logic [REF_STRB_W-1:0] strb);
    line_rec ls = get_line(addr[REF_ADDR_W-1:6]);
    wr_rec   rec = new();

    // Check that the host side may write
    if (ls.state != REF_ST_I)
      fail($sformatf(
           "testbench: host_write to %s while the device may hold it (state %0d)",
           line_str(
               ls.line
           ),
           ls.state
           ));

    ls.home_data = merge_bytes(ls.home_data, data, strb);
    ls.home_known = 1;

    rec.data = data;
    rec.strb = strb;
    rec.t_start = now();
    rec.t_end = now();
    rec.aw_t = now();
    rec.port = -1;
    rec.host = 1;
    rec.definite = 1;
    add_write(ls, rec);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers

  function stamp_t rdc_ref::now();
    return stamp_t'($time);
  endfunction

  function void rdc_ref::fail(input string msg);
    error_count++;
    last_error = msg;
    if (!quiet) $error("rdc_ref: %s", msg);
  endfunction

  function void rdc_ref::trace(input string msg);
    if (verbose) $display("rdc_ref %0t: %s", $time, msg);
  endfunction

  function line_rec rdc_ref::get_line(input line_t line);
    if (!lines.exists(line)) begin
      line_rec ls = new();
      ls.line = line;
      ls.state = REF_ST_I;
      ls.own_end_t = 0;
      ls.evict_t = 0;
      ls.dm_done_t = 0;
      lines[line] = ls;
    end
    return lines[line];
  endfunction

  function string rdc_ref::line_str(input line_t line);
    return $sformatf("line 0x%0h", {line, 6'b0});
  endfunction

  function bit [1:0] rdc_ref::bias_of(input line_t line);
    bit [22:0] base;
    base = {live_reg[REF_REG_HDM_BASE_HI][19:0], live_reg[REF_REG_HDM_BASE_LO][31:29]};
    if (line[45:23] != base) return REF_BIAS_HOST;
    return bias_live[line[22:15]];
  endfunction

  function bit rdc_ref::is_host_bias(input line_t line);
    return bias_of(line) == REF_BIAS_HOST;
  endfunction

  function bit rdc_ref::unsupported(input logic [7:0] len, input logic [2:0] size,
                                    input logic [1:0] burst);
    if (size != 3'd6) return 1;
    if (burst == 2'd1) return 0;
    if (burst == 2'd2) return !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
    return 1;
  endfunction

  function void rdc_ref::burst_lines(input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                     input logic [1:0] burst, ref line_t lines_out[$]);
    line_t first = addr[REF_ADDR_W-1:6];
    line_t span = line_t'(len) + 1;
    line_t wrap_base = first & ~(span - 1);
    lines_out.delete();
    for (int i = 0; i <= int'(len); i++) begin
      if (burst == 2'd2) lines_out.push_back(wrap_base + ((first - wrap_base + line_t'(i)) % span));
      else lines_out.push_back(first + line_t'(i));
    end
  endfunction

  // Modified since it was last clean, or possibly so
  function bit rdc_ref::modified(input line_rec ls);
    return ls.dirty || ls.wr_inflight > 0 || ls.wr_since_clean;
  endfunction

  function void rdc_ref::mark_clean(input line_rec ls);
    ls.dirty = 0;
    ls.wr_since_clean = 0;
    ls.clean_t = now();
  endfunction

  function bit rdc_ref::dm_error_in(input line_rec ls, input stamp_t from);
    foreach (ls.dm_err_t[i]) begin
      if (ls.dm_err_t[i] >= from) return 1;
    end
    return 0;
  endfunction

  // A snoop of this line was accepted before this cycle and is unanswered
  function bit rdc_ref::snoop_pending(input line_t line);
    foreach (snoop_q[i]) begin
      if (snoop_q[i].line == line && snoop_q[i].t < now()) return 1;
    end
    return 0;
  endfunction

  function void rdc_ref::set_state(input line_rec ls, input int state);
    if ((ls.state == REF_ST_E || ls.state == REF_ST_M) && state != REF_ST_E && state != REF_ST_M)
      ls.own_end_t = now();
    ls.state   = state;
    ls.state_t = now();
  endfunction

  function void rdc_ref::add_write(input line_rec ls, input wr_rec rec);
    ls.hist.push_back(rec);

    // Fold the oldest completed write into the base
    if (ls.hist.size() > REF_HIST_MAX && ls.hist[0].t_end != REF_NEVER) begin
      wr_rec old = ls.hist[0];
      if (old.definite) begin
        ls.base_data = merge_bytes(ls.base_data, old.data, old.strb);
        ls.base_t = old.t_end;
      end
      ls.hist.delete(0);
    end
  endfunction

  // Mark the unfinished writes that a line value sent home already carries, so
  // that their B does not make the line dirty again. A byte that a later write
  // of the device may have replaced is not compared, because the B of a write
  // can be held behind its ID's order until after a later write of the line
  // has completed and the line has been written back.
  function void rdc_ref::writes_delivered(input line_rec ls, input data_t data);
    foreach (ls.hist[i]) begin
      wr_rec r = ls.hist[i];
      if (!r.host && r.t_end == REF_NEVER) begin
        data_t mask = strb_mask(r.strb);
        for (int later = i + 1; later < ls.hist.size(); later++) begin
          if (!ls.hist[later].host) mask &= ~strb_mask(ls.hist[later].strb);
        end
        if ((data & mask) == (r.data & mask)) r.delivered = 1;
      end
    end
  endfunction

  // Forget device-held values after a line was lost
  function void rdc_ref::revert_to_home(input line_rec ls);
    wr_rec keep[$];
    foreach (ls.hist[i]) begin
      if (ls.hist[i].t_end == REF_NEVER) keep.push_back(ls.hist[i]);
    end
    ls.hist = keep;
    ls.base_known = ls.home_known;
    ls.base_data = ls.home_data;
    ls.base_t = now();
    mark_clean(ls);
  endfunction

  // ---------------------------------------------------------------------------
  // Value check
  //
  // A byte may hold the value of any write that started before the read ended
  // and was not overwritten by a write that completed before the read began.
  // Host-side writes are ordered against the host's ordering point of the
  // read instead (GO for a speculative delivery).

  function bit rdc_ref::value_ok(input line_rec ls, input data_t data, input stamp_t dev_lo,
                                 input stamp_t dev_hi, input stamp_t host_lo, input stamp_t host_hi,
                                 input int port, input stamp_t rs, output string why);
    why = "";
    for (int b = 0; b < REF_STRB_W; b++) begin
      if (!byte_ok(ls, b, byte_of(data, b), dev_lo, dev_hi, host_lo, host_hi, port, rs)) begin
        why = byte_why(ls, b, byte_of(data, b));
        return 0;
      end
    end

    // Take the first value seen of a line nobody described
    if (!ls.base_known && ls.hist.size() == 0) begin
      ls.base_known = 1;
      ls.base_data = data;
      ls.base_t = 0;
    end
    return 1;
  endfunction

  function bit rdc_ref::byte_ok(input line_rec ls, input int b, input bit [7:0] got,
                                input stamp_t dev_lo, input stamp_t dev_hi, input stamp_t host_lo,
                                input stamp_t host_hi, input int port, input stamp_t rs);
    stamp_t threshold = 0;
    bit covered = ls.base_known;

    // Find the newest write that surely overwrote older ones
    if (ls.base_known && ls.base_t < dev_lo) threshold = ls.base_t;
    foreach (ls.hist[i]) begin
      wr_rec r = ls.hist[i];
      if (r.strb[b] && r.definite && r.t_end != REF_NEVER) begin
        if (r.host ? (r.t_end < host_lo) : (r.t_end < dev_lo)) begin
          if (r.t_start > threshold) threshold = r.t_start;
        end
      end
    end

    // Look for a candidate with this value
    if (ls.base_known && ls.base_t >= threshold && byte_of(ls.base_data, b) == got) return 1;
    foreach (ls.hist[i]) begin
      wr_rec r = ls.hist[i];
      if (r.strb[b]) begin
        covered = 1;
        if (byte_of(r.data, b) == got && r.t_end >= threshold) begin
          if (r.host ? (r.t_start <= host_hi) :
              (r.t_start <= dev_hi && !(r.port == port && r.aw_t > rs)))
            return 1;
        end
      end
    end
    return !covered;
  endfunction

  function string rdc_ref::byte_why(input line_rec ls, input int b, input bit [7:0] got);
    string why;
    int shown = 0;
    why = $sformatf(
        "byte %0d is 0x%02h, base 0x%02h (known %0d)",
        b,
        got,
        byte_of(
            ls.base_data, b
        ),
        ls.base_known
    );
    for (int i = ls.hist.size() - 1; i >= 0 && shown < 4; i--) begin
      wr_rec r = ls.hist[i];
      if (r.strb[b]) begin
        why = {
          why,
          $sformatf(
              ", write 0x%02h port %0d [%0d..%0d]", byte_of(r.data, b), r.port, r.t_start, r.t_end
          )
        };
        shown++;
      end
    end
    return why;
  endfunction

  function void rdc_ref::check_value(input string what, input line_t line, input data_t data,
                                     input stamp_t dev_lo, input stamp_t dev_hi,
                                     input stamp_t host_lo, input stamp_t host_hi, input int port,
                                     input stamp_t rs);
    string   why;
    line_rec ls = get_line(line);
    if (!value_ok(ls, data, dev_lo, dev_hi, host_lo, host_hi, port, rs, why))
      fail($sformatf("%s of %s returned a value no write explains: %s", what, line_str(line), why));
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup ports

  function void rdc_ref::axi_ar(input int port, input int unsigned id,
                                input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                input logic [2:0] size, input logic [1:0] burst);
    rd_burst b = new();
    if (in_reset) fail($sformatf("AR accepted on port %0d during reset", port));
    init_seen = 1;
    b.id = id;
    b.len = int'(len);
    b.beat = 0;
    b.unsup = unsupported(len, size, burst);
    b.rs = now();
    burst_lines(addr, len, burst, b.lines);
    rd_q[port].push_back(b);
    if (!b.unsup && live_reg[REF_REG_CTRL][0]) line_count[port] += int'(len) + 1;
  endfunction

  function void rdc_ref::axi_r(input int port, input int unsigned id,
                               input logic [REF_DATA_W-1:0] data, input logic [1:0] resp,
                               input logic last, input logic [6:0] ruser);
    int idx = -1;
    rd_burst b;
    line_t line;
    line_rec ls;

    // Find the oldest burst of this ID
    for (int i = 0; i < rd_q[port].size(); i++) begin
      if (idx < 0 && rd_q[port][i].id == id) idx = i;
    end
    if (idx < 0) begin
      fail($sformatf("R on port %0d with ID 0x%0h and no outstanding read", port, id));
      return;
    end
    b = rd_q[port][idx];
    line = b.lines[b.beat];
    ls = get_line(line);

    // Check framing
    if (last !== (b.beat == b.len))
      fail($sformatf(
           "RLAST %0b on beat %0d of a %0d-beat read, port %0d ID 0x%0h",
           last,
           b.beat,
           b.len + 1,
           port,
           id
           ));

    // Check the response
    if (b.unsup) begin
      if (resp !== 2'(REF_RESP_SLVERR))
        fail($sformatf("unsupported read burst answered %0d, port %0d", resp, port));
    end else if (resp === 2'(REF_RESP_SLVERR)) begin
      if (!dm_error_in(ls, b.rs))
        fail($sformatf(
             "SLVERR for %s on port %0d without a device-memory read error", line_str(line), port));
    end else if (resp !== 2'(REF_RESP_OKAY)) begin
      fail($sformatf("RRESP %0d on port %0d", resp, port));
    end else if ($isunknown(data)) begin
      fail($sformatf("unknown bits in R data of %s on port %0d", line_str(line), port));
    end else if (ruser[6] === 1'b1) begin
      spec_rec s = spec[port][ruser[5:0]];
      if (s.valid)
        fail($sformatf("port %0d reused speculation ID %0d before its event", port, ruser[5:0]));
      // A beat of a host fill from before a flip to device can still leave after it
      if (bias_of(line) == REF_BIAS_DEVICE && !host_filled(ls))
        fail($sformatf("speculative beat for device-bias %s on port %0d", line_str(line), port));
      s.valid = 1;
      s.line = line;
      s.data = data;
      s.rs = b.rs;
      s.tr = now();
      spec_limit_take(port, int'(ruser[5:0]), line);
    end else begin
      if (ruser !== 7'd0) fail($sformatf("RUSER 0x%0h on a final beat, port %0d", ruser, port));
      flip_served_check(line, b.rs, $sformatf("read on port %0d", port));
      check_value($sformatf("read on port %0d", port), line, data, b.rs, now(), b.rs, now(), port,
                  b.rs);
      n_reads_checked++;
    end

    // Retire the beat
    b.beat++;
    if (b.beat > b.len) rd_q[port].delete(idx);
  endfunction

  function void rdc_ref::axi_aw(input int port, input int unsigned id,
                                input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                input logic [2:0] size, input logic [1:0] burst);
    wr_burst b = new();
    if (in_reset) fail($sformatf("AW accepted on port %0d during reset", port));
    init_seen = 1;
    b.id = id;
    b.len = int'(len);
    b.beats = 0;
    b.unsup = unsupported(len, size, burst);
    b.aw_t = now();
    burst_lines(addr, len, burst, b.lines);
    aw_q[port].push_back(b);
    b_q[port].push_back(b);
    if (!b.unsup && live_reg[REF_REG_CTRL][0]) line_count[port] += int'(len) + 1;

    // Take W beats that came first
    while (w_early_data[port].size() > 0 && aw_q[port].size() > 0) begin
      attach_w(port, w_early_data[port].pop_front(), w_early_strb[port].pop_front(),
               w_early_last[port].pop_front(), w_early_t[port].pop_front());
    end
  endfunction

  function void rdc_ref::axi_w(input int port, input logic [REF_DATA_W-1:0] data,
                               input logic [REF_STRB_W-1:0] strb, input logic last);
    if (in_reset) fail($sformatf("W accepted on port %0d during reset", port));
    if ($isunknown(data & strb_mask(strb)))
      fail($sformatf("testbench: unknown W data on port %0d", port));
    if (aw_q[port].size() == 0) begin
      w_early_data[port].push_back(data);
      w_early_strb[port].push_back(strb);
      w_early_last[port].push_back(last === 1'b1);
      w_early_t[port].push_back(now());
    end else begin
      attach_w(port, data, strb, last === 1'b1, now());
    end
  endfunction

  function void rdc_ref::attach_w(input int port, input data_t data, input strb_t strb,
                                  input bit last, input stamp_t t);
    wr_burst b = aw_q[port][0];
    line_t   line = b.lines[b.beats];

    if (last != (b.beats == b.len))
      fail($sformatf(
           "testbench: WLAST %0b on beat %0d of a %0d-beat write, port %0d",
           last,
           b.beats,
           b.len + 1,
           port
           ));

    // Record the line write as in flight
    if (!b.unsup && strb != '0) begin
      line_rec ls = get_line(line);
      wr_rec   rec = new();
      rec.data = data;
      rec.strb = strb;
      rec.t_start = (t > b.aw_t) ? t : b.aw_t;
      rec.t_end = REF_NEVER;
      rec.aw_t = b.aw_t;
      rec.port = port;
      rec.host = 0;
      rec.definite = 1;
      add_write(ls, rec);
      ls.wr_inflight++;
      ls.wr_since_clean = 1;
      b.recs.push_back(rec);
      b.rec_lines.push_back(line);
    end

    b.beats++;
    if (b.beats > b.len) void'(aw_q[port].pop_front());
  endfunction

  function void rdc_ref::axi_b(input int port, input int unsigned id, input logic [1:0] resp);
    int idx = -1;
    wr_burst b;
    bit any_error = 0;

    // Find the oldest write of this ID
    for (int i = 0; i < b_q[port].size(); i++) begin
      if (idx < 0 && b_q[port][i].id == id) idx = i;
    end
    if (idx < 0) begin
      fail($sformatf("B on port %0d with ID 0x%0h and no outstanding write", port, id));
      return;
    end
    b = b_q[port][idx];
    b_q[port].delete(idx);
    if (b.beats <= b.len)
      fail($sformatf("B on port %0d ID 0x%0h before the last W beat", port, id));

    // Check the response
    foreach (b.rec_lines[i]) begin
      if (dm_error_in(get_line(b.rec_lines[i]), b.aw_t)) any_error = 1;
    end
    if (b.unsup) begin
      if (resp !== 2'(REF_RESP_SLVERR))
        fail($sformatf("unsupported write burst answered %0d, port %0d", resp, port));
    end else if (resp === 2'(REF_RESP_SLVERR)) begin
      if (!any_error)
        fail($sformatf("write SLVERR on port %0d without a device-memory read error", port));
    end else if (resp !== 2'(REF_RESP_OKAY)) begin
      fail($sformatf("BRESP %0d on port %0d", resp, port));
    end

    // Complete the line writes
    foreach (b.recs[i]) begin
      line_rec ls = get_line(b.rec_lines[i]);
      wr_rec   rec = b.recs[i];
      rec.t_end = now();
      ls.wr_inflight--;
      flip_served_check(ls.line, b.aw_t, $sformatf("write on port %0d", port));
      if (resp === 2'(REF_RESP_SLVERR) && dm_error_in(ls, b.aw_t)) rec.definite = 0;
      if (rec.definite) begin
        n_writes++;
        if (rec.delivered) continue;
        ls.wr_since_clean = 1;
        if (bias_of(ls.line) == REF_BIAS_DEVICE) ls.dev_line = 1;
        if (ls.state == REF_ST_E || ls.state == REF_ST_M || !is_host_bias(ls.line)) ls.dirty = 1;
        else if (ls.own_end_t < rec.t_start)
          fail($sformatf(
               "write to %s on port %0d completed while the device held it in %0d",
               line_str(
                   ls.line
               ),
               port,
               ls.state
               ));
      end
    end
  endfunction

  function void rdc_ref::spec_event(input int port, input logic [5:0] spec_id, input logic squash);
    spec_rec s = spec[port][spec_id];
    line_rec ls;
    attempt_rec a;
    int candidates = 0;
    string why = "";
    string value_why;

    if (!s.valid) begin
      fail($sformatf("sideband event on port %0d for speculation ID %0d with no beat", port, spec_id
           ));
      return;
    end
    s.valid = 0;
    spec_limit_give(port, int'(spec_id), squash);
    trace($sformatf(
          "%s port %0d ID %0d %s", squash ? "squash" : "commit", port, spec_id, line_str(s.line)));
    if (s.tr == now())
      fail($sformatf("sideband event on port %0d ID %0d in the cycle of its R beat", port, spec_id
           ));
    if (squash) begin
      squash_cause_check(port, spec_id, s);
      n_squashes++;
      if (live_reg[REF_REG_CTRL][0]) squash_count++;
      return;
    end

    // Find an attempt that can have delivered the beat. An R beat held back by
    // the per-ID order can leave after a newer request for its line, so every
    // attempt whose data came before the beat and whose GO did not come before
    // the read was accepted is a candidate.
    n_commits++;
    ls = get_line(s.line);
    for (int i = ls.attempts.size() - 1; i >= 0 && a == null; i--) begin
      attempt_rec c = ls.attempts[i];
      if (c.req_t >= s.tr) continue;
      if (c.opcode != REF_RD_OWN_NODATA && !(c.data_seen && c.data_time < s.tr)) continue;
      if ((c.go_seen || c.retried) && c.go_t < s.rs) continue;
      candidates++;
      if (c.poisoned || c.retried) begin
        why = $sformatf("delivered from a %s attempt", c.poisoned ? "poisoned" : "retried");
        continue;
      end
      if (!c.go_seen || c.go_t > now()) begin
        why = "before GO";
        continue;
      end
      if (!spec_value_ok(ls, c, s, port, value_why)) begin
        why = {"with a value no write explains: ", value_why};
        continue;
      end
      a = c;
    end
    if (a == null) begin
      if (candidates == 0) why = "with no host data delivered before the beat";
      fail($sformatf("commit on port %0d ID %0d for %s %s", port, spec_id, line_str(s.line), why));
      return;
    end
    n_reads_checked++;
  endfunction

  // A committed beat holds its attempt's host data with device writes over it,
  // or a value of the line's history as the host ordered it at GO
  function bit rdc_ref::spec_value_ok(input line_rec ls, input attempt_rec a, input spec_rec s,
                                      input int port, output string why);
    why = "";
    for (int b = 0; b < REF_STRB_W; b++) begin
      bit [7:0] got = byte_of(s.data, b);
      bit ok = a.data_seen && byte_of(a.host_data, b) == got;
      foreach (ls.hist[i]) begin
        wr_rec r = ls.hist[i];
        if (!ok && !r.host && r.strb[b] && byte_of(
                r.data, b
            ) == got && r.t_start <= s.tr && r.t_end >= a.req_t &&
                !(r.port == port && r.aw_t > s.rs))
          ok = 1;
      end
      if (!ok) ok = byte_ok(ls, b, got, s.rs, s.tr, a.go_t, a.go_t, port, s.rs);
      if (!ok) begin
        why = byte_why(ls, b, got);
        return 0;
      end
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Host coherence port

  function void rdc_ref::rd_check(input attempt_rec a);
    line_rec ls = get_line(a.line);
    bit [1:0] bias = bias_of(a.line);
    bit lenient = bias == REF_BIAS_TO_DEVICE;

    a.region_bias = bias;
    flip_rd_check(a);
    if (in_reset) fail("read-type request during reset");
    if (a.tag[7]) fail($sformatf("host tag 0x%02h has bit 7 set", a.tag));
    if (a.opcode > REF_RD_OWN_NODATA) fail($sformatf("read lane opcode %0d", a.opcode));
    if (bias == REF_BIAS_DEVICE)
      fail($sformatf("read-type request for device-bias %s", line_str(a.line)));
    if (bias == REF_BIAS_TO_DEVICE && a.opcode == REF_RD_SHARED &&
        now() > op_start_t + REF_OLD_STATE)
      fail($sformatf("RdShared for %s during a host-to-device flip", line_str(a.line)));
    if (ls.cur != null)
      fail($sformatf(
           "second read-type request for %s (tags 0x%02h, 0x%02h)",
           line_str(
               a.line
           ),
           ls.cur.tag,
           a.tag
           ));
    if (ls.owe_clean)
      fail($sformatf("request for %s before the CleanEvict of its poisoned grant", line_str(a.line)
           ));
    if (!lenient) begin
      if (ls.dirty)
        fail($sformatf("request for %s, which the device holds dirty", line_str(a.line)));
      else if (ls.state == REF_ST_E || ls.state == REF_ST_M)
        fail($sformatf(
             "request %0d for %s, which the device holds in %s",
             a.opcode,
             line_str(
                 a.line
             ),
             ls.state == REF_ST_E ? "E" : "M"
             ));
    end

    // An S line is either upgraded or was dropped silently
    a.upgrade = (a.opcode != REF_RD_SHARED) && ls.state == REF_ST_S;
    if (a.opcode == REF_RD_SHARED && ls.state == REF_ST_S) set_state(ls, REF_ST_I);
    ls.cur = a;
    ls.attempts.push_back(a);
    if (ls.attempts.size() > REF_ATTEMPT_HIST) void'(ls.attempts.pop_front());
    tags[a.tag] = a;
  endfunction

  function void rdc_ref::host_rd_present(input int opcode, input logic [REF_LINE_W-1:0] line,
                                         input logic [7:0] tag);
    attempt_rec a;
    if (tags.exists(tag)) begin
      if (tags[tag].line == line && !tags[tag].accepted) return;
    end
    a = new();
    a.opcode = opcode;
    a.tag = tag;
    a.line = line;
    a.req_t = now();
    a.accepted = 0;
    if (tags.exists(tag)) fail($sformatf("host tag 0x%02h reused before its attempt ended", tag));
    if (snoop_pending(line))
      fail($sformatf(
           "read-type request for %s presented while its snoop is unanswered", line_str(line)));
    rd_check(a);
  endfunction

  function void rdc_ref::host_rd_req(input int opcode, input logic [REF_LINE_W-1:0] line,
                                     input logic [7:0] tag);
    attempt_rec a;
    n_host_reqs++;
    trace($sformatf("request %0d %s tag 0x%02h", opcode, line_str(line), tag));
    if (tags.exists(tag)) begin
      a = tags[tag];
      if (!a.accepted && a.line == line && a.opcode == opcode) begin
        a.accepted = 1;
        a.req_t = now();
        return;
      end
      fail($sformatf("host tag 0x%02h reused before its attempt ended", tag));
    end
    a = new();
    a.opcode = opcode;
    a.tag = tag;
    a.line = line;
    a.req_t = now();
    a.accepted = 1;
    rd_check(a);
  endfunction

  function void rdc_ref::end_attempt(input attempt_rec a);
    line_rec ls = get_line(a.line);
    a.ended = 1;
    if (tags.exists(a.tag) && tags[a.tag] == a) tags.delete(a.tag);
    if (ls.cur == a) ls.cur = null;
  endfunction

  function void rdc_ref::host_ev_present(input int opcode, input logic [REF_LINE_W-1:0] line);
    if (!ev_presented || ev_line != line) begin
      if (snoop_pending(line))
        fail($sformatf(
             "evict %0d for %s presented while its snoop is unanswered", opcode, line_str(line)));
    end
    ev_presented = 1;
    ev_line = line;
  endfunction

  function void rdc_ref::host_ev_req(input int opcode, input logic [REF_LINE_W-1:0] line,
                                     input logic [REF_DATA_W-1:0] data);
    line_rec ls = get_line(line);
    bit [1:0] bias = bias_of(line);
    bit lenient = bias == REF_BIAS_TO_DEVICE;
    bit owned = ls.state == REF_ST_E || ls.state == REF_ST_M;

    n_evicts++;
    ev_presented = 0;
    trace($sformatf("evict %0d %s", opcode, line_str(line)));
    flip_ev_check(ls, opcode);
    if (opcode == REF_DIRTY_EVICT) writeback_seen(ls, "DirtyEvict");
    if (in_reset) fail("evict during reset");
    if (bias == REF_BIAS_DEVICE) fail($sformatf("evict for device-bias %s", line_str(line)));

    if (opcode == REF_DIRTY_EVICT) begin
      if ((!owned || ls.owe_clean) && !lenient)
        fail($sformatf(
             "DirtyEvict of %s, which the device does not own (state %0d)", line_str(line), ls.state
             ));
      else if (!modified(ls) && ls.state != REF_ST_M && !lenient)
        fail($sformatf("DirtyEvict of unmodified %s", line_str(line)));
      if ($isunknown(data))
        fail($sformatf("unknown bits in DirtyEvict data of %s", line_str(line)));
      else check_value("DirtyEvict", line, data, now(), now(), now(), now(), -1, now());
      ls.home_known = 1;
      ls.home_data  = data;
      writes_delivered(ls, data);
    end else begin
      if (!owned && !lenient)
        fail($sformatf(
             "CleanEvict of %s, which the device does not own (state %0d)", line_str(line), ls.state
             ));
      else if (!ls.owe_clean && ls.state == REF_ST_M)
        fail($sformatf("CleanEvict of %s held in M loses its data", line_str(line)));
      else if (!ls.owe_clean && ls.dirty)
        fail($sformatf("CleanEvict of modified %s loses its data", line_str(line)));
    end

    set_state(ls, REF_ST_I);
    ls.owe_clean = 0;
    mark_clean(ls);
    ls.evict_t  = now() + 1;
    ls.evict_op = opcode;
  endfunction

  function void rdc_ref::host_go(input logic [7:0] tag, input int kind);
    attempt_rec a;
    line_rec ls;

    trace($sformatf("GO %0d tag 0x%02h", kind, tag));
    if (in_reset) fail("testbench: GO during reset");
    if (!tags.exists(tag)) begin
      protocol_cause = 1;
      return;
    end
    a = tags[tag];
    if (a.go_seen || (kind == REF_GO_S && a.opcode != REF_RD_SHARED) ||
        (kind == REF_GO_M && a.opcode == REF_RD_SHARED)) begin
      protocol_cause = 1;
      return;
    end
    ls = get_line(a.line);

    // Retry ends the attempt at once
    if (kind == REF_GO_RETRY) begin
      if (live_reg[REF_REG_CTRL][0]) retry_count++;
      a.retried = 1;
      a.go_t = now();
      end_attempt(a);
      return;
    end

    a.go_seen = 1;
    a.go_kind = kind;
    a.go_t = now();
    if (a.poisoned) begin
      if (kind == REF_GO_S) set_state(ls, REF_ST_S);
      else begin
        set_state(ls, kind == REF_GO_M ? REF_ST_M : REF_ST_E);
        ls.owe_clean = 1;
      end
    end else begin
      // A walk upgrade is installed in E whatever its GO
      if (kind == REF_GO_S) set_state(ls, REF_ST_S);
      else if (kind == REF_GO_M && !walk_grant(a)) set_state(ls, REF_ST_M);
      else set_state(ls, REF_ST_E);
      mark_clean(ls);
      ls.dirty = (kind == REF_GO_M) && !walk_grant(a);
      flip_go(a);
    end
    if (a.opcode == REF_RD_OWN_NODATA || a.data_seen) end_attempt(a);
  endfunction

  function void rdc_ref::host_data(input logic [7:0] tag, input logic [REF_DATA_W-1:0] data);
    attempt_rec a;
    line_rec ls;

    trace($sformatf("data tag 0x%02h", tag));
    if (in_reset) fail("testbench: host data during reset");
    if (!tags.exists(tag)) begin
      protocol_cause = 1;
      return;
    end
    a = tags[tag];
    if (a.opcode == REF_RD_OWN_NODATA || a.data_seen) begin
      protocol_cause = 1;
      return;
    end
    a.data_seen = 1;
    a.data_time = now();
    a.host_data = data;

    // Learn a line nobody described
    ls = get_line(a.line);
    if (!ls.base_known && !$isunknown(data)) begin
      ls.base_known = 1;
      ls.base_data = data;
      ls.base_t = 0;
      if (!ls.home_known) begin
        ls.home_known = 1;
        ls.home_data  = data;
      end
    end
    if (a.go_seen) end_attempt(a);
  endfunction

  function void rdc_ref::snoop(input int opcode, input logic [REF_LINE_W-1:0] line,
                               input logic [7:0] id);
    line_rec  ls = get_line(line);
    snoop_rec s = new();

    n_snoops++;
    trace($sformatf("snoop %0d %s ID 0x%02h", opcode, line_str(line), id));
    if (in_reset) fail("snoop accepted during reset");
    s.opcode = opcode;
    s.line = line;
    s.id = int'(id);
    s.t = now();
    s.state = ls.state;
    s.owe_clean = ls.owe_clean;
    s.dirty = ls.dirty;
    s.pending = ls.cur != null && !ls.cur.go_seen;
    s.upgrade = s.pending && ls.cur.upgrade;
    s.device_bias = bias_of(line) == REF_BIAS_DEVICE;
    s.to_device = bias_of(line) == REF_BIAS_TO_DEVICE;

    // Check the host rule for flipping regions, past the cycles in which a snoop
    // sent before the commit can still be accepted
    if ((s.to_device || bias_of(line) == REF_BIAS_TO_HOST) && !s.pending &&
        now() > op_start_t + REF_OLD_STATE)
      fail($sformatf("testbench: snoop %0d of %s during a flip with no request of the line open",
                     opcode, line_str(line)));

    // SnpInv before GO poisons the attempt
    if (s.pending && opcode == REF_SNP_INV) ls.cur.poisoned = 1;
    if (s.device_bias) protocol_cause = 1;
    snoop_after_earlier(s);
    snoop_q.push_back(s);
  endfunction

  function void rdc_ref::snoop_rsp(input int opcode, input logic [7:0] id,
                                   input logic [REF_DATA_W-1:0] data);
    snoop_rec s;
    line_rec ls;
    bit allow_i = 0;
    bit allow_s = 0;
    bit allow_m = 0;
    bit evicted;

    if (snoop_q.size() == 0) begin
      fail($sformatf("snoop response 0x%02h with no snoop outstanding", id));
      return;
    end
    s  = snoop_q.pop_front();
    ls = get_line(s.line);
    trace($sformatf("snoop response %0d ID 0x%02h for %s", opcode, id, line_str(s.line)));
    if (s.id != int'(id))
      fail($sformatf(
           "snoop response ID 0x%02h, expected 0x%02h (responses in snoop order)", id, s.id));

    // Work out the legal responses
    evicted = ls.evict_t > s.t || ls.dm_done_t > s.t;
    if (s.device_bias) begin
      allow_i = 1;
    end else if (s.pending) begin
      allow_i = 1;
      allow_s = (s.opcode != REF_SNP_INV) && s.upgrade;
    end else begin
      case (s.state)
        REF_ST_I: allow_i = 1;
        REF_ST_S: begin
          allow_i = 1;
          allow_s = s.opcode != REF_SNP_INV;
        end
        default: begin
          if (s.owe_clean) begin
            allow_i = 1;
            allow_s = s.opcode != REF_SNP_INV;
          end else if (s.state == REF_ST_M) begin
            allow_m = 1;
          end else begin
            allow_m = modified(ls);
            allow_i = !s.dirty && s.opcode == REF_SNP_INV;
            allow_s = !s.dirty && s.opcode != REF_SNP_INV;
          end
        end
      endcase
      // A host-to-device flip takes lines without installing them
      if (s.to_device) allow_i = 1;

      // An evict accepted meanwhile was presented first and answers for the line
      if (evicted) begin
        allow_i = 1;
        allow_s = 0;
        allow_m = 0;
      end
    end

    if (!((opcode == REF_RSP_I && allow_i) || (opcode == REF_RSP_S && allow_s) ||
          (opcode == REF_RSP_FWD_M && allow_m))) begin
      fail($sformatf(
           "snoop %0d to %s answered %0d; state %0d%s%s%s%s, allowed I%0b S%0b FwdM%0b",
           s.opcode,
           line_str(
               s.line
           ),
           opcode,
           s.state,
           s.dirty ? " dirty" : "",
           s.pending ? " request outstanding" : "",
           s.owe_clean ? " poisoned grant" : "",
           evicted ? " evicted since" : "",
           allow_i,
           allow_s,
           allow_m
           ));
    end

    // Check forwarded data
    if (opcode == REF_RSP_FWD_M) begin
      writeback_seen(ls, "RspFwdM");
      if ($isunknown(data)) fail($sformatf("unknown bits in RspFwdM data of %s", line_str(s.line)));
      else check_value("RspFwdM", s.line, data, s.t, now(), s.t, now(), -1, s.t);
      ls.home_known = 1;
      ls.home_data  = data;
      writes_delivered(ls, data);
      mark_clean(ls);
    end

    // Apply the new state unless something newer has set it
    if (s.pending) begin
      if (s.opcode == REF_SNP_INV && ls.state == REF_ST_S && ls.state_t <= s.t)
        set_state(ls, REF_ST_I);
    end else if (!evicted && ls.state_t <= s.t && !s.device_bias) begin
      case (opcode)
        REF_RSP_I: begin
          set_state(ls, REF_ST_I);
          ls.owe_clean = 0;
        end
        REF_RSP_S: begin
          if (s.opcode == REF_SNP_DATA) begin
            set_state(ls, REF_ST_S);
            ls.owe_clean = 0;
          end
        end
        REF_RSP_FWD_M: begin
          if (s.opcode == REF_SNP_INV) set_state(ls, REF_ST_I);
          else if (s.opcode == REF_SNP_DATA) set_state(ls, REF_ST_S);
          else set_state(ls, REF_ST_E);
        end
        default: ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Device-memory port

  function void rdc_ref::dm_ar(input int unsigned id, input logic [REF_ADDR_W-1:0] addr);
    line_t   line = addr[REF_ADDR_W-1:6];
    line_rec ls = get_line(line);
    dm_rec   r = new();

    n_dm++;
    if (in_reset) fail("device-memory read during reset");
    if (addr[5:0] != 0) fail($sformatf("device-memory read address 0x%0h not line aligned", addr));
    if (is_host_bias(line)) fail($sformatf("device-memory read of host-bias %s", line_str(line)));
    if (bias_of(line) == REF_BIAS_TO_HOST && now() > op_start_t + REF_OLD_STATE)
      fail($sformatf("device-memory read of %s during a device-to-host flip", line_str(line)));
    if (dm_rd_out.exists(id)) fail($sformatf("device-memory read ID 0x%0h in use", id));
    if (ls.dm_writes > 0 || ls.dm_fails > 0)
      fail($sformatf("device-memory read of %s while its write is outstanding", line_str(line)));
    r.id = id;
    r.line = line;
    r.t = now();
    dm_rd_out[id] = r;
    ls.dm_reads++;
  endfunction

  function void rdc_ref::dm_r(input int unsigned id, input logic [REF_DATA_W-1:0] data,
                              input logic [1:0] resp);
    dm_rec   r;
    line_rec ls;
    if (!dm_rd_out.exists(id)) begin
      fail($sformatf("testbench: device-memory R with ID 0x%0h not outstanding", id));
      return;
    end
    r = dm_rd_out[id];
    dm_rd_out.delete(id);
    ls = get_line(r.line);
    ls.dm_reads--;
    if (resp >= 2'd2) begin
      ls.dm_err_t.push_back(now());
      if (ls.dm_err_t.size() > 4) void'(ls.dm_err_t.pop_front());
      if (!dm_read_cause && !dm_write_cause) begin
        err_line_valid = 1;
        err_line = r.line;
      end
      dm_read_cause = 1;
      return;
    end
    ls.dev_line = 1;
    ls.bias_unsure = 0;
    if (!ls.base_known && !$isunknown(data)) begin
      ls.base_known = 1;
      ls.base_data = data;
      ls.base_t = 0;
      if (!ls.home_known) begin
        ls.home_known = 1;
        ls.home_data  = data;
      end
    end
    mark_clean(ls);
  endfunction

  function void rdc_ref::dm_aw(input int unsigned id, input logic [REF_ADDR_W-1:0] addr);
    line_t   line = addr[REF_ADDR_W-1:6];
    line_rec ls = get_line(line);
    dm_rec   r = new();

    n_dm++;
    if (in_reset) fail("device-memory write during reset");
    if (addr[5:0] != 0) fail($sformatf("device-memory write address 0x%0h not line aligned", addr));
    if (is_host_bias(line)) fail($sformatf("device-memory write of host-bias %s", line_str(line)));
    if (dm_wr_out.exists(id)) fail($sformatf("device-memory write ID 0x%0h in use", id));
    foreach (dm_aw_q[i]) begin
      if (dm_aw_q[i].id == id) fail($sformatf("device-memory write ID 0x%0h in use", id));
    end
    r.id = id;
    r.line = line;
    r.t = now();
    dm_aw_q.push_back(r);
    ls.dm_writes++;
    while (dm_w_early.size() > 0 && dm_aw_q.size() > 0) attach_dm_w(dm_w_early.pop_front());
  endfunction

  function void rdc_ref::dm_w(input logic [REF_DATA_W-1:0] data, input logic [REF_STRB_W-1:0] strb,
                              input logic last);
    if (strb !== '1) fail("device-memory write strobes not all ones");
    if (last !== 1'b1) fail("device-memory WLAST not set");
    if ($isunknown(data)) fail("unknown bits in device-memory write data");
    if (dm_aw_q.size() == 0) dm_w_early.push_back(data);
    else attach_dm_w(data);
  endfunction

  function void rdc_ref::attach_dm_w(input data_t data);
    dm_rec   r = dm_aw_q.pop_front();
    line_rec ls = get_line(r.line);
    r.data = data;

    // A retry carries the same line
    if (ls.dm_fails > 0) begin
      if (data != ls.dm_retry_data)
        fail($sformatf("device-memory write retry of %s with other data", line_str(r.line)));
    end else begin
      writeback_seen(ls, "device-memory write");
      flip_dm_check(ls);
      ls.wb_inflight++;
      if (!modified(ls))
        fail($sformatf("device-memory write-back of unmodified %s", line_str(r.line)));
      check_value("device-memory write", r.line, data, now(), now(), now(), now(), -1, now());
      ls.dm_retry_data = data;
      writes_delivered(ls, data);
    end
    dm_wr_out[r.id] = r;
  endfunction

  function void rdc_ref::dm_b(input int unsigned id, input logic [1:0] resp);
    dm_rec   r;
    line_rec ls;
    if (!dm_wr_out.exists(id)) begin
      fail($sformatf("testbench: device-memory B with ID 0x%0h not outstanding", id));
      return;
    end
    r = dm_wr_out[id];
    dm_wr_out.delete(id);
    ls = get_line(r.line);
    ls.dm_writes--;

    // Count failures up to the drop
    if (resp >= 2'd2) begin
      ls.dm_fails++;
      if (ls.dm_fails > REF_DM_WRITE_RETRIES) begin
        if (ls.wb_inflight > 0) ls.wb_inflight--;
        if (op_busy && !op_lost) begin
          op_lost   = 1;
          op_lost_t = now();
        end
        if (!dm_read_cause && !dm_write_cause) begin
          err_line_valid = 1;
          err_line = r.line;
        end
        dm_write_cause = 1;
        ls.dm_fails = 0;
        revert_to_home(ls);
        set_state(ls, REF_ST_I);
      end
      return;
    end

    ls.dm_fails = 0;
    if (ls.wb_inflight > 0) ls.wb_inflight--;
    if (op_busy) n_op_writebacks++;
    ls.home_known = 1;
    ls.home_data  = r.data;
    mark_clean(ls);
    ls.dm_done_t = now() + 1;

    // A host-bias line leaving during a host-to-device flip is no longer held
    if (bias_of(r.line) == REF_BIAS_TO_DEVICE) set_state(ls, REF_ST_I);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers

  function bit [31:0] rdc_ref::reg_mask(input int unsigned addr);
    case (addr)
      REF_REG_CTRL: return 32'h0000_0001;
      REF_REG_HDM_BASE_LO: return 32'hE000_0000;
      REF_REG_HDM_BASE_HI: return 32'h000F_FFFF;
      REF_REG_PORT_PART: return 32'h0000_7777;
      REF_REG_WALK_QUOTA: return 32'h0000_0007;
      REF_REG_FLIP_CMD: return 32'h8000_01FF;
      REF_REG_RANGE_BASE_LO: return 32'hFFFF_FFC0;
      REF_REG_RANGE_BASE_HI: return 32'h000F_FFFF;
      REF_REG_RANGE_CMD: return 32'h8000_033F;
      REF_REG_IRQ_EN: return 32'h0000_001F;
      default: begin
        if (addr >= REF_REG_WAY_MASK0 && addr < REF_REG_WAY_MASK0 + 4 * REF_PARTS)
          return 32'h0000_FFFF;
        return 32'h0;
      end
    endcase
  endfunction

  function bit [31:0] rdc_ref::reg_reset(input int unsigned addr);
    if (addr == REF_REG_CTRL) return 32'h1;
    if (addr == REF_REG_WALK_QUOTA) return 32'h2;
    if (addr >= REF_REG_WAY_MASK0 && addr < REF_REG_WAY_MASK0 + 4 * REF_PARTS) return 32'h0000_FFFF;
    return 32'h0;
  endfunction

  function bit rdc_ref::is_shadow_reg(input int unsigned addr);
    return addr != REF_REG_CTRL && addr != REF_REG_IRQ_EN && shadow_reg.exists(addr);
  endfunction

  function bit rdc_ref::is_mapped(input int unsigned addr);
    if (addr[1:0] != 0) return 0;
    if (shadow_reg.exists(addr)) return 1;
    case (addr)
      REF_REG_ID, REF_REG_VERSION, REF_REG_STATUS, REF_REG_COMMIT, REF_REG_ERR_STATUS,
      REF_REG_ERR_ADDR_LO, REF_REG_ERR_ADDR_HI, REF_REG_IRQ_STATUS, REF_REG_SQUASH,
      REF_REG_RETRY:
      return 1;
      default: ;
    endcase
    if (addr >= REF_REG_HIT0 && addr < REF_REG_MISS0 + 4 * REF_PORTS) return 1;
    return addr >= REF_REG_BIAS0 && addr <= REF_REG_BIAS_LAST;
  endfunction

  function void rdc_ref::apb_write(input int unsigned addr, input logic [31:0] data,
                                   input logic [3:0] strb, input logic slverr);
    bit [31:0] bytes_mask;
    bit mapped;

    if (in_reset) fail("APB access during reset");
    for (int i = 0; i < 4; i++) bytes_mask[8*i+:8] = {8{strb[i] === 1'b1}};
    mapped = is_mapped(addr);
    if (slverr !== !mapped)
      fail($sformatf("APB write to 0x%03h answered PSLVERR %0b", addr, slverr));
    if (!mapped) return;

    // Plain registers
    if (shadow_reg.exists(addr)) begin
      shadow_reg[addr] = (shadow_reg[addr] & ~bytes_mask) | (data & bytes_mask & reg_mask(addr));
      if (!is_shadow_reg(addr)) live_reg[addr] = shadow_reg[addr];
    end

    // Actions
    case (addr)
      REF_REG_CTRL: begin
        if (strb[0] && data[1]) begin
          for (int p = 0; p < REF_PORTS; p++) line_count[p] = 0;
          squash_count = 0;
          retry_count  = 0;
        end
      end
      REF_REG_COMMIT: if (strb[0] && data[0]) do_commit();
      REF_REG_IRQ_STATUS: begin
        if (strb[0] && data[4]) begin
          op_done_flag  = 0;
          op_done_stale = 0;
        end
      end
      REF_REG_ERR_STATUS: begin
        if (strb[0] && data[0]) protocol_cause = 0;
        if (strb[0] && data[1]) refused_flag = 0;
        if (strb[0] && data[2]) dm_read_cause = 0;
        if (strb[0] && data[3]) dm_write_cause = 0;
        if (!dm_read_cause && !dm_write_cause) err_line_valid = 0;
      end
      default: ;
    endcase

    // Shadow bias entries
    if (addr >= REF_REG_BIAS0 && addr <= REF_REG_BIAS_LAST) begin
      int word = int'(addr - REF_REG_BIAS0) / 4;
      for (int i = 0; i < 16; i++) begin
        if (strb[i/4] === 1'b1) bias_shadow[16*word+i] = data[2*i];
      end
    end
  endfunction

  function void rdc_ref::do_commit();
    bit refuse = 0;
    bit flip_start = shadow_reg[REF_REG_FLIP_CMD][31];
    bit range_start = shadow_reg[REF_REG_RANGE_CMD][31];
    bit base_change;
    bit any_device = 0;

    // Predict refusal
    base_change = shadow_reg[REF_REG_HDM_BASE_LO] != live_reg[REF_REG_HDM_BASE_LO] ||
                  shadow_reg[REF_REG_HDM_BASE_HI] != live_reg[REF_REG_HDM_BASE_HI];
    for (int r = 0; r < REF_REGIONS; r++) begin
      if (bias_live[r] != REF_BIAS_HOST) any_device = 1;
    end
    for (int i = 0; i < REF_PARTS; i++) begin
      if (shadow_reg[REF_REG_WAY_MASK0+4*i][15:0] == 0) refuse = 1;
    end
    if (!init_seen || op_busy || (flip_start && range_start) || (base_change && any_device))
      refuse = 1;
    if (refuse) begin
      refused_flag = 1;
      return;
    end

    // Copy shadow to live
    foreach (shadow_reg[a]) live_reg[a] = shadow_reg[a];
    for (int r = 0; r < REF_REGIONS; r++) begin
      if (bias_live[r] == REF_BIAS_HOST && bias_shadow[r]) bias_live[r] = REF_BIAS_DEVICE;
      else if (bias_live[r] == REF_BIAS_DEVICE && !bias_shadow[r]) bias_live[r] = REF_BIAS_HOST;
    end

    // Start an operation
    if (flip_start) begin
      bit [1:0] bias_before;
      flip_region = int'(shadow_reg[REF_REG_FLIP_CMD][7:0]);
      flip_target = shadow_reg[REF_REG_FLIP_CMD][8];
      op_busy = 1;
      op_is_flip = 1;
      bias_shadow[flip_region] = flip_target;
      bias_before = bias_live[flip_region];
      if (bias_live[flip_region][0] != flip_target)
        bias_live[flip_region] = flip_target ? REF_BIAS_TO_DEVICE : REF_BIAS_TO_HOST;
      op_begin(1, bias_before);
    end else if (range_start) begin
      op_busy = 1;
      op_is_flip = 0;
      op_begin(0, REF_BIAS_HOST);
    end
    shadow_reg[REF_REG_FLIP_CMD][31] = 0;
    shadow_reg[REF_REG_RANGE_CMD][31] = 0;
    live_reg[REF_REG_FLIP_CMD][31] = 0;
    live_reg[REF_REG_RANGE_CMD][31] = 0;
  endfunction

  function void rdc_ref::op_ended();
    if (!op_busy) return;
    op_finish();
    op_busy = 0;
    if (!op_is_flip) return;
    bias_live[flip_region] = flip_target ? REF_BIAS_DEVICE : REF_BIAS_HOST;

    // The host keeps no copy of a region it handed over
    if (flip_target) begin
      foreach (lines[l]) begin
        if (lines[l].line[22:15] == flip_region[7:0] && bias_of(
                lines[l].line
            ) == REF_BIAS_DEVICE) begin
          lines[l].state = REF_ST_I;
          lines[l].owe_clean = 0;
        end
      end
    end
  endfunction

  function void rdc_ref::apb_read(input int unsigned addr, input logic [31:0] data,
                                  input logic slverr);
    bit [31:0] expect_value;
    bit exact = 1;
    bit mapped = 1;

    if (in_reset) fail("APB access during reset");
    if ($isunknown(data)) fail($sformatf("unknown bits in APB read of 0x%03h", addr));

    case (addr)
      REF_REG_ID: expect_value = REF_ID_VALUE;
      REF_REG_VERSION: expect_value = REF_VERSION_VALUE;
      REF_REG_STATUS: begin
        exact = 0;
        if (data[0]) init_seen = 1;
        else if (init_seen) fail("STATUS.INIT_DONE read 0 after the reset walk ended");
        if (data[1] && !op_busy) fail("STATUS.BUSY read 1 with no operation started");
        op_status_read(data);
      end
      REF_REG_COMMIT: expect_value = 0;
      REF_REG_ERR_STATUS: begin
        exact = 0;
        if (data[1] !== refused_flag)
          fail($sformatf("ERR_STATUS.REFUSED read %0b, expected %0b", data[1], refused_flag));
        if (data[0] && !protocol_cause) fail("ERR_STATUS.PROTOCOL set with no cause seen");
        if (data[2] && !dm_read_cause) fail("ERR_STATUS.DM_READ set with no read error seen");
        if (data[3] && !dm_write_cause) fail("ERR_STATUS.DM_WRITE set with no dropped write");
      end
      REF_REG_ERR_ADDR_LO: begin
        exact = err_line_valid;
        expect_value = {err_line[25:0], 6'b0};
      end
      REF_REG_ERR_ADDR_HI: begin
        exact = err_line_valid;
        expect_value = {12'b0, err_line[45:26]};
      end
      REF_REG_IRQ_STATUS: begin
        exact = 0;
        op_irq_read(data);
      end
      default: begin
        if (shadow_reg.exists(addr)) begin
          expect_value = shadow_reg[addr];
        end else if (!is_mapped(addr)) begin
          mapped = 0;
          expect_value = 0;
        end else if (addr >= REF_REG_BIAS0) begin
          int word = int'(addr - REF_REG_BIAS0) / 4;
          exact = 0;
          for (int i = 0; i < 16; i++) begin
            int r = 16 * word + i;
            bit [1:0] got = data[2*i+:2];
            bit ok = got == bias_live[r];
            if (op_busy && op_is_flip && r == flip_region)
              ok = ok || got == (flip_target ? REF_BIAS_DEVICE : REF_BIAS_HOST);
            if (!ok) fail($sformatf("bias entry %0d read %0d, expected %0d", r, got, bias_live[r]));
          end
        end else begin
          exact = 0;
        end
      end
    endcase

    if (slverr !== !mapped)
      fail($sformatf("APB read of 0x%03h answered PSLVERR %0b", addr, slverr));
    if (exact && data !== expect_value)
      fail($sformatf("APB read of 0x%03h returned 0x%08h, expected 0x%08h", addr, data, expect_value
           ));
  endfunction

  function void rdc_ref::check_counters(input int unsigned hit[REF_PORTS],
                                        input int unsigned miss[REF_PORTS],
                                        input int unsigned squash, input int unsigned retry);
    for (int p = 0; p < REF_PORTS; p++) begin
      if (hit[p] + miss[p] != line_count[p])
        fail($sformatf(
             "port %0d counted %0d hits and %0d misses for %0d line requests",
             p,
             hit[p],
             miss[p],
             line_count[p]
             ));
    end
    if (squash != squash_count)
      fail($sformatf("SQUASH counted %0d, expected %0d", squash, squash_count));
    if (retry != retry_count)
      fail($sformatf("RETRY counted %0d, expected %0d", retry, retry_count));
  endfunction

  // ---------------------------------------------------------------------------
  // Speculation limits, snoop chains and dirty lines at the end of a test

  // Count a speculative beat against its line. A miss takes at most 4 merged
  // requests from all ports together, so at most 4 speculative beats of a line
  // are open against one attempt. An R beat can leave long after its delivery
  // was decided, so only beats of reads accepted after the previous attempt of
  // the line had ended are surely of the current one; others are left out. An
  // excess is judged once all its beats have resolved, leaving out beats that
  // their event shows to be of an earlier attempt.
  function void rdc_ref::spec_limit_take(input int port, input int spec_id, input line_t line);
    line_rec ls = get_line(line);
    attempt_rec a;
    limit_check c;
    stamp_t after = 0;
    int open_count = 0;
    a = (ls.cur != null) ? ls.cur :
        ((ls.attempts.size() > 0) ? ls.attempts[ls.attempts.size()-1] : null);
    spec_attempt[port][spec_id] = a;
    foreach (ls.attempts[i]) begin
      if (ls.attempts[i] == a && i > 0) begin
        attempt_rec previous = ls.attempts[i-1];
        after = (previous.go_seen || previous.retried) ? previous.go_t : REF_NEVER;
      end
    end
    for (int p = 0; p < REF_PORTS; p++) begin
      for (int i = 0; i < REF_SPEC_IDS; i++) begin
        if (spec[p][i].valid && spec[p][i].line == line && spec[p][i].rs > after) open_count++;
      end
    end
    if (open_count <= REF_SPEC_PER_MISS) return;
    c = new();
    c.line = line;
    c.detail = "";
    for (int p = 0; p < REF_PORTS; p++) begin
      for (int i = 0; i < REF_SPEC_IDS; i++) begin
        if (spec[p][i].valid && spec[p][i].line == line && spec[p][i].rs > after) begin
          c.ports.push_back(p);
          c.ids.push_back(i);
          c.resolved.push_back(0);
          c.stale.push_back(0);
          c.detail = {
            c.detail,
            $sformatf(
                " port %0d ID %0d (read at %0t, R at %0t)", p, i, spec[p][i].rs, spec[p][i].tr
            )
          };
        end
      end
    end
    limit_checks.push_back(c);
  endfunction

  // A beat came from an earlier attempt than the one open at its R beat when it
  // is squashed though that attempt was neither poisoned nor retried, or
  // committed before that attempt had its GO
  function void rdc_ref::spec_limit_give(input int port, input int spec_id, input bit squash);
    attempt_rec a = spec_attempt[port][spec_id];
    bit stale = a != null && (squash ? (!a.poisoned && !a.retried) :
                              !(a.go_seen && a.go_t <= now()));
    spec_attempt[port][spec_id] = null;
    for (int k = limit_checks.size() - 1; k >= 0; k--) begin
      limit_check c = limit_checks[k];
      bit done = 1;
      int current = 0;
      foreach (c.ids[i]) begin
        if (c.ports[i] == port && c.ids[i] == spec_id && !c.resolved[i]) begin
          c.resolved[i] = 1;
          c.stale[i] = stale;
        end
        if (!c.resolved[i]) done = 0;
        else if (!c.stale[i]) current++;
      end
      if (!done) continue;
      if (current > REF_SPEC_PER_MISS)
        fail($sformatf(
             "%0d speculative beats of %s were open, more than the %0d merged requests of a miss:%s",
             current,
             line_str(
                 c.line
             ),
             REF_SPEC_PER_MISS,
             c.detail
             ));
      limit_checks.delete(k);
    end
  endfunction

  // A snoop accepted while an earlier snoop of its line is unanswered finds the
  // state that the earlier one leaves, because snoops apply in arrival order
  function void rdc_ref::snoop_after_earlier(input snoop_rec s);
    foreach (snoop_q[i]) begin
      snoop_rec e = snoop_q[i];
      if (e.line != s.line || e.device_bias || e.pending) continue;
      case (e.opcode)
        REF_SNP_INV: begin
          s.state = REF_ST_I;
          s.dirty = 0;
          s.owe_clean = 0;
        end
        REF_SNP_DATA: begin
          if (s.state != REF_ST_I) s.state = REF_ST_S;
          s.dirty = 0;
          s.owe_clean = 0;
        end
        default: begin
          if (s.state == REF_ST_M) s.state = REF_ST_E;
          s.dirty = 0;
        end
      endcase
    end
  endfunction

  // After the testbench has snooped every held line away, no host-bias line may
  // still be dirty: each one reached the host by DirtyEvict or RspFwdM
  function void rdc_ref::check_dirty_home();
    foreach (lines[l]) begin
      if (!is_host_bias(l)) continue;
      if (lines[l].dirty || lines[l].wr_inflight > 0)
        fail($sformatf("dirty %s never reached the host", line_str(l)));
    end
  endfunction

  // A squash needs a cause: an attempt of the line that started before the beat
  // and was poisoned or answered GO-Retry
  function void rdc_ref::squash_cause_check(input int port, input logic [5:0] spec_id,
                                            input spec_rec s);
    line_rec ls = get_line(s.line);
    foreach (ls.attempts[i]) begin
      if ((ls.attempts[i].poisoned || ls.attempts[i].retried) && ls.attempts[i].req_t < s.tr)
        return;
    end
    if (ls.attempts.size() < REF_ATTEMPT_HIST)
      fail($sformatf(
           "squash on port %0d ID %0d for %s, which no SnpInv or GO-Retry discarded",
           port,
           spec_id,
           line_str(
               s.line
           )
           ));
  endfunction

  // State the model believes the device holds a line in
  function int rdc_ref::held_state(input line_t line);
    if (!lines.exists(line)) return REF_ST_I;
    return lines[line].state;
  endfunction

  // ---------------------------------------------------------------------------
  // End of test

  function void rdc_ref::check_end(input bit expect_clean);
    for (int p = 0; p < REF_PORTS; p++) begin
      if (rd_q[p].size() > 0)
        fail($sformatf("port %0d has %0d reads unanswered", p, rd_q[p].size()));
      if (b_q[p].size() > 0)
        fail($sformatf("port %0d has %0d writes unanswered", p, b_q[p].size()));
      for (int i = 0; i < REF_SPEC_IDS; i++) begin
        if (spec[p][i].valid)
          fail($sformatf("port %0d speculation ID %0d never committed or squashed", p, i));
      end
    end
    if (snoop_q.size() > 0) fail($sformatf("%0d snoops unanswered", snoop_q.size()));
    if (tags.num() > 0) fail($sformatf("%0d host requests without GO", tags.num()));
    if (dm_rd_out.num() > 0 || dm_wr_out.num() > 0 || dm_aw_q.size() > 0)
      fail("device-memory transfers outstanding");
    if (expect_clean) begin
      foreach (lines[l]) begin
        if (lines[l].dirty || lines[l].wr_inflight > 0)
          fail($sformatf("dirty %s never reached its home", line_str(lines[l].line)));
      end
    end
  endfunction

  function void rdc_ref::report();
    $display("rdc_ref: %0d reads checked, %0d commits, %0d squashes, %0d line writes",
             n_reads_checked, n_commits, n_squashes, n_writes);
    $display("rdc_ref: %0d host requests, %0d evicts, %0d snoops, %0d device-memory requests",
             n_host_reqs, n_evicts, n_snoops, n_dm);
    $display("rdc_ref: %0d errors", error_count);
  endfunction

  // ---------------------------------------------------------------------------
  // Reconfiguration: flips, range operations and line bias
  //
  // A cached line is host-bias or device-bias and leaves by its own bias. The
  // model keeps the bias of the last fill per line (dev_line). At the commit
  // that starts an operation it notes the lines it must write back (dirty in
  // the region or range) and, for invalidate, the lines the host granted in E
  // or M; when the operation is seen to end (STATUS.BUSY read 0 or
  // IRQ_STATUS.OP_DONE read 1) each of them must have left since the commit.
  // Every dirty line reaches its home exactly once: a second writeback of a
  // line while its device-memory write is in flight is an error, and a
  // writeback of a clean line is caught where the message arrives.

  function bit rdc_ref::in_region(input line_t line, input int region);
    bit [22:0] base;
    base = {live_reg[REF_REG_HDM_BASE_HI][19:0], live_reg[REF_REG_HDM_BASE_LO][31:29]};
    return line[45:23] == base && line[22:15] == region[7:0];
  endfunction

  function bit rdc_ref::in_op_range(input line_t line);
    return (line & ~op_line_mask) == op_base_line;
  endfunction

  function void rdc_ref::op_begin(input bit flip, input bit [1:0] bias_before);
    op_start_t = now();
    op_owed.delete();
    op_owned.delete();
    op_lost = 0;
    op_fail_sure = 0;
    op_fail_expected = 0;
    op_busy_read_t = 0;
    op_done_stale = op_done_flag;
    n_op_writebacks = 0;

    if (flip) begin
      op_kind = OP_FLIP;
      op_base_line = {
        live_reg[REF_REG_HDM_BASE_HI][19:0],
        live_reg[REF_REG_HDM_BASE_LO][31:29],
        flip_region[7:0],
        15'd0
      };
      op_line_mask = line_t'(15'h7FFF);

      // Device to host writes back every dirty device-bias line of the region
      if (bias_before == REF_BIAS_DEVICE && !flip_target) begin
        foreach (lines[l]) begin
          if (in_op_range(l)) begin
            lines[l].dev_line = 1;
            if (lines[l].dirty) op_owed[l] = 1;
          end
        end
      end
    end else begin
      bit [31:0] cmd = live_reg[REF_REG_RANGE_CMD];
      int log2_bytes = int'(cmd[5:0]);
      logic [REF_ADDR_W-1:0] base;
      if (log2_bytes < 6) log2_bytes = 6;
      if (log2_bytes > REF_ADDR_W) log2_bytes = REF_ADDR_W;
      case (cmd[9:8])
        2'd1: op_kind = OP_FLUSH;
        2'd2: op_kind = OP_INVAL;
        default: op_kind = OP_NONE;
      endcase
      base = {live_reg[REF_REG_RANGE_BASE_HI][19:0], live_reg[REF_REG_RANGE_BASE_LO][31:6], 6'd0};
      op_line_mask = (line_t'(1) << (log2_bytes - 6)) - 1;
      if (log2_bytes == REF_ADDR_W) op_line_mask = '1;
      op_base_line = base[REF_ADDR_W-1:6] & ~op_line_mask;
      if (op_kind != OP_NONE) begin
        foreach (lines[l]) begin
          if (in_op_range(l)) begin
            if (lines[l].dirty) op_owed[l] = 1;
            if (op_kind == OP_INVAL && !lines[l].dev_line && !lines[l].owe_clean &&
                (lines[l].state == REF_ST_E || lines[l].state == REF_ST_M))
              op_owned[l] = 1;
          end
        end
      end
    end
    trace($sformatf(
          "operation %0d starts: %0d dirty lines owed, %0d owned lines",
          op_kind,
          op_owed.num(),
          op_owned.num()
          ));
  endfunction

  function void rdc_ref::op_finish();
    int missing = 0;
    int kept = 0;
    string first = "";

    // Each owed line has left since the commit, or was dropped after its last try
    foreach (op_owed[l]) begin
      line_rec ls = lines[l];
      if (ls.clean_t < op_start_t) begin
        if (missing == 0) first = line_str(l);
        missing++;
      end
    end
    if (missing > 0)
      fail($sformatf(
           "operation %0d ended with %0d dirty lines never written back (first %s)",
           op_kind,
           missing,
           first
           ));

    // Invalidate leaves no host grant behind
    foreach (op_owned[l]) begin
      line_rec ls = lines[l];
      if (ls.own_end_t < op_start_t && (ls.state == REF_ST_E || ls.state == REF_ST_M)) begin
        if (kept == 0) first = line_str(l);
        kept++;
      end
    end
    if (kept > 0)
      fail($sformatf("invalidate ended with %0d lines still held in E or M (first %s)", kept, first
           ));

    // Record the outcome for STATUS.OP_FAIL
    op_fail_expected = op_lost;
    op_fail_sure = op_lost && op_lost_t <= op_busy_read_t;
    op_done_flag = 1;

    // A flip decides the bias of every copy in its region
    if (op_kind == OP_FLIP) begin
      foreach (lines[l]) begin
        if (in_op_range(l)) begin
          lines[l].dev_line = flip_target;
          lines[l].bias_unsure = 0;
        end
      end
    end
    op_owed.delete();
    op_owned.delete();
  endfunction

  // A dirty value leaves the cache; never while an earlier writeback of it is in flight
  function void rdc_ref::writeback_seen(input line_rec ls, input string what);
    if (ls.wb_inflight > 0)
      fail($sformatf(
           "%s of %s while its device-memory write is still in flight", what, line_str(ls.line)));
  endfunction

  function void rdc_ref::flip_rd_check(input attempt_rec a);
    line_rec ls = get_line(a.line);
    if (a.region_bias == REF_BIAS_TO_HOST && ls.dev_line &&
        (ls.dirty || ls.wb_inflight > 0 || ls.dm_writes > 0))
      fail($sformatf(
           "request %0d for %s before its device-bias copy reached device memory",
           a.opcode,
           line_str(
               a.line
           )
           ));
  endfunction

  function void rdc_ref::flip_ev_check(input line_rec ls, input int opcode);
    if (ls.dev_line && !ls.owe_clean && !ls.bias_unsure)
      fail($sformatf(
           "%s of %s, a device-bias line",
           opcode == REF_DIRTY_EVICT ? "DirtyEvict" : "CleanEvict",
           line_str(
               ls.line
           )
           ));
  endfunction

  function void rdc_ref::flip_dm_check(input line_rec ls);
    bit [1:0] bias = bias_of(ls.line);
    if (!ls.dev_line && !ls.bias_unsure && bias != REF_BIAS_TO_DEVICE && bias != REF_BIAS_DEVICE)
      fail($sformatf("device-memory write of %s, a host-bias line", line_str(ls.line)));
  endfunction

  // A request looked up in the new state of a device-to-host flip is never
  // served from a device-bias copy. Its line is flushed first and fetched from
  // the host, whose GO makes the copy host-bias.
  function void rdc_ref::flip_served_check(input line_t line, input stamp_t accept_t,
                                           input string what);
    line_rec ls = get_line(line);
    if (bias_of(
            line
        ) == REF_BIAS_TO_HOST && accept_t > op_start_t + REF_OLD_STATE && ls.dev_line &&
            !ls.bias_unsure)
      fail($sformatf(
           "%s of %s served from its device-bias copy during a device-to-host flip",
           what,
           line_str(
               line
           )
           ));
  endfunction

  // An ownership request of the host-to-device walk installs nothing
  function bit rdc_ref::walk_grant(input attempt_rec a);
    line_rec ls = get_line(a.line);
    return a.region_bias == REF_BIAS_TO_DEVICE && a.opcode == REF_RD_OWN_NODATA &&
        ls.wr_inflight == 0;
  endfunction

  // A fill requested during a host-to-device flip is device-bias, except one
  // from a lookup that saw the old state: RdShared, or any request presented
  // soon after the commit, whose bias the model cannot tell
  function bit rdc_ref::host_filled(input line_rec ls);
    foreach (ls.attempts[i]) begin
      if (ls.attempts[i].data_seen && ls.attempts[i].region_bias == REF_BIAS_TO_DEVICE) return 1;
    end
    return 0;
  endfunction

  function void rdc_ref::flip_go(input attempt_rec a);
    line_rec ls = get_line(a.line);
    bit to_device = a.region_bias == REF_BIAS_TO_DEVICE && a.opcode != REF_RD_SHARED;
    bit early = a.req_t <= op_start_t + REF_OLD_STATE;
    ls.dev_line = to_device && !early;
    ls.bias_unsure = to_device && early;
  endfunction

  function void rdc_ref::op_status_read(input logic [31:0] data);
    if (data[1] && op_busy) op_busy_read_t = now();
    if (!data[1] && data[0]) op_ended();
    if (!data[1] && data[0] && !op_busy) begin
      if (data[2] && !op_fail_expected)
        fail("STATUS.OP_FAIL set with no device-memory write dropped during the operation");
      if (!data[2] && op_fail_sure)
        fail("STATUS.OP_FAIL clear after a device-memory write was dropped during the operation");
    end
  endfunction

  function void rdc_ref::op_irq_read(input logic [31:0] data);
    if (data[4] && !op_done_stale) op_ended();
    if (data[4] && !op_done_flag && !op_done_stale)
      fail("IRQ_STATUS.OP_DONE set with no operation ended");
    if (!data[4] && op_done_flag) fail("IRQ_STATUS.OP_DONE clear after an operation ended");
    if (data[1] !== refused_flag)
      fail($sformatf("IRQ_STATUS bit 1 read %0b, ERR_STATUS.REFUSED is %0b", data[1], refused_flag
           ));
  endfunction

  // Dirty lines of a range as the model sees them
  function int unsigned rdc_ref::dirty_lines(input line_t base, input int log2_bytes);
    line_t mask = (log2_bytes >= REF_ADDR_W) ? '1 : (line_t'(1) << (log2_bytes - 6)) - 1;
    int unsigned count = 0;
    foreach (lines[l]) begin
      if ((l & ~mask) == (base & ~mask) && lines[l].dirty) count++;
    end
    return count;
  endfunction

endpackage

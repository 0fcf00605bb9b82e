// Testbench package

package rdc_tb_pkg;

  typedef class rdc_tb_calls;

  import rdc_pkg::NUM_PORTS;
  import rdc_pkg::ADDR_W;
  import rdc_pkg::LINE_ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::STRB_W;
  import rdc_ref_pkg::rdc_ref;

  typedef logic [DATA_W-1:0] tb_line_t;
  typedef logic [STRB_W-1:0] tb_strb_t;
  typedef logic [LINE_ADDR_W-1:0] tb_laddr_t;
  typedef logic [ADDR_W-1:0] tb_addr_t;

  // Host message encodings
  localparam logic [1:0] REQ_RD_SHARED = 2'd0;
  localparam logic [1:0] REQ_RD_OWN = 2'd1;
  localparam logic [1:0] REQ_RD_OWN_NO_DATA = 2'd2;
  localparam logic EV_DIRTY = 1'b0;
  localparam logic EV_CLEAN = 1'b1;
  localparam logic [1:0] GO_S = 2'd0;
  localparam logic [1:0] GO_E = 2'd1;
  localparam logic [1:0] GO_M = 2'd2;
  localparam logic [1:0] GO_RETRY = 2'd3;
  localparam logic [1:0] SNP_INV = 2'd0;
  localparam logic [1:0] SNP_DATA = 2'd1;
  localparam logic [1:0] SNP_CUR = 2'd2;
  localparam logic [1:0] RSP_I = 2'd0;
  localparam logic [1:0] RSP_S = 2'd1;
  localparam logic [1:0] RSP_FWD_M = 2'd2;

  // AXI encodings
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam int LINE_BYTES = 64;
  localparam logic [2:0] LINE_SIZE = 3'd6;

  // Response a lookup port expects
  typedef enum logic [1:0] {
    EXPECT_OKAY,
    EXPECT_SLVERR,
    EXPECT_ANY
  } expect_e;

  // Address fields
  localparam int BANK_LSB = 6;
  localparam int SET_LSB = 8;
  localparam int TAG_LSB = 16;
  localparam int REGION_LSB = 21;
  localparam int HDM_WINDOW_LSB = 29;
  localparam int BIAS_ENTRIES = 256;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_HDM_BASE_LO = 12'h010;
  localparam logic [11:0] REG_HDM_BASE_HI = 12'h014;
  localparam logic [11:0] REG_PORT_PART = 12'h018;
  localparam logic [11:0] REG_WALK_QUOTA = 12'h01C;
  localparam logic [11:0] REG_WAY_MASK0 = 12'h020;
  localparam logic [11:0] REG_FLIP_CMD = 12'h040;
  localparam logic [11:0] REG_RANGE_BASE_LO = 12'h044;
  localparam logic [11:0] REG_RANGE_BASE_HI = 12'h048;
  localparam logic [11:0] REG_RANGE_CMD = 12'h04C;
  localparam logic [11:0] REG_COMMIT = 12'h050;
  localparam logic [11:0] REG_ERR_STATUS = 12'h060;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h064;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h068;
  localparam logic [11:0] REG_IRQ_EN = 12'h070;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h074;
  localparam logic [11:0] REG_HIT_P0 = 12'h080;
  localparam logic [11:0] REG_MISS_P0 = 12'h090;
  localparam logic [11:0] REG_SQUASH = 12'h0A0;
  localparam logic [11:0] REG_RETRY = 12'h0A4;
  localparam logic [11:0] REG_BIAS0 = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h5244_4348;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_OP_FAIL = 2;
  localparam int ERR_PROTOCOL = 0;
  localparam int ERR_REFUSED = 1;
  localparam int ERR_DM_READ = 2;
  localparam int ERR_DM_WRITE = 3;
  localparam int IRQ_OP_DONE = 4;
  localparam logic [1:0] BIAS_CODE_HOST = 2'd0;
  localparam logic [1:0] BIAS_CODE_DEVICE = 2'd1;
  localparam logic [1:0] BIAS_CODE_TO_HOST = 2'd2;
  localparam logic [1:0] BIAS_CODE_TO_DEVICE = 2'd3;

  // Timing figures of the specification
  localparam int HIT_LATENCY_LIMIT = 6;
  localparam int MISS_FIRST_BEAT_LIMIT = 4;
  localparam int REPLAY_LIMIT = 10;
  localparam int RESET_WALK_CYCLES = 256;
  localparam int DM_WRITE_RETRIES = 4;
  localparam real CLOCK_MHZ = 575.0;
  localparam int HOST_LATENCY_400NS = 230;

  // Pattern salts of the two home memories
  localparam int unsigned HOST_SALT = 32'h4f57_0001;
  localparam int unsigned DEVICE_SALT = 32'hd3a1_0002;

  // Run state
  string test_name;
  int unsigned seed;
  int error_count;
  int max_errors = 20;
  bit verbose;

  // Clock cycles since time 0, as the models' own counts give them between
  // rising edges
  longint tb_cycle;

  // Reference model, and host-side writes waiting to be reported to it
  typedef struct {
    longint cycle;
    tb_laddr_t line;
    tb_line_t data;
    tb_strb_t strobe;
  } host_write_t;

  rdc_ref ref_model;
  host_write_t ref_host_writes[$];
  int unsigned ref_errors_seen;

  // Raise the reference model's new failures as testbench errors
  function automatic void ref_sync();
    rdc_tb_calls::ref_sync();
  endfunction

  // Home memories, shared by the host agent, the device-memory model and the scoreboard
  tb_line_t host_mem[tb_laddr_t];
  tb_line_t device_mem[tb_laddr_t];

  // Set by the testbench through the last reset cycle, so that the models
  // can present a transfer in the first cycle after reset
  bit reset_ending;

  // Last poisoning snoop or GO-Retry per line, for replay timing
  longint poison_cycle[tb_laddr_t];

  // Bias mirror, written by tests next to their register writes
  tb_addr_t hdm_base;
  bit device_bias[BIAS_ENTRIES];

  // Serve the device-memory window from device memory on both homes. Tests
  // that flip regions set it, because a line keeps its value across a flip.
  bit hdm_alias;

  // Choose between two texts; a plain conditional pads the shorter literal
  function automatic string pick(bit condition, string when_true,
                                 string when_false);  /*verilator no_inline_task*/
    if (condition) return when_true;
    return when_false;
  endfunction

  // Report a check failure
  function automatic void tb_error(string message);
    rdc_tb_calls::tb_error(message);
  endfunction

  // Next state of a xorshift generator. Callers write the state back
  // themselves (state = rng_next(state)) rather than through an inout
  // argument, which Verilator 5.052 turns into a block-local copy of a
  // module variable.
  function automatic longint unsigned rng_next(
      longint unsigned state
  );  /*verilator no_inline_task*/
    longint unsigned next;
    next = (state == 0) ? 64'h9e37_79b9_7f4a_7c15 : state;
    next ^= next << 13;
    next ^= next >> 7;
    next ^= next << 17;
    return next;
  endfunction

  // Seed a generator from the test seed and a stream number
  function automatic longint unsigned rng_seed(int unsigned stream);
    return rdc_tb_calls::rng_seed(stream);
  endfunction

  // Mix a word for patterns
  function automatic logic [31:0] mix32(logic [63:0] value);  /*verilator no_inline_task*/
    logic [63:0] x;
    x = value ^ (value >> 33);
    x = x * 64'hff51_afd7_ed55_8ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ce_b9fe_1a85_ec53;
    x = x ^ (x >> 33);
    return x[31:0];
  endfunction

  // Build the initial contents of a line
  function automatic tb_line_t line_pattern(tb_laddr_t line,
                                            int unsigned salt);  /*verilator no_inline_task*/
    tb_line_t data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = mix32({line[31:0] ^ salt, line[LINE_ADDR_W-1:32] ^ 14'(word), 18'(word)});
    end
    return data;
  endfunction

  // Build a write value from a tag word
  function automatic tb_line_t value_pattern(int unsigned tag);  /*verilator no_inline_task*/
    tb_line_t data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = mix32({tag, 32'(word) ^ 32'h5a5a_0000});
    end
    return data;
  endfunction

  // Merge bytes under a strobe
  function automatic tb_line_t merge_bytes(tb_line_t old_data, tb_line_t new_data,
                                           tb_strb_t strobe);  /*verilator no_inline_task*/
    tb_line_t data;
    data = old_data;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      if (strobe[byte_index]) data[byte_index*8+:8] = new_data[byte_index*8+:8];
    end
    return data;
  endfunction

  // Address helpers
  function automatic tb_laddr_t line_of(tb_addr_t address);  /*verilator no_inline_task*/
    return address[ADDR_W-1:BANK_LSB];
  endfunction

  function automatic tb_addr_t addr_of(tb_laddr_t line);  /*verilator no_inline_task*/
    return {line, 6'd0};
  endfunction

  function automatic tb_addr_t make_addr(int tag, int set, int bank);  /*verilator no_inline_task*/
    return tb_addr_t'((longint'(tag) << TAG_LSB) | (longint'(set) << SET_LSB) |
                      (longint'(bank) << BANK_LSB));
  endfunction

  function automatic int bank_of(tb_laddr_t line);  /*verilator no_inline_task*/
    return int'(line[1:0]);
  endfunction

  function automatic int set_of(tb_laddr_t line);  /*verilator no_inline_task*/
    return int'(line[9:2]);
  endfunction

  // Bias mirror
  function automatic bit in_hdm_window(tb_laddr_t line);
    return rdc_tb_calls::in_hdm_window(line);
  endfunction

  function automatic bit is_device_bias(tb_laddr_t line);
    return rdc_tb_calls::is_device_bias(line);
  endfunction

  // Home memory access
  function automatic tb_line_t host_mem_read(tb_laddr_t line);
    return rdc_tb_calls::host_mem_read(line);
  endfunction

  function automatic void host_mem_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe);
    rdc_tb_calls::host_mem_write(line, data, strobe);
  endfunction

  function automatic tb_line_t device_mem_read(tb_laddr_t line);
    return rdc_tb_calls::device_mem_read(line);
  endfunction

  function automatic void device_mem_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe);
    rdc_tb_calls::device_mem_write(line, data, strobe);
  endfunction

  function automatic tb_line_t home_read(tb_laddr_t line);
    return rdc_tb_calls::home_read(line);
  endfunction

  // Scoreboard of line values. Writes to one line are taken to apply in the
  // order they were registered, so a test must not let two writers (two ports,
  // or a port and the host) race on one line. A read may return the state after
  // any prefix of that order that includes every write finished before the read
  // started and no write started after the read became final.
  typedef struct {
    tb_line_t data;
    tb_strb_t strobe;
    longint start_cycle;
    longint end_cycle;
    int id;
  } sb_version_t;

  tb_line_t sb_base[tb_laddr_t];
  sb_version_t sb_versions[tb_laddr_t][$];
  longint sb_read_starts[tb_laddr_t][$];
  bit sb_unknown[tb_laddr_t];
  int sb_next_id;
  longint sb_reads_checked;

  function automatic void sb_touch(tb_laddr_t line);
    rdc_tb_calls::sb_touch(line);
  endfunction

  // Forget every line, as after a reset
  function automatic void sb_clear();
    rdc_tb_calls::sb_clear();
  endfunction

  // Stop checking a line whose value the specification leaves open
  function automatic void sb_forget(tb_laddr_t line);
    rdc_tb_calls::sb_forget(line);
  endfunction

  function automatic int sb_write_begin(tb_laddr_t line, tb_line_t data, tb_strb_t strobe,
                                        longint cycle);
    return rdc_tb_calls::sb_write_begin(line, data, strobe, cycle);
  endfunction

  function automatic void sb_fold(tb_laddr_t line);
    rdc_tb_calls::sb_fold(line);
  endfunction

  function automatic void sb_write_end(tb_laddr_t line, int id, longint cycle);
    rdc_tb_calls::sb_write_end(line, id, cycle);
  endfunction

  // Drop a write that had no effect
  function automatic void sb_write_cancel(tb_laddr_t line, int id);
    rdc_tb_calls::sb_write_cancel(line, id);
  endfunction

  // Record a write by a host core, which takes effect at once
  function automatic void sb_host_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe,
                                        longint cycle);
    rdc_tb_calls::sb_host_write(line, data, strobe, cycle);
  endfunction

  function automatic void sb_read_begin(tb_laddr_t line, longint cycle);
    rdc_tb_calls::sb_read_begin(line, cycle);
  endfunction

  function automatic void sb_read_drop(tb_laddr_t line, longint cycle);
    rdc_tb_calls::sb_read_drop(line, cycle);
  endfunction

  // Check a final read value, then retire the read
  function automatic void sb_read_check(int port, tb_laddr_t line, tb_line_t data,
                                        longint start_cycle, longint final_cycle);
    rdc_tb_calls::sb_read_check(port, line, data, start_cycle, final_cycle);
  endfunction

  // Expected value of an idle line
  function automatic tb_line_t sb_value(tb_laddr_t line);
    return rdc_tb_calls::sb_value(line);
  endfunction

  // Print a measurement against its target. A strict target ("under 10 cycles")
  // excludes the limit itself. A miss of a figure that is not required is
  // reported and does not fail the test.
  function automatic void measure(string name, real value, string unit, real target, bit at_most,
                                  bit required, bit strict = 1'b0);
    rdc_tb_calls::measure(name, value, unit, target, at_most, required, strict);
  endfunction

  // Bodies of the functions above that read or write package state. The simulator
  // copies a package function into every caller, but calls a class method.
  class rdc_tb_calls;

    static function void ref_sync();
      if (ref_model != null && ref_model.error_count != ref_errors_seen) begin
        ref_errors_seen = ref_model.error_count;
        tb_error({"reference model: ", ref_model.last_error});
      end
    endfunction

    static function void tb_error(string message);
      error_count++;
`ifdef VERILATOR
      if (error_count == 1) $display("FAIL %s", test_name);
`endif
      $error("%s", message);
      if (error_count >= max_errors) begin
        $display("FAIL %s", test_name);
        $fatal(1, "too many errors");
      end
    endfunction

    static function longint unsigned rng_seed(int unsigned stream);
      longint unsigned state;
      int unsigned seed_arg;
      if ($value$plusargs("SEED=%d", seed_arg)) seed = seed_arg;
      else seed = 1;
      state = {seed, stream} ^ 64'h2545_f491_4f6c_dd1d;
      repeat (4) state = rng_next(state);
      return state;
    endfunction

    static function bit in_hdm_window(tb_laddr_t line);
      tb_addr_t address;
      address = addr_of(line);
      return address[ADDR_W-1:HDM_WINDOW_LSB] == hdm_base[ADDR_W-1:HDM_WINDOW_LSB];
    endfunction

    static function bit is_device_bias(tb_laddr_t line);
      tb_addr_t address;
      address = addr_of(line);
      return in_hdm_window(line) && device_bias[address[HDM_WINDOW_LSB-1:REGION_LSB]];
    endfunction

    static function tb_line_t host_mem_read(tb_laddr_t line);
      if (hdm_alias && in_hdm_window(line)) return device_mem_read(line);
      if (!host_mem.exists(line)) begin
        host_mem[line] = line_pattern(line, HOST_SALT);
        if (ref_model != null && !is_device_bias(line))
          ref_model.mem_init(addr_of(line), host_mem[line]);
      end
      return host_mem[line];
    endfunction

    static function void host_mem_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe);
      if (hdm_alias && in_hdm_window(line)) begin
        device_mem_write(line, data, strobe);
        return;
      end
      host_mem[line] = merge_bytes(host_mem_read(line), data, strobe);
    endfunction

    static function tb_line_t device_mem_read(tb_laddr_t line);
      if (!device_mem.exists(line)) begin
        device_mem[line] = line_pattern(line, DEVICE_SALT);
        if (ref_model != null && (is_device_bias(line) || hdm_alias)) begin
          ref_model.mem_init(addr_of(line), device_mem[line]);
        end
      end
      return device_mem[line];
    endfunction

    static function void device_mem_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe);
      device_mem[line] = merge_bytes(device_mem_read(line), data, strobe);
    endfunction

    static function tb_line_t home_read(tb_laddr_t line);
      return is_device_bias(line) ? device_mem_read(line) : host_mem_read(line);
    endfunction

    static function void sb_touch(tb_laddr_t line);
      if (!sb_base.exists(line)) sb_base[line] = home_read(line);
    endfunction

    static function void sb_clear();
      sb_base.delete();
      sb_versions.delete();
      sb_read_starts.delete();
      sb_unknown.delete();
    endfunction

    static function void sb_forget(tb_laddr_t line);
      sb_unknown[line] = 1'b1;
    endfunction

    static function int sb_write_begin(tb_laddr_t line, tb_line_t data, tb_strb_t strobe,
                                       longint cycle);
      sb_version_t version;
      sb_touch(line);
      version.data = data;
      version.strobe = strobe;
      version.start_cycle = cycle;
      version.end_cycle = -1;
      version.id = sb_next_id++;
      sb_versions[line].push_back(version);
      return version.id;
    endfunction

    static function void sb_fold(tb_laddr_t line);
      longint oldest_read;
      oldest_read = -1;
      if (sb_read_starts.exists(line)) begin
        for (int index = 0; index < sb_read_starts[line].size(); index++) begin
          if (oldest_read < 0 || sb_read_starts[line][index] < oldest_read) begin
            oldest_read = sb_read_starts[line][index];
          end
        end
      end
      if (!sb_versions.exists(line)) return;
      while (sb_versions[line].size() > 0 && sb_versions[line][0].end_cycle >= 0 &&
             (oldest_read < 0 || oldest_read > sb_versions[line][0].end_cycle)) begin
        sb_base[line] =
            merge_bytes(sb_base[line], sb_versions[line][0].data, sb_versions[line][0].strobe);
        void'(sb_versions[line].pop_front());
      end
    endfunction

    static function void sb_write_end(tb_laddr_t line, int id, longint cycle);
      if (!sb_versions.exists(line)) return;
      for (int index = 0; index < sb_versions[line].size(); index++) begin
        if (sb_versions[line][index].id == id) sb_versions[line][index].end_cycle = cycle;
      end
      sb_fold(line);
    endfunction

    static function void sb_write_cancel(tb_laddr_t line, int id);
      if (!sb_versions.exists(line)) return;
      for (int index = 0; index < sb_versions[line].size(); index++) begin
        if (sb_versions[line][index].id == id) begin
          sb_versions[line].delete(index);
          break;
        end
      end
      sb_fold(line);
    endfunction

    static function void sb_host_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe,
                                       longint cycle);
      ref_host_writes.push_back('{cycle, line, data, strobe});
      void'(sb_write_begin(line, data, strobe, cycle));
      sb_versions[line][$].end_cycle = cycle;
      sb_fold(line);
    endfunction

    static function void sb_read_begin(tb_laddr_t line, longint cycle);
      sb_touch(line);
      sb_read_starts[line].push_back(cycle);
    endfunction

    static function void sb_read_drop(tb_laddr_t line, longint cycle);
      if (!sb_read_starts.exists(line)) return;
      for (int index = 0; index < sb_read_starts[line].size(); index++) begin
        if (sb_read_starts[line][index] == cycle) begin
          sb_read_starts[line].delete(index);
          break;
        end
      end
      sb_fold(line);
    endfunction

    static function void sb_read_check(int port, tb_laddr_t line, tb_line_t data,
                                       longint start_cycle, longint final_cycle);
      tb_line_t state;
      int first;
      int last;
      bit found;
      if (!sb_unknown.exists(line)) begin
        sb_touch(line);
        sb_reads_checked++;
        first = 0;
        last  = 0;
        if (sb_versions.exists(line)) begin
          last = sb_versions[line].size();
          for (int index = 0; index < sb_versions[line].size(); index++) begin
            if (sb_versions[line][index].end_cycle >= 0 &&
                sb_versions[line][index].end_cycle < start_cycle) begin
              first = index + 1;
            end
          end
          for (int index = 0; index < sb_versions[line].size(); index++) begin
            if (sb_versions[line][index].start_cycle > final_cycle) begin
              last = index;
              break;
            end
          end
        end
        state = sb_base[line];
        found = 1'b0;
        for (int index = 0; index <= last; index++) begin
          if (index >= first && state == data) begin
            found = 1'b1;
            break;
          end
          if (index < last) begin
            state =
                merge_bytes(state, sb_versions[line][index].data, sb_versions[line][index].strobe);
          end
        end
        if (!found) begin
          tb_error($sformatf(
                   "port %0d read of line 0x%0h (cycles %0d to %0d) returned %0h, expected %0h",
                   port,
                   line,
                   start_cycle,
                   final_cycle,
                   data,
                   state
                   ));
        end
      end
      sb_read_drop(line, start_cycle);
    endfunction

    static function tb_line_t sb_value(tb_laddr_t line);
      tb_line_t state;
      sb_touch(line);
      state = sb_base[line];
      if (sb_versions.exists(line)) begin
        for (int index = 0; index < sb_versions[line].size(); index++) begin
          state =
              merge_bytes(state, sb_versions[line][index].data, sb_versions[line][index].strobe);
        end
      end
      return state;
    endfunction

    static function void measure(string name, real value, string unit, real target, bit at_most,
                                 bit required, bit strict);
      bit met;
      string relation;
      if (strict) begin
        met = at_most ? (value < target) : (value > target);
        relation = pick(at_most, "<", ">");
      end else begin
        met = at_most ? (value <= target) : (value >= target);
        relation = pick(at_most, "<=", ">=");
      end
      $display("MEASURE %s %0.3f %s", name, value, unit);
      $display("TARGET %s %s %0.3f %s: %s", name, relation, target, unit, pick(
               met, pick(required, "met", "met (not required)"), pick(
               required, "MISSED (required)", "MISSED (not required)")));
      if (!met && required)
        tb_error($sformatf("%s of %0.3f %s misses its target %s %0.3f", name, value, unit,
                           relation, target));
    endfunction

  endclass

endpackage

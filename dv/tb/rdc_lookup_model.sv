// Lookup engine transaction model

package rdc_lookup_pkg;

  import rdc_pkg::SPEC_ID_W;
  import rdc_pkg::RUSER_W;
  import rdc_tb_pkg::*;

  localparam longint MAX_BEATS = 256;

  // Requests, bus queues, results and checks of one lookup port. Tests call its methods
  // through a handle, because the simulator copies a module function into every caller.
  class rdc_lookup_model #(
      int ID_W = 8
  );

    int port;
    localparam int SPEC_IDS = 2 ** SPEC_ID_W;

    typedef enum logic [2:0] {
      BEAT_WAIT,
      BEAT_SPEC,
      BEAT_FINAL,
      BEAT_REPLAY
    } beat_state_e;

    // One AXI request as the test asked for it
    typedef struct {
      bit write;
      logic [ID_W-1:0] id;
      tb_addr_t addr;
      logic [7:0] len;
      logic [2:0] size;
      logic [1:0] burst;
      bit supported;
      expect_e expect_resp;
      int beats_final;
      bit w_done;
      bit b_done;
      bit done;
      bit aborted;
      longint push_cycle;
      longint ar_cycle;
      longint first_rvalid_cycle;
      longint done_cycle;
    } txn_t;

    // One AR on the bus: a whole burst, or the replay of one beat
    typedef struct {
      int handle;
      int first_beat;
      int beats;
      int next_beat;
      bit replay;
      logic [ID_W-1:0] id;
      tb_addr_t addr;
      logic [7:0] len;
      logic [2:0] size;
      logic [1:0] burst;
    } ar_entry_t;

    // Settings
    int rready_percent = 100;
    int bready_percent = 100;
    int ar_idle_percent = 0;
    int aw_idle_percent = 0;
    int w_idle_percent = 0;
    int max_reads = 256;
    int max_writes = 64;

    // Transactions and results
    txn_t txns[int];
    int next_handle;
    beat_state_e beat_state[longint];
    tb_line_t beat_data[longint];
    logic [1:0] beat_resp[longint];
    longint beat_start[longint];
    longint beat_rcycle[longint];
    bit beat_spec_seen[longint];
    tb_line_t write_data[longint];
    tb_strb_t write_strobe[longint];
    int write_version[longint];

    // Bus state
    ar_entry_t ar_q[$];
    ar_entry_t replay_q[$];
    ar_entry_t reads_open[$];
    int aw_q[$];
    longint w_q[$];
    int write_order[$];
    bit ar_presenting;
    bit aw_presenting;
    bit w_presenting;
    ar_entry_t ar_current;
    int aw_current;
    longint w_current;
    int reads_in_flight;
    int writes_in_flight;

    // Speculation state
    bit spec_busy[SPEC_IDS];
    longint spec_key[SPEC_IDS];
    longint squash_cycle[longint];

    // Statistics
    longint beats_received;
    longint spec_beats;
    longint commits;
    longint squashes;
    longint replays;
    longint replay_max;
    longint replay_total;
    longint poison_replay_max;
    longint lines_requested;

    longint unsigned rng_state;
    bit in_reset;

    function int unsigned random_below(int unsigned limit);
      if (limit == 0) return 0;
      rng_state = rdc_tb_pkg::rng_next(rng_state);
      return int'(rng_state % longint'(limit));
    endfunction

    function bit chance(int percent);
      return random_below(100) < percent;
    endfunction

    function longint beat_key(int handle, int beat);
      return longint'(handle) * MAX_BEATS + longint'(beat);
    endfunction

    // Address of one beat of a burst
    function tb_addr_t beat_address(tb_addr_t address, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst, int beat);
      longint unsigned bytes;
      longint unsigned wrap_bytes;
      longint unsigned base;
      bytes = longint'(1) << size;
      case (burst)
        BURST_FIXED: return address;
        BURST_WRAP: begin
          wrap_bytes = bytes * (longint'(len) + 1);
          base = longint'(address) & ~(wrap_bytes - 1);
          return tb_addr_t'(base + ((longint'(address) - base + longint'(beat) * bytes) % wrap_bytes));
        end
        default: begin
          if (beat == 0) return address;
          return tb_addr_t'((longint'(address) & ~(bytes - 1)) + longint'(beat) * bytes);
        end
      endcase
    endfunction

    // Bursts the specification supports
    function bit burst_supported(logic [7:0] len, logic [2:0] size, logic [1:0] burst);
      if (size != LINE_SIZE) return 1'b0;
      if (burst == BURST_INCR) return 1'b1;
      if (burst == BURST_WRAP) return len == 1 || len == 3 || len == 7 || len == 15;
      return 1'b0;
    endfunction

    function tb_laddr_t beat_line(int handle, int beat);
      return line_of(
          beat_address(
              txns[handle].addr, txns[handle].len, txns[handle].size, txns[handle].burst, beat)
      );
    endfunction

    function int new_txn(bit write, logic [ID_W-1:0] id, tb_addr_t address, logic [7:0] len,
                         logic [1:0] burst, logic [2:0] size);
      txn_t txn;
      txn.write = write;
      txn.id = id;
      txn.addr = address;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.supported = burst_supported(len, size, burst);
      txn.expect_resp = txn.supported ? EXPECT_OKAY : EXPECT_SLVERR;
      txn.beats_final = 0;
      txn.w_done = 1'b0;
      txn.b_done = 1'b0;
      txn.done = 1'b0;
      txn.aborted = 1'b0;
      txn.push_cycle = tb_cycle;
      txn.ar_cycle = -1;
      txn.first_rvalid_cycle = -1;
      txn.done_cycle = -1;
      txns[next_handle] = txn;
      return next_handle++;
    endfunction

    // Queue a read burst; returns its handle
    function int push_read(logic [ID_W-1:0] id, tb_addr_t address, logic [7:0] len = 0,
                           logic [1:0] burst = BURST_INCR, logic [2:0] size = LINE_SIZE);
      int handle;
      ar_entry_t entry;
      handle = new_txn(1'b0, id, address, len, burst, size);
      for (int beat = 0; beat <= int'(len); beat++) begin
        beat_state[beat_key(handle, beat)] = BEAT_WAIT;
      end
      entry.handle = handle;
      entry.first_beat = 0;
      entry.beats = int'(len) + 1;
      entry.next_beat = 0;
      entry.replay = 1'b0;
      entry.id = id;
      entry.addr = address;
      entry.len = len;
      entry.size = size;
      entry.burst = burst;
      ar_q.push_back(entry);
      return handle;
    endfunction

    // Queue a write burst with one data line and strobe per beat
    function int push_write(logic [ID_W-1:0] id, tb_addr_t address, logic [7:0] len,
                            tb_line_t data[$], tb_strb_t strobe[$], logic [1:0] burst = BURST_INCR,
                            logic [2:0] size = LINE_SIZE);
      int handle;
      handle = new_txn(1'b1, id, address, len, burst, size);
      for (int beat = 0; beat <= int'(len); beat++) begin
        write_data[beat_key(handle, beat)]   = beat < data.size() ? data[beat] : '0;
        write_strobe[beat_key(handle, beat)] = beat < strobe.size() ? strobe[beat] : '1;
      end
      aw_q.push_back(handle);
      return handle;
    endfunction

    // Write one full or partial line
    function int push_write_line(logic [ID_W-1:0] id, tb_addr_t address, tb_line_t data,
                                 tb_strb_t strobe = '1);
      tb_line_t data_q  [$];
      tb_strb_t strobe_q[$];
      data_q.push_back(data);
      strobe_q.push_back(strobe);
      return push_write(id, address, 8'd0, data_q, strobe_q);
    endfunction

    function void expect_response(int handle, expect_e expected);
      txns[handle].expect_resp = expected;
    endfunction

    function int outstanding();
      return ar_q.size() + aw_q.size() + reads_in_flight + writes_in_flight + int'(aw_presenting);
    endfunction

    function bit is_done(int handle);
      return txns[handle].done;
    endfunction

    function tb_line_t data_of(int handle, int beat = 0);
      return beat_data[beat_key(handle, beat)];
    endfunction

    function logic [1:0] resp_of(int handle, int beat = 0);
      return beat_resp[beat_key(handle, beat)];
    endfunction

    function bit was_speculative(int handle, int beat = 0);
      return beat_spec_seen.exists(beat_key(handle, beat));
    endfunction

    function longint ar_cycle_of(int handle);
      return txns[handle].ar_cycle;
    endfunction

    function longint first_rvalid_of(int handle);
      return txns[handle].first_rvalid_cycle;
    endfunction

    function longint done_cycle_of(int handle);
      return txns[handle].done_cycle;
    endfunction

    function bit was_aborted(int handle);
      return txns[handle].aborted;
    endfunction

    // Print what the port is waiting for
    function void dump();
      $display(
          "port %0d at cycle %0d: %0d ARs queued, %0d replays, %0d reads and %0d writes in flight",
          port, tb_cycle, ar_q.size(), replay_q.size(), reads_in_flight, writes_in_flight);
      foreach (reads_open[index]) begin
        $display("  read handle %0d ID %0d addr 0x%0h beat %0d of %0d%s", reads_open[index].handle,
                 reads_open[index].id, reads_open[index].addr, reads_open[index].next_beat,
                 reads_open[index].beats, pick(reads_open[index].replay, " (replay)", ""));
      end
      foreach (spec_busy[id]) begin
        if (spec_busy[id]) $display("  speculation ID %0d awaits its event", id);
      end
      foreach (write_order[index]) begin
        $display("  write handle %0d ID %0d addr 0x%0h W done %0b", write_order[index],
                 txns[write_order[index]].id, txns[write_order[index]].addr,
                 txns[write_order[index]].w_done);
      end
    endfunction

    function bit idle();
      return ar_q.size() == 0 && replay_q.size() == 0 && reads_open.size() == 0 &&
          aw_q.size() == 0 && w_q.size() == 0 && write_order.size() == 0 && !ar_presenting &&
          !aw_presenting && reads_in_flight == 0;
    endfunction



    // Drop everything in flight, as the reset contract asks
    function void reset_state();
      foreach (txns[handle]) begin
        if (!txns[handle].done) begin
          txns[handle].done = 1'b1;
          txns[handle].aborted = 1'b1;
        end
      end
      ar_q.delete();
      replay_q.delete();
      reads_open.delete();
      aw_q.delete();
      w_q.delete();
      write_order.delete();
      ar_presenting = 1'b0;
      aw_presenting = 1'b0;
      w_presenting = 1'b0;
      reads_in_flight = 0;
      writes_in_flight = 0;
      foreach (spec_busy[id]) spec_busy[id] = 1'b0;
    endfunction

    // A beat has become final
    function void beat_final(int handle, int beat);
      longint key;
      key = beat_key(handle, beat);
      beat_state[key] = BEAT_FINAL;
      if (txns[handle].supported && beat_resp[key] == RESP_OKAY) begin
        sb_read_check(port, beat_line(handle, beat), beat_data[key], beat_start[key], tb_cycle);
      end else if (txns[handle].supported) begin
        sb_read_drop(beat_line(handle, beat), beat_start[key]);
      end
      txns[handle].beats_final++;
      if (txns[handle].beats_final == int'(txns[handle].len) + 1) begin
        txns[handle].done = 1'b1;
        txns[handle].done_cycle = tb_cycle;
        reads_in_flight--;
      end
    endfunction

    function void check_response(int handle, logic [1:0] response, string channel);
      bit legal;
      case (txns[handle].expect_resp)
        EXPECT_OKAY: legal = response == RESP_OKAY;
        EXPECT_SLVERR: legal = response == RESP_SLVERR;
        default: legal = response == RESP_OKAY || response == RESP_SLVERR;
      endcase
      if (!legal) begin
        tb_error($sformatf(
                 "port %0d %s response %0d for %s burst at 0x%0h (len %0d size %0d burst %0d)",
                 port,
                 channel,
                 response,
                 pick(
                     txns[handle].supported, "a", "an unsupported"
                 ),
                 txns[handle].addr,
                 txns[handle].len,
                 txns[handle].size,
                 txns[handle].burst
                 ));
      end
    endfunction

    // Take one R beat
    function void read_beat(logic [ID_W-1:0] id, tb_line_t data, logic [1:0] response, logic last,
                            logic [RUSER_W-1:0] user);
      int index;
      int handle;
      int beat;
      longint key;
      index = -1;
      foreach (reads_open[position]) begin
        if (reads_open[position].id == id) begin
          index = position;
          break;
        end
      end
      if (index < 0) begin
        tb_error($sformatf("port %0d R beat for ID %0d with no read outstanding", port, id));
        return;
      end
      handle = reads_open[index].handle;
      beat = reads_open[index].first_beat + reads_open[index].next_beat;
      key = beat_key(handle, beat);
      beats_received++;
      if (verbose) begin
        $display("%0d port %0d: R id %0d handle %0d beat %0d resp %0d user 0x%0h data %08h", tb_cycle,
                 port, id, handle, beat, response, user, data[31:0]);
      end
      if (last !== (reads_open[index].next_beat == reads_open[index].beats - 1)) begin
        tb_error($sformatf(
                 "port %0d RLAST %0d on beat %0d of %0d (ID %0d)",
                 port,
                 last,
                 reads_open[index].next_beat,
                 reads_open[index].beats,
                 id
                 ));
      end
      check_response(handle, response, "R");
      beat_data[key]   = data;
      beat_resp[key]   = response;
      beat_rcycle[key] = tb_cycle;

      // Hold a speculative beat until its commit or squash
      if (user[RUSER_W-1]) begin
        logic [SPEC_ID_W-1:0] spec_id;
        spec_id = user[SPEC_ID_W-1:0];
        spec_beats++;
        beat_spec_seen[key] = 1'b1;
        if (!txns[handle].supported || response != RESP_OKAY) begin
          tb_error($sformatf("port %0d speculative beat with response %0d", port, response));
        end
        if (spec_busy[spec_id]) begin
          tb_error($sformatf(
                   "port %0d speculation ID %0d reused before its commit or squash", port, spec_id
                   ));
        end
        spec_busy[spec_id] = 1'b1;
        spec_key[spec_id] = key;
        beat_state[key] = BEAT_SPEC;
      end else begin
        if (user != '0) begin
          tb_error($sformatf("port %0d non-speculative beat carries RUSER 0x%0h", port, user));
        end
        beat_final(handle, beat);
      end

      reads_open[index].next_beat++;
      if (reads_open[index].next_beat == reads_open[index].beats) reads_open.delete(index);
    endfunction

    // Take a commit or squash
    function void spec_event(logic squash, logic [SPEC_ID_W-1:0] spec_id);
      longint key;
      int handle;
      int beat;
      if (!spec_busy[spec_id]) begin
        tb_error($sformatf(
                 "port %0d %s for speculation ID %0d, which is not outstanding",
                 port,
                 pick(
                     squash, "squash", "commit"
                 ),
                 spec_id
                 ));
        return;
      end
      key = spec_key[spec_id];
      if (verbose)
        $display("%0d port %0d: %s id %0d", tb_cycle, port, pick(squash, "squash", "commit"), spec_id);
      handle = int'(key / MAX_BEATS);
      beat = int'(key % MAX_BEATS);
      spec_busy[spec_id] = 1'b0;
      if (beat_rcycle[key] >= tb_cycle) begin
        tb_error($sformatf(
                 "port %0d event for speculation ID %0d came before its R beat", port, spec_id));
      end
      if (txns[handle].aborted) return;
      if (squash) begin
        ar_entry_t entry;
        squashes++;
        beat_state[key]   = BEAT_REPLAY;
        squash_cycle[key] = tb_cycle;
        sb_read_drop(beat_line(handle, beat), beat_start[key]);
        entry.handle = handle;
        entry.first_beat = beat;
        entry.beats = 1;
        entry.next_beat = 0;
        entry.replay = 1'b1;
        entry.id = txns[handle].id;
        entry.addr = beat_address(txns[handle].addr, txns[handle].len, txns[handle].size,
                                  txns[handle].burst, beat);
        entry.len = 8'd0;
        entry.size = LINE_SIZE;
        entry.burst = BURST_INCR;
        replay_q.push_back(entry);
      end else begin
        commits++;
        beat_final(handle, beat);
      end
    endfunction

    // An AR was accepted
    function void ar_accepted(ar_entry_t entry);
      if (verbose) begin
        $display("%0d port %0d: AR id %0d addr 0x%0h len %0d handle %0d%s", tb_cycle, port, entry.id,
                 entry.addr, entry.len, entry.handle, pick(entry.replay, " (replay)", ""));
      end
      reads_open.push_back(entry);
      if (txns[entry.handle].supported) lines_requested += longint'(entry.beats);
      if (!entry.replay) begin
        txns[entry.handle].ar_cycle = tb_cycle;
        reads_in_flight++;
      end
      for (int beat = entry.first_beat; beat < entry.first_beat + entry.beats; beat++) begin
        beat_start[beat_key(entry.handle, beat)] = tb_cycle;
        if (txns[entry.handle].supported) sb_read_begin(beat_line(entry.handle, beat), tb_cycle);
      end

      // Time the replay from the squash, and from the poisoning host message
      if (entry.replay) begin
        longint key;
        longint from_squash;
        tb_laddr_t line;
        key = beat_key(entry.handle, entry.first_beat);
        replays++;
        from_squash = tb_cycle - squash_cycle[key];
        replay_total += from_squash;
        if (from_squash > replay_max) replay_max = from_squash;
        line = line_of(entry.addr);
        if (poison_cycle.exists(line)) begin
          longint start;
          start = poison_cycle[line] > beat_rcycle[key] ? poison_cycle[line] : beat_rcycle[key];
          if (tb_cycle - start > poison_replay_max) poison_replay_max = tb_cycle - start;
        end
      end
    endfunction

    // An AW was accepted
    function void aw_accepted(int handle);
      if (verbose) begin
        $display("%0d port %0d: AW id %0d addr 0x%0h len %0d handle %0d", tb_cycle, port,
                 txns[handle].id, txns[handle].addr, txns[handle].len, handle);
      end
      write_order.push_back(handle);
      if (txns[handle].supported) lines_requested += longint'(txns[handle].len) + 1;
      txns[handle].ar_cycle = tb_cycle;
      writes_in_flight++;
      for (int beat = 0; beat <= int'(txns[handle].len); beat++) begin
        longint key;
        key = beat_key(handle, beat);
        w_q.push_back(key);
        if (txns[handle].supported) begin
          write_version[key] =
              sb_write_begin(beat_line(handle, beat), write_data[key], write_strobe[key], tb_cycle);
        end
      end
    endfunction

    // A B response arrived
    function void write_response(logic [ID_W-1:0] id, logic [1:0] response);
      int index;
      int handle;
      index = -1;
      foreach (write_order[position]) begin
        if (txns[write_order[position]].id == id) begin
          index = position;
          break;
        end
      end
      if (index < 0) begin
        tb_error($sformatf("port %0d B for ID %0d with no write outstanding", port, id));
        return;
      end
      handle = write_order[index];
      if (verbose)
        $display("%0d port %0d: B id %0d resp %0d handle %0d", tb_cycle, port, id, response, handle);
      write_order.delete(index);
      check_response(handle, response, "B");
      if (!txns[handle].w_done) begin
        tb_error($sformatf("port %0d B for ID %0d before all its W beats", port, id));
      end
      if (txns[handle].supported) begin
        for (int beat = 0; beat <= int'(txns[handle].len); beat++) begin
          longint key;
          key = beat_key(handle, beat);
          if (response == RESP_OKAY) begin
            sb_write_end(beat_line(handle, beat), write_version[key], tb_cycle);
          end else begin
            sb_write_cancel(beat_line(handle, beat), write_version[key]);
          end
        end
      end
      txns[handle].b_done = 1'b1;
      txns[handle].done = 1'b1;
      txns[handle].done_cycle = tb_cycle;
      writes_in_flight--;
    endfunction

    function new(int port);
      this.port = port;
      rng_state = rdc_tb_pkg::rng_seed(32'h1000_0000 + port);
      next_handle = 0;
      in_reset = 1'b0;
      reset_state();
    endfunction

  endclass

endpackage

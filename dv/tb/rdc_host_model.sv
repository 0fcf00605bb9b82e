// Host home agent model

package rdc_host_pkg;

  import rdc_pkg::LINE_ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::HOST_TAG_W;
  import rdc_pkg::SNP_ID_W;
  import rdc_tb_pkg::*;

  // Memory view, open requests, snoops, logs and checks of the host. Tests call its
  // methods through a handle, because the simulator copies a module function into
  // every caller.
  class rdc_host_model;

    localparam int TAGS = 2 ** HOST_TAG_W;
    localparam int SNOOP_IDS = 2 ** SNP_ID_W;

    typedef enum logic [1:0] {
      VIEW_I,
      VIEW_S,
      VIEW_OWNED
    } view_e;

    typedef enum logic [1:0] {
      CORE_NONE,
      CORE_WRITE,
      CORE_READ
    } core_op_e;

    // One read-type request from the device, until GO and its data have gone
    typedef struct {
      bit active;
      tb_laddr_t line;
      logic [1:0] opcode;
      longint accept_cycle;
      longint go_due;
      longint data_due;
      bit needs_data;
      bit data_sent;
      bit go_sent;
      bit retry;
      bit poisoned;
      bit snooped;
      bit hold_go;
      bit go_with_snoop;
      longint data_cycle;
      longint go_cycle;
    } attempt_t;

    // One snoop, from queueing to its response
    typedef struct {
      logic [1:0] opcode;
      tb_laddr_t line;
      logic [SNP_ID_W-1:0] id;
      longint due_cycle;
      int sync_tag;
      int hold_tag;
      int serial;
      core_op_e core_op;
      tb_line_t core_data;
      tb_strb_t core_strobe;
      view_e view_before;
      bit pending;
      bit expect_clean;
      bit evicted;
      bit evicted_dirty;
      bit to_device_flip;
      bit host_own;
      int grants_before;
      longint accept_cycle;
    } snoop_t;

    typedef struct {
      longint cycle;
      logic [1:0] opcode;
      tb_laddr_t line;
      logic [HOST_TAG_W-1:0] tag;
    } request_log_t;

    typedef struct {
      longint cycle;
      logic opcode;
      tb_laddr_t line;
      tb_line_t data;
    } evict_log_t;

    typedef struct {
      longint cycle;
      logic [1:0] opcode;
      tb_laddr_t line;
      logic [1:0] response;
    } snoop_log_t;

    // Settings
    int go_latency_min = 8;
    int go_latency_max = 24;
    int gap_min = 0;
    int gap_max = 8;
    int data_first_percent = 50;
    int retry_percent = 0;
    int retry_data_percent = 50;
    int gap_snoop_percent = 0;
    int gap_snoop_budget = -1;
    int same_cycle_snoop_percent = 20;
    int gap_snoop_with_data_percent = 0;
    int gap_snoop_inv_percent = 70;
    int shared_percent = 0;
    int rd_ready_percent = 100;
    int ev_ready_percent = 100;
    int snprsp_ready_percent = 100;
    int core_per_mille = 0;
    int core_write_percent = 70;
    tb_laddr_t core_lines[$];
    bit hold_responses;

    // State as the host sees it
    attempt_t attempts[TAGS];
    int attempt_serial[TAGS];
    int line_tag[tb_laddr_t];
    view_e view[tb_laddr_t];
    bit core_shared[tb_laddr_t];
    longint core_copy_cycle[tb_laddr_t];
    bit expect_clean_evict[tb_laddr_t];
    int grants[tb_laddr_t];
    bit core_busy[tb_laddr_t];
    bit core_line_set[tb_laddr_t];
    bit snooped_before_accept[tb_laddr_t];
    snoop_t snoop_tx_q[$];
    snoop_t snoop_rsp_q[$];
    logic [SNP_ID_W-1:0] next_snoop_id;
    bit snoop_id_busy[SNOOP_IDS];

    // Injected raw messages for protocol-error tests
    logic [HOST_TAG_W+1:0] raw_go_q[$];
    logic [HOST_TAG_W-1:0] raw_data_tag_q[$];
    tb_line_t raw_data_q[$];

    // Logs and statistics
    request_log_t request_log[$];
    evict_log_t evict_log[$];
    snoop_log_t snoop_log[$];
    longint go_count[4];
    longint data_count;
    longint poison_count;
    longint gap_snoop_place[4];
    longint snoop_count;
    longint dropped_snoop_count;
    longint core_write_count;
    longint data_cycle_of[tb_laddr_t];
    longint go_cycle_of[tb_laddr_t];
    longint snoop_accept_of[tb_laddr_t];
    longint retry_cycles[tb_laddr_t][$];

    longint unsigned rng_state;
    bit in_reset;
    int sending_go_tag;
    int sending_data_tag;
    bit sending_go_raw;
    bit sending_data_raw;
    int presented_snoop;

    function int unsigned random_below(int unsigned limit);
      if (limit == 0) return 0;
      rng_state = rdc_tb_pkg::rng_next(rng_state);
      return int'(rng_state % longint'(limit));
    endfunction

    function int random_range(int low, int high);
      if (high <= low) return low;
      return low + int'(random_below(high - low + 1));
    endfunction

    function bit chance(int percent);
      return random_below(100) < percent;
    endfunction

    function view_e view_of(tb_laddr_t line);
      return view.exists(line) ? view[line] : VIEW_I;
    endfunction

    function int grants_of(tb_laddr_t line);
      return grants.exists(line) ? grants[line] : 0;
    endfunction

    function bit line_pending(tb_laddr_t line);
      return line_tag.exists(line) && !attempts[line_tag[line]].go_sent;
    endfunction

    // Forget everything the device held, as the reset contract asks
    function void reset_state();
      foreach (attempts[tag]) attempts[tag].active = 1'b0;
      line_tag.delete();
      snooped_before_accept.delete();
      view.delete();
      expect_clean_evict.delete();
      snoop_tx_q.delete();
      snoop_rsp_q.delete();
      foreach (snoop_id_busy[id]) snoop_id_busy[id] = 1'b0;
      core_busy.delete();
      raw_go_q.delete();
      raw_data_tag_q.delete();
      raw_data_q.delete();
      sending_go_tag   = -1;
      sending_data_tag = -1;
      sending_go_raw   = 1'b0;
      sending_data_raw = 1'b0;
      presented_snoop  = -1;
    endfunction

    // Print what the host is waiting for
    function void dump();
      $display("host at cycle %0d: %0d open attempts, %0d snoops to send, %0d awaiting response",
               tb_cycle, line_tag.num(), snoop_tx_q.size(), snoop_rsp_q.size());
      foreach (attempts[tag]) begin
        if (attempts[tag].active) begin
          $display(
              "  tag %0d line 0x%0h opcode %0d data %0b/%0b GO %0b due %0d retry %0b hold %0b core %0b",
              tag, attempts[tag].line, attempts[tag].opcode, attempts[tag].needs_data,
              attempts[tag].data_sent, attempts[tag].go_sent, attempts[tag].go_due,
              attempts[tag].retry, attempts[tag].hold_go, core_busy.exists(attempts[tag].line));
        end
      end
      foreach (snoop_rsp_q[index]) begin
        $display("  snoop id %0d opcode %0d line 0x%0h accepted %0d", snoop_rsp_q[index].id,
                 snoop_rsp_q[index].opcode, snoop_rsp_q[index].line,
                 snoop_rsp_q[index].accept_cycle);
      end
      foreach (snoop_tx_q[index]) begin
        $display("  snoop to send opcode %0d line 0x%0h due %0d", snoop_tx_q[index].opcode,
                 snoop_tx_q[index].line, snoop_tx_q[index].due_cycle);
      end
    endfunction

    // Test controls
    function void set_core_lines(tb_laddr_t lines[$]);
      core_lines = lines;
      core_line_set.delete();
      foreach (lines[index]) core_line_set[lines[index]] = 1'b1;
    endfunction

    function void inject_go(logic [HOST_TAG_W-1:0] tag, logic [1:0] kind);
      raw_go_q.push_back({kind, tag});
    endfunction

    function void inject_data(logic [HOST_TAG_W-1:0] tag, tb_line_t data);
      raw_data_tag_q.push_back(tag);
      raw_data_q.push_back(data);
    endfunction

    function bit idle();
      if (snoop_tx_q.size() != 0 || snoop_rsp_q.size() != 0 || line_tag.num() != 0) return 1'b0;
      return core_busy.num() == 0;
    endfunction

    // Queue a snoop; a core write or read completes with its response
    function void queue_snoop(logic [1:0] opcode, tb_laddr_t line, core_op_e core_op,
                              tb_line_t core_data, tb_strb_t core_strobe, longint due_cycle,
                              int sync_tag, int hold_tag, bit host_own = 1'b0);
      snoop_t snoop;
      snoop.opcode = opcode;
      snoop.line = line;
      snoop.id = '0;
      snoop.due_cycle = due_cycle;
      snoop.sync_tag = sync_tag;
      snoop.hold_tag = hold_tag;
      snoop.serial = (sync_tag >= 0) ? attempt_serial[sync_tag] :
          ((hold_tag >= 0) ? attempt_serial[hold_tag] : 0);
      snoop.core_op = core_op;
      snoop.core_data = core_data;
      snoop.core_strobe = core_strobe;
      snoop.view_before = VIEW_I;
      snoop.pending = 1'b0;
      snoop.expect_clean = 1'b0;
      snoop.evicted = 1'b0;
      snoop.evicted_dirty = 1'b0;
      snoop.grants_before = 0;
      snoop.to_device_flip = 1'b0;
      snoop.host_own = host_own;
      snoop.accept_cycle = 0;
      core_busy[line] = 1'b1;
      snoop_tx_q.push_back(snoop);
      if (hold_tag >= 0) attempts[hold_tag].hold_go = 1'b1;
    endfunction

    // Send a snoop from a test; returns 0 when the line is busy with another
    // snoop, or when the line's region flips and the line has no open request
    // whose GO can still wait for the snoop
    function bit send_snoop(logic [1:0] opcode, tb_laddr_t line);
      int hold_tag;
      if (core_busy.exists(line)) return 1'b0;
      hold_tag = -1;
      if (region_flipping(line)) begin
        if (!line_tag.exists(line)) return 1'b0;
        hold_tag = line_tag[line];
        if (attempts[hold_tag].go_sent || attempts[hold_tag].snooped ||
            sending_go_tag == hold_tag) begin
          return 1'b0;
        end
      end
      queue_snoop(opcode, line, CORE_NONE, '0, '0, tb_cycle, -1, hold_tag);
      return 1'b1;
    endfunction

    // Send a snoop timed against the GO of the line's open attempt, presented with
    // the GO or accepted in the cycle before it. The GO is made due at once and
    // does not wait for the snoop's response. Returns 0 when the line has no
    // attempt awaiting GO or is busy with another snoop.
    function bit snoop_at_go(logic [1:0] opcode, tb_laddr_t line, bit same_cycle);
      int tag;
      if (core_busy.exists(line) || !line_tag.exists(line)) return 1'b0;
      tag = line_tag[line];
      if (attempts[tag].go_sent) return 1'b0;
      attempts[tag].go_due = tb_cycle;
      attempts[tag].go_with_snoop = 1'b1;
      queue_snoop(opcode, line, CORE_NONE, '0, '0, tb_cycle, same_cycle ? tag : -1,
                  same_cycle ? -1 : tag);
      return 1'b1;
    endfunction

    // Host-held copies, for building flips and range operations around them
    function void give_host_copy(tb_laddr_t line);
      core_shared[line] = 1'b1;
      core_copy_cycle.delete(line);
    endfunction

    function bit host_has_copy(tb_laddr_t line);
      return core_shared.exists(line) && core_shared[line];
    endfunction

    // Note a copy taken by a host core read; a copy it already held keeps its cycle
    function void take_core_copy(tb_laddr_t line, longint access_cycle);
      if (!host_has_copy(line)) core_copy_cycle[line] = access_cycle;
      core_shared[line] = 1'b1;
    endfunction

    // Cycle of the host core access that gave the host its copy, or -1 when the
    // copy came from a grant rather than a core read
    function longint core_copy_since(tb_laddr_t line);
      if (!host_has_copy(line) || !core_copy_cycle.exists(line)) return -1;
      return core_copy_cycle[line];
    endfunction

    function bit device_owns(tb_laddr_t line);
      return view_of(line) == VIEW_OWNED;
    endfunction

    // Region of a running host-to-device flip. A line its walk has made
    // device-bias can leave the cache without a message and miss again with
    // RdOwn or RdOwnNoData, so the host accepts those for a line it granted.
    int to_device_region = -1;

    function bit in_to_device_region(tb_laddr_t line);
      return to_device_region >= 0 && in_hdm_window(line) && int'(line[22:15]) == to_device_region;
    endfunction

    function bit core_pending(tb_laddr_t line);
      return core_busy.exists(line);
    endfunction

    function bit attempt_open(tb_laddr_t line);
      return line_tag.exists(line);
    endfunction

    function bit device_may_hold(tb_laddr_t line);
      return view_of(line) != VIEW_I;
    endfunction

    // True for a line of a HOST region. The host starts no access of its own to
    // a line of any other region, and snoops it only for a request of the line
    // that it has not ordered yet.
    function bit host_region(tb_laddr_t line);
      if (in_to_device_region(line) || is_device_bias(line)) return 1'b0;
      return ref_model == null || ref_model.bias_of(line) == rdc_ref_pkg::REF_BIAS_HOST;
    endfunction

    // True for a line of a TO_DEVICE or TO_HOST region
    function bit region_flipping(tb_laddr_t line);
      if (in_to_device_region(line)) return 1'b1;
      return ref_model != null && ref_model.bias_of(line)[1];
    endfunction

    // True while the snoop holds back the GO of the request it was timed against
    function bit holds_unordered(snoop_t snoop);
      return snoop.hold_tag >= 0 && attempt_serial[snoop.hold_tag] == snoop.serial &&
          attempts[snoop.hold_tag].active && !attempts[snoop.hold_tag].go_sent;
    endfunction

    // The device hands a region back to the host; its device-bias lines were
    // never the host's, so the host forgets every grant of the region
    function void forget_lines(tb_laddr_t first, int count);
      for (int index = 0; index < count; index++) begin
        tb_laddr_t line;
        line = first + tb_laddr_t'(index);
        if (view.exists(line)) view.delete(line);
        if (expect_clean_evict.exists(line)) expect_clean_evict.delete(line);
      end
    endfunction

    // Make the GO of the line's open attempt due after a delay. Returns 0 when the
    // line has no attempt awaiting GO.
    function bit release_go(tb_laddr_t line, int delay);
      if (!line_tag.exists(line) || attempts[line_tag[line]].go_sent) return 1'b0;
      attempts[line_tag[line]].go_due = tb_cycle + longint'(delay);
      return 1'b1;
    endfunction

    // Make the data of the line's open attempt due after a delay
    function bit release_data(tb_laddr_t line, int delay);
      if (!line_tag.exists(line) || attempts[line_tag[line]].data_sent) return 1'b0;
      attempts[line_tag[line]].data_due = tb_cycle + longint'(delay);
      return 1'b1;
    endfunction

    // Answer the line's open attempt with GO-Retry after a delay, once its data
    // has gone if it was to carry any
    function bit retry_go(tb_laddr_t line, int delay);
      if (!line_tag.exists(line) || attempts[line_tag[line]].go_sent) return 1'b0;
      attempts[line_tag[line]].retry  = 1'b1;
      attempts[line_tag[line]].go_due = tb_cycle + longint'(delay);
      return 1'b1;
    endfunction

    // Queue a snoop due at a given cycle. With hold set, the GO of the line's open
    // attempt waits until the snoop is accepted. A second snoop of a line that
    // already has one queued or in flight is allowed.
    function void snoop_due(logic [1:0] opcode, tb_laddr_t line, longint due_cycle, bit hold);
      int hold_tag;
      hold_tag = -1;
      if (hold && line_tag.exists(line) && !attempts[line_tag[line]].go_sent) begin
        hold_tag = line_tag[line];
      end
      queue_snoop(opcode, line, CORE_NONE, '0, '0, due_cycle, -1, hold_tag);
    endfunction

    // A host core write of a whole line, snooping the device with SnpInv at a
    // given cycle. With hold set, the GO of the line's open attempt waits until
    // the snoop is accepted.
    function void core_write_due(tb_laddr_t line, tb_line_t data, longint due_cycle, bit hold);
      int hold_tag;
      hold_tag = -1;
      if (hold && line_tag.exists(line) && !attempts[line_tag[line]].go_sent) begin
        hold_tag = line_tag[line];
      end
      queue_snoop(SNP_INV, line, CORE_WRITE, data, '1, due_cycle, -1, hold_tag);
    endfunction

    // True once the line's open attempt has had its data sent
    function bit data_went(tb_laddr_t line);
      return line_tag.exists(line) && attempts[line_tag[line]].data_sent;
    endfunction

    // A write by a host core; snoops the device first where it may hold the line
    function bit core_write(tb_laddr_t line, tb_line_t data, tb_strb_t strobe);
      bit needs_snoop;
      if (core_busy.exists(line)) return 1'b0;
      needs_snoop = view_of(line) != VIEW_I;
      if (line_tag.exists(line)) begin
        attempt_t attempt;
        attempt = attempts[line_tag[line]];
        if (attempt.snooped && !attempt.go_sent) return 1'b0;
        if (attempt.data_sent || attempt.go_sent) needs_snoop = 1'b1;
      end
      if (needs_snoop && !host_region(line)) begin
        return 1'b1;
      end else if (needs_snoop) begin
        queue_snoop(SNP_INV, line, CORE_WRITE, data, strobe, tb_cycle, -1, -1, 1'b1);
      end else begin
        host_mem_write(line, data, strobe);
        sb_host_write(line, data, strobe, tb_cycle);
        core_write_count++;
      end
      return 1'b1;
    endfunction

    // A read by a host core
    function bit core_read(tb_laddr_t line, bit current);
      if (core_busy.exists(line)) return 1'b0;
      if (line_tag.exists(line)) return 1'b0;
      if (view_of(line) == VIEW_OWNED && !host_region(line)) begin
        return 1'b1;
      end else if (view_of(line) == VIEW_OWNED) begin
        queue_snoop(current ? SNP_CUR : SNP_DATA, line, CORE_READ, '0, '0, tb_cycle, -1, -1, 1'b1);
      end else begin
        take_core_copy(line, tb_cycle);
      end
      return 1'b1;
    endfunction

    // Random host core traffic
    function void core_step();
      tb_laddr_t   line;
      int unsigned roll;
      if (core_lines.size() == 0 || random_below(1000) >= core_per_mille) return;
      line = core_lines[random_below(core_lines.size())];
      roll = random_below(100);
      if (roll < core_write_percent) begin
        tb_strb_t strobe;
        strobe = chance(50) ? '1 :
            tb_strb_t'({random_below(32'hffff_ffff), random_below(32'hffff_ffff)});
        void'(core_write(line, value_pattern(random_below(32'hffff_ffff)), strobe));
      end else if (roll < core_write_percent + (100 - core_write_percent) / 2) begin
        void'(core_read(line, chance(30)));
      end else if (!core_busy.exists(line)) begin
        core_shared[line] = 1'b0;
        core_copy_cycle.delete(line);
      end
    endfunction

    // Accept a read-type request
    function void request_accepted(logic [1:0] opcode, tb_laddr_t line, logic [HOST_TAG_W-1:0] tag);
      attempt_t attempt;
      int gap;
      request_log.push_back('{tb_cycle, opcode, line, tag});
      if (verbose)
        $display("%0d host: request %0d line 0x%0h tag %0d", tb_cycle, opcode, line, tag);
      if (opcode > REQ_RD_OWN_NO_DATA) begin
        tb_error($sformatf("read lane opcode %0d is not a request", opcode));
        return;
      end
      if (is_device_bias(line)) begin
        tb_error($sformatf("request for device-bias line 0x%0h reached the host", line));
      end
      if (attempts[tag].active) begin
        tb_error($sformatf(
                 "tag %0d reused while its attempt for line 0x%0h is open", tag, attempts[tag].line
                 ));
        return;
      end
      if (line_tag.exists(line)) begin
        tb_error(
            $sformatf(
            "second read-type request for line 0x%0h while tag %0d is open", line, line_tag[line]));
        return;
      end
      if (view_of(
              line
          ) == VIEW_OWNED && !(opcode != REQ_RD_SHARED && in_to_device_region(
              line
          ))) begin
        tb_error($sformatf(
                 "request %0d for line 0x%0h, which the device holds in E or M", opcode, line));
      end
      attempt.active = 1'b1;
      attempt.line = line;
      attempt.opcode = opcode;
      attempt.accept_cycle = tb_cycle;
      attempt.go_due = tb_cycle + longint'(random_range(go_latency_min, go_latency_max));
      attempt.needs_data = opcode != REQ_RD_OWN_NO_DATA;
      attempt.retry = chance(retry_percent);
      if (attempt.retry && attempt.needs_data) attempt.needs_data = chance(retry_data_percent);
      gap = random_range(gap_min, gap_max);
      if (attempt.retry || chance(data_first_percent)) begin
        attempt.data_due = attempt.go_due - longint'(gap);
      end else begin
        attempt.data_due = attempt.go_due + longint'(gap);
      end
      if (attempt.data_due <= tb_cycle) attempt.data_due = tb_cycle + 1;
      if (attempt.retry && attempt.go_due < attempt.data_due) attempt.go_due = attempt.data_due;
      attempt.data_sent = 1'b0;
      attempt.go_sent = 1'b0;
      attempt.poisoned = 1'b0;
      attempt.snooped = 1'b0;
      attempt.hold_go = 1'b0;
      attempt.go_with_snoop = 1'b0;
      attempt.data_cycle = 0;
      attempt.go_cycle = 0;

      // Apply a snoop taken while the request waited on the lane
      if (snooped_before_accept.exists(line)) begin
        attempt.snooped  = 1'b1;
        attempt.poisoned = snooped_before_accept[line];
        snooped_before_accept.delete(line);
      end
      attempts[tag] = attempt;
      attempt_serial[tag]++;
      line_tag[line] = int'(tag);
      if (shared_percent > 0 && opcode == REQ_RD_SHARED && chance(shared_percent)) begin
        core_shared[line] = 1'b1;
        core_copy_cycle.delete(line);
      end
    endfunction

    function void end_attempt_if_done(int tag);
      if (attempts[tag].go_sent && (attempts[tag].data_sent || !attempts[tag].needs_data)) begin
        attempts[tag].active = 1'b0;
        if (line_tag.exists(attempts[tag].line) && line_tag[attempts[tag].line] == tag) begin
          line_tag.delete(attempts[tag].line);
        end
      end
    endfunction

    // Data went out on the data lane
    function void data_delivered(int tag, tb_line_t data);
      tb_laddr_t line;
      line = attempts[tag].line;
      attempts[tag].data_sent = 1'b1;
      attempts[tag].data_cycle = tb_cycle;
      data_cycle_of[line] = tb_cycle;
      data_count++;
      if (verbose)
        $display("%0d host: data tag %0d line 0x%0h data %08h", tb_cycle, tag, line, data[31:0]);

      end_attempt_if_done(tag);
    endfunction

    // Plan a snoop inside the data-to-GO gap, from the cycle of the data to the
    // cycle of the GO. Called when the data is placed on its lane. Unless it
    // goes with the GO, the GO waits until the snoop is accepted, so that a
    // GO due with the data cannot overtake it.
    function void plan_gap_snoop(int tag);
      tb_laddr_t line;
      bit with_go;
      longint due;
      core_op_e op;
      tb_line_t data;
      tb_strb_t strobe;
      logic [1:0] opcode;
      line = attempts[tag].line;
      if (attempts[tag].go_sent || attempts[tag].snooped || core_busy.exists(
              line
          ) || gap_snoop_budget == 0 || !chance(
              gap_snoop_percent
          )) begin
        return;
      end
      with_go = chance(same_cycle_snoop_percent) && host_region(line);
      due = tb_cycle;
      if (!chance(gap_snoop_with_data_percent) && attempts[tag].go_due > tb_cycle) begin
        due = tb_cycle + longint'(random_below(32'(attempts[tag].go_due - tb_cycle)));
      end
      data   = value_pattern(random_below(32'hffff_ffff));
      strobe = '1;
      if (chance(gap_snoop_inv_percent)) begin
        op = core_line_set.exists(line) ? CORE_WRITE : CORE_NONE;
        opcode = SNP_INV;
      end else begin
        op = CORE_READ;
        opcode = chance(50) ? SNP_DATA : SNP_CUR;
      end
      queue_snoop(opcode, line, op, data, strobe, due, with_go ? tag : -1, with_go ? -1 : tag, 1'b1);
      if (gap_snoop_budget > 0) gap_snoop_budget--;
    endfunction

    // GO went out on the GO lane
    function void go_delivered(int tag, logic [1:0] kind);
      tb_laddr_t line;
      line = attempts[tag].line;
      attempts[tag].go_sent = 1'b1;
      attempts[tag].go_cycle = tb_cycle;
      go_count[kind]++;
      if (verbose) $display("%0d host: GO %0d tag %0d line 0x%0h", tb_cycle, kind, tag, line);
      go_cycle_of[line] = tb_cycle;
      if (kind == GO_RETRY) begin
        attempts[tag].needs_data = attempts[tag].data_sent;
        poison_cycle[line] = tb_cycle;
        retry_cycles[line].push_back(tb_cycle);
      end else begin
        grants[line] = grants_of(line) + 1;
        view[line]   = (kind == GO_S) ? VIEW_S : VIEW_OWNED;
        if (kind == GO_M) begin
          core_shared[line] = 1'b0;
          core_copy_cycle.delete(line);
        end
        if (attempts[tag].poisoned && kind != GO_S) expect_clean_evict[line] = 1'b1;
      end
      end_attempt_if_done(tag);
    endfunction

    // A snoop was accepted; its effect on the host's view applies now. A read-type
    // request of the line presented in this cycle counts as sent before the snoop,
    // even when the host takes it later.
    function void snoop_accepted(int index, bit rd_presented, tb_laddr_t rd_line);
      snoop_t snoop;
      tb_laddr_t line;
      bit presented;
      int gap_tag;
      snoop = snoop_tx_q[index];
      snoop_tx_q.delete(index);
      line = snoop.line;
      snoop.accept_cycle = tb_cycle;
      snoop_accept_of[line] = tb_cycle;
      snoop.view_before = view_of(line);
      presented = rd_presented && rd_line == line && !line_tag.exists(line);
      snoop.pending = line_pending(line) || presented;
      snoop.expect_clean = expect_clean_evict.exists(line);
      snoop.grants_before = grants_of(line);
      snoop.to_device_flip = in_to_device_region(line);
      snoop_count++;
      if (verbose)
        $display(
            "%0d host: snoop %0d line 0x%0h id %0d%s",
            tb_cycle,
            snoop.opcode,
            line,
            snoop.id,
            pick(
                snoop.pending, " (request open)", ""
            )
        );
      if (snoop.hold_tag >= 0 && attempt_serial[snoop.hold_tag] == snoop.serial) begin
        attempts[snoop.hold_tag].hold_go = 1'b0;
      end
      if (presented) begin
        snooped_before_accept[line] = snoop.opcode == SNP_INV;
        if (snoop.opcode == SNP_INV) begin
          poison_cycle[line] = tb_cycle;
          poison_count++;
        end
      end else if (snoop.pending) begin
        attempts[line_tag[line]].snooped = 1'b1;
        if (snoop.opcode == SNP_INV) begin
          attempts[line_tag[line]].poisoned = 1'b1;
          poison_cycle[line] = tb_cycle;
          poison_count++;
        end
      end
      case (snoop.opcode)
        SNP_INV:  view[line] = VIEW_I;
        SNP_DATA: if (view_of(line) != VIEW_I) view[line] = VIEW_S;
        default:  ;
      endcase
      if (snoop.opcode == SNP_INV) expect_clean_evict.delete(line);

      // Where a snoop timed against an attempt landed: with its data, inside
      // the gap, with its GO or after it
      gap_tag = (snoop.sync_tag >= 0) ? snoop.sync_tag : snoop.hold_tag;
      if (gap_tag >= 0 && attempt_serial[gap_tag] == snoop.serial && attempts[gap_tag].data_sent) begin
        if (attempts[gap_tag].go_sent && attempts[gap_tag].go_cycle < tb_cycle)
          gap_snoop_place[3]++;
        else if (attempts[gap_tag].data_cycle == tb_cycle) gap_snoop_place[0]++;
        else if (attempts[gap_tag].go_sent) gap_snoop_place[2]++;
        else gap_snoop_place[1]++;
      end
      snoop_rsp_q.push_back(snoop);
    endfunction

    // Check a snoop response against what the device could hold
    function void snoop_answered(logic [1:0] opcode, logic [SNP_ID_W-1:0] id, tb_line_t data);
      snoop_t snoop;
      bit legal;
      if (snoop_rsp_q.size() == 0) begin
        tb_error($sformatf("snoop response %0d with no snoop outstanding", id));
        return;
      end
      snoop = snoop_rsp_q.pop_front();
      snoop_id_busy[snoop.id] = 1'b0;
      snoop_log.push_back('{tb_cycle, snoop.opcode, snoop.line, opcode});
      if (verbose) $display("%0d host: snoop response %0d id %0d", tb_cycle, opcode, id);
      if (id != snoop.id) begin
        tb_error($sformatf("snoop response for ID %0d, expected %0d (arrival order)", id, snoop.id
                 ));
      end
      if (opcode > RSP_FWD_M) begin
        tb_error($sformatf("snoop response opcode %0d is not defined", opcode));
      end

      // Work out the legal answers. A line of a region flipping to device may
      // have been dropped as a clean device-bias line, so RspI is always legal.
      if (opcode == RSP_I && in_to_device_region(snoop.line)) begin
        legal = 1'b1;
      end else if (snoop.evicted) begin
        legal = (snoop.opcode == SNP_CUR) || (opcode == RSP_I);
      end else if (snoop.to_device_flip && opcode == RSP_I) begin
        legal = 1'b1;
      end else if (snoop.pending) begin
        legal = (opcode == RSP_I) || (opcode == RSP_S && snoop.opcode != SNP_INV &&
                                      snoop.view_before == VIEW_S);
      end else begin
        case (snoop.view_before)
          VIEW_I: legal = opcode == RSP_I;
          VIEW_S: legal = (opcode == RSP_I) || (opcode == RSP_S && snoop.opcode != SNP_INV);
          default: begin
            if (snoop.opcode == SNP_INV) legal = (opcode == RSP_I) || (opcode == RSP_FWD_M);
            else legal = (opcode != RSP_I) || snoop.expect_clean;
          end
        endcase
      end
      if (!legal) begin
        tb_error($sformatf(
                 "snoop %0d to line 0x%0h (host view %s%s%s) answered %0d",
                 snoop.opcode,
                 snoop.line,
                 snoop.view_before.name(),
                 pick(
                     snoop.pending, ", request open", ""
                 ),
                 pick(
                     snoop.evicted, ", evicted meanwhile", ""
                 ),
                 opcode
                 ));
      end

      // Take forwarded data unless a newer dirty evict already arrived
      if (opcode == RSP_FWD_M && !snoop.evicted_dirty) host_mem_write(snoop.line, data, '1);
      if (opcode == RSP_I && !snoop.pending && grants_of(snoop.line) == snoop.grants_before) begin
        view[snoop.line] = VIEW_I;
      end
      if (snoop.opcode == SNP_DATA && snoop.core_op == CORE_READ) begin
        take_core_copy(snoop.line, snoop.accept_cycle);
      end

      // Finish the core operation behind the snoop
      if (snoop.core_op == CORE_WRITE) begin
        host_mem_write(snoop.line, snoop.core_data, snoop.core_strobe);
        sb_host_write(snoop.line, snoop.core_data, snoop.core_strobe, tb_cycle);
        core_write_count++;
      end
      core_busy.delete(snoop.line);
    endfunction

    // Accept an evict
    function void evict_accepted(logic opcode, tb_laddr_t line, tb_line_t data);
      bit legal;
      evict_log.push_back('{tb_cycle, opcode, line, data});
      if (verbose) $display("%0d host: evict %0d line 0x%0h", tb_cycle, opcode, line);
      if (is_device_bias(line)) begin
        tb_error($sformatf("evict of device-bias line 0x%0h reached the host", line));
      end
      if (line_tag.exists(line)) begin
        tb_error($sformatf("evict of line 0x%0h while its read-type request is open", line));
      end
      legal = view_of(line) == VIEW_OWNED ||
          (opcode == EV_CLEAN && expect_clean_evict.exists(line));
      foreach (snoop_rsp_q[index]) begin
        if (snoop_rsp_q[index].line == line && snoop_rsp_q[index].view_before == VIEW_OWNED &&
            !snoop_rsp_q[index].evicted) begin
          snoop_rsp_q[index].evicted = 1'b1;
          snoop_rsp_q[index].evicted_dirty = opcode == EV_DIRTY;
          legal = 1'b1;
        end
      end
      if (!legal) begin
        tb_error($sformatf(
                 "%s for line 0x%0h, which the host sees in %s",
                 pick(
                     opcode == EV_DIRTY, "DirtyEvict", "CleanEvict"
                 ),
                 line,
                 view_of(
                     line
                 ).name()
                 ));
      end
      if (opcode == EV_DIRTY) host_mem_write(line, data, '1);
      view[line] = VIEW_I;
      expect_clean_evict.delete(line);
    endfunction

    // Choose the next data message
    function int pick_data();
      int best;
      best = -1;
      if (hold_responses) return -1;
      foreach (attempts[tag]) begin
        if (attempts[tag].active && attempts[tag].needs_data && !attempts[tag].data_sent &&
            attempts[tag].data_due <= tb_cycle &&
            !(core_busy.exists(
                attempts[tag].line
            ) && !attempts[tag].go_sent)) begin
          if (best < 0 || attempts[tag].data_due < attempts[best].data_due) best = tag;
        end
      end
      return best;
    endfunction

    // Choose the next GO. A GO-Retry never goes ahead of its data, and the GO of
    // an attempt that a host core snooped waits until the core has finished, so
    // that the host never changes a line it has just granted.
    function int pick_go(int data_tag);
      int best;
      best = -1;
      if (hold_responses) return -1;
      foreach (attempts[tag]) begin
        if (attempts[tag].active && !attempts[tag].go_sent && attempts[tag].go_due <= tb_cycle &&
            !attempts[tag].hold_go &&
            !(core_busy.exists(
                attempts[tag].line
            ) && (!attempts[tag].data_sent || attempts[tag].snooped) &&
                !attempts[tag].go_with_snoop)) begin
          if (!attempts[tag].retry || !attempts[tag].needs_data || attempts[tag].data_sent ||
              data_tag == tag) begin
            if (best < 0 || attempts[tag].go_due < attempts[best].go_due) best = tag;
          end
        end
      end
      return best;
    endfunction

    function logic [1:0] go_kind_for(int tag);
      if (attempts[tag].retry) return GO_RETRY;
      if (attempts[tag].opcode != REQ_RD_SHARED) return GO_M;
      return (core_shared.exists(
          attempts[tag].line
      ) && core_shared[attempts[tag].line]) ? GO_S : GO_E;
    endfunction

    // Drop a host core or gap snoop that the host rules no longer allow, because
    // its line's region has left HOST since it was queued
    function void drop_snoop(int index);
      snoop_t snoop;
      snoop = snoop_tx_q[index];
      if (snoop.hold_tag >= 0 && attempt_serial[snoop.hold_tag] == snoop.serial) begin
        attempts[snoop.hold_tag].hold_go = 1'b0;
      end
      core_busy.delete(snoop.line);
      snoop_tx_q.delete(index);
      dropped_snoop_count++;
      if (verbose)
        $display("%0d host: snoop %0d of line 0x%0h dropped, region not HOST", tb_cycle,
                 snoop.opcode, snoop.line);
    endfunction

    // Choose a snoop to present
    function int pick_snoop();
      for (int index = snoop_tx_q.size() - 1; index >= 0; index--) begin
        if (snoop_tx_q[index].host_own && !host_region(snoop_tx_q[index].line) &&
            !holds_unordered(snoop_tx_q[index])) begin
          drop_snoop(index);
        end
      end
      foreach (snoop_tx_q[index]) begin
        if (snoop_tx_q[index].due_cycle <= tb_cycle) begin
          if (snoop_tx_q[index].sync_tag < 0) return index;

          // A GO-Retry ends the attempt the snoop was timed against, and the
          // resend that reuses its tag does not hold the snoop back
          if (attempt_serial[snoop_tx_q[index].sync_tag] != snoop_tx_q[index].serial) return index;
          if (attempts[snoop_tx_q[index].sync_tag].go_sent ||
              sending_go_tag == snoop_tx_q[index].sync_tag || !attempts[snoop_tx_q[index].sync_tag]
              .active) begin
            return index;
          end
        end
      end
      return -1;
    endfunction

    function logic [SNP_ID_W-1:0] take_snoop_id();
      for (int step = 0; step < SNOOP_IDS; step++) begin
        if (!snoop_id_busy[next_snoop_id]) break;
        next_snoop_id++;
      end
      if (snoop_id_busy[next_snoop_id]) tb_error("host agent ran out of snoop IDs");
      snoop_id_busy[next_snoop_id] = 1'b1;
      return next_snoop_id++;
    endfunction

    function new();
      rng_state = rdc_tb_pkg::rng_seed(32'h0405_0001);
      next_snoop_id = '0;
      hold_responses = 1'b0;
      in_reset = 1'b0;
      reset_state();
    endfunction

  endclass

endpackage

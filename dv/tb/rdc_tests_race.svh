// Speculation, poison and snoop race tests, included in rdc_tb

// GO latency that stands for a GO held until the test releases it
localparam int RACE_HOLD = 4000;

// Host data right after each request, GO held until released
task automatic race_hold_go();
  set_host_latency(RACE_HOLD, RACE_HOLD, RACE_HOLD - 4, 100, RACE_HOLD - 4);
endtask

task automatic race_short_go();
  set_host_latency(8, 16, 6, 50);
endtask

function automatic longint race_squashes();
  longint total;
  total = 0;
  for (int port = 0; port < NUM_PORTS; port++) total += port_stat(port, "squashes");
  return total;
endfunction

function automatic int count_snoop_answers(tb_addr_t address, int response, int first = 0);
  int count;
  count = 0;
  for (int index = first; index < host.snoop_log.size(); index++) begin
    if (host.snoop_log[index].line == line_of(
            address
        ) && int'(host.snoop_log[index].response) == response) begin
      count++;
    end
  end
  return count;
endfunction

task automatic wait_speculative(int port, int handle, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = txn_speculative(port, handle);
  end
endtask

task automatic wait_data_sent(tb_addr_t address, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = host.data_went(line_of(address));
  end
endtask

task automatic wait_go_sent(tb_addr_t address, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = host.go_cycle_of.exists(line_of(address));
  end
endtask

// Wait for a transaction, reporting a hang instead of running into the watchdog
task automatic wait_txn_bounded(int port, int handle, int limit, string what, output bit done);
  done = 1'b0;
  for (int waited = 0; waited < limit && !done; waited++) begin
    done = txn_done(port, handle);
    if (!done) @(posedge clk);
  end
  if (!done) begin
    `RDC_ON_PORT(port, dump())
    host.dump();
    tb_error($sformatf(
             "%s: port %0d transaction %0d not done after %0d cycles", what, port, handle, limit));
  end
endtask

// Port 3 fills way 0 only, so each of its misses replaces its last line of the set
task automatic race_port3_one_way();
  reg_write(REG_WAY_MASK0 + 12'd4, 32'h0000_0001);
  reg_write(REG_PORT_PART, 32'h0000_1000);
  commit();
endtask

// Snoop away every line the device may hold, then check that each dirty line
// reached the host with its latest value
task automatic race_end_checks();
  tb_laddr_t held[$];
  bit listed[tb_laddr_t];
  set_backpressure(100);
  wait_quiet();
  foreach (ref_model.lines[line]) begin
    if (!is_device_bias(line) && ref_model.held_state(line) != 0) begin
      held.push_back(line);
      listed[line] = 1'b1;
    end
  end
  foreach (host.view[line]) begin
    if (int'(host.view[line]) != 0 && !listed.exists(line) && !is_device_bias(line)) begin
      held.push_back(line);
    end
  end
  foreach (held[index]) begin
    while (!host.send_snoop(SNP_INV, held[index])) @(posedge clk);
  end
  wait_quiet();
  foreach (sb_base[line]) begin
    if (!sb_unknown.exists(
            line
        ) && !is_device_bias(
            line
        ) && host_mem_read(
            line
        ) !== sb_value(
            line
        )) begin
      tb_error($sformatf(
               "host holds 0x%0h of line 0x%0h, latest value is 0x%0h",
               host_mem_read(
                   line
               ),
               line,
               sb_value(
                   line
               )
               ));
    end
  end
  ref_model.check_dirty_home();
  ref_sync();
  $display("%s: %0d held lines snooped home at the end", test_name, held.size());
endtask

// SnpInv in the cycle of GO (GO ordered first) or one cycle before it, for
// RdShared granted E and S, RdOwn with a merged read, and RdOwnNoData

task automatic race_snpinv_at_go(bit same_cycle);
  tb_addr_t line;
  tb_line_t value;
  tb_line_t expected;
  tb_strb_t strobe;
  int handles[2];
  int write_handle;
  int speculative;
  int expected_response;
  longint squashes_before;
  longint squashes;
  longint offset;
  bit seen;
  bit done;
  string label;
  start(100000);
  set_host_latency(300, 300, 280, 100, 280);

  for (int round = 0; round < 4; round++) begin
    label = pick(
        round < 2,
        pick(
            round == 0, "RdShared GO-E", "RdShared GO-S"
        ),
        pick(
            round == 2, "RdOwn", "RdOwnNoData")
    );
    line = make_addr(1200 + round + 4 * int'(same_cycle), 40 + round, round % 4);
    handles[0] = -1;
    handles[1] = -1;
    write_handle = -1;
    squashes_before = race_squashes();
    expected = host_mem_read(line_of(line));
    if (round == 1) host.core_shared[line_of(line)] = 1'b1;

    // Start the miss and its speculative deliveries
    case (round)
      0, 1: begin
        handles[0] = read_req(0, 1, line);
        handles[1] = read_req(1, 1, line);
      end
      2: begin
        strobe = random_strobe();
        value = value_pattern(1200 + round);
        expected = merge_bytes(expected, value, strobe);
        write_handle = write_req(2, 1, line, value, strobe);
        wait_data_sent(line, 400, seen);
        if (!seen) tb_error("no host data for the partial write miss");
        handles[0] = read_req(0, 1, line);
      end
      default: begin
        value = value_pattern(1200 + round);
        expected = value;
        write_handle = write_req(3, 1, line, value);
        wait_requests(line, 1, 400, seen);
        if (!seen) tb_error("no request for the full-line write miss");
      end
    endcase
    speculative = 0;
    for (int port = 0; port < 2; port++) begin
      if (handles[port] >= 0) begin
        wait_speculative(port, handles[port], 300, seen);
        if (!seen)
          tb_error($sformatf("port %0d read of the %s miss not delivered before GO", port, label));
        speculative += int'(seen);
      end
    end

    // Time the SnpInv against GO
    host.go_cycle_of.delete(line_of(line));
    host.snoop_accept_of.delete(line_of(line));
    if (!host.snoop_at_go(SNP_INV, line_of(line), same_cycle)) begin
      tb_error($sformatf("SnpInv at the GO of the %s miss could not be armed", label));
    end
    seen = 1'b0;
    for (int waited = 0; waited < 500 && !seen; waited++) begin
      @(posedge clk);
      seen = host.go_cycle_of.exists(line_of(line)) && host.snoop_accept_of.exists(line_of(line));
    end
    if (!seen) begin
      tb_error($sformatf("GO or SnpInv of the %s miss never went", label));
    end else begin
      offset = host.go_cycle_of[line_of(line)] - host.snoop_accept_of[line_of(line)];
      if (offset != (same_cycle ? 0 : 1)) begin
        tb_error($sformatf(
                 "%s: SnpInv accepted %0d cycles before GO, wanted %0d",
                 label,
                 offset,
                 same_cycle ? 0 : 1
                 ));
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (handles[port] >= 0) wait_txn_bounded(port, handles[port], 3000, label, done);
    end
    if (write_handle >= 0) wait_txn_bounded(2 + int'(round == 3), write_handle, 3000, label, done);
    wait_quiet();

    // Check the answer, squashes, resends and evicts
    squashes = race_squashes() - squashes_before;
    if (same_cycle) begin
      expected_response = (round >= 2) ? int'(RSP_FWD_M) : int'(RSP_I);
      expect_count({label, ": squashes with SnpInv in the cycle of GO"}, int'(squashes), 0);
      expect_count({label, ": requests with SnpInv in the cycle of GO"}, count_requests(line), 1);
      expect_count({label, ": evicts with SnpInv in the cycle of GO"}, count_evicts(line), 0);
      if (round >= 2 && host_mem_read(line_of(line)) !== expected) begin
        tb_error($sformatf("%s: RspFwdM did not carry the installed write", label));
      end
    end else begin
      expected_response = int'(RSP_I);
      if (squashes < longint'(speculative)) begin
        tb_error($sformatf(
                 "%s: %0d squashes for %0d speculative deliveries", label, squashes, speculative));
      end
      expect_count({label, ": requests with SnpInv before GO"}, count_requests(line), 2);
      expect_count({label, ": CleanEvicts with SnpInv before GO"}, count_evicts(line, int'(EV_CLEAN)
                   ), (round == 1) ? 0 : 1);
      if (write_handle >= 0) begin
        longint resend_cycle;
        int seen_requests;
        resend_cycle  = -1;
        seen_requests = 0;
        foreach (host.request_log[index]) begin
          if (host.request_log[index].line == line_of(line)) begin
            if (seen_requests == 1) resend_cycle = host.request_log[index].cycle;
            seen_requests++;
          end
        end
        if (txn_done_cycle(2 + int'(round == 3), write_handle) <= resend_cycle) begin
          tb_error({label, ": B of the poisoned write before its resend"});
        end
      end
    end
    if (last_snoop_response(line) != expected_response) begin
      tb_error($sformatf(
               "%s: SnpInv %s GO answered %0d, expected %0d",
               label,
               pick(
                   same_cycle, "with", "before"
               ),
               last_snoop_response(
                   line
               ),
               expected_response
               ));
    end
    for (int port = 0; port < 2; port++) begin
      if (handles[port] >= 0 && txn_data(port, handles[port]) !== expected) begin
        tb_error($sformatf("%s: port %0d read returned the wrong data", label, port));
      end
    end
    expect_line((round + 1) % 4, line, expected, {label, ": line after the SnpInv"});
  end
  race_end_checks();
endtask

// Snoops of writeback entries while the evict lane is stalled: the first
// line's evict is presented, the second waits behind it

task automatic race_wbb_round(int index, logic [1:0] opcode, bit dirty);
  tb_addr_t first;
  tb_addr_t second;
  tb_addr_t third;
  tb_line_t data;
  tb_line_t values[2];
  int answered;
  int expected_response;
  bit seen;
  string label;
  label = $sformatf("snoop %0d of a %s entry", opcode, pick(dirty, "dirty", "clean"));
  first = make_addr(1300 + 3 * index, 160 + index, index % 4);
  second = make_addr(1301 + 3 * index, 160 + index, index % 4);
  third = make_addr(1302 + 3 * index, 160 + index, index % 4);
  values[0] = value_pattern(1300 + 2 * index);
  values[1] = value_pattern(1301 + 2 * index);

  // Build the two entries
  if (dirty) write_line(3, first, values[0]);
  else read_line(3, first, data);
  host.ev_ready_percent = 0;
  if (dirty) write_line(3, second, values[1]);
  else read_line(3, second, data);
  wait_ev_presented(first, 300, seen);
  if (!seen) begin
    tb_error({label, ": the evict of the first line was never presented"});
    host.ev_ready_percent = 100;
    return;
  end
  if (dirty) write_line(3, third, value_pattern(1302 + 2 * index));
  else read_line(3, third, data);
  repeat (10) @(posedge clk);
  if (!(req_ev_valid && req_ev_addr == line_of(first))) begin
    tb_error({label, ": the stalled lane no longer presents the first line"});
  end

  // The waiting entry answers at once
  answered = count_snoop_responses(second);
  if (!host.send_snoop(opcode, line_of(second))) tb_error({label, ": snoop not queued"});
  wait_snoop_answered(second, answered, 300, seen);
  expected_response = dirty ? int'(RSP_FWD_M) : ((opcode == SNP_INV) ? int'(RSP_I) : int'(RSP_S));
  if (!seen) begin
    tb_error({label, ": snoop of the entry behind the stalled evict not answered"});
  end else if (last_snoop_response(second) != expected_response) begin
    tb_error($sformatf(
             "%s not yet presented answered %0d, expected %0d",
             label,
             last_snoop_response(
                 second
             ),
             expected_response
             ));
  end

  // The presented entry holds its answer until the evict is accepted
  answered = count_snoop_responses(first);
  if (!host.send_snoop(opcode, line_of(first))) tb_error({label, ": snoop not queued"});
  repeat (40) @(posedge clk);
  if (count_snoop_responses(first) != answered) begin
    tb_error({label, " presented on the lane answered before the evict was accepted"});
  end
  host.ev_ready_percent = 100;
  wait_snoop_answered(first, answered, 300, seen);
  if (!seen) begin
    tb_error({label, " presented on the lane not answered after the evict was accepted"});
  end else if (last_snoop_response(first) != int'(RSP_I)) begin
    tb_error(
        $sformatf(
        "%s presented on the lane answered %0d, expected RspI", label, last_snoop_response(first)));
  end
  wait_quiet();

  // Each line reached the host once
  expect_count({label, ": evicts of the presented line"}, count_evicts(
               first, dirty ? int'(EV_DIRTY) : int'(EV_CLEAN)), 1);
  expect_count({label, ": DirtyEvicts of the waiting line"}, count_evicts(second, int'(EV_DIRTY)),
               0);
  expect_count({label, ": CleanEvicts of the waiting line"}, count_evicts(second, int'(EV_CLEAN)),
               (opcode == SNP_CUR) ? 1 : 0);
  if (dirty) begin
    if (host_mem_read(line_of(first)) !== values[0]) tb_error({label, ": host lost the evict"});
    if (host_mem_read(line_of(second)) !== values[1]) begin
      tb_error({label, ": host lost the forwarded entry"});
    end
  end
endtask

// A snoop held by a presented evict holds every later snoop response
task automatic race_wbb_held_order(int index);
  tb_addr_t first;
  tb_addr_t second;
  tb_addr_t others[3];
  tb_line_t data;
  int log_before;
  bit seen;
  first  = make_addr(1340 + 2 * index, 168 + index, index % 4);
  second = make_addr(1341 + 2 * index, 168 + index, index % 4);
  for (int other = 0; other < 3; other++) begin
    others[other] = make_addr(1360 + 3 * index + other, 110 + other, other);
    read_line(other, others[other], data);
  end
  write_line(3, first, value_pattern(1340 + index));
  host.ev_ready_percent = 0;
  write_line(3, second, value_pattern(1341 + index));
  wait_ev_presented(first, 300, seen);
  if (!seen) tb_error("the evict of the first line was never presented");
  log_before = host.snoop_log.size();
  if (!host.send_snoop(SNP_DATA, line_of(first))) tb_error("snoop not queued");
  for (int other = 0; other < 3; other++) begin
    if (!host.send_snoop(SNP_INV, line_of(others[other]))) tb_error("snoop not queued");
  end
  repeat (60) @(posedge clk);
  if (host.snoop_log.size() != log_before) begin
    tb_error($sformatf(
             "%0d snoop responses passed a snoop held by a presented evict",
             host.snoop_log.size() - log_before
             ));
  end
  host.ev_ready_percent = 100;
  wait_quiet();
  if (host.snoop_log.size() != log_before + 4) begin
    tb_error("snoops behind a held snoop not all answered");
  end else if (host.snoop_log[log_before].line != line_of(
          first
      ) || host.snoop_log[log_before].response != RSP_I) begin
    tb_error("the held snoop was not answered first with RspI");
  end
  expect_count("DirtyEvicts of the presented line", count_evicts(first, int'(EV_DIRTY)), 1);
endtask

// The CleanEvict of a poisoned GO-E waits behind a presented evict and is snooped
task automatic race_wbb_poisoned_grant(int index, logic [1:0] opcode);
  tb_addr_t first;
  tb_addr_t second;
  tb_addr_t line;
  int handle;
  int answered;
  int expected_response;
  bit seen;
  bit done;
  string label;
  label  = $sformatf("snoop %0d of the CleanEvict of a poisoned GO-E", opcode);
  first  = make_addr(1380 + 2 * index, 176 + index, index % 4);
  second = make_addr(1381 + 2 * index, 176 + index, index % 4);
  line   = make_addr(1390 + index, 120 + index, (index + 1) % 4);
  race_short_go();
  write_line(3, first, value_pattern(1380 + index));
  host.ev_ready_percent = 0;
  write_line(3, second, value_pattern(1381 + index));
  wait_ev_presented(first, 300, seen);
  if (!seen) tb_error({label, ": the blocking evict was never presented"});

  // Poison a read miss and grant it E; its CleanEvict waits behind the lane
  race_hold_go();
  handle = read_req(0, 1, line);
  wait_data_sent(line, 300, seen);
  host.snoop_due(SNP_INV, line_of(line), tb_cycle, 1'b1);
  wait_snoop_answered(line, count_snoop_responses(line), 300, seen);
  race_short_go();
  void'(host.release_go(line_of(line), 0));
  wait_go_sent(line, 100, seen);
  repeat (20) @(posedge clk);
  expect_count({label, ": requests while the CleanEvict waits"}, count_requests(line), 1);

  // Snoop the waiting CleanEvict
  answered = count_snoop_responses(line);
  if (!host.send_snoop(opcode, line_of(line))) tb_error({label, ": snoop not queued"});
  wait_snoop_answered(line, answered, 300, seen);
  expected_response = (opcode == SNP_INV) ? int'(RSP_I) : int'(RSP_S);
  if (!seen) tb_error({label, ": not answered while the lane is stalled"});
  else if (last_snoop_response(line) != expected_response) begin
    tb_error($sformatf(
             "%s answered %0d, expected %0d", label, last_snoop_response(line), expected_response));
  end
  repeat (40) @(posedge clk);
  if (opcode == SNP_CUR) begin
    expect_count({label, ": resends before the kept CleanEvict is accepted"}, count_requests(line),
                 1);
  end
  host.ev_ready_percent = 100;
  wait_txn_bounded(0, handle, 3000, label, done);
  wait_quiet();
  expect_count({label, ": CleanEvicts"}, count_evicts(line, int'(EV_CLEAN)),
               (opcode == SNP_CUR) ? 1 : 0);
  expect_count({label, ": requests"}, count_requests(line), 2);
  if (txn_data(0, handle) !== host_mem_read(line_of(line))) begin
    tb_error({label, ": read returned the wrong data"});
  end
endtask

task automatic test_snoop_wbb_stalled();
  start(150000);
  set_host_latency(8, 16, 6, 50);
  race_port3_one_way();
  for (int round = 0; round < 6; round++) begin
    race_wbb_round(round, 2'(round % 3), round < 3);
  end
  race_wbb_held_order(0);
  for (int opcode = 0; opcode < 3; opcode++) race_wbb_poisoned_grant(opcode, 2'(opcode));
  race_end_checks();
endtask

// One snoop against a line in the tags, then the state it left behind

task automatic race_snoop_tag_case(int index, logic [1:0] opcode, int state);
  tb_addr_t line;
  tb_line_t value;
  tb_line_t data;
  int answered;
  int requests;
  int expected_response;
  int new_state;
  bit seen;
  string label;
  label = $sformatf(
      "snoop %0d to a line in %s",
      opcode,
      pick(
          state < 2, pick(state == 0, "I", "S"), pick(state == 2, "E", "M")
      )
  );
  line = make_addr(1400 + index, 50 + index, index % 4);
  value = value_pattern(1400 + index);
  case (state)
    1: begin
      host.core_shared[line_of(line)] = 1'b1;
      read_line(0, line, data);
    end
    2: read_line(0, line, data);
    3: write_line(0, line, value);
    default: ;
  endcase
  wait_quiet();

  // Response and new state from the specification's table
  if (state == 0) begin
    expected_response = int'(RSP_I);
    new_state = 0;
  end else begin
    expected_response = (state == 3) ? int'(RSP_FWD_M) :
          ((opcode == SNP_INV) ? int'(RSP_I) : int'(RSP_S));
    case (opcode)
      SNP_INV:  new_state = 0;
      SNP_DATA: new_state = 1;
      default:  new_state = (state == 1) ? 1 : 2;
    endcase
  end
  answered = count_snoop_responses(line);
  if (!host.send_snoop(opcode, line_of(line))) tb_error({label, ": snoop not queued"});
  wait_snoop_answered(line, answered, 300, seen);
  if (!seen) begin
    tb_error({label, ": not answered"});
    return;
  end
  if (last_snoop_response(line) != expected_response) begin
    tb_error($sformatf(
             "%s answered %0d, expected %0d", label, last_snoop_response(line), expected_response));
  end
  if (expected_response == int'(RSP_FWD_M) && host_mem_read(line_of(line)) !== value) begin
    tb_error({label, ": RspFwdM carried the wrong data"});
  end
  wait_quiet();

  // Check the state left behind
  requests = count_requests(line);
  read_line(1, line, data);
  expect_count({label, ": requests of a read after the snoop"}, count_requests(line) - requests,
               (new_state == 0) ? 1 : 0);
  if (new_state == 1) begin
    requests = count_requests(line, int'(REQ_RD_OWN_NO_DATA));
    write_line(2, line, value_pattern(1450 + index));
    expect_count({label, ": RdOwnNoData of a write to the S line left"}, count_requests(
                 line, int'(REQ_RD_OWN_NO_DATA)) - requests, 1);
  end else if (new_state == 2) begin
    requests = count_requests(line);
    write_line(2, line, value_pattern(1450 + index));
    expect_count({label, ": requests of a write to the E line left"}, count_requests(line
                 ) - requests, 0);
  end
  wait_quiet();
endtask

// One snoop against an outstanding request with its GO held

task automatic race_snoop_mshr_case(int index, logic [1:0] opcode, bit upgrade);
  tb_addr_t line;
  tb_line_t data;
  tb_line_t value;
  tb_line_t expected;
  tb_strb_t strobe;
  int handle;
  int port;
  int answered;
  int expected_response;
  bit seen;
  bit done;
  string label;
  label = $sformatf("snoop %0d to %s", opcode,
                    pick(upgrade, "an S upgrade", "a miss of a line not held"));
  line = make_addr(1500 + index, 70 + index, index % 4);
  value = value_pattern(1500 + index);
  strobe = random_strobe();
  expected = host_mem_read(line_of(line));
  port = 1;
  if (upgrade) begin
    race_short_go();
    host.core_shared[line_of(line)] = 1'b1;
    read_line(0, line, data);
    wait_quiet();
    race_hold_go();
    expected = merge_bytes(expected, value, strobe);
    handle   = write_req(port, 1, line, value, strobe);
  end else begin
    race_hold_go();
    handle = read_req(port, 1, line);
  end
  wait_data_sent(line, 300, seen);
  if (!seen) tb_error({label, ": no host data for the request"});

  // A read of the S line during the upgrade is final only with the old value
  if (upgrade) begin
    int read_handle;
    read_handle = read_req(2, 1, line);
    repeat (100) @(posedge clk);
    if (!txn_done(2, read_handle)) begin
      tb_error({label, ": read hit on the S line not served during the upgrade"});
    end else if (txn_speculative(2, read_handle)) begin
      tb_error({label, ": read hit on the S line during the upgrade was speculative"});
    end else if (txn_data(2, read_handle) !== host_mem_read(line_of(line))) begin
      tb_error({label, ": read hit on the S line during the upgrade did not return the S value"});
    end
    $display("%s: read during the upgrade %s", label, pick(
             txn_done(2, read_handle), pick(txn_speculative(2, read_handle), "speculative", "final"
             ), "waits for GO"));
  end

  // Snoop while GO is held
  expected_response = (opcode != SNP_INV && upgrade) ? int'(RSP_S) : int'(RSP_I);
  answered = count_snoop_responses(line);
  if (!host.send_snoop(opcode, line_of(line))) tb_error({label, ": snoop not queued"});
  wait_snoop_answered(line, answered, 300, seen);
  if (!seen) tb_error({label, ": not answered before GO"});
  else if (last_snoop_response(line) != expected_response) begin
    tb_error($sformatf(
             "%s answered %0d, expected %0d", label, last_snoop_response(line), expected_response));
  end

  // Release GO; a poisoned miss is resent
  race_short_go();
  void'(host.release_go(line_of(line), 0));
  wait_txn_bounded(port, handle, 3000, label, done);
  wait_quiet();
  expect_count({label, ": requests"}, count_requests(line),
               ((opcode == SNP_INV) ? 2 : 1) + int'(upgrade));
  expect_count({label, ": CleanEvicts"}, count_evicts(line, int'(EV_CLEAN)),
               (opcode == SNP_INV) ? 1 : 0);
  if (upgrade) expect_line(2, line, expected, {label, ": line after the write"});
  else if (txn_data(port, handle) !== expected) tb_error({label, ": read returned wrong data"});
endtask

task automatic test_snoop_table();
  tb_addr_t lines[8];
  tb_addr_t line;
  tb_line_t data;
  longint snoops_before;
  int log_before;
  int index;
  bit seen;
  start(200000);
  race_short_go();

  // Lines in I, S, E and M
  index = 0;
  for (int opcode = 0; opcode < 3; opcode++) begin
    for (int state = 0; state < 4; state++) begin
      race_snoop_tag_case(index, 2'(opcode), state);
      index++;
    end
  end

  // Outstanding requests
  index = 0;
  for (int opcode = 0; opcode < 3; opcode++) begin
    for (int upgrade = 0; upgrade < 2; upgrade++) begin
      race_snoop_mshr_case(index, 2'(opcode), upgrade == 1);
      index++;
    end
  end
  race_short_go();

  // Writeback entries
  race_port3_one_way();
  for (int round = 0; round < 6; round++) race_wbb_round(20 + round, 2'(round % 3), round < 3);

  // Eight snoops in flight, answered in arrival order
  for (int slot = 0; slot < 8; slot++) begin
    lines[slot] = make_addr(1560 + slot, 90 + slot, slot % 4);
    if (slot % 2 == 0) read_line(slot % 3, lines[slot], data);
    else write_line(slot % 3, lines[slot], value_pattern(1560 + slot));
  end
  wait_quiet();
  host.snprsp_ready_percent = 0;
  snoops_before = host.snoop_count;
  log_before = host.snoop_log.size();
  for (int slot = 0; slot < 8; slot++) begin
    if (!host.send_snoop(2'(slot % 3), line_of(lines[slot]))) tb_error("snoop not queued");
  end
  seen = 1'b0;
  for (int waited = 0; waited < 300 && !seen; waited++) begin
    @(posedge clk);
    seen = host.snoop_count >= snoops_before + 8;
  end
  if (!seen) begin
    tb_error($sformatf(
             "only %0d of 8 snoops accepted while their responses were held",
             host.snoop_count - snoops_before
             ));
  end
  host.snprsp_ready_percent = 100;
  wait_quiet();
  if (host.snoop_log.size() != log_before + 8) begin
    tb_error($sformatf("%0d responses to 8 snoops", host.snoop_log.size() - log_before));
  end else begin
    for (int slot = 0; slot < 8; slot++) begin
      if (host.snoop_log[log_before+slot].line != line_of(lines[slot])) begin
        tb_error($sformatf(
                 "snoop response %0d answers line 0x%0h, expected 0x%0h",
                 slot,
                 host.snoop_log[log_before+slot].line,
                 line_of(
                     lines[slot]
                 )
                 ));
      end
    end
  end

  // Two snoops to one M line, applied in arrival order
  line = make_addr(1570, 99, 2);
  write_line(0, line, value_pattern(1570));
  wait_quiet();
  log_before = host.snoop_log.size();
  host.snprsp_ready_percent = 0;
  host.snoop_due(SNP_DATA, line_of(line), tb_cycle, 1'b0);
  host.snoop_due(SNP_INV, line_of(line), tb_cycle, 1'b0);
  repeat (40) @(posedge clk);
  host.snprsp_ready_percent = 100;
  wait_quiet();
  if (host.snoop_log.size() != log_before + 2) begin
    tb_error("two snoops to one line not both answered");
  end else begin
    if (host.snoop_log[log_before].response != RSP_FWD_M ||
          host.snoop_log[log_before+1].response != RSP_I) begin
      tb_error($sformatf(
               "SnpData then SnpInv to an M line answered %0d then %0d",
               host.snoop_log[log_before].response,
               host.snoop_log[log_before+1].response
               ));
    end
  end
  if (host_mem_read(line_of(line)) !== value_pattern(1570)) begin
    tb_error("the forwarded line of two snoops is wrong");
  end

  // Device-bias lines answer RspI, keep their state and flag the error
  setup_device_region(6);
  for (int opcode = 0; opcode < 3; opcode++) begin
    int answered;
    line = region_addr(6, 10 + opcode);
    write_line(0, line, value_pattern(1580 + opcode));
    wait_quiet();
    clear_error_flags();
    answered = count_snoop_responses(line);
    if (!host.send_snoop(2'(opcode), line_of(line))) tb_error("snoop not queued");
    wait_snoop_answered(line, answered, 300, seen);
    if (!seen) tb_error("snoop to a device-bias line not answered");
    else if (last_snoop_response(line) != int'(RSP_I)) begin
      tb_error($sformatf(
               "snoop %0d to a device-bias line answered %0d", opcode, last_snoop_response(line)));
    end
    wait_quiet();
    expect_error_flags(32'h1, "snoop to a device-bias line");
    clear_error_flags();
    expect_line(1, line, value_pattern(1580 + opcode), "device-bias line after a snoop");
    expect_count("device-memory traffic of the snooped device-bias line", count_dm(line, 1'b0
                 ) + count_dm(line, 1'b1), 0);
  end
  race_end_checks();
endtask

// A read that arrives after the first requester of its miss has committed

task automatic test_merged_first_committed();
  tb_addr_t line;
  int handles[2];
  bit seen;
  bit done;
  start(80000);

  // Data ahead of GO: the first read commits, then the second arrives
  for (int offset = 0; offset < 9; offset++) begin
    line = make_addr(2800 + offset, 50 + offset, offset % 4);
    set_host_latency(60, 60, 40, 100, 40);
    handles[0] = read_req(0, 1, line);
    wait_txn_bounded(0, handles[0], 500, "first read", done);
    if (!txn_speculative(0, handles[0])) begin
      tb_error("a read of a miss whose data came 40 cycles before GO was not speculative");
    end
    repeat (offset) @(posedge clk);
    handles[1] = read_req(1, 1, line);
    wait_txn_bounded(1, handles[1], 500, "second read", done);
    if (txn_speculative(1, handles[1])) begin
      tb_error($sformatf(
               "read %0d cycles after the first requester committed was speculative", offset));
    end
    expect_count("requests of the merged line", count_requests(line), 1);
    for (int port = 0; port < 2; port++) begin
      if (txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d read returned the wrong data", port));
      end
    end
    wait_quiet();
  end

  // GO ahead of data: every read merged after GO is final
  for (int offset = 0; offset < 5; offset++) begin
    line = make_addr(2820 + offset, 60 + offset, offset % 4);
    set_host_latency(30, 30, 60, 0, 60);
    handles[0] = read_req(0, 1, line);
    wait_go_sent(line, 300, seen);
    if (!seen) tb_error("no GO for the miss");
    repeat (offset * 8) @(posedge clk);
    if (host.data_went(line_of(line))) tb_error("data went before the merged read");
    handles[1] = read_req(1, 1, line);
    for (int port = 0; port < 2; port++) begin
      wait_txn_bounded(port, handles[port], 500, "read merged after GO", done);
      if (txn_speculative(port, handles[port])) begin
        tb_error($sformatf("port %0d read of a miss that had its GO was speculative", port));
      end
      if (txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d read merged after GO returned the wrong data", port));
      end
    end
    expect_count("requests of the line merged after GO", count_requests(line), 1);
    wait_quiet();
  end
  race_end_checks();
endtask

// Speculative hits on a line awaiting GO, then poisoned by a host write

task automatic test_spec_hit_poisoned();
  tb_addr_t line;
  tb_line_t value;
  tb_line_t expected;
  tb_line_t host_value;
  tb_strb_t strobe;
  int handles[3];
  int write_handle;
  longint squashes_before;
  bit seen;
  bit done;
  start(100000);

  for (int round = 0; round < 8; round++) begin
    bit partial;
    bit held;
    partial = round % 4 >= 2;
    held = round >= 4;
    line = make_addr(2850 + round, 30 + round, round % 4);
    race_hold_go();
    squashes_before = race_squashes();
    write_handle = -1;
    value = value_pattern(2850 + round);
    strobe = random_strobe();
    host_value = value_pattern(2860 + round);

    // Deliveries from the miss and hits on the line awaiting GO
    if (partial) begin
      sb_forget(line_of(line));
      write_handle = write_req(2, 1, line, value, strobe);
      wait_data_sent(line, 300, seen);
      if (!seen) tb_error("no host data for the partial write miss");
    end
    handles[0] = read_req(0, 1, line);
    wait_speculative(0, handles[0], 300, seen);
    if (!seen) tb_error("first read of a line awaiting GO not delivered speculatively");
    repeat (4 * round) @(posedge clk);
    // In the later rounds port 3 holds its R beat across the poison
    if (held) `RDC_ON_PORT(3, rready_percent = 0)
    handles[1] = read_req(1, 1, line);
    handles[2] = read_req(3, 1, line);
    wait_speculative(1, handles[1], 300, seen);
    if (!seen) tb_error("hit on a line awaiting GO not delivered speculatively");
    if (held) begin
      repeat (20) @(posedge clk);
    end else begin
      wait_speculative(3, handles[2], 300, seen);
      if (!seen) tb_error("hit on a line awaiting GO not delivered speculatively");
    end

    // A host write poisons the miss, then GO
    race_short_go();
    if (!host.core_write(line_of(line), host_value, '1)) tb_error("host write not queued");
    void'(host.release_go(line_of(line), 20));
    if (held) begin
      repeat (60) @(posedge clk);
      `RDC_ON_PORT(3, rready_percent = 100)
    end
    wait_txn_bounded(0, handles[0], 3000, "poisoned read", done);
    wait_txn_bounded(1, handles[1], 3000, "poisoned hit", done);
    wait_txn_bounded(3, handles[2], 3000, "poisoned hit", done);
    if (write_handle >= 0) wait_txn_bounded(2, write_handle, 3000, "poisoned write", done);
    wait_quiet();

    // Every delivery was squashed and replayed with the new value
    expected = partial ? merge_bytes(host_value, value, strobe) : host_value;
    if (race_squashes() - squashes_before < (held ? 2 : 3)) begin
      tb_error($sformatf(
               "%0d squashes for three speculative deliveries", race_squashes() - squashes_before));
    end
    expect_count("requests of the poisoned line", count_requests(line), 2);
    expect_count("CleanEvicts of the poisoned grant", count_evicts(line, int'(EV_CLEAN)), 1);
    if (txn_data(
            0, handles[0]
        ) !== expected || txn_data(
            1, handles[1]
        ) !== expected || txn_data(
            3, handles[2]
        ) !== expected) begin
      tb_error("a read returned data that a SnpInv invalidated before its GO");
    end
    expect_line(2, line, expected, "line after the poisoned miss");
  end
  race_end_checks();
endtask

// A merge and a poison or GO at every cycle offset

task automatic test_merge_offsets();
  tb_addr_t line;
  int handles[2];
  longint squashes_before;
  longint event_cycle;
  bit poison;
  bit seen;
  bit done;
  start(150000);

  for (int round = 0; round < 18; round++) begin
    int offset;
    poison = round >= 9;
    offset = round % 9;
    line   = make_addr(3000 + round, 20 + round, round % 4);
    race_hold_go();
    squashes_before = race_squashes();
    handles[0] = read_req(0, 1, line);
    wait_speculative(0, handles[0], 300, seen);
    if (!seen) tb_error("first read not delivered speculatively");

    // Merge from port 1 while the event comes offset cycles later
    race_short_go();
    host.go_cycle_of.delete(line_of(line));
    host.snoop_accept_of.delete(line_of(line));
    handles[1] = read_req(1, 1, line);
    if (poison) begin
      host.core_write_due(line_of(line), value_pattern(3000 + round), tb_cycle + longint'(offset),
                          1'b1);
    end
    void'(host.release_go(line_of(line), offset));
    for (int port = 0; port < 2; port++) begin
      wait_txn_bounded(port, handles[port], 3000, "merge at an offset", done);
    end
    wait_quiet();

    // Report where the merge fell and check the outcome
    event_cycle = poison ?
        (host.snoop_accept_of.exists(line_of(line)) ? host.snoop_accept_of[line_of(line)] : -1) :
        (host.go_cycle_of.exists(line_of(line)) ? host.go_cycle_of[line_of(line)] : -1);
    $display("merge_offsets: %s offset %0d, merge AR %0d cycles before the event, port 1 %s", pick(
             poison, "SnpInv", "GO"), offset, event_cycle - txn_ar_cycle(1, handles[1]), pick(
             txn_speculative(1, handles[1]), "speculative", "final"));
    for (int port = 0; port < 2; port++) begin
      if (txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d read returned the wrong data", port));
      end
    end
    if (poison) begin
      expect_count("requests of the poisoned merge", count_requests(line), 2);
      if (race_squashes() == squashes_before) tb_error("no squash after the poison");
    end else begin
      expect_count("requests of the merge at GO", count_requests(line), 1);
      expect_count("squashes of the merge at GO", int'(race_squashes() - squashes_before), 0);
    end
  end
  race_end_checks();
endtask

// A snoop of a line while it moves from the tags to the writeback buffer as
// the victim of a miss of port 3, at every offset

task automatic race_victim_sweep(logic [1:0] opcode, bit dirty, int base);
  tb_addr_t victim;
  tb_addr_t next;
  tb_line_t value;
  tb_line_t data;
  int handle;
  int log_before;
  int dirty_before;
  int forwards;
  int dirty_evicts;
  int requests;
  bit done;
  for (int offset = 0; offset < 9; offset++) begin
    victim = make_addr(base + 2 * offset, 200 + offset, offset % 4);
    next   = make_addr(base + 2 * offset + 1, 200 + offset, offset % 4);
    value  = value_pattern(base + offset);
    if (dirty) write_line(3, victim, value);
    else read_line(3, victim, data);
    wait_quiet();
    log_before = host.snoop_log.size();
    dirty_before = count_evicts(victim, int'(EV_DIRTY));

    // Miss to the next line, snoop of the victim offset cycles later
    handle = read_req(3, 1, next);
    repeat (offset) @(posedge clk);
    while (!host.send_snoop(opcode, line_of(victim))) @(posedge clk);
    wait_txn_bounded(3, handle, 3000, "miss with a snooped victim", done);
    wait_quiet();

    // The victim's data reached the host once
    forwards = count_snoop_answers(victim, int'(RSP_FWD_M), log_before);
    dirty_evicts = count_evicts(victim, int'(EV_DIRTY)) - dirty_before;
    if (dirty) begin
      if (forwards + dirty_evicts != 1) begin
        tb_error($sformatf(
                 "snoop %0d %0d cycles after the miss: dirty victim sent %0d times (%0d RspFwdM, %0d DirtyEvict)",
                 opcode,
                 offset,
                 forwards + dirty_evicts,
                 forwards,
                 dirty_evicts
                 ));
      end
      if (host_mem_read(line_of(victim)) !== value) begin
        tb_error($sformatf(
                 "snoop %0d %0d cycles after the miss: host lost the dirty victim", opcode, offset
                 ));
      end
    end else if (forwards + dirty_evicts != 0) begin
      tb_error($sformatf("snoop %0d of a clean victim sent data", opcode));
    end

    // The victim has left the cache
    requests = count_requests(victim);
    read_line(0, victim, data);
    expect_count("requests of a read of the former victim", count_requests(victim) - requests, 1);
    wait_quiet();
  end
endtask

task automatic test_snpinv_victim_handoff();
  start(150000);
  race_short_go();
  race_port3_one_way();
  race_victim_sweep(SNP_INV, 1'b1, 3100);
  race_victim_sweep(SNP_INV, 1'b0, 3140);
  race_end_checks();
endtask

// GO-Retry after speculative deliveries to four ports, once and repeated

task automatic test_retry_after_spec();
  tb_addr_t line;
  int handles[NUM_PORTS];
  int retries;
  longint squashes_before;
  bit seen;
  bit done;
  start(100000);

  for (int round = 0; round < 4; round++) begin
    line = make_addr(3200 + round, 40 + round, round % 4);
    retries = (round == 3) ? 2 : round + 1;

    // Data long before GO, or with the GO-Retry in the last round
    if (round == 3) set_host_latency(60, 60, 0, 100, 0);
    else set_host_latency(120, 120, 100, 100, 100);
    host.retry_percent = 100;
    host.retry_data_percent = 100;
    squashes_before = race_squashes();
    for (int port = 0; port < NUM_PORTS; port++) handles[port] = read_req(port, 1, line);
    if (round < 3) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        wait_speculative(port, handles[port], 300, seen);
        if (!seen) tb_error($sformatf("port %0d not delivered before GO-Retry", port));
      end
    end
    wait_requests(line, retries, 3000, seen);
    if (!seen) tb_error("the retried line was not resent");
    host.retry_percent = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      wait_txn_bounded(port, handles[port], 3000, "read after GO-Retry", done);
      if (txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d read after GO-Retry returned the wrong data", port));
      end
    end
    wait_quiet();
    expect_count("requests of the retried line", count_requests(line), retries + 1);
    expect_count("GO-Retry of the line", host.retry_cycles[line_of(line)].size(), retries);
    if (round < 3 && race_squashes() - squashes_before < longint'(NUM_PORTS)) begin
      tb_error($sformatf(
               "%0d squashes after GO-Retry of four speculative deliveries",
               race_squashes() - squashes_before
               ));
    end

    // Each resend waits 16 cycles after its GO-Retry
    for (int retry = 0; retry < host.retry_cycles[line_of(line)].size(); retry++) begin
      int seen_requests;
      longint resend_cycle;
      seen_requests = 0;
      resend_cycle  = -1;
      foreach (host.request_log[index]) begin
        if (host.request_log[index].line == line_of(line)) begin
          if (seen_requests == retry + 1) resend_cycle = host.request_log[index].cycle;
          seen_requests++;
        end
      end
      if (resend_cycle - host.retry_cycles[line_of(line)][retry] < 16) begin
        tb_error($sformatf(
                 "request resent %0d cycles after GO-Retry",
                 resend_cycle - host.retry_cycles[line_of(
                     line
                 )][retry]
                 ));
      end
    end
  end

  // SnpInv poisons the deliveries, then GO-Retry ends the attempt
  for (int round = 0; round < 2; round++) begin
    line = make_addr(3210 + round, 50 + round, round % 4);
    race_hold_go();
    squashes_before = race_squashes();
    for (int port = 0; port < NUM_PORTS; port++) handles[port] = read_req(port, 1, line);
    for (int port = 0; port < NUM_PORTS; port++) begin
      wait_speculative(port, handles[port], 300, seen);
      if (!seen) tb_error($sformatf("port %0d not delivered before the SnpInv", port));
    end
    host.core_write_due(line_of(line), value_pattern(3210 + round), tb_cycle, 1'b1);
    race_short_go();
    void'(host.retry_go(line_of(line), 4 * round));
    for (int port = 0; port < NUM_PORTS; port++) begin
      wait_txn_bounded(port, handles[port], 3000, "read after SnpInv and GO-Retry", done);
      if (txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d read after SnpInv and GO-Retry returned the wrong data", port
                 ));
      end
    end
    wait_quiet();
    expect_count("requests after SnpInv and GO-Retry", count_requests(line), 2);
    expect_count("CleanEvicts after SnpInv and GO-Retry", count_evicts(line), 0);
    if (race_squashes() - squashes_before < longint'(NUM_PORTS)) begin
      tb_error("deliveries of a poisoned and retried attempt not all squashed");
    end
  end
  race_end_checks();
endtask

// Speculation IDs of a port used up, and the per-miss limit of 4

task automatic test_spec_ids_exhausted();
  tb_addr_t lines[80];
  int handles[80];
  tb_addr_t line;
  int hot[2][6];
  int sent;
  int beats;
  int waiting;
  longint spec_before;
  bit seen;
  bit done;
  start(150000);
  race_hold_go();

  // Eighty misses of port 0 with data at once and GO held
  for (int index = 0; index < 80; index++) begin
    lines[index]   = make_addr(3300 + index, 10 + index / 4, index % 4);
    handles[index] = read_req(0, index, lines[index]);
  end
  seen = 1'b0;
  for (int waited = 0; waited < 4000 && !seen; waited++) begin
    @(posedge clk);
    seen = lookup[0].spec_beats >= 64;
  end
  if (!seen) tb_error("64 speculative deliveries never made");
  repeat (200) @(posedge clk);
  sent = 0;
  waiting = -1;
  for (int index = 0; index < 80; index++) begin
    if (count_requests(lines[index]) > 0) begin
      sent++;
      if (waiting < 0 && txn_first_rvalid(0, handles[index]) < 0) waiting = index;
    end
  end
  beats = int'(lookup[0].beats_received);
  $display("spec_ids_exhausted: %0d of %0d misses sent, %0d beats delivered before any GO", sent,
           80, beats);
  expect_count("beats delivered with every ID in use and no GO", beats, 64);

  // GO of a miss whose delivery waits for an ID: delivered final
  if (waiting >= 0) begin
    void'(host.release_go(line_of(lines[waiting]), 0));
    wait_txn_bounded(0, handles[waiting], 300, "delivery released by GO", done);
    if (done && txn_speculative(0, handles[waiting])) begin
      tb_error("a delivery held for a speculation ID was speculative after its GO");
    end
  end else begin
    $display("spec_ids_exhausted: no delivery waited for an ID (ARs held by the port)");
  end

  // GO of a delivered miss frees its ID for a waiting delivery
  spec_before = lookup[0].spec_beats;
  void'(host.release_go(line_of(lines[0]), 0));
  wait_txn_bounded(0, handles[0], 300, "commit of the first miss", done);
  seen = 1'b0;
  for (int waited = 0; waited < 100 && !seen; waited++) begin
    @(posedge clk);
    seen = lookup[0].spec_beats > spec_before;
  end
  if (!seen && sent > 65) tb_error("a waiting delivery did not take the freed speculation ID");

  // A squash frees an ID for a waiting delivery too
  spec_before = lookup[0].spec_beats;
  host.snoop_due(SNP_INV, line_of(lines[1]), tb_cycle, 1'b1);
  seen = 1'b0;
  for (int waited = 0; waited < 100 && !seen; waited++) begin
    @(posedge clk);
    seen = lookup[0].spec_beats > spec_before;
  end
  if (!seen && sent > 66) tb_error("a waiting delivery did not take the ID freed by a squash");

  // Release the rest
  race_short_go();
  for (int index = 0; index < 80; index++) begin
    void'(host.release_go(line_of(lines[index]), index % 8));
  end
  for (int index = 0; index < 80; index++) begin
    wait_txn_bounded(0, handles[index], 3000, "read after its GO", done);
    if (done && txn_data(0, handles[index]) !== host_mem_read(line_of(lines[index]))) begin
      tb_error($sformatf("read %0d returned the wrong data", index));
    end
  end
  wait_quiet();

  // Six reads of one port, then of two ports, on one line with GO held: the
  // miss takes 4 merged requests, every other read waits for the install
  for (int round = 0; round < 2; round++) begin
    int speculative;
    int port_speculative[2];
    int sides;
    sides = round + 1;
    race_hold_go();
    line = make_addr(3400 + round, 60 + round, 2);
    host.go_cycle_of.delete(line_of(line));
    for (int read = 0; read < 6; read++) begin
      for (int side = 0; side < sides; side++) hot[side][read] = read_req(1 + side, read, line);
    end
    repeat (300) @(posedge clk);
    speculative = 0;
    for (int side = 0; side < sides; side++) begin
      int delivered;
      port_speculative[side] = 0;
      delivered = 0;
      for (int read = 0; read < 6; read++) begin
        port_speculative[side] += int'(txn_speculative(1 + side, hot[side][read]));
        delivered += int'(txn_first_rvalid(1 + side, hot[side][read]) >= 0);
      end
      $display("spec_ids_exhausted: port %0d has %0d of 6 reads delivered before GO", 1 + side,
               port_speculative[side]);
      expect_count("beats before GO that are not speculative", delivered - port_speculative[side],
                   0);
      speculative += port_speculative[side];
    end
    expect_count($sformatf("speculative deliveries of %0d ports with 6 reads each before GO", sides
                 ), speculative, 4);
    race_short_go();
    void'(host.release_go(line_of(line), 0));
    wait_go_sent(line, 100, seen);
    for (int side = 0; side < sides; side++) begin
      for (int read = 0; read < 6; read++) begin
        wait_txn_bounded(1 + side, hot[side][read], 3000, "hot line read", done);
        if (done && txn_data(1 + side, hot[side][read]) !== host_mem_read(line_of(line))) begin
          tb_error("hot line read returned the wrong data");
        end
        if (done && !txn_speculative(
                1 + side, hot[side][read]
            ) && txn_first_rvalid(
                1 + side, hot[side][read]
            ) <= host.go_cycle_of[line_of(
                line
            )]) begin
          tb_error("a read beyond the merge limit was delivered before GO");
        end
      end
    end
    wait_quiet();
  end
  race_end_checks();
endtask

// Directed tests of the protocol-model counterexamples

// C2: GO-Retry twice while a delivery of the first attempt is held on R
task automatic test_model_c2();
  tb_addr_t line;
  int handle;
  bit seen;
  bit done;
  start(80000);
  for (int round = 0; round < 4; round++) begin
    line = make_addr(3500 + round, 30 + round, round % 4);
    set_host_latency(20, 20, round, 100, round);
    host.retry_percent = 100;
    host.retry_data_percent = 100;
    `RDC_ON_PORT(0, rready_percent = 0)
    handle = read_req(0, 1, line);
    wait_requests(line, 2, 2000, seen);
    if (!seen) tb_error("C2: no resend after the first GO-Retry");
    host.retry_percent = 0;
    seen = 1'b0;
    for (int waited = 0; waited < 2000 && !seen; waited++) begin
      @(posedge clk);
      seen = host.retry_cycles.exists(line_of(line)) &&
          host.retry_cycles[line_of(line)].size() >= 2;
    end
    if (!seen) tb_error("C2: the second GO-Retry never went");
    repeat (10) @(posedge clk);
    `RDC_ON_PORT(0, rready_percent = 100)
    wait_txn_bounded(0, handle, 3000, "C2 read", done);
    if (done && txn_data(0, handle) !== host_mem_read(line_of(line))) begin
      tb_error("C2: read after two GO-Retry returned the wrong data");
    end
    wait_quiet();
    expect_count("C2: requests", count_requests(line), 3);
  end
  race_end_checks();
endtask

// C3: a SnpInv right after GO-S and the fill, with a second port reading in that window
task automatic test_model_c3();
  tb_addr_t line;
  int handles[2];
  bit seen;
  bit done;
  start(100000);
  for (int round = 0; round < 18; round++) begin
    int offset;
    bit held_r;
    offset = round % 9;
    held_r = round >= 9;
    line = make_addr(3600 + round, 40 + round, round % 4);
    host.core_shared[line_of(line)] = 1'b1;
    race_hold_go();
    handles[0] = read_req(0, 1, line);
    wait_data_sent(line, 300, seen);
    repeat (8) @(posedge clk);
    if (held_r) `RDC_ON_PORT(0, rready_percent = 0)
    race_short_go();
    host.go_cycle_of.delete(line_of(line));
    void'(host.release_go(line_of(line), 0));
    wait_go_sent(line, 300, seen);
    if (!seen) tb_error("C3: GO-S never went");
    fork
      begin
        @(posedge clk);
        while (!host.core_write(
            line_of(line), value_pattern(3600 + round), '1
        )) begin
          @(posedge clk);
        end
      end
      begin
        repeat (offset) @(posedge clk);
        handles[1] = read_req(1, 1, line);
      end
      begin
        // Reuse the bank's misses for other lines while port 1 may wait
        repeat (offset + 2) @(posedge clk);
        for (int other = 0; other < 4; other++) begin
          void'(read_req(2, 2 + other,
                         make_addr(3650 + 4 * round + other, 40 + round + other, round % 4)));
        end
      end
    join
    repeat (6) @(posedge clk);
    `RDC_ON_PORT(0, rready_percent = 100)
    wait_txn_bounded(0, handles[0], 3000, "C3 first read", done);
    wait_txn_bounded(1, handles[1], 3000, "C3 read in the window", done);
    wait_quiet();
    expect_line(2, line, host_mem_read(line_of(line)), "C3: line after the host write");
  end
  race_end_checks();
endtask

// C4: the evict of a snooped line accepted around the snoop's tag operation
task automatic test_model_c4();
  tb_addr_t first;
  tb_addr_t second;
  longint snoops_before;
  int answered;
  bit seen;
  start(100000);
  race_short_go();
  race_port3_one_way();
  for (int round = 0; round < 13; round++) begin
    first  = make_addr(3700 + 2 * round, 170 + round, round % 4);
    second = make_addr(3701 + 2 * round, 170 + round, round % 4);
    write_line(3, first, value_pattern(3700 + round));
    host.ev_ready_percent = 0;
    write_line(3, second, value_pattern(3750 + round));
    wait_ev_presented(first, 300, seen);
    if (!seen) tb_error("C4: the evict was never presented");

    // Open the lane a few cycles after the snoop is sent, or after it is accepted
    snoops_before = host.snoop_count;
    answered = count_snoop_responses(first);
    if (!host.send_snoop(SNP_DATA, line_of(first))) tb_error("C4: snoop not queued");
    if (round < 4) begin
      repeat (round) @(posedge clk);
    end else begin
      wait_snoop_accepted(snoops_before, 200, seen);
      repeat (round - 4) @(posedge clk);
    end
    host.ev_ready_percent = 100;
    wait_snoop_answered(first, answered, 200, seen);
    if (!seen) begin
      tb_error($sformatf("C4 round %0d: snoop of the accepted evict never answered", round));
      host.dump();
      return;
    end
    if (last_snoop_response(first) != int'(RSP_I)) begin
      tb_error($sformatf(
               "C4 round %0d: snoop answered %0d, expected RspI", round, last_snoop_response(first)
               ));
    end
    wait_quiet();
    expect_count("C4: DirtyEvicts", count_evicts(first, int'(EV_DIRTY)), 1);
    if (host_mem_read(line_of(first)) !== value_pattern(3700 + round)) begin
      tb_error("C4: the host lost the evicted line");
    end
  end
  race_end_checks();
endtask

// C5: SnpData of a dirty victim as it moves to the writeback buffer
task automatic test_model_c5();
  start(150000);
  race_short_go();
  race_port3_one_way();
  race_victim_sweep(SNP_DATA, 1'b1, 3800);
  race_victim_sweep(SNP_CUR, 1'b1, 3840);
  race_end_checks();
endtask

// C6: the CleanEvict of a poisoned GO-E and a victim compete for the last
// writeback entry of a bank
function automatic tb_addr_t race_c6_link(int round, int link);  /*verilator no_inline_task*/
  return make_addr(3900 + 40 * round + link, 190 + round, 0);
endfunction

task automatic test_model_c6();
  tb_addr_t line;
  int capacity;
  int read_handle;
  int write_handle;
  bit seen;
  bit done;
  start(200000);
  race_port3_one_way();
  race_short_go();

  // Count the writeback entries bank 0 can fill behind a stalled lane
  write_line(3, race_c6_link(7, 0), value_pattern(3890));
  host.ev_ready_percent = 0;
  capacity = 0;
  done = 1'b1;
  for (int link = 1; link <= 20 && done; link++) begin
    write_handle = write_req(3, 1, race_c6_link(7, link), value_pattern(3890 + link));
    done = 1'b0;
    for (int waited = 0; waited < 300 && !done; waited++) begin
      @(posedge clk);
      done = txn_done(3, write_handle);
    end
    if (done) capacity++;
  end
  host.ev_ready_percent = 100;
  wait_txn_bounded(3, write_handle, 3000, "C6 write behind a full buffer", done);
  wait_quiet();
  $display("model_c6: bank 0 holds %0d writeback entries behind a stalled lane", capacity);
  if (capacity < 2) begin
    tb_error("C6: fewer than two writeback entries in bank 0");
    return;
  end

  for (int round = 0; round < 7; round++) begin
    race_short_go();
    line = make_addr(3950 + round, 20 + round, 0);

    // All but one writeback entry of bank 0 in use behind a stalled lane
    write_line(3, race_c6_link(round, 0), value_pattern(3900 + 40 * round));
    host.ev_ready_percent = 0;
    for (int link = 1; link < capacity; link++) begin
      write_line(3, race_c6_link(round, link), value_pattern(3900 + 40 * round + link));
    end

    // Poison a read miss of bank 0, then end it with GO-E near a victim's miss
    race_hold_go();
    read_handle = read_req(0, 1, line);
    wait_data_sent(line, 300, seen);
    host.snoop_due(SNP_INV, line_of(line), tb_cycle, 1'b1);
    wait_snoop_answered(line, count_snoop_responses(line), 300, seen);
    if (!seen) tb_error("C6: SnpInv of the miss not answered");
    race_short_go();
    write_handle =
        write_req(3, 1, race_c6_link(round, capacity), value_pattern(3900 + 40 * round + capacity));
    void'(host.release_go(line_of(line), round));
    repeat (30) @(posedge clk);
    host.ev_ready_percent = 100;
    wait_txn_bounded(0, read_handle, 3000, "C6 poisoned read", done);
    wait_txn_bounded(3, write_handle, 3000, "C6 write with a victim", done);
    wait_quiet();

    // Every evict arrived once
    for (int link = 0; link < capacity; link++) begin
      expect_count("C6: DirtyEvicts of a victim", count_evicts(
                   race_c6_link(round, link), int'(EV_DIRTY)), 1);
      if (host_mem_read(
              line_of(race_c6_link(round, link))
          ) !== value_pattern(
              3900 + 40 * round + link
          )) begin
        tb_error("C6: the host lost a victim");
      end
    end
    expect_count("C6: CleanEvicts of the poisoned grant", count_evicts(line, int'(EV_CLEAN)), 1);
    expect_count("C6: requests of the poisoned line", count_requests(line), 2);
    if (txn_data(0, read_handle) !== host_mem_read(line_of(line))) begin
      tb_error("C6: read of the poisoned line returned the wrong data");
    end
  end
  race_end_checks();
endtask

// C7: a write to a line whose fill is just ahead of it in the pipeline
task automatic test_model_c7();
  tb_addr_t line;
  tb_line_t value;
  tb_strb_t strobe;
  int read_handle;
  int write_handle;
  bit seen;
  bit done;
  start(100000);
  for (int round = 0; round < 18; round++) begin
    int offset;
    offset = round % 9;
    line   = make_addr(4000 + round, 50 + round, round % 4);
    value  = value_pattern(4000 + round);
    strobe = (round >= 9) ? random_strobe() : '1;
    race_hold_go();
    read_handle = read_req(0, 1, line);
    wait_speculative(0, read_handle, 300, seen);
    race_short_go();
    void'(host.release_go(line_of(line), 2));
    repeat (offset) @(posedge clk);
    write_handle = write_req(1, 1, line, value, strobe);
    wait_txn_bounded(1, write_handle, 3000, $sformatf("C7 write at offset %0d", offset), done);
    if (!done) return;
    wait_txn_bounded(0, read_handle, 3000, "C7 read", done);
    wait_quiet();
    if (!host.go_cycle_of.exists(
            line_of(line)
        ) || txn_done_cycle(
            1, write_handle
        ) <= host.go_cycle_of[line_of(
            line
        )]) begin
      tb_error("C7: write to a line awaiting GO completed before GO");
    end
    expect_count("C7: requests", count_requests(line), 1);
    expect_line(2, line, merge_bytes(host_mem_read(line_of(line)), value, strobe),
                "C7: line after the write");
  end
  race_end_checks();
endtask

// Random traffic with SnpInv in most data-to-GO gaps

task automatic test_race_random(bit long_gaps = 1'b0);
  tb_addr_t pool[$];
  int owner[$];
  tb_laddr_t core_lines[$];
  int operations;
  int sets;
  int tags;
  int outstanding;
  start(600000);
  if (!$value$plusargs("OUTSTANDING=%d", outstanding)) outstanding = long_gaps ? 64 : 24;
  if (!$value$plusargs("OPS=%d", operations)) operations = 800;

  // Small pools make misses meet on one line more often
  if (!$value$plusargs("POOL_SETS=%d", sets)) sets = 1 + int'(trand(6));
  if (!$value$plusargs("POOL_TAGS=%d", tags)) tags = 4 + int'(trand(17));
  build_pool(sets, tags, 0, 1, pool, owner, core_lines);
  host.set_core_lines(core_lines);
  host.core_per_mille = 10 + int'(trand(20));
  host.gap_snoop_percent = 70 + int'(trand(31));
  host.gap_snoop_inv_percent = 85 + int'(trand(16));
  host.same_cycle_snoop_percent = 20 + int'(trand(30));
  host.retry_percent = 3 + int'(trand(8));
  host.shared_percent = int'(trand(30));
  set_host_latency(4 + int'(trand(10)), 30 + int'(trand(60)), 10 + int'(trand(30)), 60 + int'(trand(
                   40)));

  // Long data-to-GO gaps keep many speculation IDs in use
  if (long_gaps || $test$plusargs("LONG_GAPS")) set_host_latency(100, 400, 380, 100, 60);
  set_backpressure(60 + int'(trand(41)));
  $display("race_random: %0d operations per port, %0d lines, SnpInv in %0d%% of gaps", operations,
           pool.size(), host.gap_snoop_percent);
  reg_write(REG_CTRL, 32'h3);
  fork
    port_traffic(0, operations, pool, owner, 30, 20, 0, outstanding);
    port_traffic(1, operations, pool, owner, 30, 20, 0, outstanding);
    port_traffic(2, operations, pool, owner, 30, 20, 0, outstanding);
    port_traffic(3, operations, pool, owner, 30, 20, 0, outstanding);
  join
  host.core_per_mille = 0;
  host.gap_snoop_percent = 0;
  wait_quiet(100000);
  check_model_counters();
  $display("race_random: %0d squashes, %0d GO-Retry, %0d poisoned, %0d snoops, %0d evicts",
           race_squashes(), host.go_count[GO_RETRY], host.poison_count, host.snoop_count,
           host.evict_log.size());
  if (host.poison_count == 0) tb_error("no miss was poisoned");
  race_end_checks();
endtask

// Squash to replay on a hot line that all four ports share

task automatic test_measure_squash_replay_hot();
  tb_addr_t line;
  int handles[NUM_PORTS];
  longint worst;
  bit seen;
  bit done;
  start(100000);
  line = make_addr(4100, 77, 1);
  for (int round = 0; round < 8; round++) begin
    set_host_latency(120, 120, 100, 100, 100);
    if (round > 0) begin
      while (!host.send_snoop(SNP_INV, line_of(line))) @(posedge clk);
      wait_quiet();
    end
    for (int port = 0; port < NUM_PORTS; port++) handles[port] = read_req(port, 1 + round, line);
    for (int port = 0; port < NUM_PORTS; port++) begin
      wait_speculative(port, handles[port], 300, seen);
      if (!seen) tb_error($sformatf("port %0d not merged and delivered before GO", port));
    end

    // Poison with SnpInv or GO-Retry
    race_short_go();
    if (round % 2 == 0) host.snoop_due(SNP_INV, line_of(line), tb_cycle, 1'b1);
    else void'(host.retry_go(line_of(line), 0));
    for (int port = 0; port < NUM_PORTS; port++) begin
      wait_txn_bounded(port, handles[port], 3000, "hot line read", done);
      if (done && txn_data(port, handles[port]) !== host_mem_read(line_of(line))) begin
        tb_error($sformatf("port %0d hot line read returned the wrong data", port));
      end
    end
    wait_quiet();
  end
  worst = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (port_stat(port, "poison_replay_max") > worst) worst = port_stat(port, "poison_replay_max");
  end
  measure("squash_to_replay_hot_line", real'(worst), "cycles", real'(REPLAY_LIMIT), 1'b1, 1'b1,
          1'b1);
  race_end_checks();
endtask

// First beat of the allocating read and of each read merged before the data

task automatic test_measure_merged_first_beat();
  tb_addr_t line;
  int handles[NUM_PORTS];
  longint latencies[$];
  longint worst_allocating;
  longint worst_merged;
  longint worst_over_n;
  bit done;
  start(60000);
  worst_allocating = 0;
  worst_merged = 0;
  worst_over_n = 0;
  for (int round = 0; round < 8; round++) begin
    int ports;
    ports = (round >= 4) ? 4 : round % 4 + 1;
    line  = make_addr(4200 + round, 80 + round, round % 4);
    set_host_latency(200, 200, 150, 100, 150);
    for (int port = 0; port < NUM_PORTS; port++) begin
      handles[port] = (port < ports) ? read_req((port + round) % 4, 1, line) : -1;
    end
    latencies.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (handles[port] < 0) continue;
      wait_txn_bounded((port + round) % 4, handles[port], 1000, "merged read", done);
      latencies.push_back(txn_first_rvalid((port + round) % 4, handles[port]
                          ) - host.data_cycle_of[line_of(line)]);
    end
    wait_quiet();

    // The first is the allocating read, the n-th merged read follows
    latencies.sort();
    foreach (latencies[n]) begin
      $display(
          "measure_merged_first_beat: line %0d, %0d ports, %s %0d first beat %0d cycles after data",
          round, ports, pick(n == 0, "allocating read", "merged read"), n, latencies[n]);
      if (n == 0) begin
        if (latencies[n] > worst_allocating) worst_allocating = latencies[n];
      end else begin
        if (latencies[n] > worst_merged) worst_merged = latencies[n];
        if (latencies[n] - longint'(n) > worst_over_n) worst_over_n = latencies[n] - longint'(n);
      end
    end
  end
  measure("miss_first_beat_allocating", real'(worst_allocating), "cycles",
          real'(MISS_FIRST_BEAT_LIMIT), 1'b1, 1'b1);
  $display("MEASURE miss_first_beat_merged %0.3f cycles", real'(worst_merged));
  measure("miss_first_beat_merged_minus_n", real'(worst_over_n), "cycles", 7.0, 1'b1, 1'b1);
  race_end_checks();
endtask

// Snoops between GO and the data of a miss, and a poisoned attempt whose GO
// comes before its data

task automatic test_snoop_around_go_data();
  tb_addr_t line;
  tb_line_t value;
  tb_line_t expected;
  tb_strb_t strobe;
  int handle;
  int port;
  int answered;
  int expected_response;
  longint data_cycle;
  longint answer_cycle;
  bit seen;
  bit done;
  string label;
  start(100000);

  for (int round = 0; round < 5; round++) begin
    label = pick(
        round < 3,
        pick(
            round == 0,
            "RdShared, SnpInv after GO",
            pick(
                round == 1, "RdOwnNoData, SnpInv after GO", "RdOwn, SnpInv after GO")
        ),
        pick(
            round == 3,
            "RdShared, SnpInv before data and GO-S",
            "RdShared, SnpInv before data and GO-E")
    );
    line = make_addr(4300 + round, 30 + round, round % 4);
    value = value_pattern(4300 + round);
    strobe = random_strobe();
    expected = host_mem_read(line_of(line));
    if (round == 3) host.core_shared[line_of(line)] = 1'b1;

    // GO and data both held
    set_host_latency(RACE_HOLD, RACE_HOLD, RACE_HOLD, 0, RACE_HOLD);
    case (round)
      1: begin
        port = 1;
        expected = value;
        handle = write_req(port, 1, line, value);
      end
      2: begin
        port = 2;
        expected = merge_bytes(expected, value, strobe);
        handle = write_req(port, 1, line, value, strobe);
      end
      default: begin
        port   = 0;
        handle = read_req(port, 1, line);
      end
    endcase
    wait_requests(line, 1, 300, seen);
    if (!seen) tb_error({label, ": no request"});
    race_short_go();
    host.go_cycle_of.delete(line_of(line));
    host.data_cycle_of.delete(line_of(line));
    answered = count_snoop_responses(line);

    // Order the SnpInv against GO and the data
    if (round < 3) begin
      void'(host.release_go(line_of(line), 0));
      wait_go_sent(line, 100, seen);
      repeat (2) @(posedge clk);
      host.snoop_due(SNP_INV, line_of(line), tb_cycle, 1'b0);
      void'(host.release_data(line_of(line), 30));
    end else begin
      host.snoop_due(SNP_INV, line_of(line), tb_cycle, 1'b1);
      void'(host.release_go(line_of(line), 0));
      wait_go_sent(line, 100, seen);
      void'(host.release_data(line_of(line), 30));
    end
    seen = 1'b0;
    for (int waited = 0; waited < 200 && !seen; waited++) begin
      @(posedge clk);
      seen = host.data_cycle_of.exists(line_of(line));
    end
    data_cycle = seen ? host.data_cycle_of[line_of(line)] : -1;
    wait_snoop_answered(line, answered, 500, seen);
    if (!seen) tb_error({label, ": SnpInv not answered"});
    wait_txn_bounded(port, handle, 3000, label, done);
    wait_quiet();

    // Check the answer and what followed
    answer_cycle = -1;
    foreach (host.snoop_log[index]) begin
      if (host.snoop_log[index].line == line_of(line) && index >= answered) begin
        if (answer_cycle < 0) answer_cycle = host.snoop_log[index].cycle;
      end
    end
    if (round < 3) begin
      expected_response = (round == 0) ? int'(RSP_I) : int'(RSP_FWD_M);
      expect_count({label, ": requests"}, count_requests(line), 1);
      if (round != 1 && answer_cycle <= data_cycle) begin
        tb_error($sformatf(
                 "%s: answered at cycle %0d, before the install of the data of cycle %0d",
                 label,
                 answer_cycle,
                 data_cycle
                 ));
      end
      if (round > 0 && host_mem_read(line_of(line)) !== expected) begin
        tb_error({label, ": RspFwdM did not carry the installed line"});
      end
    end else begin
      longint resend_cycle;
      int seen_requests;
      expected_response = int'(RSP_I);
      expect_count({label, ": requests"}, count_requests(line), 2);
      expect_count({label, ": CleanEvicts"}, count_evicts(line, int'(EV_CLEAN)),
                   (round == 4) ? 1 : 0);
      resend_cycle  = -1;
      seen_requests = 0;
      foreach (host.request_log[index]) begin
        if (host.request_log[index].line == line_of(line)) begin
          if (seen_requests == 1) resend_cycle = host.request_log[index].cycle;
          seen_requests++;
        end
      end
      if (resend_cycle <= data_cycle) begin
        tb_error($sformatf(
                 "%s: resent at cycle %0d, before the first attempt's data at %0d",
                 label,
                 resend_cycle,
                 data_cycle
                 ));
      end
    end
    if (last_snoop_response(line) != expected_response) begin
      tb_error($sformatf(
               "%s: answered %0d, expected %0d", label, last_snoop_response(line), expected_response
               ));
    end
    if (round != 1 && round != 2 && txn_data(port, handle) !== expected) begin
      tb_error({label, ": read returned the wrong data"});
    end
    expect_line(3, line, expected, {label, ": line afterwards"});
  end
  race_end_checks();
endtask

// Squash and commit of one port ready in the same cycle: the squash goes first

task automatic race_event_pair(int index, int delay_go, int delay_snoop, output longint go_cycle,
                               output longint snoop_cycle, output longint commit_cycle,
                               output longint squash_cycle);
  tb_addr_t line_a;
  tb_addr_t line_b;
  int handle_a;
  int handle_b;
  bit seen;
  bit done;
  line_a = make_addr(4400 + 2 * index, 20 + index % 64, 0);
  line_b = make_addr(4401 + 2 * index, 20 + index % 64, 1);
  go_cycle = -1;
  snoop_cycle = -1;
  commit_cycle = -1;
  squash_cycle = -1;
  race_hold_go();
  handle_a = (delay_go >= 0) ? read_req(0, 1, line_a) : -1;
  handle_b = (delay_snoop >= 0) ? read_req(0, 2, line_b) : -1;
  if (handle_a >= 0) wait_speculative(0, handle_a, 300, seen);
  if (handle_b >= 0) wait_speculative(0, handle_b, 300, seen);
  repeat (4) @(posedge clk);
  race_short_go();
  host.go_cycle_of.delete(line_of(line_a));
  host.snoop_accept_of.delete(line_of(line_b));

  // GO of A and a poisoning SnpInv of B at chosen delays
  if (handle_a >= 0) void'(host.release_go(line_of(line_a), delay_go));
  if (handle_b >= 0) begin
    host.snoop_due(SNP_INV, line_of(line_b), tb_cycle + longint'(delay_snoop), 1'b1);
    void'(host.release_go(line_of(line_b), delay_snoop + 30));
  end
  if (handle_a >= 0) wait_txn_bounded(0, handle_a, 3000, "read of A", done);
  if (handle_b >= 0) wait_txn_bounded(0, handle_b, 3000, "read of B", done);
  wait_quiet();
  if (handle_a >= 0) begin
    go_cycle = host.go_cycle_of[line_of(line_a)];
    commit_cycle = txn_done_cycle(0, handle_a);
  end
  if (handle_b >= 0) begin
    longint key;
    key = longint'(handle_b) * 256;
    snoop_cycle = host.snoop_accept_of[line_of(line_b)];
    if (lookup[0].squash_cycle.exists(key)) begin
      squash_cycle = lookup[0].squash_cycle[key];
    end else begin
      tb_error("the poisoned delivery of B was not squashed");
    end
  end
endtask

task automatic test_spec_event_order();
  longint go_cycle;
  longint snoop_cycle;
  longint commit_cycle;
  longint squash_cycle;
  longint commit_latency;
  longint squash_latency;
  int index;
  start(150000);

  // Latency of each event alone
  race_event_pair(0, 0, -1, go_cycle, snoop_cycle, commit_cycle, squash_cycle);
  commit_latency = commit_cycle - go_cycle;
  race_event_pair(1, -1, 0, go_cycle, snoop_cycle, commit_cycle, squash_cycle);
  squash_latency = squash_cycle - snoop_cycle;
  $display("spec_event_order: commit %0d cycles after GO, squash %0d cycles after SnpInv",
           commit_latency, squash_latency);

  // Both together at every relative offset
  index = 2;
  for (int offset = -4; offset <= 4; offset++) begin
    for (int repeat_count = 0; repeat_count < 2; repeat_count++) begin
      longint commit_nominal;
      longint squash_nominal;
      race_event_pair(index, 4 + offset, 4, go_cycle, snoop_cycle, commit_cycle, squash_cycle);
      index++;
      commit_nominal = go_cycle + commit_latency;
      squash_nominal = snoop_cycle + squash_latency;
      $display("spec_event_order: offset %0d, commit due %0d at %0d, squash due %0d at %0d",
               offset, commit_nominal, commit_cycle, squash_nominal, squash_cycle);
      if (commit_nominal == squash_nominal && commit_cycle < squash_cycle) begin
        tb_error($sformatf(
                 "commit and squash of port 0 both due at cycle %0d, commit emitted first",
                 commit_nominal
                 ));
      end
    end
  end
  race_end_checks();
endtask

// SnpInv that waits for the fill of a GO-S miss while a partial write parked
// on that miss wakes and upgrades the filled S line. Whichever reaches the tag
// pipeline first, the device holds no copy after RspI, so a SnpCur between
// the data and GO of the write's request must be answered RspI.

task automatic race_snpinv_fill_upgrade(int index, int delay);
  tb_addr_t line;
  tb_line_t value;
  tb_line_t original;
  tb_line_t expected;
  tb_strb_t strobe;
  int read_handle;
  int write_handle;
  int answered;
  longint request_cycle;
  longint snoop_cycle;
  tb_laddr_t key;
  bit seen;
  bit done;
  string label;
  label = $sformatf("SnpInv %0d cycles after GO-S, write parked on the miss", delay);
  line = make_addr(4700 + index, 90 + index % 32, index % 4);
  key = line_of(line);
  value = value_pattern(4700 + index);
  strobe = random_strobe();
  original = host_mem_read(line_of(line));
  expected = merge_bytes(original, value, strobe);
  host.core_shared[line_of(line)] = 1'b1;

  // Read miss with GO and data held, and a write parked behind it
  set_host_latency(RACE_HOLD, RACE_HOLD, RACE_HOLD, 0, RACE_HOLD);
  read_handle = read_req(0, 1, line);
  wait_requests(line, 1, 300, seen);
  if (!seen) tb_error({label, ": no request for the read miss"});
  write_handle = write_req(1, 1, line, value, strobe);
  repeat (40) @(posedge clk);

  // Release GO-S and the data together, then the SnpInv
  race_hold_go();
  answered = count_snoop_responses(line);
  host.go_cycle_of.delete(line_of(line));
  host.snoop_accept_of.delete(line_of(line));
  void'(host.release_go(line_of(line), 0));
  void'(host.release_data(line_of(line), 0));
  wait_go_sent(line, 100, seen);
  if (!seen) tb_error({label, ": GO-S not sent"});
  host.snoop_due(SNP_INV, line_of(line), tb_cycle + longint'(delay), 1'b0);
  wait_snoop_answered(line, answered, 500, seen);
  if (!seen) tb_error({label, ": SnpInv not answered"});
  else if (last_snoop_response(line) != int'(RSP_I)) begin
    tb_error($sformatf("%s: SnpInv answered %0d, expected RspI", label, last_snoop_response(line)));
  end

  // The write's request must follow the SnpInv, or the race was missed
  wait_requests(line, 2, 500, seen);
  if (!seen) begin
    tb_error({label, ": no request for the write"});
  end else begin
    request_cycle = host.request_log[host.request_log.size()-1].cycle;
    snoop_cycle   = request_cycle;
    if (host.snoop_accept_of.exists(key)) snoop_cycle = host.snoop_accept_of[key];
    if (request_cycle <= snoop_cycle) begin
      tb_error({label, ": the write's request went before the SnpInv was accepted"});
    end
  end

  // SnpCur between the data and GO of the write's request
  wait_data_sent(line, 300, seen);
  if (!seen) tb_error({label, ": no host data for the write's request"});
  answered = count_snoop_responses(line);
  if (!host.send_snoop(SNP_CUR, line_of(line))) tb_error({label, ": SnpCur not queued"});
  wait_snoop_answered(line, answered, 300, seen);
  if (!seen) tb_error({label, ": SnpCur not answered before GO"});
  else if (last_snoop_response(line) != int'(RSP_I)) begin
    tb_error($sformatf(
             "%s: SnpCur before the write's GO answered %0d, expected RspI",
             label,
             last_snoop_response(
                 line
             )
             ));
  end

  // Release GO and check the values
  race_short_go();
  void'(host.release_go(line_of(line), 0));
  wait_txn_bounded(0, read_handle, 3000, label, done);
  wait_txn_bounded(1, write_handle, 3000, label, done);
  wait_quiet();
  expect_count({label, ": requests"}, count_requests(line), 2);
  if (txn_data(0, read_handle) !== original) tb_error({label, ": read returned the wrong data"});
  expect_line(2, line, expected, {label, ": line after the write"});
endtask

task automatic test_snpinv_fill_upgrade();
  start(100000);
  for (int delay = 0; delay < 10; delay++) race_snpinv_fill_upgrade(delay, delay);
  race_end_checks();
endtask

// Walk upgrade granted GO-M, then the snoops the host may still send

// Wait for a line's walk request of a host-to-device flip and for its GO
task automatic walk_granted(tb_addr_t address, int limit, output bit seen);
  seen = 1'b0;
  for (int waited = 0; waited < limit && !seen; waited++) begin
    @(posedge clk);
    seen = walk_request.exists(line_of(address)) && !host.attempt_open(line_of(address));
  end
endtask

task automatic test_flip_walk_upgrade_go_m();
  int region;
  tb_addr_t upgraded;
  tb_addr_t region_lines[$];
  tb_addr_t host_lines[$];
  logic [1:0] opcodes[3];
  int handles[$];
  int answered[$];
  int dm_index;
  int evict_index;
  tb_line_t original;
  tb_line_t data;
  longint flip_cycles;
  bit seen;
  start(600000);
  region = 9;
  op_setup(4);
  set_host_latency(2, 6, 2, 50);
  host.retry_percent = 0;
  opcodes = '{SNP_INV, SNP_DATA, SNP_CUR};

  // Install an S line early in the walk of bank 0, and E lines of a HOST region
  upgraded = region_addr(region, 8);
  host.give_host_copy(line_of(upgraded));
  read_line(0, upgraded, original);
  if (host.device_owns(line_of(upgraded))) tb_error("the region line was not granted in S");
  for (int index = 0; index < 3; index++) begin
    host_lines.push_back(make_addr(500 + index, 20 + index, index));
    read_line(1, host_lines[index], data);
    region_lines.push_back(region_addr(region, 20000 + 4 * index + 1));
  end

  // Flip; the walk upgrades the S line with RdOwnNoData, which the host answers GO-M
  flip_start(region, 1'b1);
  walk_granted(upgraded, 50000, seen);
  if (!seen) tb_error("the walk never had its upgrade of the S line granted");
  expect_count("RdOwnNoData of the S line", count_requests(upgraded, int'(REQ_RD_OWN_NO_DATA)),
               1);
  if (!host.device_owns(line_of(upgraded))) tb_error("the walk upgrade was not granted");
  $display("%0d: walk upgrade of line 0x%0h granted GO-M", cycle, line_of(upgraded));

  // Snoop lines of the region, each while its own miss waits for GO
  host.hold_responses = 1'b1;
  foreach (region_lines[index]) begin
    handles.push_back(read_req(index, 10 + index, region_lines[index]));
  end
  foreach (region_lines[index]) begin
    for (int waited = 0; waited < 2000 && !host.attempt_open(line_of(region_lines[index]));
         waited++) begin
      @(posedge clk);
    end
    if (!host.attempt_open(line_of(region_lines[index]))) begin
      tb_error($sformatf("miss of region line 0x%0h never reached the host", line_of(
                         region_lines[index])));
    end
    answered.push_back(count_snoop_responses(region_lines[index]));
    host.snoop_due(opcodes[index], line_of(region_lines[index]), tb_cycle, 1'b1);
  end
  host.hold_responses = 1'b0;
  foreach (region_lines[index]) begin
    wait_snoop_answered(region_lines[index], answered[index], 3000, seen);
    if (!seen) tb_error($sformatf("snoop %0d of a region line not answered", opcodes[index]));
    else if (last_snoop_response(region_lines[index]) != int'(RSP_I)) begin
      tb_error($sformatf("snoop %0d of a region line before its GO answered %0d, expected RspI",
                         opcodes[index], last_snoop_response(region_lines[index])));
    end
    wait_txn(index, handles[index]);
  end
  $display("%0d: snoops of the region's open misses answered", cycle);

  // Snoop lines of a HOST region, which the flip leaves unrestricted
  foreach (host_lines[index]) begin
    int expected;
    expected = (opcodes[index] == SNP_INV) ? int'(RSP_I) : int'(RSP_S);
    answered[index] = count_snoop_responses(host_lines[index]);
    if (!host.send_snoop(opcodes[index], line_of(host_lines[index]))) begin
      tb_error("snoop of a HOST region line not queued");
    end
    wait_snoop_answered(host_lines[index], answered[index], 3000, seen);
    if (!seen) tb_error($sformatf("snoop %0d of a HOST region line not answered", opcodes[index]));
    else if (last_snoop_response(host_lines[index]) != expected) begin
      tb_error($sformatf("snoop %0d of an E line answered %0d, expected %0d", opcodes[index],
                         last_snoop_response(host_lines[index]), expected));
    end
  end
  $display("%0d: snoops of the HOST region answered", cycle);

  // The upgraded line is device-bias E: it keeps its S value
  op_wait(flip_cycles);
  expect_line(2, upgraded, original, "upgraded line after the flip");

  // A flip back to host drops the clean line without a message or a write
  dm_index = u_dmem.log_q.size();
  evict_index = host.evict_log.size();
  flip_start(region, 1'b0);
  op_wait(flip_cycles);
  expect_count("device-memory writes of the upgraded line",
               dm_since(line_of(upgraded), dm_index, 1'b1, 1'b1), 0);
  expect_count("evicts of the upgraded line", evicts_since(line_of(upgraded), evict_index), 0);
  expect_line(3, upgraded, original, "upgraded line back in a HOST region");
  wait_quiet();
endtask

// Device-memory read data left waiting by a saturated bank

// Keep a port's slots full of requests to bank 0: a device-bias fill and a host
// fill in every four, hits in the rest
task automatic dm_stall_stream(int port, tb_addr_t hits[$], tb_addr_t fills[$]);
  for (int index = 0; index < 2048; index++) begin
    tb_addr_t address;
    while (port_outstanding(port) >= 60) @(posedge clk);
    case (index % 4)
      0: address = fills[index / 4 + 512 * port];
      1: address = make_addr(2000 + index / 4 + 512 * port, (index / 4) % 256, 0);
      default: address = hits[(index * 7 + port) % 32];
    endcase
    void'(read_req(port, index % 16, address));
  end
endtask

task automatic test_dm_r_stalled();
  tb_addr_t hits[$];
  tb_addr_t fills[$];
  tb_line_t data;
  longint stalls;
  longint beats;
  bit stop;
  start(200000);
  setup_device_region(3);
  set_host_latency(2, 4, 1, 100);
  u_dmem.min_latency = 1;
  u_dmem.max_latency = 2;

  // Lines of bank 0: host lines to hit, device-bias lines to fill
  for (int index = 0; index < 32; index++) begin
    hits.push_back(make_addr(100 + index, index, 0));
    read_line(index % 4, hits[index], data);
  end
  for (int index = 0; index < 2048; index++) fills.push_back(region_addr(3, 4 * index));
  wait_quiet();

  // Count read beats offered and not taken while the four ports run
  stalls = 0;
  beats  = 0;
  stop   = 1'b0;
  fork
    while (!stop) begin
      @(posedge clk);
      if (dm_rvalid === 1'b1 && dm_rready !== 1'b1) stalls++;
      if (dm_rvalid === 1'b1 && dm_rready === 1'b1) beats++;
    end

    // Hold the read data back and release it in bursts of back-to-back beats
    while (!stop) begin
      u_dmem.response_ready_percent = 0;
      repeat (150) @(posedge clk);
      u_dmem.response_ready_percent = 100;
      repeat (50) @(posedge clk);
    end
    begin
      fork
        dm_stall_stream(0, hits, fills);
        dm_stall_stream(1, hits, fills);
        dm_stall_stream(2, hits, fills);
        dm_stall_stream(3, hits, fills);
      join
      wait_quiet();
      stop = 1'b1;
    end
  join
  $display("%0d: %0d device-memory read beats, %0d cycles with RREADY low and a beat offered",
           cycle, beats, stalls);
  if (stalls == 0) tb_error("device-memory RREADY never dropped with a read beat offered");
endtask

// Random reconfiguration stress test, included in rdc_tb

localparam int RECONF_REGION_FIRST = 2;
localparam int RECONF_REGIONS = 4;
localparam int RECONF_SETS = 6;
localparam int RECONF_TAGS = 4;
localparam int RECONF_HOST_TAGS = 8;
localparam int RECONF_QUOTA = 4;

// Region states kept by the sequencer, in the codes of the bias table
logic [1:0] reconf_state[BIAS_ENTRIES];
longint reconf_flip_cycle;
bit reconf_quiet[BIAS_ENTRIES];
bit reconf_stop;
bit reconf_watch;
int reconf_idle;

// Pool of the test
tb_addr_t reconf_pool[$];
int reconf_owner[$];

function automatic int reconf_region_of(tb_addr_t address);
  if (!in_hdm_window(line_of(address))) return -1;
  return int'(address[HDM_WINDOW_LSB-1:REGION_LSB]);
endfunction

// No request or evict for a line of a device-bias region reaches the host
always @(posedge clk) begin
  if (rst_n && reconf_watch) begin
    if (req_rd_valid && is_device_bias(req_rd_addr)) begin
      tb_error($sformatf(
               "%0d: request %0d for line 0x%0h of a device-bias region on the host channel",
               cycle,
               req_rd_opcode,
               req_rd_addr
               ));
    end
    if (req_ev_valid && is_device_bias(req_ev_addr)) begin
      tb_error($sformatf(
               "%0d: evict %0d for line 0x%0h of a device-bias region on the host channel",
               cycle,
               req_ev_opcode,
               req_ev_addr
               ));
    end
  end
end

// Trace the ports in a window of cycles (+RECONF_TRACE=first,last)
longint reconf_trace_first = -1;
longint reconf_trace_last = -1;

initial begin
  string window;
  if ($value$plusargs("RECONF_TRACE=%s", window)) begin
    void'($sscanf(window, "%d,%d", reconf_trace_first, reconf_trace_last));
  end
end

always @(posedge clk) begin
  if (rst_n && cycle >= reconf_trace_first && cycle <= reconf_trace_last) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (axi_arvalid[port] && axi_arready[port]) begin
        $display("%0d trace: port %0d AR id %0d line 0x%0h len %0d burst %0d", cycle, port,
                 axi_arid[port], line_of(axi_araddr[port]), axi_arlen[port], axi_arburst[port]);
      end
      if (axi_awvalid[port] && axi_awready[port]) begin
        $display("%0d trace: port %0d AW id %0d line 0x%0h len %0d burst %0d", cycle, port,
                 axi_awid[port], line_of(axi_awaddr[port]), axi_awlen[port], axi_awburst[port]);
      end
      if (axi_wvalid[port] && axi_wready[port]) begin
        $display("%0d trace: port %0d W strobe %0h last %0b", cycle, port, axi_wstrb[port],
                 axi_wlast[port]);
      end
      if (axi_rvalid[port] && axi_rready[port]) begin
        $display("%0d trace: port %0d R id %0d resp %0d user %0h", cycle, port, axi_rid[port],
                 axi_rresp[port], axi_ruser[port]);
      end
      if (axi_bvalid[port] && axi_bready[port]) begin
        $display("%0d trace: port %0d B id %0d resp %0d", cycle, port, axi_bid[port],
                 axi_bresp[port]);
      end
    end
    if (req_rd_valid) begin
      $display("%0d trace: host request %0d line 0x%0h tag %0d ready %0b", cycle, req_rd_opcode,
               req_rd_addr, req_rd_tag, req_rd_ready);
    end
    if (req_ev_valid) begin
      $display("%0d trace: host evict %0d line 0x%0h ready %0b", cycle, req_ev_opcode, req_ev_addr,
               req_ev_ready);
    end
    if (rsp_go_valid) $display("%0d trace: GO %0d tag %0d", cycle, rsp_go_kind, rsp_go_tag);
    if (rsp_data_valid) $display("%0d trace: data tag %0d", cycle, rsp_data_tag);
    if (snp_valid && snp_ready) begin
      $display("%0d trace: snoop %0d line 0x%0h id %0d", cycle, snp_opcode, snp_addr, snp_id);
    end
    if (snprsp_valid && snprsp_ready) begin
      $display("%0d trace: snoop response %0d id %0d", cycle, snprsp_opcode, snprsp_id);
    end
    if (dm_arvalid && dm_arready) begin
      $display("%0d trace: dm read id %0d line 0x%0h", cycle, dm_arid, line_of(dm_araddr));
    end
    if (dm_awvalid && dm_awready) begin
      $display("%0d trace: dm write id %0d line 0x%0h", cycle, dm_awid, line_of(dm_awaddr));
    end
  end
end

// Build the pool: four-line blocks in every test region and in host memory
task automatic reconf_build_pool(output tb_laddr_t core_lines[$]);
  reconf_pool.delete();
  reconf_owner.delete();
  core_lines.delete();
  for (int set_index = 0; set_index < RECONF_SETS; set_index++) begin
    int set;
    set = 20 + 37 * set_index;
    for (int slot = 0; slot < RECONF_REGIONS * RECONF_TAGS + RECONF_HOST_TAGS; slot++) begin
      int block_owner;
      bit in_window;
      tb_addr_t block;
      in_window = slot < RECONF_REGIONS * RECONF_TAGS;
      if (in_window) begin
        int region;
        int tag_in_region;
        region = RECONF_REGION_FIRST + slot / RECONF_TAGS;
        tag_in_region = (slot % RECONF_TAGS) * 7 + set_index;
        block = region_addr(region, 0) + tb_addr_t'(tag_in_region) * (tb_addr_t'(1) << TAG_LSB) +
            tb_addr_t'(set) * (tb_addr_t'(1) << SET_LSB);
      end else begin
        block = make_addr(40 + 5 * (slot - RECONF_REGIONS * RECONF_TAGS), set, 0);
      end
      block_owner = int'(trand(100));
      if (block_owner < 70) block_owner = block_owner % 4;
      else if (block_owner < 85 && !in_window) block_owner = 4;
      else block_owner = 5;
      for (int bank = 0; bank < 4; bank++) begin
        tb_addr_t address;
        address = block + tb_addr_t'(bank) * LINE_BYTES;
        reconf_pool.push_back(address);
        reconf_owner.push_back(block_owner);
        if (block_owner == 4) core_lines.push_back(line_of(address));
      end
    end
  end
endtask

// Port traffic over the pool, leaving out quiet regions
task automatic reconf_traffic(int port, int max_outstanding);
  int id;
  id = 0;
  while (!reconf_stop) begin
    int index;
    int block_start;
    int region;
    tb_addr_t address;
    while (port_outstanding(port) >= max_outstanding && !reconf_stop) @(posedge clk);
    if (reconf_stop) break;
    index = int'(trand(reconf_pool.size()));
    block_start = index - index % 4;
    address = reconf_pool[index];
    region = reconf_region_of(address);
    if (region >= 0 && reconf_quiet[region]) begin
      @(posedge clk);
      continue;
    end
    id = int'(trand(8));
    if (reconf_owner[index] == port && tchance(40)) begin
      tb_line_t data[$];
      tb_strb_t strobe[$];
      int len;
      len = tchance(20) ? int'(trand(4 - index % 4)) : 0;
      for (int beat = 0; beat <= len; beat++) begin
        data.push_back(value_pattern(trand(32'hffff_ffff)));
        strobe.push_back(tchance(50) ? '1 : random_strobe());
      end
      void'(write_burst_req(port, id, address, len, data, strobe));
    end else if (tchance(20)) begin
      if (tchance(50)) void'(read_req(port, id, reconf_pool[block_start], 3, BURST_WRAP));
      else void'(read_req(port, id, address, int'(trand(4 - index % 4))));
    end else begin
      void'(read_req(port, id, address));
    end
    if (tchance(70)) repeat (1 + trand(reconf_idle)) @(posedge clk);
  end
endtask

// A snoop may go to host memory, a HOST region, or early in a host-to-device flip
function automatic bit reconf_snoop_allowed(tb_laddr_t line);
  int region;
  int tag;
  region = reconf_region_of(addr_of(line));
  if (region >= 0) begin
    if (reconf_state[region] == BIAS_CODE_TO_DEVICE) begin
      if (cycle - reconf_flip_cycle > 1500) return 1'b0;
    end else if (reconf_state[region] != BIAS_CODE_HOST) begin
      return 1'b0;
    end
  end
  if (host.line_tag.exists(line)) begin
    tag = host.line_tag[line];
    if (host.attempts[tag].snooped && !host.attempts[tag].go_sent) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic reconf_snoops(int period);
  while (!reconf_stop) begin
    tb_laddr_t line;
    repeat (period / 2 + trand(period)) @(posedge clk);
    if (reconf_stop) break;
    line = line_of(reconf_pool[trand(reconf_pool.size())]);
    if (!reconf_snoop_allowed(line)) continue;
    case (trand(
        3
    ))
      0: void'(host.send_snoop(SNP_INV, line));
      1: void'(host.send_snoop(SNP_DATA, line));
      default: void'(host.send_snoop(SNP_CUR, line));
    endcase
  end
endtask

// Write random way masks and port partitions to the shadow registers
task automatic reconf_masks();
  logic [31:0] parts;
  for (int part = 0; part < 8; part++) begin
    logic [15:0] mask;
    case (trand(
        4
    ))
      0: mask = 16'd1 << trand(16);
      1: mask = (16'd1 << trand(16)) | (16'd1 << trand(16));
      2: mask = 16'hffff;
      default: mask = 16'(trand(32'hffff)) | (16'd1 << trand(16));
    endcase
    reg_write(REG_WAY_MASK0 + 12'(4 * part), {16'd0, mask});
  end
  parts = '0;
  for (int port = 0; port < NUM_PORTS; port++) parts[4*port+:3] = 3'(trand(8));
  reg_write(REG_PORT_PART, parts);
endtask

// The first access after the COMMIT write sees BUSY and the transitional bias code
task automatic reconf_first_access(int region);
  logic [31:0] value;
  if (region >= 0 && tchance(50)) begin
    reg_read(REG_BIAS0 + 12'(4 * (region / 16)), value);
    if (value[2*(region%16)+:2] !== reconf_state[region]) begin
      tb_error($sformatf(
               "%0d: bias of region %0d read %0d right after the flip's commit, expected %0d",
               cycle,
               region,
               value[2*(region%16)+:2],
               reconf_state[region]
               ));
    end
  end else begin
    reg_read(REG_STATUS, value);
    if (!value[STATUS_BUSY]) begin
      tb_error($sformatf("%0d: STATUS.BUSY clear in the first access after the COMMIT write", cycle
               ));
    end
  end
endtask

// Try a commit while the operation runs: it is refused whole and START stays set
task automatic reconf_refused_commit();
  logic [31:0] flags;
  logic [31:0] value;
  int kind;
  kind = int'(trand(3));
  case (kind)
    0: reg_write(REG_WAY_MASK0 + 12'(4 * trand(8)), {16'd0, 16'(trand(32'hffff)) | 16'h0100});
    1: reg_write(REG_FLIP_CMD, {1'b1, 22'd0, 1'(trand(2)), 8'(RECONF_REGION_FIRST + trand(4))});
    default: reg_write(REG_RANGE_CMD, {1'b1, 21'd0, 2'd2, 2'd0, 6'd52});
  endcase
  commit();
  reg_read(REG_ERR_STATUS, flags);
  if (!flags[ERR_REFUSED])
    tb_error($sformatf("%0d: commit during an operation not refused", cycle));
  if (kind == 1) begin
    reg_read(REG_FLIP_CMD, value);
    if (!value[31]) tb_error("FLIP_CMD.START cleared by a refused commit");
    reg_write(REG_FLIP_CMD, 32'h0);
  end else if (kind == 2) begin
    reg_read(REG_RANGE_CMD, value);
    if (!value[31]) tb_error("RANGE_CMD.START cleared by a refused commit");
    reg_write(REG_RANGE_CMD, 32'h0);
  end
  reg_write(REG_ERR_STATUS, 32'h2);
endtask

// Poll STATUS.BUSY and IRQ_STATUS.OP_DONE until the operation ends
task automatic reconf_wait(int region, string what, longint start_cycle);
  logic [31:0] value;
  bit ended;
  ended = 1'b0;
  while (!ended) begin
    if (cycle - start_cycle > longint'(FLIP_TIMEOUT)) begin
      tb_error($sformatf("%s still busy after %0d cycles", what, FLIP_TIMEOUT));
      host.dump();
      return;
    end
    repeat (8 + trand(40)) @(posedge clk);
    case (trand(
        4
    ))
      0: begin
        reg_read(REG_IRQ_STATUS, value);
        ended = value[IRQ_OP_DONE];
      end
      1: begin
        if (region >= 0) reg_read(REG_BIAS0 + 12'(4 * (region / 16)), value);
      end
      default: begin
        reg_read(REG_STATUS, value);
        ended = !value[STATUS_BUSY];
      end
    endcase
  end

  // Both views agree, and OP_DONE drives the interrupt until cleared
  reg_read(REG_STATUS, value);
  if (value[STATUS_BUSY]) tb_error($sformatf("%s: STATUS.BUSY set after OP_DONE", what));
  if (value[STATUS_OP_FAIL]) tb_error($sformatf("%s: STATUS.OP_FAIL set", what));
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_OP_DONE]) tb_error($sformatf("%s: OP_DONE clear after BUSY fell", what));
  if (irq !== 1'b1) tb_error($sformatf("%s: o_irq clear with OP_DONE set and enabled", what));
  reg_write(REG_IRQ_STATUS, 32'h10);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) tb_error($sformatf("%s: o_irq still set after OP_DONE was cleared", what));
  $display("%0d: %s ended after %0d cycles", cycle, what, cycle - start_cycle);
endtask

// Flip one region to the other bias, or to the one it has
task automatic reconf_flip(int region, bit to_device, bit quiet);
  longint start_cycle;
  bit changes;
  string what;
  changes = reconf_state[region] != (to_device ? BIAS_CODE_DEVICE : BIAS_CODE_HOST);
  what = $sformatf(
      "flip of region %0d to %s%s%s",
      region,
      pick(
          to_device, "device", "host"
      ),
      pick(
          quiet, " (quiet)", ""
      ),
      pick(
          changes, "", " (no change)"
      )
  );
  reconf_quiet[region] = quiet;
  if (quiet) repeat (50) @(posedge clk);
  if (tchance(30)) reconf_masks();
  reg_write(REG_FLIP_CMD, {1'b1, 22'd0, to_device, 8'(region)});
  reconf_flip_cycle = cycle;
  commit();
  start_cycle = cycle;
  if (changes) begin
    reconf_state[region] = to_device ? BIAS_CODE_TO_DEVICE : BIAS_CODE_TO_HOST;
    bias_shadow[region]  = to_device;
    if (to_device) begin
      walk_request.delete();
      host.to_device_region = region;
    end
    if (!to_device) begin
      device_bias[region] = 1'b0;
      host.forget_lines(region_line(region, 0), REGION_LINES);
    end
  end
  $display("%0d: %s committed", cycle, what);
  if (changes && tchance(60)) reconf_first_access(region);
  if (changes && tchance(60)) reconf_refused_commit();

  // Thin the traffic through the long host-to-device walk to bound the run time
  if (changes && to_device) reconf_idle = 40;
  reconf_wait(region, what, start_cycle);
  reconf_idle = 12;

  // The host keeps no copy of a line of a region it handed over. A host core
  // read of a line after the walk had passed it is the host's own access
  // during the flip, so the copy it took may stay.
  if (changes && to_device) begin
    int copies;
    copies = 0;
    foreach (reconf_pool[index]) begin
      tb_laddr_t line;
      longint access_cycle;
      longint passed_cycle;
      line = line_of(reconf_pool[index]);
      if (reconf_region_of(reconf_pool[index]) == region && host.host_has_copy(line)) begin
        access_cycle = host.core_copy_since(line);
        passed_cycle = walk_passed(line, reconf_pool);
        if (access_cycle >= start_cycle && passed_cycle >= 0 && access_cycle > passed_cycle) begin
          $display(
              "%s: the host keeps line 0x%0h, read by a host core at %0d after the walk passed it by %0d",
              what, line, access_cycle, passed_cycle);
        end else begin
          if (copies < 4) begin
            $display("%s: the host still holds line 0x%0h (core read at %0d, walk passed by %0d)",
                     what, line, access_cycle, passed_cycle);
          end
          copies++;
        end
      end
    end
    expect_count("lines of the region the host still holds after the flip", copies, 0);
  end
  reconf_state[region]  = to_device ? BIAS_CODE_DEVICE : BIAS_CODE_HOST;
  device_bias[region]   = to_device;
  host.to_device_region = -1;
  reconf_quiet[region]  = 1'b0;
endtask

// Range flush or invalidate of a random aligned range
task automatic reconf_range();
  tb_addr_t base;
  int log2_bytes;
  int op;
  int roll;
  longint start_cycle;
  string what;
  roll = int'(trand(100));
  base = reconf_pool[trand(reconf_pool.size())];
  if (roll < 20) log2_bytes = 6;
  else if (roll < 45) log2_bytes = 7 + int'(trand(14));
  else if (roll < 70) log2_bytes = REGION_LSB;
  else if (roll < 80) log2_bytes = 22 + int'(trand(7));
  else if (roll < 90) log2_bytes = HDM_WINDOW_LSB;
  else log2_bytes = 52;
  op = tchance(50) ? OP_FLUSH_CODE : OP_INVAL_CODE;
  if (tchance(30)) reconf_masks();
  what = $sformatf(
      "range %s of 2^%0d bytes at 0x%0h",
      pick(
          op == OP_FLUSH_CODE, "flush", "invalidate"
      ),
      log2_bytes,
      base
  );
  reg_write(REG_RANGE_BASE_LO, {base[31:6], 6'd0});
  reg_write(REG_RANGE_BASE_HI, {12'd0, base[51:32]});
  reg_write(REG_RANGE_CMD, {1'b1, 21'd0, 2'(op), 2'd0, 6'(log2_bytes)});
  commit();
  start_cycle = cycle;
  $display("%0d: %s committed", cycle, what);
  if (tchance(60)) reconf_first_access(-1);
  if (tchance(50)) reconf_refused_commit();
  reconf_wait(-1, what, start_cycle);
endtask

// Commit new way masks and partitions on their own
task automatic reconf_mask_change();
  logic [31:0] flags;
  reconf_masks();
  commit();
  reg_read(REG_ERR_STATUS, flags);
  if (flags[ERR_REFUSED]) tb_error("commit of new way masks refused");
  $display("%0d: way masks and partitions committed", cycle);
endtask

// Sequencer: one operation at a time. A host-to-device flip walks 32,768
// lines and takes tens of thousands of cycles, so each run has two, one in
// each half; every other flip goes to host or keeps the bias.
task automatic reconf_sequence(int operations);
  int to_device_steps[2];
  to_device_steps[0] = int'(trand(operations / 2));
  to_device_steps[1] = operations / 2 + int'(trand(operations - operations / 2));
  for (int step = 0; step < operations; step++) begin
    int roll;
    int candidates[$];
    repeat (100 + trand(600)) @(posedge clk);
    roll = int'(trand(100));
    candidates.delete();
    for (
        int region = RECONF_REGION_FIRST; region < RECONF_REGION_FIRST + RECONF_REGIONS; region++
    ) begin
      if (reconf_state[region] == BIAS_CODE_HOST) candidates.push_back(region);
    end
    if ((step == to_device_steps[0] || step == to_device_steps[1]) && candidates.size() > 0) begin
      reconf_flip(candidates[trand(candidates.size())], 1'b1, tchance(30));
    end else if (roll < 40) begin
      int region;
      bit to_device;
      region = RECONF_REGION_FIRST + int'(trand(RECONF_REGIONS));
      to_device = reconf_state[region] == BIAS_CODE_HOST;
      if (to_device || tchance(10)) to_device = !to_device;
      reconf_flip(region, to_device, tchance(30));
    end else if (roll < 75) begin
      reconf_range();
    end else begin
      reconf_mask_change();
    end
  end
endtask

task automatic test_reconf_random();
  tb_laddr_t core_lines[$];
  int operations;
  int request_mark;
  int dm_mark;
  int fetches[tb_laddr_t];
  int mismatches;
  int held;
  longint lines_before[NUM_PORTS];
  logic [31:0] hits;
  logic [31:0] misses;
  start(2000000);
  if (!$value$plusargs("OPS=%d", operations)) operations = 20;

  // Window, quota, interrupt and the starting bias of the four regions
  reconf_watch = 1'b1;
  op_setup(RECONF_QUOTA);
  reg_write(REG_IRQ_EN, 32'h10);
  for (int region = 0; region < BIAS_ENTRIES; region++) begin
    reconf_state[region] = BIAS_CODE_HOST;
    reconf_quiet[region] = 1'b0;
  end
  for (
      int region = RECONF_REGION_FIRST; region < RECONF_REGION_FIRST + RECONF_REGIONS; region++
  ) begin
    if (region >= RECONF_REGION_FIRST + RECONF_REGIONS / 2) begin
      set_region_bias(region, 1'b1);
      reconf_state[region] = BIAS_CODE_DEVICE;
    end
  end

  // Host agent: short latency, data-to-GO gaps, retries and snoops in the gaps
  reconf_build_pool(core_lines);
  host.set_core_lines(core_lines);
  host.core_per_mille = 10;
  host.gap_snoop_percent = 10 + int'(trand(20));
  host.gap_snoop_inv_percent = 50 + int'(trand(50));
  host.same_cycle_snoop_percent = int'(trand(30));
  host.retry_percent = 2 + int'(trand(6));
  host.shared_percent = int'(trand(30));
  set_host_latency(2, 4 + int'(trand(6)), 1 + int'(trand(4)), int'(trand(100)));
  set_backpressure(80 + int'(trand(21)));
  u_dmem.min_latency = 2;
  u_dmem.max_latency = 10 + int'(trand(30));
  $display("reconf_random: %0d operations, %0d lines, latency %0d to %0d, gap %0d", operations,
           reconf_pool.size(), host.go_latency_min, host.go_latency_max, host.gap_max);

  // Traffic, snoops and the sequencer together
  reg_write(REG_CTRL, 32'h3);
  for (int port = 0; port < NUM_PORTS; port++) lines_before[port] = port_stat(port, "lines");
  reconf_stop = 1'b0;
  reconf_idle = 12;
  fork
    reconf_traffic(0, 6);
    reconf_traffic(1, 6);
    reconf_traffic(2, 6);
    reconf_traffic(3, 6);
    reconf_snoops(120);
    begin
      reconf_sequence(operations);
      reconf_stop = 1'b1;
    end
  join
  host.core_per_mille = 0;
  wait_quiet(100000);

  // Every line request counted once, as a hit or a miss
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_read(REG_HIT_P0 + 12'(4 * port), hits);
    reg_read(REG_MISS_P0 + 12'(4 * port), misses);
    expect_count($sformatf("port %0d hits and misses", port), int'(hits + misses), int'(port_stat(
                 port, "lines") - lines_before[port]));
  end
  check_model_counters();

  // Invalidate the whole space; nothing dirty is left
  reconf_range_all();
  wait_quiet(100000);
  ref_model.check_end(1'b1);
  ref_sync();

  // Home memory holds the scoreboard's and the model's value of every line
  mismatches = 0;
  held = 0;
  foreach (reconf_pool[index]) begin
    tb_laddr_t line;
    tb_line_t  home;
    line = line_of(reconf_pool[index]);
    home = home_read(line);
    if (home !== sb_value(
            line
        ) || (ref_model.lines.exists(
            line
        ) && ref_model.lines[line].home_known && ref_model.lines[line].home_data != home)) begin
      if (mismatches < 4) begin
        $display("line 0x%0h: home %0h, scoreboard %0h", line, home, sb_value(line));
      end
      mismatches++;
    end
    if (!is_device_bias(line) && host.device_owns(line)) held++;
  end
  expect_count("lines whose home value differs from the model", mismatches, 0);
  expect_count("host-bias lines still held in E or M after the invalidate", held, 0);

  // Every line misses once and reads its home value
  host.retry_percent = 0;
  host.gap_snoop_percent = 0;
  request_mark = host.request_log.size();
  dm_mark = u_dmem.log_q.size();
  set_backpressure(100);
  foreach (reconf_pool[index]) void'(read_req(index % 4, 0, reconf_pool[index]));
  wait_quiet();
  for (int index = request_mark; index < host.request_log.size(); index++) begin
    tb_laddr_t line;
    line = host.request_log[index].line;
    fetches[line] = fetches.exists(line) ? fetches[line] + 1 : 1;
  end
  for (int index = dm_mark; index < u_dmem.log_q.size(); index++) begin
    tb_laddr_t line;
    line = u_dmem.log_q[index].line;
    if (!u_dmem.log_q[index].write) fetches[line] = fetches.exists(line) ? fetches[line] + 1 : 1;
  end
  mismatches = 0;
  foreach (reconf_pool[index]) begin
    tb_laddr_t line;
    line = line_of(reconf_pool[index]);
    if (!fetches.exists(line) || fetches[line] != 1) begin
      if (mismatches < 4) begin
        $display("line 0x%0h fetched %0d times after the invalidate", line, fetches.exists(line
                 ) ? fetches[line] : 0);
      end
      mismatches++;
    end
  end
  expect_count("lines not fetched exactly once after the whole-space invalidate", mismatches, 0);
  check_model_counters();
  $display("reconf_random: %0d squashes, %0d GO-Retry, %0d poisoned, %0d snoops, %0d evicts",
           port_stat(0, "squashes") + port_stat(1, "squashes") + port_stat(2, "squashes"
           ) + port_stat(3, "squashes"), host.go_count[GO_RETRY], host.poison_count,
           host.snoop_count, host.evict_log.size());
endtask

// Whole-space invalidate with nothing else running
task automatic reconf_range_all();
  longint start_cycle;
  reg_write(REG_RANGE_BASE_LO, 32'h0);
  reg_write(REG_RANGE_BASE_HI, 32'h0);
  reg_write(REG_RANGE_CMD, {1'b1, 21'd0, 2'(OP_INVAL_CODE), 2'd0, 6'd52});
  commit();
  start_cycle = cycle;
  expect_started("whole-space invalidate");
  reconf_wait(-1, "final whole-space invalidate", start_cycle);
endtask

// A line filled by a miss during a host-to-device flip, read by a host core
// without a snoop, then written in full while the flip still runs
task automatic test_reconf_case_1();
  tb_addr_t line;
  tb_line_t data;
  int handle;
  int requests_before;
  int snoops_before;
  int requests_during;
  longint start_cycle;
  bit seen;
  start(400000);
  op_setup(RECONF_QUOTA);
  reg_write(REG_IRQ_EN, 32'h10);
  set_host_latency(2, 4, 1, 50);
  line = region_addr(2, 30001);

  // Flip region 2 to device; the walk reaches the line late
  reg_write(REG_FLIP_CMD, {1'b1, 22'd0, 1'b1, 8'd2});
  commit();
  start_cycle = cycle;
  host.to_device_region = 2;
  bias_shadow[2] = 1'b1;
  expect_started("flip");

  // A read miss fetches the line with RdOwn
  requests_before = host.request_log.size();
  read_line(0, line, data);
  expect_count("RdOwn for the read miss of the flipping region", requests_since(
               line_of(line), requests_before, int'(REQ_RD_OWN)), 1);

  // A host core read sends no SnpData, because the host snoops a line of a
  // flipping region only for a request it has not ordered
  snoops_before = count_snoop_responses(line);
  if (!host.core_read(line_of(line), 1'b0)) tb_error("host core read not taken");
  wait_snoop_answered(line, snoops_before, 200, seen);
  if (seen) tb_error("host core read of a line of a flipping region snooped the device");
  $display("%0d: host core read done, host copy %0b", cycle, host.host_has_copy(line_of(line)));

  // A full-line write must take ownership back before its B
  requests_before = host.request_log.size();
  handle = write_req(1, 2, line, value_pattern(9100));
  wait_txn(1, handle);
  requests_during = requests_since(line_of(line), requests_before);
  $display("%0d: full-line write done, %0d host requests for the line meanwhile", cycle,
           requests_during);
  if (host.host_has_copy(line_of(line)) && requests_during == 0) begin
    tb_error("full-line write to a line the host shares completed without an ownership request");
  end

  // The flip ends with no host copy left
  reconf_wait(2, "flip of region 2 to device", start_cycle);
  host.to_device_region = -1;
  device_bias[2] = 1'b1;
  if (host.host_has_copy(line_of(line))) begin
    tb_error("the host still holds a line of the region after the flip to device");
  end
  expect_line(2, line, value_pattern(9100), "line written during the flip");
  wait_quiet();
endtask

// Way reservation and bank slot tests, included in rdc_tb

localparam int RSV_TAGS = 2 ** HOST_TAG_W;
localparam int RSV_SETS = 256;
localparam int RSV_REGION = 6;

// A request within this many cycles of an attempt end in its set counts as
// a quick reuse: the MSHR frees about 7 cycles after its attempt ends
localparam int RSV_REUSE_WINDOW = 16;

// Host attempts of one bank as the pins show them
bit rsv_watch;
int rsv_bank;
longint rsv_set_end[RSV_SETS];
int rsv_set_end_tag[RSV_SETS];
int rsv_tag_set[RSV_TAGS];
bit rsv_tag_go[RSV_TAGS];
bit rsv_tag_data[RSV_TAGS];
bit rsv_tag_needs_data[RSV_TAGS];
longint rsv_requests;
longint rsv_reuse_near;
longint rsv_reuse_same_tag;
longint rsv_reuse_least;

function automatic void rsv_attempt_end(int tag);
  if (rsv_tag_set[tag] < 0) return;
  rsv_set_end[rsv_tag_set[tag]] = cycle;
  rsv_set_end_tag[rsv_tag_set[tag]] = tag;
  rsv_tag_set[tag] = -1;
endfunction

// Record attempt ends per set, and how soon the next request of the set follows
always @(posedge clk) begin
  if (rst_n && rsv_watch) begin
    if (rsp_go_valid && rsp_ready) begin
      rsv_tag_go[int'(rsp_go_tag)] = 1'b1;
      if (rsp_go_kind == GO_RETRY) rsv_tag_needs_data[int'(rsp_go_tag)] = 1'b0;
    end
    if (rsp_data_valid && rsp_ready) rsv_tag_data[int'(rsp_data_tag)] = 1'b1;
    for (int tag = 0; tag < RSV_TAGS; tag++) begin
      if (rsv_tag_set[tag] >= 0 && rsv_tag_go[tag] &&
          (rsv_tag_data[tag] || !rsv_tag_needs_data[tag])) begin
        rsv_attempt_end(tag);
      end
    end
    if (req_rd_valid && req_rd_ready && bank_of(req_rd_addr) == rsv_bank) begin
      int set;
      int tag;
      set = set_of(req_rd_addr);
      tag = int'(req_rd_tag);
      rsv_requests++;
      if (rsv_set_end[set] >= 0) begin
        longint gap;
        gap = cycle - rsv_set_end[set];
        if (gap < rsv_reuse_least) rsv_reuse_least = gap;
        if (gap <= longint'(RSV_REUSE_WINDOW)) begin
          rsv_reuse_near++;
          if (rsv_set_end_tag[set] == tag) rsv_reuse_same_tag++;
        end
      end
      rsv_tag_set[tag] = set;
      rsv_tag_go[tag] = 1'b0;
      rsv_tag_data[tag] = 1'b0;
      rsv_tag_needs_data[tag] = req_rd_opcode != REQ_RD_OWN_NO_DATA;
    end
  end
end

task automatic rsv_watch_start(int bank);
  rsv_bank = bank;
  for (int set = 0; set < RSV_SETS; set++) begin
    rsv_set_end[set] = -1;
    rsv_set_end_tag[set] = -1;
  end
  for (int tag = 0; tag < RSV_TAGS; tag++) rsv_tag_set[tag] = -1;
  rsv_requests = 0;
  rsv_reuse_near = 0;
  rsv_reuse_same_tag = 0;
  rsv_reuse_least = 64'h7fff_ffff_ffff_ffff;
  rsv_watch = 1'b1;
endtask

// Line of the device-bias region in a given set and bank
function automatic tb_addr_t rsv_device_addr(int tag, int set, int bank);
  return region_addr(RSV_REGION, (tag << 10) | (set << 2) | bank);
endfunction

// Give ports 0 to 3 partitions 0 to 3 and these way masks
task automatic rsv_set_masks(logic [15:0] masks[NUM_PORTS]);
  reg_write(REG_PORT_PART, 32'h0000_3210);
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_write(REG_WAY_MASK0 + 12'(4 * port), {16'd0, masks[port]});
  end
  commit();
  $display("%0d: way masks %04h %04h %04h %04h for ports 0 to 3", cycle, masks[0], masks[1],
           masks[2], masks[3]);
endtask

// Choose four masks of one to three ways inside a window of a few ways, so that
// the partitions overlap
function automatic void rsv_pick_masks(output logic [15:0] masks[NUM_PORTS]);
  int width;
  int first;
  width = 3 + int'(trand(4));
  first = int'(trand(17 - width));
  for (int port = 0; port < NUM_PORTS; port++) begin
    logic [15:0] mask;
    do begin
      mask = 16'(trand(1 << width)) << first;
    end while (mask == 16'd0 || $countones(mask) > 3);
    masks[port] = mask;
  end
endfunction

// Single-line traffic of one port: reads of any line, partial and full writes
// of the lines the port owns. Device-memory read errors may answer a
// device-bias line with SLVERR.
task automatic rsv_traffic(int port, int operations, tb_addr_t pool[$], int owner[$],
                           bit device[$], int write_percent, int max_outstanding);
  int own[$];
  foreach (owner[index]) if (owner[index] == port) own.push_back(index);
  for (int operation = 0; operation < operations; operation++) begin
    int index;
    int handle;
    while (port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (own.size() > 0 && tchance(write_percent)) begin
      tb_strb_t strobe;
      index = own[trand(own.size())];
      strobe = '1;
      if (tchance(60)) strobe = random_strobe();
      handle = write_req(port, int'(trand(8)), pool[index], value_pattern(trand(32'hffff_ffff)),
                         strobe);
    end else begin
      index = int'(trand(pool.size()));
      handle = read_req(port, int'(trand(8)), pool[index]);
    end
    if (device[index]) txn_expect(port, handle, EXPECT_ANY);
    if (tchance(40)) @(posedge clk);
  end
endtask

// Read every line of a pool back, spread over the ports
task automatic rsv_read_back(tb_addr_t pool[$]);
  set_backpressure(100);
  foreach (pool[index]) void'(read_req(index % NUM_PORTS, 0, pool[index]));
  wait_quiet();
endtask

// Misses that free and reallocate MSHRs in a few sets of one bank

task automatic test_rsv_reuse_set();
  tb_addr_t pool[$];
  int owner[$];
  bit device[$];
  logic [15:0] masks[NUM_PORTS];
  int bank;
  int sets[$];
  int operations;
  int outstanding;
  int host_tags;
  int device_tags;
  longint dirty_evicts;
  start(300000);
  setup_device_region(RSV_REGION);
  if (!$value$plusargs("OPS=%d", operations)) operations = 700;

  // Choose the bank, a few sets of it and the lines
  bank = int'((seed + trand(NUM_PORTS)) % NUM_PORTS);
  while (sets.size() < 2 + int'(trand(2))) begin
    int set;
    bit taken;
    set = int'(trand(RSV_SETS));
    taken = 1'b0;
    foreach (sets[index]) if (sets[index] == set) taken = 1'b1;
    if (!taken) sets.push_back(set);
  end
  host_tags = 12 + int'(trand(21));
  device_tags = 2 + int'(trand(3));
  foreach (sets[index]) begin
    for (int tag = 0; tag < host_tags + device_tags; tag++) begin
      int writer;
      if (tag < host_tags) pool.push_back(make_addr(40 + 7 * tag, sets[index], bank));
      else pool.push_back(rsv_device_addr(tag - host_tags, sets[index], bank));
      device.push_back(tag >= host_tags);
      writer = int'(trand(5));
      owner.push_back(writer < NUM_PORTS ? writer : -1);
    end
  end

  // Few ways per partition, short host latency and gaps, a little of everything else
  rsv_pick_masks(masks);
  rsv_set_masks(masks);
  outstanding = 8 + int'(trand(9));
  set_host_latency(1 + int'(trand(4)), 6 + int'(trand(10)), 2 + int'(trand(7)), int'(trand(101)));
  host.retry_percent = int'(trand(4));
  host.shared_percent = int'(trand(20));
  host.gap_snoop_percent = int'(trand(12));
  host.gap_snoop_inv_percent = 80;
  set_backpressure(70 + int'(trand(31)));
  u_dmem.min_latency = 1;
  u_dmem.max_latency = 8 + int'(trand(20));
  u_dmem.read_error_percent = 2;
  $display("rsv_reuse_set: bank %0d, %0d sets, %0d host and %0d device lines per set", bank,
           sets.size(), host_tags, device_tags);
  $display("rsv_reuse_set: %0d operations per port, %0d outstanding, GO after %0d to %0d, gap %0d",
           operations, outstanding, host.go_latency_min, host.go_latency_max, host.gap_max);

  // Run the four ports, changing the way masks twice on the way
  reg_write(REG_CTRL, 32'h3);
  rsv_watch_start(bank);
  fork
    rsv_traffic(0, operations, pool, owner, device, 35, outstanding);
    rsv_traffic(1, operations, pool, owner, device, 35, outstanding);
    rsv_traffic(2, operations, pool, owner, device, 35, outstanding);
    rsv_traffic(3, operations, pool, owner, device, 35, outstanding);
    repeat (2) begin
      repeat (300 + int'(trand(900))) @(posedge clk);
      rsv_pick_masks(masks);
      rsv_set_masks(masks);
    end
  join
  host.gap_snoop_percent = 0;
  wait_quiet(100000);
  rsv_watch = 1'b0;
  check_model_counters();

  // Report how closely the misses of a set followed each other
  dirty_evicts = 0;
  foreach (host.evict_log[index]) if (host.evict_log[index].opcode == EV_DIRTY) dirty_evicts++;
  $display("rsv_reuse_set: %0d host requests of bank %0d, %0d DirtyEvict, %0d device-memory writes",
           rsv_requests, bank, dirty_evicts, u_dmem.write_count);
  $display("rsv_reuse_set: %0d requests within %0d cycles of an attempt end in their set",
           rsv_reuse_near, RSV_REUSE_WINDOW);
  $display("rsv_reuse_set: %0d of them on the tag of that attempt, least gap %0d cycles",
           rsv_reuse_same_tag, rsv_reuse_least);
  $display("rsv_reuse_set: %0d squashes, %0d GO-Retry, %0d poisoned, %0d device read errors",
           race_squashes(), host.go_count[GO_RETRY], host.poison_count, u_dmem.read_error_count);
  if (rsv_reuse_near == 0) tb_error("no request followed an attempt end in its set closely");
  if (dirty_evicts == 0) tb_error("no dirty victim left the set");

  // Read every line back, then snoop every held line home
  u_dmem.read_error_percent = 0;
  rsv_read_back(pool);
  race_end_checks();
endtask

// Later misses in a set whose invalid ways are reserved by held fills and
// whose other ways are dirty

// The held fills get their GO this many cycles after their request
localparam int RSV_HELD_LATENCY = 2000;

// A later miss gets its GO 10 to RSV_LATER_LATENCY cycles after its request,
// and its data at most RSV_LATER_GAP cycles before or after the GO
localparam int RSV_LATER_LATENCY = 40;
localparam int RSV_LATER_GAP = 8;

// Bound on the wait of a later miss, from its AR or AW handshake to its last
// final R beat or its B. The miss takes a dirty victim at once and needs only
// its own attempt, which ends at most RSV_LATER_LATENCY + RSV_LATER_GAP cycles
// after its request. 64 cycles more cover the lookup, the request, the fill
// and the commit or B. A miss that replayed until a held fill installed would
// wait about RSV_HELD_LATENCY cycles.
localparam int RSV_LATER_BOUND = RSV_LATER_LATENCY + RSV_LATER_GAP + 64;

// One set: dirty lines in every way of the mask but the held ones, held
// misses into the rest, then later misses, which must each take a dirty way
task automatic rsv_dirty_round(int round, int bank, int set, logic [15:0] mask, int held,
                               bit data_early, bit held_writes, int later);
  tb_addr_t dirty[$];
  tb_addr_t held_lines[$];
  tb_addr_t later_lines[$];
  tb_addr_t moved[$];
  int held_handles[$];
  int held_ports[$];
  int later_handles[$];
  int later_ports[$];
  string later_kinds[$];
  int ways;
  int evicts;
  longint longest;
  bit seen;
  ways = $countones(mask);
  $display("%0d: rsv_dirty_wait round %0d, bank %0d set %0d, mask %04h", cycle, round, bank, set,
           mask);
  $display("rsv_dirty_wait: %0d dirty ways, %0d held misses, %0d later misses", ways - held, held,
           later);

  // Put every port in partition 1 with the round's mask
  reg_write(REG_WAY_MASK0 + 12'd4, {16'd0, mask});
  reg_write(REG_PORT_PART, 32'h0000_1111);
  commit();

  // Write whole lines into all ways of the mask but the held ones
  set_host_latency(2, 6, 2, 50);
  for (int index = 0; index < ways - held; index++) begin
    dirty.push_back(make_addr(300 + 40 * round + index, set, bank));
    write_line(index % NUM_PORTS, dirty[index], value_pattern(1000 * round + index));
  end
  wait_quiet();

  // Send the held misses and wait until the host has taken their requests
  if (data_early) begin
    set_host_latency(RSV_HELD_LATENCY, RSV_HELD_LATENCY, RSV_HELD_LATENCY - 10, 100,
                     RSV_HELD_LATENCY - 10);
  end else begin
    set_host_latency(RSV_HELD_LATENCY, RSV_HELD_LATENCY, 4, 50);
  end
  for (int index = 0; index < held; index++) begin
    int port;
    port = index % NUM_PORTS;
    held_lines.push_back(make_addr(500 + 40 * round + index, set, bank));
    held_ports.push_back(port);
    if (held_writes && index % 2 == 1) begin
      held_handles.push_back(write_req(port, 8 + index, held_lines[index],
                                       value_pattern(2000 * round + index), random_strobe()));
    end else begin
      held_handles.push_back(read_req(port, 8 + index, held_lines[index]));
    end
  end
  foreach (held_lines[index]) begin
    wait_requests(held_lines[index], 1, 500, seen);
    if (!seen) tb_error($sformatf("held miss of line 0x%0h never reached the host",
                                  line_of(held_lines[index])));
  end

  // Send the later misses in pairs, a few cycles apart
  set_host_latency(10, RSV_LATER_LATENCY, RSV_LATER_GAP, 50);
  for (int index = 0; index < later; index++) begin
    int port;
    int kind;
    port = (index + 1) % NUM_PORTS;
    kind = int'(trand(4));
    later_lines.push_back(make_addr(700 + 40 * round + index, set, bank));
    later_ports.push_back(port);
    case (kind)
      0: begin
        later_kinds.push_back("partial write");
        later_handles.push_back(write_req(port, 16 + index, later_lines[index],
                                          value_pattern(3000 * round + index), random_strobe()));
      end
      1: begin
        later_kinds.push_back("full write");
        later_handles.push_back(write_req(port, 16 + index, later_lines[index],
                                          value_pattern(3000 * round + index)));
      end
      default: begin
        later_kinds.push_back("read");
        later_handles.push_back(read_req(port, 16 + index, later_lines[index]));
      end
    endcase
    if (index % 2 == 1) repeat (2 + int'(trand(6))) @(posedge clk);
  end

  // Measure the wait of each later miss
  longest = 0;
  foreach (later_handles[index]) begin
    longint wait_cycles;
    longint accepted;
    longint requested;
    longint ended;
    wait_txn_bounded(later_ports[index], later_handles[index], RSV_HELD_LATENCY + 500,
                     "later miss", seen);
    if (!seen) continue;
    accepted = txn_ar_cycle(later_ports[index], later_handles[index]);
    wait_cycles = txn_done_cycle(later_ports[index], later_handles[index]) - accepted;
    requested = request_cycle_from(line_of(later_lines[index]), accepted);
    ended = host.go_cycle_of[line_of(later_lines[index])];
    if (host.data_cycle_of.exists(line_of(later_lines[index])) &&
        host.data_cycle_of[line_of(later_lines[index])] > ended) begin
      ended = host.data_cycle_of[line_of(later_lines[index])];
    end
    $display(
        "rsv_dirty_wait: round %0d %s of line 0x%0h on port %0d waited %0d cycles (bound %0d)",
        round, later_kinds[index], line_of(later_lines[index]), later_ports[index], wait_cycles,
        RSV_LATER_BOUND);
    $display("rsv_dirty_wait:   request after %0d cycles, attempt end %0d later, done %0d later",
             requested - accepted, ended - requested, accepted + wait_cycles - ended);
    if (wait_cycles > longest) longest = wait_cycles;
  end
  measure($sformatf("dr17_later_miss_wait_round%0d", round), real'(longest), "cycles",
          real'(RSV_LATER_BOUND), 1'b1, 1'b1);

  // The held fills must still be pending, or the round proved nothing
  foreach (held_handles[index]) begin
    if (txn_done(held_ports[index], held_handles[index])) begin
      tb_error($sformatf("held miss of line 0x%0h ended before the later misses",
                         line_of(held_lines[index])));
    end
  end

  // Each later miss moved out exactly one line, and no dirty line twice
  wait_quiet(RSV_HELD_LATENCY + 2000);
  foreach (dirty[index]) moved.push_back(dirty[index]);
  foreach (later_lines[index]) moved.push_back(later_lines[index]);
  evicts = 0;
  foreach (moved[index]) begin
    int count;
    count = count_evicts(moved[index]);
    if (count > 1) begin
      tb_error($sformatf("line 0x%0h evicted %0d times", line_of(moved[index]), count));
    end
    evicts += count;
  end
  foreach (held_lines[index]) begin
    expect_count($sformatf("evicts of held line 0x%0h", line_of(held_lines[index])),
                 count_evicts(held_lines[index]), 0);
  end
  expect_count($sformatf("round %0d evicts for the later misses", round), evicts, later);

  // Read every line of the round back
  foreach (dirty[index]) void'(read_req(index % NUM_PORTS, 0, dirty[index]));
  foreach (held_lines[index]) void'(read_req(index % NUM_PORTS, 1, held_lines[index]));
  foreach (later_lines[index]) void'(read_req(index % NUM_PORTS, 2, later_lines[index]));
  wait_quiet();
endtask

task automatic test_rsv_dirty_wait();
  start(60000);
  $display("rsv_dirty_wait: held fills after %0d cycles, later misses after 10 to %0d, bound %0d",
           RSV_HELD_LATENCY, RSV_LATER_LATENCY + RSV_LATER_GAP, RSV_LATER_BOUND);
  rsv_dirty_round(0, 1, 37, 16'hffff, 4, 1'b1, 1'b0, 8);
  rsv_dirty_round(1, 2, 90, 16'h0fc0, 2, 1'b0, 1'b1, 4);
  rsv_dirty_round(2, 3, 200, 16'hffff, 2, 1'b1, 1'b1, 8);
  rsv_dirty_round(3, 0, 5, 16'h00f0, 3, 1'b0, 1'b0, 1);
  race_end_checks();
endtask

// Fills, snoops, device-memory fills, walk ops and port requests meeting in one bank

localparam int SLOT_REGION = 7;
localparam int SLOT_ROUNDS = 16;
localparam int SLOT_OP_ROUNDS = 5;
localparam int SLOT_HOST_MISSES = 5;
localparam int SLOT_DEVICE_MISSES = 4;

// Lines of one round, all in one bank and two of its sets
typedef struct {
  tb_addr_t modified[3];
  tb_addr_t exclusive[3];
  tb_addr_t shared;
  tb_addr_t device_hit[2];
  tb_addr_t host_miss[SLOT_HOST_MISSES];
  tb_addr_t device_miss[SLOT_DEVICE_MISSES];
  tb_addr_t fresh[NUM_PORTS];
} slot_lines_t;

tb_addr_t slot_pool[$];

// Events of the watched bank at the pins over the last three cycles: a GO or
// host data, a snoop, a device-memory read beat and a port request
bit slot_watch;
int slot_bank;
bit [3:0] slot_events[3];
longint slot_meetings;
int slot_rounds_met;

always @(posedge clk) begin
  if (rst_n && slot_watch) begin
    bit [3:0] now;
    now = '0;
    if ((rsp_go_valid && int'(rsp_go_tag[6:5]) == slot_bank) ||
        (rsp_data_valid && int'(rsp_data_tag[6:5]) == slot_bank)) begin
      now[0] = 1'b1;
    end
    if (snp_valid && snp_ready && bank_of(snp_addr) == slot_bank) now[1] = 1'b1;
    if (dm_rvalid && dm_rready && int'(dm_rid[6:5]) == slot_bank) now[2] = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (axi_arvalid[port] && axi_arready[port] &&
          bank_of(line_of(axi_araddr[port])) == slot_bank) begin
        now[3] = 1'b1;
      end
      if (axi_awvalid[port] && axi_awready[port] &&
          bank_of(line_of(axi_awaddr[port])) == slot_bank) begin
        now[3] = 1'b1;
      end
    end
    slot_events[2] = slot_events[1];
    slot_events[1] = slot_events[0];
    slot_events[0] = now;
    if ((slot_events[0] | slot_events[1] | slot_events[2]) == 4'hf) slot_meetings++;
  end
end

function automatic tb_addr_t slot_device_addr(int tag, int set, int bank);
  return region_addr(SLOT_REGION, ((tag % 32) << 10) | (set << 2) | bank);
endfunction

function automatic void slot_choose(int round, int bank, output slot_lines_t lines);
  int sets[2];
  int base;
  base = 2000 + 40 * round;
  sets[0] = int'(trand(RSV_SETS));
  sets[1] = (sets[0] + 1 + int'(trand(RSV_SETS - 1))) % RSV_SETS;
  for (int index = 0; index < 3; index++) begin
    lines.modified[index] = make_addr(base + index, sets[index%2], bank);
    lines.exclusive[index] = make_addr(base + 4 + index, sets[(index+1)%2], bank);
  end
  lines.shared = make_addr(base + 8, sets[0], bank);
  for (int index = 0; index < 2; index++) begin
    lines.device_hit[index] = slot_device_addr(6 * round + index, sets[index], bank);
  end
  for (int index = 0; index < SLOT_HOST_MISSES; index++) begin
    lines.host_miss[index] = make_addr(base + 10 + index, sets[index%2], bank);
  end
  for (int index = 0; index < SLOT_DEVICE_MISSES; index++) begin
    lines.device_miss[index] = slot_device_addr(6 * round + 2 + index, sets[index%2], bank);
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    lines.fresh[port] = make_addr(base + 20 + port, sets[port%2], bank);
  end
endfunction

// Port requests of the race: hits, reads of snooped and filling lines, a new
// miss and a write to a line the port owns
task automatic slot_port_burst(int port, slot_lines_t lines);
  tb_addr_t reads[$];
  reads.push_back(lines.exclusive[port%3]);
  reads.push_back(lines.device_hit[port%2]);
  reads.push_back(lines.modified[(port+1)%3]);
  reads.push_back(lines.host_miss[port]);
  reads.push_back(lines.device_miss[port]);
  reads.push_back(lines.fresh[port]);
  reads.push_back(lines.shared);
  for (int index = reads.size() - 1; index > 0; index--) begin
    int other;
    tb_addr_t swap;
    other = int'(trand(index + 1));
    swap = reads[index];
    reads[index] = reads[other];
    reads[other] = swap;
  end
  foreach (reads[index]) begin
    void'(read_req(port, int'(trand(4)), reads[index]));
    if (index == 2) begin
      if (port < 3) begin
        void'(write_req(port, 4, lines.modified[port], value_pattern(trand(32'hffff_ffff)),
                        random_strobe()));
      end else begin
        void'(write_req(port, 4, lines.device_hit[1], value_pattern(trand(32'hffff_ffff)),
                        random_strobe()));
      end
    end
    if (tchance(30)) @(posedge clk);
  end
endtask

task automatic slot_round(int round);
  slot_lines_t lines;
  int bank;
  int spacing;
  int handle;
  longint race;
  longint op_cycles;
  bit seen;
  bit range_op;
  bit flip_op;
  bank = round % NUM_PORTS;
  slot_choose(round, bank, lines);
  range_op = round >= SLOT_ROUNDS - SLOT_OP_ROUNDS && round < SLOT_ROUNDS - 1;
  flip_op = round == SLOT_ROUNDS - 1;

  // Bring the lines to hit and snoop into the bank, without back-pressure
  set_backpressure(100);
  set_host_latency(2, 6, 2, 50);
  u_dmem.min_latency = 2;
  u_dmem.max_latency = 10;
  for (int index = 0; index < 3; index++) begin
    write_line(index, lines.modified[index], value_pattern(trand(32'hffff_ffff)));
    expect_line(index, lines.exclusive[index], sb_value(line_of(lines.exclusive[index])),
                "line read into E");
  end
  host.core_shared[line_of(lines.shared)] = 1'b1;
  expect_line(3, lines.shared, sb_value(line_of(lines.shared)), "line read into S");
  host.core_shared[line_of(lines.shared)] = 1'b0;
  write_line(3, lines.device_hit[1], value_pattern(trand(32'hffff_ffff)), random_strobe());
  expect_line(2, lines.device_hit[0], sb_value(line_of(lines.device_hit[0])),
              "device-bias line read");
  wait_quiet();
  foreach (lines.modified[index]) slot_pool.push_back(lines.modified[index]);
  foreach (lines.exclusive[index]) slot_pool.push_back(lines.exclusive[index]);
  slot_pool.push_back(lines.shared);
  foreach (lines.device_hit[index]) slot_pool.push_back(lines.device_hit[index]);
  foreach (lines.host_miss[index]) slot_pool.push_back(lines.host_miss[index]);
  foreach (lines.device_miss[index]) slot_pool.push_back(lines.device_miss[index]);
  foreach (lines.fresh[index]) slot_pool.push_back(lines.fresh[index]);

  // Misses whose fills wait: host data at once and GO held, device-memory data held
  set_backpressure(50 + int'(trand(30)));
  u_dmem.response_ready_percent = 0;
  race_hold_go();
  for (int index = 0; index < SLOT_HOST_MISSES; index++) begin
    case (index)
      3: void'(write_req(3, 5, lines.host_miss[index], value_pattern(trand(32'hffff_ffff)),
                         random_strobe()));
      4: void'(write_req(0, 5, lines.host_miss[index], value_pattern(trand(32'hffff_ffff))));
      default: void'(read_req(index, 5, lines.host_miss[index]));
    endcase
  end
  for (int index = 0; index < SLOT_DEVICE_MISSES; index++) begin
    if (index == 3) begin
      void'(write_req(1, 6, lines.device_miss[index], value_pattern(trand(32'hffff_ffff)),
                      random_strobe()));
    end else begin
      void'(read_req(index + 1, 6, lines.device_miss[index]));
    end
  end
  for (int index = 0; index < SLOT_HOST_MISSES; index++) begin
    wait_requests(lines.host_miss[index], 1, 1000, seen);
    if (!seen) tb_error("held host miss never reached the host");
  end
  for (int waited = 0; waited < 1000 && u_dmem.reads_q.size() < SLOT_DEVICE_MISSES; waited++) begin
    @(posedge clk);
  end
  for (int waited = 0; waited < 100; waited++) begin
    seen = 1'b1;
    for (int index = 0; index < 4; index++) begin
      seen &= host.data_went(line_of(lines.host_miss[index]));
    end
    if (seen) break;
    @(posedge clk);
  end
  set_host_latency(2, 8, 3, 50);

  // Start a range flush or, in the last round, a flip of the device-bias
  // region to host, so that walk ops and demand flushes take slots too
  if (range_op) begin
    if (round % 2 == 0) range_start(region_addr(SLOT_REGION, 0), 21, OP_FLUSH_CODE);
    else range_start(52'h0, 28, OP_FLUSH_CODE);
  end
  if (flip_op) flip_start(SLOT_REGION, 1'b0);

  // Release the fills on consecutive cycles, with snoops and port requests among them
  slot_bank = bank;
  slot_events = '{default: '0};
  slot_meetings = 0;
  slot_watch = 1'b1;
  race = cycle + 4 + longint'(trand(4));
  spacing = int'(trand(2));
  $display("%0d: bank_slot_race round %0d in bank %0d, fills from cycle %0d%s", cycle, round, bank,
           race, pick(range_op, " under a range flush", pick(flip_op, " under a flip", "")));
  for (int index = 0; index < SLOT_HOST_MISSES; index++) begin
    void'(host.release_go(line_of(lines.host_miss[index]), int'(race - cycle) + index * spacing));
  end
  for (int index = 0; index < 3; index++) begin
    host.snoop_due(2'(trand(3)), line_of(lines.modified[index]), race + longint'(trand(6)), 1'b0);
  end
  host.snoop_due(2'(trand(3)), line_of(lines.exclusive[0]), race + longint'(trand(6)), 1'b0);
  host.snoop_due(2'(trand(3)), line_of(lines.exclusive[1]), race + longint'(trand(6)), 1'b0);
  host.snoop_due(2'(trand(3)), line_of(lines.shared), race + longint'(trand(6)), 1'b0);
  host.snoop_due(2'(trand(3)), line_of(lines.host_miss[int'(trand(2))]), race + longint'(trand(3)),
                 1'b1);
  host.snoop_due(2'(trand(3)), line_of(lines.host_miss[3]), race + longint'(trand(3)), 1'b1);
  fork
    begin
      while (cycle < race + longint'(trand(4))) @(posedge clk);
      u_dmem.response_ready_percent = 60 + int'(trand(41));
    end
    begin
      while (cycle < race - 3 + longint'(trand(4))) @(posedge clk);
      fork
        slot_port_burst(0, lines);
        slot_port_burst(1, lines);
        slot_port_burst(2, lines);
        slot_port_burst(3, lines);
      join
    end
    if (range_op || flip_op) op_wait(op_cycles, 20000, 1'b1);
  join
  wait_quiet();
  slot_watch = 1'b0;
  $display("bank_slot_race: round %0d, %0d cycles ending three with a fill, a snoop, a %s",
           round, slot_meetings, "device-memory beat and a port request in the bank");
  slot_rounds_met += slot_meetings > 0;
endtask

task automatic test_bank_slot_race();
  start(200000);
  slot_rounds_met = 0;
  op_setup(2);
  set_region_bias(SLOT_REGION, 1'b1);
  slot_pool.delete();
  reg_write(REG_CTRL, 32'h3);
  for (int round = 0; round < SLOT_ROUNDS; round++) slot_round(round);
  check_model_counters();
  $display("bank_slot_race: %0d snoops answered, %0d squashes, %0d poisoned, %0d evicts",
           host.snoop_log.size(), race_squashes(), host.poison_count, host.evict_log.size());
  if (slot_rounds_met < SLOT_ROUNDS / 2) begin
    tb_error($sformatf("only %0d of %0d rounds met all four kinds of event", slot_rounds_met,
                       SLOT_ROUNDS));
  end
  rsv_read_back(slot_pool);
  race_end_checks();
endtask

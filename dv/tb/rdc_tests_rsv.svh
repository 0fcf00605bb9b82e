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


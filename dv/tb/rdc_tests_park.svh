// Tests of requests parked for a free MSHR, included in rdc_tb

localparam int PARK_TAGS = 2 ** HOST_TAG_W;
localparam int PARK_FIRST_TAG = 50;
localparam int PARK_READS = 40;
localparam int PARK_MSHRS = 32;

// A hit is answered within this many cycles of its AR handshake when its bank
// is free, so a read has had its first lookup by then
localparam int PARK_LOOKUP_WINDOW = HIT_LATENCY_LIMIT;

// Bank 0 reads and their host attempts, as seen on the pins
bit park_watch;
tb_laddr_t park_accepted[$];
longint park_ar_cycle[tb_laddr_t];
int park_ar_port[tb_laddr_t];
longint park_rd_cycle[tb_laddr_t];
longint park_tag_before[tb_laddr_t];
longint park_tag_end[PARK_TAGS];
bit park_go_seen[PARK_TAGS];
bit park_data_seen[PARK_TAGS];

// End an attempt once its GO and data have both arrived
function automatic void park_response(int tag, bit go);
  if (go) park_go_seen[tag] = 1'b1;
  else park_data_seen[tag] = 1'b1;
  if (park_go_seen[tag] && park_data_seen[tag]) park_tag_end[tag] = cycle;
endfunction

// Record the handshakes of bank 0 reads and of every host tag
always @(posedge clk) begin
  if (rst_n && park_watch) begin
    if (rsp_go_valid && rsp_ready) park_response(int'(rsp_go_tag), 1'b1);
    if (rsp_data_valid && rsp_ready) park_response(int'(rsp_data_tag), 1'b0);
    if (req_rd_valid && req_rd_ready) begin
      park_go_seen[int'(req_rd_tag)]   = 1'b0;
      park_data_seen[int'(req_rd_tag)] = 1'b0;
      if (bank_of(req_rd_addr) == 0 && !park_rd_cycle.exists(req_rd_addr)) begin
        park_rd_cycle[req_rd_addr]   = cycle;
        park_tag_before[req_rd_addr] = park_tag_end[int'(req_rd_tag)];
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (axi_arvalid[port] && axi_arready[port]) begin
        tb_laddr_t line;
        line = line_of(axi_araddr[port]);
        if (bank_of(line) == 0 && !park_ar_cycle.exists(line)) begin
          park_accepted.push_back(line);
          park_ar_cycle[line] = cycle;
          park_ar_port[line]  = port;
        end
      end
    end
  end
end

task automatic park_watch_start();
  park_accepted.delete();
  park_ar_cycle.delete();
  park_ar_port.delete();
  park_rd_cycle.delete();
  park_tag_before.delete();
  for (int tag = 0; tag < PARK_TAGS; tag++) begin
    park_tag_end[tag]   = -1;
    park_go_seen[tag]   = 1'b0;
    park_data_seen[tag] = 1'b0;
  end
  park_watch = 1'b1;
endtask

// True for a read that found every MSHR of bank 0 busy. The previous attempt
// on the host tag that the read was finally sent with ended more than
// PARK_LOOKUP_WINDOW cycles after the read's AR handshake, so that tag's MSHR
// was still busy at the read's first lookup, and a read holds one MSHR only.
// In these tests the lines are distinct and uncached and the host sends no
// snoop or GO-Retry, so nothing else makes a read wait.
function automatic bit park_waited(tb_laddr_t line);
  if (!park_rd_cycle.exists(line) || park_tag_before[line] < 0) return 1'b0;
  return park_tag_before[line] > park_ar_cycle[line] + longint'(PARK_LOOKUP_WINDOW);
endfunction

// Check that every bank 0 read reached the host read lane
function automatic bit park_all_sent();
  foreach (park_accepted[index]) begin
    if (!park_rd_cycle.exists(park_accepted[index])) begin
      tb_error($sformatf("bank 0 read of line 0x%0h never reached the host", park_accepted[index]));
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Port 0 reads 40 uncached lines of bank 0, one per cycle, with IDs 0 and 1 in
// turn, to lines in different sets
task automatic park_port0_reads(output int handles[PARK_READS]);
  for (int index = 0; index < PARK_READS; index++) begin
    handles[index] = read_req(0, index % 2, make_addr(PARK_FIRST_TAG, index, 0));
  end
endtask

// Reads that find every MSHR busy are retried oldest first

task automatic test_park_oldest_first();
  int handles[PARK_READS];
  int order[$];
  string seen;
  string expected;
  start(20000);
  set_host_latency(300, 300, 0, 100);
  park_watch_start();

  // Present forty reads while the host answers after 300 cycles
  park_port0_reads(handles);
  foreach (handles[index]) wait_txn(0, handles[index]);
  wait_quiet();
  park_watch = 1'b0;
  expect_count("bank 0 reads accepted", park_accepted.size(), PARK_READS);
  if (park_accepted.size() != PARK_READS || !park_all_sent()) return;

  // Check that reads 33 to 40 waited and went in acceptance order
  for (int index = PARK_MSHRS; index < PARK_READS; index++) begin
    if (!park_waited(park_accepted[index])) begin
      tb_error($sformatf("read %0d did not wait for an MSHR", index + 1));
    end
    order.push_back(index);
  end
  order.sort() with (park_rd_cycle[park_accepted[item]]);
  seen = "";
  expected = "";
  foreach (order[position]) begin
    seen = {seen, $sformatf(" %0d", order[position] + 1)};
    expected = {expected, $sformatf(" %0d", PARK_MSHRS + position + 1)};
  end
  $display("park_oldest_first: waiting reads reached the host in the order%s", seen);
  if (seen != expected) begin
    tb_error($sformatf("waiting reads reached the host in the order%s, expected%s", seen, expected
             ));
  end
endtask

// Reads that find every MSHR busy are not overtaken by later misses

// Rule. A bank 0 read that waited (park_waited) reaches the host read lane,
// by its request handshake, before every bank 0 read whose AR handshake came
// in a later cycle. The tolerance is none. Reads accepted in one cycle on two
// ports have the same age and are not compared with each other.
task automatic test_park_under_traffic();
  int handles[PARK_READS];
  int serial;
  int waited;
  int overtaken;
  int worst_count;
  longint worst_wait;
  longint worst_margin;
  longint ar_cycles[$];
  longint rd_cycles[$];
  start(60000);
  set_host_latency(200, 200, 0, 100);
  park_watch_start();

  // Present forty reads of port 0, then offer misses from ports 1 to 3
  park_port0_reads(handles);
  while (park_accepted.size() < PARK_READS) @(posedge clk);
  $display("%0d: port 0 reads accepted, ports 1 to 3 start", cycle);
  serial = 0;
  for (int step = 0; step < 3000; step++) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      int queued;
      bit presenting;
      `RDC_FROM_PORT(port, queued, ar_q.size())
      `RDC_FROM_PORT(port, presenting, ar_presenting)
      if (queued == 0 && !presenting && tchance(30)) begin
        void'(read_req(
            port, serial % 16, make_addr(PARK_FIRST_TAG + 1 + serial / 256, serial % 256, 0)
        ));
        serial++;
      end
    end
    @(posedge clk);
  end
  $display("%0d: %0d reads offered by ports 1 to 3, waiting for the traffic to drain", cycle,
           serial);
  wait_quiet(100000);
  park_watch = 1'b0;
  if (!park_all_sent()) return;

  // Compare every waiting read with every later one
  foreach (park_accepted[index]) begin
    ar_cycles.push_back(park_ar_cycle[park_accepted[index]]);
    rd_cycles.push_back(park_rd_cycle[park_accepted[index]]);
  end
  waited = 0;
  overtaken = 0;
  worst_count = 0;
  worst_wait = 0;
  worst_margin = 0;
  foreach (park_accepted[older]) begin
    int count;
    longint margin;
    if (!park_waited(park_accepted[older])) continue;
    waited++;
    if (rd_cycles[older] - ar_cycles[older] > worst_wait) begin
      worst_wait = rd_cycles[older] - ar_cycles[older];
    end
    count  = 0;
    margin = 0;
    foreach (park_accepted[younger]) begin
      if (ar_cycles[younger] > ar_cycles[older] && rd_cycles[younger] < rd_cycles[older]) begin
        count++;
        if (ar_cycles[younger] - ar_cycles[older] > margin) begin
          margin = ar_cycles[younger] - ar_cycles[older];
        end
      end
    end
    if (count > 0) begin
      overtaken++;
      if (overtaken <= 5) begin
        $display("  waiting read of port %0d, line 0x%0h, accepted in cycle %0d, sent in %0d,",
                 park_ar_port[park_accepted[older]], park_accepted[older], ar_cycles[older],
                 rd_cycles[older]);
        $display("  overtaken by %0d reads accepted up to %0d cycles after it", count, margin);
      end
    end
    if (count > worst_count) worst_count = count;
    if (margin > worst_margin) worst_margin = margin;
  end
  $display("park_under_traffic: %0d bank 0 reads, %0d waited up to %0d cycles",
           park_accepted.size(), waited, worst_wait);
  $display("park_under_traffic: %0d overtaken, by up to %0d reads accepted up to %0d cycles later",
           overtaken, worst_count, worst_margin);
  if (waited < PARK_READS - PARK_MSHRS) begin
    tb_error($sformatf("only %0d reads waited for an MSHR", waited));
  end
  if (overtaken > 0) begin
    tb_error($sformatf(
             "%0d waiting reads were overtaken by up to %0d reads accepted after them",
             overtaken,
             worst_count
             ));
  end
endtask

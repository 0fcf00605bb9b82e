// Speculation tracker unit testbench

module rdc_spec_tb;
  import rdc_pkg::*;

  localparam int NM = NUM_BANKS * MSHRS;
  localparam int OPEN = 0;
  localparam int COMMITTED = 1;
  localparam int SQUASHED = 2;

  logic                                  clk;
  logic                                  rst_n;
  logic   [NUM_PORTS-1:0]                id_avail;
  logic   [NUM_PORTS-1:0][SPEC_ID_W-1:0] id;
  logic   [NUM_PORTS-1:0]                alloc_valid;
  logic   [NUM_PORTS-1:0][  GMSHR_W-1:0] alloc_mshr;
  epoch_t [NUM_PORTS-1:0]                alloc_epoch;
  logic   [NUM_PORTS-1:0]                rbeat_valid;
  logic   [NUM_PORTS-1:0][SPEC_ID_W-1:0] rbeat_id;
  logic   [NUM_BANKS-1:0]                commit_valid;
  logic   [NUM_BANKS-1:0][   MSHR_W-1:0] commit_idx;
  logic   [NUM_BANKS-1:0]                squash_valid;
  logic   [NUM_BANKS-1:0][   MSHR_W-1:0] squash_idx;
  epoch_t [NUM_BANKS-1:0][    MSHRS-1:0] epoch;
  logic   [NUM_PORTS-1:0]                spec_valid;
  logic   [NUM_PORTS-1:0]                spec_squash;
  logic   [NUM_PORTS-1:0][SPEC_ID_W-1:0] spec_id;
  logic   [NUM_PORTS-1:0]                squash_evt;

  rdc_spec u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_id_avail    (id_avail),
      .o_id          (id),
      .i_alloc_valid (alloc_valid),
      .i_alloc_mshr  (alloc_mshr),
      .i_alloc_epoch (alloc_epoch),
      .i_rbeat_valid (rbeat_valid),
      .i_rbeat_id    (rbeat_id),
      .i_commit_valid(commit_valid),
      .i_commit_idx  (commit_idx),
      .i_squash_valid(squash_valid),
      .i_squash_idx  (squash_idx),
      .i_epoch       (epoch),
      .o_spec_valid  (spec_valid),
      .o_spec_squash (spec_squash),
      .o_spec_id     (spec_id),
      .o_squash_evt  (squash_evt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Truth kept by the stimulus: attempt numbers and how each attempt ended
  int                   attempt_num[NM];
  int                   outcome    [NM] [int];
  int                   end_cycle  [NM] [int];
  logic [ATTEMPT_W-1:0] ep_attempt [NM];
  logic                 ep_go      [NM];
  logic                 go_now     [NM];
  logic                 squash_now [NM];

  typedef struct {
    int mshr;
    int attempt;
    epoch_t epoch;
    int due;
  } dlv_s;

  typedef struct {
    int id;
    int due;
  } beat_s;

  dlv_s  dlv_q            [NUM_PORTS] [       $];
  beat_s beat_q           [NUM_PORTS] [       $];

  // Scoreboard state per port and ID
  bit    live             [NUM_PORTS] [SPEC_IDS];
  int    id_mshr          [NUM_PORTS] [SPEC_IDS];
  int    id_att           [NUM_PORTS] [SPEC_IDS];
  int    rec_cycle        [NUM_PORTS] [SPEC_IDS];
  int    beat_cyc         [NUM_PORTS] [SPEC_IDS];
  int    cyc;
  int    errors;
  int    events;
  int    squash_events;
  int    last_squash_cycle[NUM_PORTS];
  bit    auto_beat;
  int    beat_max;

  // Epoch register as a slice would drive it
  always_comb begin
    for (int m = 0; m < NM; m++) begin
      epoch[m/MSHRS][m%MSHRS].attempt = ep_attempt[m];
      epoch[m/MSHRS][m%MSHRS].go      = ep_go[m];
    end
  end

  function automatic void fail(input string msg);
    $display("FAIL: cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  // Outcomes and R beats reach the ID table one cycle late, the record of an
  // allocation compares the outcomes of its own cycle
  function automatic int ready_cycle(input int p, input int i);
    int res;
    int m;
    m = id_mshr[p][i];
    if (!end_cycle[m].exists(id_att[p][i]) || (beat_cyc[p][i] < 0)) begin
      return -1;
    end
    res = end_cycle[m][id_att[p][i]] + 1;
    if (rec_cycle[p][i] > res) res = rec_cycle[p][i];
    if (beat_cyc[p][i] + 1 > res) res = beat_cyc[p][i] + 1;
    return res + 1;
  endfunction

  // Scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (spec_valid[p]) begin
          int i;
          int m;
          int want;
          i = int'(spec_id[p]);
          events++;
          if (!live[p][i]) begin
            fail($sformatf("port %0d event for ID %0d that is not recorded", p, i));
          end else begin
            m = id_mshr[p][i];
            if (beat_cyc[p][i] < 0 || beat_cyc[p][i] >= cyc) begin
              fail($sformatf("port %0d ID %0d emitted before its R beat", p, i));
            end
            want = outcome[m].exists(id_att[p][i]) ? outcome[m][id_att[p][i]] : OPEN;
            if (want == OPEN) begin
              fail($sformatf("port %0d ID %0d emitted while its attempt is open", p, i));
            end else if ((want == SQUASHED) != spec_squash[p]) begin
              fail($sformatf(
                   "port %0d ID %0d emitted %s, expected %s (MSHR %0d attempt %0d recorded %0d ended %0d)",
                   p,
                   i,
                   spec_squash[p] ? "squash" : "commit",
                   (want == SQUASHED) ? "squash" : "commit",
                   m,
                   id_att[p][i],
                   rec_cycle[p][i],
                   end_cycle[m][id_att[p][i]]
                   ));
            end
            if (spec_squash[p]) begin
              squash_events++;
              last_squash_cycle[p] = cyc;
              if (!squash_evt[p]) fail("squash event not counted");
            end else begin
              // Squashes go first
              for (int k = 0; k < SPEC_IDS; k++) begin
                if (live[p][k] && (k != i) && outcome[id_mshr[p][k]].exists(
                        id_att[p][k]
                    ) && (outcome[id_mshr[p][k]][id_att[p][k]] == SQUASHED) && (ready_cycle(
                        p, k
                    ) >= 0) && (ready_cycle(
                        p, k
                    ) <= cyc - 1)) begin
                  fail($sformatf("port %0d commit of ID %0d ahead of squash-ready ID %0d", p, i, k
                       ));
                end
              end
            end
            live[p][i] = 1'b0;
          end
        end
        if (alloc_valid[p]) begin
          int i;
          i = int'(id[p]);
          if (!id_avail[p]) fail($sformatf("port %0d allocation without an offered ID", p));
          if (live[p][i]) fail($sformatf("port %0d ID %0d allocated twice", p, i));
          live[p][i]      = 1'b1;
          id_mshr[p][i]   = int'(alloc_mshr[p]);
          id_att[p][i]    = dlv_q[p][0].attempt;
          rec_cycle[p][i] = cyc;
          beat_cyc[p][i]  = -1;
        end
        if (rbeat_valid[p]) begin
          beat_cyc[p][int'(rbeat_id[p])] = cyc;
        end
      end
    end
  end

  // Stimulus actions for the coming clock edge
  function automatic void decide(input int p, input int m, input int delay);
    dlv_s d;
    d.mshr          = m;
    d.attempt       = attempt_num[m];
    d.epoch.attempt = ep_attempt[m];
    d.epoch.go      = ep_go[m];
    d.due           = cyc + delay;
    dlv_q[p].push_back(d);
  endfunction

  function automatic void squash(input int m);
    squash_valid[m/MSHRS] = 1'b1;
    squash_idx[m/MSHRS] = MSHR_W'(m % MSHRS);
    outcome[m][attempt_num[m]] = SQUASHED;
    end_cycle[m][attempt_num[m]] = cyc;
    attempt_num[m]++;
    squash_now[m] = 1'b1;
  endfunction

  function automatic void go(input int m);
    go_now[m] = 1'b1;
  endfunction

  function automatic void commit(input int m);
    commit_valid[m/MSHRS] = 1'b1;
    commit_idx[m/MSHRS] = MSHR_W'(m % MSHRS);
    outcome[m][attempt_num[m]] = COMMITTED;
    end_cycle[m][attempt_num[m]] = cyc;
  endfunction

  // Reuse of a freed MSHR starts a new attempt with GO clear
  function automatic void realloc(input int m);
    attempt_num[m]++;
    ep_attempt[m] = ep_attempt[m] + 1'b1;
    ep_go[m]      = 1'b0;
  endfunction

  // Drive allocations and R beats, take the clock edge, update the epoch registers
  task automatic step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      alloc_valid[p] = 1'b0;
      rbeat_valid[p] = 1'b0;
      if ((dlv_q[p].size() > 0) && (dlv_q[p][0].due <= cyc) && id_avail[p]) begin
        alloc_valid[p] = 1'b1;
        alloc_mshr[p]  = GMSHR_W'(dlv_q[p][0].mshr);
        alloc_epoch[p] = dlv_q[p][0].epoch;
      end
      for (int k = 0; k < beat_q[p].size(); k++) begin
        if (beat_q[p][k].due <= cyc) begin
          rbeat_valid[p] = 1'b1;
          rbeat_id[p]    = SPEC_ID_W'(beat_q[p][k].id);
          beat_q[p].delete(k);
          break;
        end
      end
    end
    @(posedge clk);
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (alloc_valid[p]) begin
        void'(dlv_q[p].pop_front());
      end
    end
    for (int m = 0; m < NM; m++) begin
      if (squash_now[m]) ep_attempt[m] = ep_attempt[m] + 1'b1;
      if (go_now[m]) ep_go[m] = 1'b1;
      squash_now[m] = 1'b0;
      go_now[m]     = 1'b0;
    end
    commit_valid = '0;
    squash_valid = '0;
  endtask

  // R beats follow allocations after a random delay
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (alloc_valid[p] && auto_beat) begin
          beat_s b;
          b.id  = int'(id[p]);
          b.due = cyc + 1 + $urandom_range(beat_max, 0);
          beat_q[p].push_back(b);
        end
      end
    end
  end

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  task automatic drain(input int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit busy;
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dlv_q[p].size() > 0 || beat_q[p].size() > 0) busy = 1'b1;
        for (int i = 0; i < SPEC_IDS; i++) begin
          if (live[p][i]) busy = 1'b1;
        end
      end
      if (!busy) break;
      step();
      n++;
    end
    if (n == limit) fail("IDs still outstanding after drain");
  endtask

  // Allocate all IDs of a port, then see the pool refill only after emission
  task automatic test_exhaustion();
    int m;
    $display("test: ID exhaustion");
    m = 3;
    auto_beat = 1'b0;
    for (int k = 0; k < SPEC_IDS + 2; k++) begin
      decide(0, m, 0);
    end
    steps(SPEC_IDS + 4);
    if (id_avail[0]) fail("port 0 still offers an ID with all 64 recorded");
    if (dlv_q[0].size() != 2)
      fail($sformatf("%0d deliveries waiting, expected 2", dlv_q[0].size()));
    go(m);
    commit(m);
    steps(4);
    if (spec_valid != '0) fail("commit emitted before any R beat");
    for (int i = 0; i < SPEC_IDS; i++) begin
      beat_s b;
      b.id  = i;
      b.due = cyc;
      beat_q[0].push_back(b);
    end
    auto_beat = 1'b1;
    drain(400);
    realloc(m);
  endtask

  // Sweep at every offset from the decision to after the record
  task automatic test_epoch_races();
    $display("test: epoch races between record and sweep");
    for (int j = 0; j <= 5; j++) begin
      int m;
      m = 40 + j;
      decide(1, m, 3);
      for (int c = 0; c <= 6; c++) begin
        if (c == j) squash(m);
        step();
      end
      drain(100);
    end
    for (int j = 0; j <= 5; j++) begin
      for (int x = 0; x <= 2; x++) begin
        int m;
        m = 64 + j * 3 + x;
        decide(2, m, 3);
        for (int c = 0; c <= 9; c++) begin
          if (c == j) go(m);
          if (c == j + x) commit(m);
          step();
        end
        drain(100);
      end
    end
  endtask

  // Four squashes and four commits ready together on one port
  task automatic test_squash_first();
    int ma;
    int mb;
    int sweep;
    $display("test: squash ahead of commit and squash latency");
    ma = 100;
    mb = 101;
    for (int k = 0; k < 4; k++) begin
      decide(3, ma, 0);
      decide(3, mb, 0);
    end
    steps(20);
    go(mb);
    commit(mb);
    squash(ma);
    sweep = cyc;
    last_squash_cycle[3] = -1;
    steps(12);
    if (last_squash_cycle[3] < 0 || last_squash_cycle[3] > sweep + 6) begin
      fail($sformatf("last squash at cycle %0d, sweep at %0d", last_squash_cycle[3], sweep));
    end
    drain(100);
  endtask

  // Count the events of one port until the pool is idle again
  int port_events[NUM_PORTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (spec_valid[p]) port_events[p]++;
      end
    end
  end

  // Outcomes decided long before the R beat wait for it, and leave once
  task automatic test_beat_after_outcome();
    int ms;
    int mc;
    int n0;
    int ids[$];
    $display("test: outcome before the R beat, one event per ID");
    ms = 110;
    mc = 111;
    realloc(ms);
    realloc(mc);
    auto_beat = 1'b0;
    for (int k = 0; k < 3; k++) begin
      decide(0, ms, 0);
      decide(0, mc, 0);
    end
    steps(12);
    for (int i = 0; i < SPEC_IDS; i++) begin
      if (live[0][i]) ids.push_back(i);
    end
    if (ids.size() != 6) fail($sformatf("%0d IDs recorded, expected 6", ids.size()));
    squash(ms);
    go(mc);
    commit(mc);
    n0 = port_events[0];
    steps(20);
    if (port_events[0] != n0) fail("event before the R beat");
    // Beats one per cycle, then the events: exactly one each
    foreach (ids[k]) begin
      beat_s b;
      b.id  = ids[k];
      b.due = cyc + k;
      beat_q[0].push_back(b);
    end
    drain(100);
    steps(20);
    if (port_events[0] != n0 + 6) begin
      fail($sformatf("%0d events for 6 IDs", port_events[0] - n0));
    end
    auto_beat = 1'b1;
  endtask

  // A delivery held for want of an ID takes the first ID that frees
  task automatic test_release_on_free();
    int ma;
    int mb;
    int ev_cycle;
    int rec_before;
    $display("test: held delivery takes the first freed ID");
    ma = 112;
    mb = 113;
    realloc(ma);
    realloc(mb);
    auto_beat = 1'b0;
    for (int k = 0; k < SPEC_IDS; k++) begin
      decide(1, ma, 0);
    end
    decide(1, mb, 0);
    steps(SPEC_IDS + 6);
    if (id_avail[1]) fail("port 1 offers an ID with all 64 in use");
    if (dlv_q[1].size() != 1) fail("held delivery was recorded without an ID");
    // Free one ID: beat of ID 5, then the attempt ends
    begin
      beat_s b;
      b.id  = 5;
      b.due = cyc;
      beat_q[1].push_back(b);
    end
    go(ma);
    commit(ma);
    ev_cycle = -1;
    for (int c = 0; c < 20 && dlv_q[1].size() > 0; c++) begin
      if (spec_valid[1] && ev_cycle < 0) ev_cycle = cyc;
      step();
    end
    if (dlv_q[1].size() != 0) begin
      fail("held delivery not recorded after an ID freed");
    end else if (ev_cycle < 0 || cyc - ev_cycle > 4) begin
      fail($sformatf(
           "held delivery recorded %0d cycles after the event at %0d", cyc - ev_cycle, ev_cycle));
    end
    if (!live[1][5]) fail("held delivery did not take the freed ID 5");
    for (int i = 0; i < SPEC_IDS; i++) begin
      if (live[1][i] && i != 5) begin
        beat_s b;
        b.id  = i;
        b.due = cyc;
        beat_q[1].push_back(b);
      end
    end
    auto_beat = 1'b1;
    beat_s_extra(1, 5);
    go(mb);
    commit(mb);
    step();
    drain(400);
  endtask

  // Beat for one ID of a port
  function automatic void beat_s_extra(input int p, input int i);
    beat_s b;
    b.id  = i;
    b.due = cyc;
    beat_q[p].push_back(b);
  endfunction

  // Reset in mid-traffic: nothing leaves afterwards and every ID is free again
  task automatic test_reset_mid_traffic();
    int m;
    $display("test: reset with IDs in use");
    m = 114;
    realloc(m);
    auto_beat = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 10; k++) decide(p, m, 0);
    end
    steps(14);
    go(m);
    commit(m);
    step();
    rst_n = 1'b0;
    steps(3);
    for (int p = 0; p < NUM_PORTS; p++) begin
      dlv_q[p].delete();
      beat_q[p].delete();
      for (int i = 0; i < SPEC_IDS; i++) live[p][i] = 1'b0;
    end
    rst_n = 1'b1;
    #1;
    if (spec_valid !== '0 || id_avail !== '0) fail("sideband or ID offer out of reset");
    for (int c = 0; c < 10; c++) begin
      if (spec_valid !== '0) fail("event after reset");
      step();
    end
    if (id_avail !== '1) fail("IDs not offered after reset");
    // Every port can take all 64 IDs again
    realloc(m);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < SPEC_IDS; k++) decide(p, m, 0);
    end
    steps(SPEC_IDS + 4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dlv_q[p].size() != 0) fail($sformatf("port %0d took fewer than 64 IDs after reset", p));
    end
    go(m);
    commit(m);
    auto_beat = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < SPEC_IDS; i++) beat_s_extra(p, i);
    end
    step();
    drain(600);
    realloc(m);
  endtask

  // Random traffic on a few MSHRs shared by all ports
  task automatic test_random(input int cycles);
    typedef enum {
      M_WAIT_DATA,
      M_HAS_DATA,
      M_GO_SEEN,
      M_DONE
    } mstate_e;
    int      pool  [8];
    mstate_e mstate[8];
    int      timer [8];
    $display("test: random traffic, %0d cycles", cycles);
    pool = '{5, 37, 69, 101, 6, 38, 127, 0};
    for (int k = 0; k < 8; k++) begin
      mstate[k] = M_WAIT_DATA;
      realloc(pool[k]);
    end
    beat_max = 12;
    repeat (cycles) begin
      for (int k = 0; k < 8; k++) begin
        int m;
        m = pool[k];
        // Deliveries are decided before this cycle's events
        if (mstate[k] == M_HAS_DATA || (mstate[k] == M_GO_SEEN && !ep_go[m])) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (!ep_go[m] && ($urandom_range(99, 0) < 6) && (dlv_q[p].size() < 8)) begin
              decide(p, m, $urandom_range(3, 0));
            end
          end
        end
        unique case (mstate[k])
          M_WAIT_DATA: begin
            if ($urandom_range(99, 0) < 20) mstate[k] = M_HAS_DATA;
          end
          M_HAS_DATA: begin
            int r;
            bit stale;
            stale = 1'b0;
            for (int p = 0; p < NUM_PORTS; p++) begin
              for (int q = 0; q < dlv_q[p].size(); q++) begin
                if (dlv_q[p][q].mshr == m && dlv_q[p][q].attempt < attempt_num[m]) stale = 1'b1;
              end
            end
            r = $urandom_range(99, 0);
            if (r < 3 && !stale && !squash_valid[m/MSHRS]) begin
              squash(m);
              mstate[k] = M_WAIT_DATA;
            end else if (r < 6) begin
              go(m);
              timer[k]  = $urandom_range(3, 0);
              mstate[k] = M_GO_SEEN;
              if (timer[k] == 0 && commit_valid[m/MSHRS]) begin
                timer[k] = 1;
              end else if (timer[k] == 0) begin
                commit(m);
                timer[k]  = 6;
                mstate[k] = M_DONE;
              end
            end
          end
          M_GO_SEEN: begin
            timer[k]--;
            if (timer[k] == 0 && commit_valid[m/MSHRS]) begin
              timer[k] = 1;
            end else if (timer[k] == 0) begin
              commit(m);
              timer[k]  = 6;
              mstate[k] = M_DONE;
            end
          end
          M_DONE: begin
            bit queued;
            queued = 1'b0;
            for (int p = 0; p < NUM_PORTS; p++) begin
              for (int q = 0; q < dlv_q[p].size(); q++) begin
                if (dlv_q[p][q].mshr == m) queued = 1'b1;
              end
            end
            if (timer[k] > 0) timer[k]--;
            if (timer[k] == 0 && !queued) begin
              realloc(m);
              mstate[k] = M_WAIT_DATA;
            end
          end
          default: begin
          end
        endcase
      end
      step();
    end
    // End every open attempt, one commit per bank and cycle
    for (int k = 0; k < 8; k++) begin
      if (mstate[k] == M_HAS_DATA || mstate[k] == M_WAIT_DATA || mstate[k] == M_GO_SEEN) begin
        if (mstate[k] != M_GO_SEEN) go(pool[k]);
        commit(pool[k]);
        step();
      end
    end
    drain(2000);
  endtask

  initial begin
    errors        = 0;
    events        = 0;
    squash_events = 0;
    auto_beat     = 1'b1;
    beat_max      = 4;
    rst_n         = 1'b0;
    port_events   = '{default: 0};
    alloc_valid   = '0;
    alloc_mshr    = '0;
    alloc_epoch   = '0;
    rbeat_valid   = '0;
    rbeat_id      = '0;
    commit_valid  = '0;
    commit_idx    = '0;
    squash_valid  = '0;
    squash_idx    = '0;
    for (int m = 0; m < NM; m++) begin
      attempt_num[m] = 0;
      ep_attempt[m]  = '0;
      ep_go[m]       = 1'b0;
      go_now[m]      = 1'b0;
      squash_now[m]  = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < SPEC_IDS; i++) begin
        live[p][i] = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    step();

    test_exhaustion();
    test_epoch_races();
    test_squash_first();
    test_beat_after_outcome();
    test_release_on_free();
    test_reset_mid_traffic();
    test_random(20000);

    $display("%0d events, %0d squashes", events, squash_events);
    if (errors == 0 && events > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 1_000_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

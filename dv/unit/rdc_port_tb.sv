// Port front end unit testbench

module rdc_port_tb;
  import rdc_pkg::*;

  localparam int ID_W = 4;
  localparam int IDS = 1 << ID_W;
  localparam int RES_DELAY = 4;
  localparam int MAX_PARKS = 3;
  localparam int IDLE_TIMEOUT = 40000;

  // Address map of the test: region in line bits [30:28], index in [6:0]
  localparam logic [2:0] REGION_SHARED = 3'd0;
  localparam logic [2:0] REGION_MISS = 3'd6;
  localparam logic [2:0] REGION_ILLEGAL = 3'd7;
  localparam int ERR_INDEX = 7'h5d;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } addr_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  // Expected R beat
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    int                     writes;
    logic                   err;
    logic                   last;
  } rexp_t;

  // Write beat not yet matched with its W data
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    int                     rec;
    logic                   drop;
  } wpend_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              valid;
  } wrec_t;

  // Request inside a fake bank
  typedef struct packed {
    int                     due;
    logic [PORT_W-1:0]      port;
    logic [SLOT_W-1:0]      slot;
    logic [LINE_ADDR_W-1:0] line;
    res_kind_e              kind;
    axi_resp_e              resp;
    wait_e                  wait_kind;
    logic [MSHR_W-1:0]      wait_key;
    logic                   spec;
    logic                   mshr;
  } bank_op_t;

  typedef struct packed {
    int                     due;
    logic [LINE_ADDR_W-1:0] line;
    logic                   apply;
  } wapply_t;

  typedef struct packed {
    int                due;
    logic [BANK_W-1:0] bank;
    wait_e             kind;
    logic [MSHR_W-1:0] key;
  } wake_ev_t;

  logic clk;
  logic rst_n;
  logic init_done;
  int cyc;
  int errors;

  // Test knobs
  int ar_rate;
  int w_rate;
  int rready_rate;
  int bready_rate;
  int bank_ready_rate;
  int park_rate;
  int miss_rate;
  int spec_rate;
  int spec_avail_rate;
  int wake_min;
  int wake_max;
  int miss_min;
  int miss_max;
  int spurious_wake_rate;
  int go_rate;
  int full_bank;
  int herd_bank;
  int mshr_bank;
  int mshr_total;
  int host_latency;

  // AXI
  logic [NUM_PORTS-1:0] arvalid;
  logic [NUM_PORTS-1:0] arready;
  logic [NUM_PORTS-1:0][ID_W-1:0] arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] araddr;
  logic [NUM_PORTS-1:0][7:0] arlen;
  logic [NUM_PORTS-1:0][2:0] arsize;
  logic [NUM_PORTS-1:0][1:0] arburst;
  logic [NUM_PORTS-1:0] rvalid;
  logic [NUM_PORTS-1:0] rready;
  logic [NUM_PORTS-1:0][ID_W-1:0] rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] rdata;
  logic [NUM_PORTS-1:0][1:0] rresp;
  logic [NUM_PORTS-1:0] rlast;
  logic [NUM_PORTS-1:0][RUSER_W-1:0] ruser;
  logic [NUM_PORTS-1:0] awvalid;
  logic [NUM_PORTS-1:0] awready;
  logic [NUM_PORTS-1:0][ID_W-1:0] awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] awaddr;
  logic [NUM_PORTS-1:0][7:0] awlen;
  logic [NUM_PORTS-1:0][2:0] awsize;
  logic [NUM_PORTS-1:0][1:0] awburst;
  logic [NUM_PORTS-1:0] wvalid;
  logic [NUM_PORTS-1:0] wready;
  logic [NUM_PORTS-1:0][DATA_W-1:0] wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0] wstrb;
  logic [NUM_PORTS-1:0] wlast;
  logic [NUM_PORTS-1:0] bvalid;
  logic [NUM_PORTS-1:0] bready;
  logic [NUM_PORTS-1:0][ID_W-1:0] bid;
  logic [NUM_PORTS-1:0][1:0] bresp;
  logic [NUM_PORTS-1:0] rbeat_valid;
  logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] rbeat_id;

  // Port to crossbar
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_req_valid;
  bank_req_t [NUM_PORTS-1:0][NUM_BANKS-1:0] port_req;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_grant;
  logic [NUM_PORTS-1:0] port_cancel;
  logic [NUM_PORTS-1:0] port_wdata_valid;
  wdata_t [NUM_PORTS-1:0] port_wdata;
  logic [NUM_PORTS-1:0] port_res_valid;
  port_res_t [NUM_PORTS-1:0] port_res;
  logic [NUM_PORTS-1:0][DATA_W-1:0] port_res_data;

  // Crossbar to fake banks
  logic [NUM_BANKS-1:0] bank_req_valid;
  bank_req_t [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_req_ready;
  logic [NUM_BANKS-1:0] bank_cancel;
  wdata_t [NUM_BANKS-1:0] bank_wdata;
  logic [NUM_BANKS-1:0] bank_res_valid;
  bank_res_t [NUM_BANKS-1:0] bank_res;
  logic [NUM_BANKS-1:0][DATA_W-1:0] bank_res_data;
  logic [NUM_BANKS-1:0] dlv_valid;
  dlv_t [NUM_BANKS-1:0] dlv;
  logic [NUM_BANKS-1:0][DATA_W-1:0] dlv_data;
  logic [NUM_BANKS-1:0] dlv_ready;
  logic [NUM_PORTS-1:0] spec_avail;
  logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] spec_id;
  logic [NUM_PORTS-1:0] spec_alloc_valid;
  logic [NUM_PORTS-1:0][GMSHR_W-1:0] spec_alloc_mshr;
  epoch_t [NUM_PORTS-1:0] spec_alloc_epoch;
  epoch_t [NUM_BANKS-1:0][MSHRS-1:0] epoch;
  wake_t [NUM_BANKS-1:0] wake;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] mshr_wait_any;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] mshr_oldest_valid;
  claim_age_t [NUM_PORTS-1:0][NUM_BANKS-1:0] mshr_oldest_age;

  // Master queues and scoreboards
  addr_req_t ar_q[NUM_PORTS][$];
  addr_req_t aw_q[NUM_PORTS][$];
  wbeat_t w_q[NUM_PORTS][$];
  rexp_t rexp_q[NUM_PORTS][IDS][$];
  logic bexp_q[NUM_PORTS][IDS][$];
  wpend_t wpend_q[NUM_PORTS][$];
  wrec_t wlog[logic [LINE_ADDR_W-1:0]][$];
  int r_beats;
  int b_resps;

  // Fake bank state
  logic [DATA_W-1:0] mem[logic [LINE_ADDR_W-1:0]];
  bank_op_t res_q[NUM_BANKS][$];
  bank_op_t dlv_q[NUM_BANKS][$];
  wapply_t wapply_q[NUM_BANKS][$];
  wake_ev_t wake_q[$];
  int line_owner[logic [PORT_W+LINE_ADDR_W-1:0]];
  logic [LINE_ADDR_W-1:0] slot_line[NUM_PORTS][SLOTS];
  int park_count[NUM_PORTS][SLOTS];
  logic [SPEC_IDS-1:0] spec_out[NUM_PORTS];
  logic [SPEC_ID_W-1:0] spec_next[NUM_PORTS];
  int bank_grants;
  int bank_cancels;
  int cancels_free;

  // Request of each fake bank in its C2, where a cancel undoes it, and what it replaced
  logic [NUM_BANKS-1:0] c2_valid;
  bank_req_t [NUM_BANKS-1:0] c2_req;
  logic [NUM_BANKS-1:0] c2_conflict;
  int c2_prev_owner[NUM_BANKS];
  int c2_prev_parks[NUM_BANKS];
  int dlv_wait[NUM_BANKS];
  int dlv_wait_max;

  // GO given to held deliveries: kind of the last epoch change and the cycle it was made
  typedef enum int {
    GO_NONE,
    GO_OWN,
    GO_POISON,
    GO_LATER
  } go_cmd_e;
  go_cmd_e go_cmd[NUM_BANKS];
  go_cmd_e go_done[NUM_BANKS];
  int go_cycle[NUM_BANKS];
  int go_released;
  logic [RUSER_W-1:0] last_ruser[NUM_PORTS][IDS];

  // MSHR model of one fake bank: a miss takes an MSHR until its delivery, and one
  // without a grant parks while any port flags a claimant, a grant is out, or the bank
  // parked one in the last MSHR_PARK_WINDOW cycles
  localparam int MSHR_PARK_WINDOW = 10;
  localparam int OVERTAKE_MARGIN = 10;

  // Grants of the fake banks: at most one every GRANT_GAP cycles, none for
  // REPARK_HOLD cycles after a granted request parked again, one for every free MSHR
  // of a full bank, and one for every reported claimant of any other bank
  localparam int GRANT_GAP = 3;
  localparam int REPARK_HOLD = RES_DELAY + 6;
  int granted_out[NUM_BANKS];
  int grant_free[NUM_BANKS];
  int grant_gap[NUM_BANKS];
  int grant_hold[NUM_BANKS];
  int grants_given;
  int mshr_used;
  int last_mshr_park;
  int accept_cycle[logic [PORT_W+LINE_ADDR_W-1:0]];
  int mshr_waiting[logic [PORT_W+LINE_ADDR_W-1:0]];
  logic [NUM_BANKS-1:0] dlv_mshr;
  logic [LINE_ADDR_W-1:0] port0_allocs[$];
  int overtakes;
  int claim_overtakes;
  int longest_wait;

  // Lines that port 0 sends to bank 0 while watched
  logic watch_bank0;
  logic [LINE_ADDR_W-1:0] bank0_sent[$];
  int bank0_sent_cycle[$];

  always @(posedge clk) begin
    if (watch_bank0 && port_grant[0][0]) begin
      bank0_sent.push_back(port_req[0][0].line);
      bank0_sent_cycle.push_back(cyc);
    end
  end

  // Latency probe
  int ar_cycle[NUM_PORTS];
  int last_latency[NUM_PORTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Devices under test
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    rdc_port #(
        .AXI_ID_W(ID_W),
        .PORT    (p)
    ) u_port (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_init_done  (init_done),
        .i_part       (PART_W'(p)),
        .i_axi_arvalid(arvalid[p]),
        .o_axi_arready(arready[p]),
        .i_axi_arid   (arid[p]),
        .i_axi_araddr (araddr[p]),
        .i_axi_arlen  (arlen[p]),
        .i_axi_arsize (arsize[p]),
        .i_axi_arburst(arburst[p]),
        .o_axi_rvalid (rvalid[p]),
        .i_axi_rready (rready[p]),
        .o_axi_rid    (rid[p]),
        .o_axi_rdata  (rdata[p]),
        .o_axi_rresp  (rresp[p]),
        .o_axi_rlast  (rlast[p]),
        .o_axi_ruser  (ruser[p]),
        .i_axi_awvalid(awvalid[p]),
        .o_axi_awready(awready[p]),
        .i_axi_awid   (awid[p]),
        .i_axi_awaddr (awaddr[p]),
        .i_axi_awlen  (awlen[p]),
        .i_axi_awsize (awsize[p]),
        .i_axi_awburst(awburst[p]),
        .i_axi_wvalid (wvalid[p]),
        .o_axi_wready (wready[p]),
        .i_axi_wdata  (wdata[p]),
        .i_axi_wstrb  (wstrb[p]),
        .i_axi_wlast  (wlast[p]),
        .o_axi_bvalid (bvalid[p]),
        .i_axi_bready (bready[p]),
        .o_axi_bid    (bid[p]),
        .o_axi_bresp  (bresp[p]),
        .o_req_valid  (port_req_valid[p]),
        .o_req        (port_req[p]),
        .i_req_grant  (port_grant[p]),
        .o_req_cancel (port_cancel[p]),
        .o_wdata_valid(port_wdata_valid[p]),
        .o_wdata      (port_wdata[p]),
        .i_res_valid  (port_res_valid[p]),
        .i_res        (port_res[p]),
        .i_res_data   (port_res_data[p]),
        .i_wake       (wake),
        .o_mshr_wait_any    (mshr_wait_any[p]),
        .o_mshr_oldest_valid(mshr_oldest_valid[p]),
        .o_mshr_oldest_age  (mshr_oldest_age[p]),
        .i_mshr_oldest_valid(mshr_oldest_valid),
        .i_mshr_oldest_age  (mshr_oldest_age),
        .o_rbeat_valid(rbeat_valid[p]),
        .o_rbeat_id   (rbeat_id[p])
    );
  end

  rdc_dispatch u_dispatch (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_port_req_valid  (port_req_valid),
      .i_port_req        (port_req),
      .o_port_grant      (port_grant),
      .i_port_cancel     (port_cancel),
      .i_port_wdata_valid(port_wdata_valid),
      .i_port_wdata      (port_wdata),
      .o_bank_req_valid  (bank_req_valid),
      .o_bank_req        (bank_req),
      .i_bank_req_ready  (bank_req_ready),
      .o_bank_cancel     (bank_cancel),
      .o_bank_wdata      (bank_wdata),
      .i_bank_res_valid  (bank_res_valid),
      .i_bank_res        (bank_res),
      .i_bank_res_data   (bank_res_data),
      .i_dlv_valid       (dlv_valid),
      .i_dlv             (dlv),
      .i_dlv_data        (dlv_data),
      .o_dlv_ready       (dlv_ready),
      .i_spec_avail      (spec_avail),
      .i_spec_id         (spec_id),
      .o_spec_alloc_valid(spec_alloc_valid),
      .o_spec_alloc_mshr (spec_alloc_mshr),
      .o_spec_alloc_epoch(spec_alloc_epoch),
      .i_epoch           (epoch),
      .o_port_res_valid  (port_res_valid),
      .o_port_res        (port_res),
      .o_port_res_data   (port_res_data)
  );

  // Reference helpers
  function automatic logic [DATA_W-1:0] init_line(input logic [LINE_ADDR_W-1:0] line);
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 64; w++) begin
      value[w*64+:64] = {18'(w), line} ^ 64'h5a5a_0f0f_3c3c_9696;
    end
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] old, input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] value;
    value = old;
    for (int i = 0; i < STRB_W; i++) begin
      if (strb[i]) begin
        value[i*8+:8] = data[i*8+:8];
      end
    end
    return value;
  endfunction

  function automatic logic err_line(input logic [LINE_ADDR_W-1:0] line);
    return line[6:0] == 7'(ERR_INDEX);
  endfunction

  function automatic logic burst_legal(input addr_req_t req);
    return req.size == 3'd6 && (req.burst == 2'd1 || (req.burst == 2'd2 && req.len inside {8'd1, 8'd3, 8'd7, 8'd15}));
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] beat_line(input addr_req_t req, input int beat);
    logic [ADDR_W-1:0] start;
    logic [ADDR_W-1:0] wrap_bytes;
    logic [ADDR_W-1:0] lower;
    logic [ADDR_W-1:0] addr;
    start = {req.addr[ADDR_W-1:6], 6'd0};
    if (req.burst == 2'd2) begin
      wrap_bytes = ADDR_W'(req.len + 1) * 64;
      lower = start - (start % wrap_bytes);
      addr = lower + ((start - lower + ADDR_W'(beat) * 64) % wrap_bytes);
    end else begin
      addr = start + ADDR_W'(beat) * 64;
    end
    return addr[ADDR_W-1:6];
  endfunction

  function automatic logic [DATA_W-1:0] rand_data();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] line_addr(input logic [2:0] region, input int index);
    logic [LINE_ADDR_W-1:0] line;
    line = '0;
    line[30:28] = region;
    line[6:0] = 7'(index);
    return {line, 6'd0};
  endfunction

  // Master: address channels
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= '0;
      awvalid <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arvalid[p] && arready[p]) begin
          record_read(p, ar_q[p][0]);
          void'(ar_q[p].pop_front());
          arvalid[p] <= 1'b0;
        end
        if ((!arvalid[p] || arready[p]) && ar_q[p].size() > 0 && $urandom_range(99) < ar_rate) begin
          arvalid[p] <= 1'b1;
          arid[p]    <= ar_q[p][0].id;
          araddr[p]  <= ar_q[p][0].addr;
          arlen[p]   <= ar_q[p][0].len;
          arsize[p]  <= ar_q[p][0].size;
          arburst[p] <= ar_q[p][0].burst;
        end
        if (awvalid[p] && awready[p]) begin
          record_write(p, aw_q[p][0]);
          void'(aw_q[p].pop_front());
          awvalid[p] <= 1'b0;
        end
        if ((!awvalid[p] || awready[p]) && aw_q[p].size() > 0 && $urandom_range(99) < ar_rate) begin
          awvalid[p] <= 1'b1;
          awid[p]    <= aw_q[p][0].id;
          awaddr[p]  <= aw_q[p][0].addr;
          awlen[p]   <= aw_q[p][0].len;
          awsize[p]  <= aw_q[p][0].size;
          awburst[p] <= aw_q[p][0].burst;
        end
      end
    end
  end

  task automatic record_read(input int p, input addr_req_t req);
    rexp_t exp;
    ar_cycle[p] = cyc;
    for (int i = 0; i <= int'(req.len); i++) begin
      exp.line = beat_line(req, i);
      exp.writes = wlog.exists(exp.line) ? wlog[exp.line].size() : 0;
      exp.err = !burst_legal(req) || err_line(exp.line);
      exp.last = i == int'(req.len);
      rexp_q[p][req.id].push_back(exp);
      accept_cycle[{PORT_W'(p), exp.line}] = cyc;
    end
  endtask

  task automatic record_write(input int p, input addr_req_t req);
    wpend_t pend;
    wrec_t  rec;
    logic   err;
    err = !burst_legal(req);
    rec = '0;
    for (int i = 0; i <= int'(req.len); i++) begin
      pend.line = beat_line(req, i);
      pend.drop = !burst_legal(req) || err_line(pend.line);
      err |= err_line(pend.line);
      pend.rec = 0;
      if (!pend.drop) begin
        pend.rec = wlog.exists(pend.line) ? wlog[pend.line].size() : 0;
        wlog[pend.line].push_back(rec);
      end
      wpend_q[p].push_back(pend);
    end
    bexp_q[p][req.id].push_back(err);
  endtask

  // Master: write data
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wvalid[p] && wready[p]) begin
          if (wpend_q[p].size() == 0) begin
            $error("port %0d: W beat accepted before its AW", p);
            errors++;
          end else begin
            if (!wpend_q[p][0].drop) begin
              wlog[wpend_q[p][0].line][wpend_q[p][0].rec] = {w_q[p][0].data, w_q[p][0].strb, 1'b1};
            end
            void'(wpend_q[p].pop_front());
          end
          void'(w_q[p].pop_front());
          wvalid[p] <= 1'b0;
        end
        if ((!wvalid[p] || wready[p]) && w_q[p].size() > 0 && $urandom_range(99) < w_rate) begin
          wvalid[p] <= 1'b1;
          wdata[p]  <= w_q[p][0].data;
          wstrb[p]  <= w_q[p][0].strb;
          wlast[p]  <= w_q[p][0].last;
        end
      end
    end
  end

  // Master: R and B checks
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= '0;
      bready <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rvalid[p] && rready[p]) begin
          check_r(p);
        end else if (rbeat_valid[p]) begin
          $error("port %0d: speculative beat reported without a transfer", p);
          errors++;
        end
        if (bvalid[p] && bready[p]) begin
          check_b(p);
        end
        rready[p] <= $urandom_range(99) < rready_rate;
        bready[p] <= $urandom_range(99) < bready_rate;
      end
    end
  end

  task automatic check_r(input int p);
    rexp_t exp;
    logic [DATA_W-1:0] value;
    if (last_latency[p] < 0) begin
      last_latency[p] = cyc - ar_cycle[p];
    end
    r_beats++;
    if (rexp_q[p][rid[p]].size() == 0) begin
      $error("port %0d: unexpected R beat for ID %0d", p, rid[p]);
      errors++;
      return;
    end
    exp = rexp_q[p][rid[p]].pop_front();
    last_ruser[p][rid[p]] = ruser[p];
    if (rlast[p] !== exp.last) begin
      $error("port %0d: RLAST %0b, expected %0b (ID %0d line %h)", p, rlast[p], exp.last, rid[p],
             exp.line);
      errors++;
    end
    if (rresp[p] !== (exp.err ? 2'd2 : 2'd0)) begin
      $error("port %0d: RRESP %0d, expected error %0b (ID %0d line %h)", p, rresp[p], exp.err,
             rid[p], exp.line);
      errors++;
    end
    if (!exp.err) begin
      value = init_line(exp.line);
      for (int k = 0; k < exp.writes; k++) begin
        if (!wlog[exp.line][k].valid) begin
          $error("port %0d: read of line %h returned before write %0d had data", p, exp.line, k);
          errors++;
        end
        value = merge(value, wlog[exp.line][k].data, wlog[exp.line][k].strb);
      end
      if (rdata[p] !== value) begin
        $error("port %0d: RDATA mismatch on line %h (ID %0d, %0d writes before)", p, exp.line,
               rid[p], exp.writes);
        errors++;
      end
    end
    if (ruser[p][RUSER_W-1]) begin
      if (!rbeat_valid[p] || rbeat_id[p] != ruser[p][SPEC_ID_W-1:0] || !spec_out[p][ruser[p][SPEC_ID_W-1:0]]) begin
        $error("port %0d: speculative beat ID %0d not reported or not allocated", p,
               ruser[p][SPEC_ID_W-1:0]);
        errors++;
      end
      spec_out[p][ruser[p][SPEC_ID_W-1:0]] = 1'b0;
    end else if (rbeat_valid[p] || ruser[p] != '0) begin
      $error("port %0d: non-speculative beat with RUSER %h", p, ruser[p]);
      errors++;
    end
  endtask

  task automatic check_b(input int p);
    logic err;
    b_resps++;
    if (bexp_q[p][bid[p]].size() == 0) begin
      $error("port %0d: unexpected B for ID %0d", p, bid[p]);
      errors++;
      return;
    end
    err = bexp_q[p][bid[p]].pop_front();
    if (bresp[p] !== (err ? 2'd2 : 2'd0)) begin
      $error("port %0d: BRESP %0d, expected error %0b (ID %0d)", p, bresp[p], err, bid[p]);
      errors++;
    end
  endtask

  // Fake banks: fixed-latency results, parks, misses delivered later, wakes. A request
  // that the port cancels in its C2 is taken back there.
  always @(posedge clk) begin
    if (!rst_n) begin
      c2_valid = '0;
      bank_req_ready <= '0;
      bank_res_valid <= '0;
      dlv_valid      <= '0;
      epoch          <= '0;
      wake           <= '0;
      dlv_mshr = '0;
      clear_grants();
      spec_avail     <= '0;
      spec_id        <= '0;
    end else begin
      observe_results();
      for (int b = 0; b < NUM_BANKS; b++) begin
        take_c2(b);
        c2_valid[b] = bank_req_valid[b];
        c2_req[b]   = bank_req[b];
        if (bank_req_valid[b]) begin
          accept_bank_req(b, bank_req[b]);
        end
        apply_write_data(b);
        drive_result(b);
        drive_delivery(b);
        bank_req_ready[b] <= $urandom_range(99) < bank_ready_rate;
      end
      drive_wakes();
      drive_spec_ids();
    end
  end

  // Take back a request cancelled in its C2, or report a same-line request that was not
  task automatic take_c2(input int b);
    logic [PORT_W+LINE_ADDR_W-1:0] key;
    int port;
    key  = {c2_req[b].port, c2_req[b].line};
    port = int'(c2_req[b].port);
    if (bank_cancel[b]) begin
      if (!c2_valid[b] || c2_req[b].write) begin
        $error("bank %0d: cancel without a read granted in the cycle before", b);
        errors++;
        return;
      end
      if (c2_req[b].mshr_grant) begin
        $error("bank %0d: request with a grant cancelled", b);
        errors++;
      end
      bank_cancels++;
      bank_grants--;
      cancels_free += int'(!c2_conflict[b]);
      for (int i = res_q[b].size() - 1; i >= 0; i--) begin
        if (res_q[b][i].port == c2_req[b].port && res_q[b][i].slot == c2_req[b].slot) begin
          res_q[b].delete(i);
        end
      end
      for (int i = dlv_q[b].size() - 1; i >= 0; i--) begin
        if (dlv_q[b][i].port == c2_req[b].port && dlv_q[b][i].slot == c2_req[b].slot) begin
          mshr_used -= int'(dlv_q[b][i].mshr);
          dlv_q[b].delete(i);
        end
      end
      park_count[port][c2_req[b].slot] = c2_prev_parks[b];
      if (line_owner.exists(key) && line_owner[key] == int'(c2_req[b].slot)) begin
        if (c2_prev_owner[b] < 0) begin
          line_owner.delete(key);
        end else begin
          line_owner[key] = c2_prev_owner[b];
        end
      end
    end else if (c2_valid[b] && c2_conflict[b]) begin
      $error("port %0d: line %h dispatched from slot %0d while slot %0d is unfinished", port,
             c2_req[b].line, c2_req[b].slot, c2_prev_owner[b]);
      errors++;
    end
  endtask

  task automatic accept_bank_req(input int b, input bank_req_t req);
    bank_op_t op;
    wapply_t wa;
    int key_port;
    logic [PORT_W+LINE_ADDR_W-1:0] key;
    logic may_park;
    wake_ev_t ev;
    bank_grants++;
    op = '0;
    op.port = req.port;
    op.slot = req.slot;
    op.line = req.line;
    key_port = int'(req.port);
    key = {req.port, req.line};
    may_park = park_count[key_port][req.slot] < MAX_PARKS;
    if (line_bank(req.line) != BANK_W'(b)) begin
      $error("bank %0d: request for line %h of another bank", b, req.line);
      errors++;
    end
    if (req.line[30:28] == REGION_ILLEGAL) begin
      $error("bank %0d: line %h of an unsupported burst reached the bank", b, req.line);
      errors++;
    end
    if (req.part != PART_W'(key_port)) begin
      $error("bank %0d: partition %0d from port %0d", b, req.part, key_port);
      errors++;
    end
    c2_conflict[b] = line_owner.exists(key) && line_owner[key] != int'(req.slot);
    c2_prev_owner[b] = line_owner.exists(key) ? line_owner[key] : -1;
    c2_prev_parks[b] = park_count[key_port][req.slot];
    line_owner[key] = int'(req.slot);
    slot_line[key_port][req.slot] = req.line;

    wa.due = cyc + 1;
    wa.line = req.line;
    wa.apply = 1'b0;
    op.kind = req.write ? RES_WRITE : RES_READ;
    op.resp = AXI_RESP_OKAY;
    if (err_line(req.line)) begin
      op.resp = AXI_RESP_SLVERR;
      op.due  = cyc + RES_DELAY;
      res_q[b].push_back(op);
    end else if (mshr_bank == b && !req.write && req.line[30:28] == REGION_MISS) begin
      take_mshr(b, req, op);
    end else if (full_bank == b) begin
      // Every MSHR of this bank is busy
      op.kind = RES_PARK;
      op.wait_kind = WAIT_MSHR_ANY;
      op.due = cyc + RES_DELAY;
      res_q[b].push_back(op);
    end else if (may_park && $urandom_range(99) < park_rate) begin
      park_count[key_port][req.slot]++;
      op.kind = RES_PARK;
      op.wait_kind = wait_e'($urandom_range(4));
      op.wait_key = MSHR_W'($urandom);
      op.due = cyc + RES_DELAY;
      res_q[b].push_back(op);
      if (op.wait_kind != WAIT_NOW) begin
        ev.due  = cyc + 1 + $urandom_range(wake_max, wake_min);
        ev.bank = BANK_W'(b);
        ev.kind = op.wait_kind;
        ev.key  = op.wait_key;
        wake_q.push_back(ev);
      end
    end else if (req.line[30:28] == REGION_MISS || $urandom_range(99) < miss_rate) begin
      wa.apply = req.write;
      op.spec  = !req.write && ($urandom_range(99) < spec_rate);
      op.due   = cyc + $urandom_range(miss_max, miss_min);
      dlv_q[b].push_back(op);
    end else begin
      wa.apply = req.write;
      op.due   = cyc + RES_DELAY;
      res_q[b].push_back(op);
    end
    if (req.write) begin
      wapply_q[b].push_back(wa);
    end

    // A decided request uses up its grant unless it is retried at once
    if (req.mshr_grant) begin
      if (granted_out[b] <= 0) begin
        $error("bank %0d: port %0d slot %0d carries a grant that was not given", b, req.port,
               req.slot);
        errors++;
      end
      if (!(op.kind == RES_PARK && op.wait_kind == WAIT_NOW)) begin
        granted_out[b]--;
      end
      if (op.kind == RES_PARK && op.wait_kind == WAIT_MSHR_ANY) begin
        grant_hold[b] = REPARK_HOLD;
      end
    end
  endtask

  // Give the read an MSHR or park it for want of one, and check that no request that
  // waits for an MSHR and was accepted well before it is overtaken
  task automatic take_mshr(input int b, input bank_req_t req, inout bank_op_t op);
    logic [PORT_W+LINE_ADDR_W-1:0] key;
    logic flagged;
    key = {req.port, req.line};
    flagged = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      flagged |= mshr_wait_any[p][b];
    end
    if (req.mshr_grant ? mshr_used < mshr_total
        : (mshr_used + granted_out[b] < mshr_total && !flagged
           && cyc - last_mshr_park > MSHR_PARK_WINDOW)) begin
      mshr_used++;
      op.mshr = 1'b1;
      op.due  = cyc + host_latency;
      dlv_q[b].push_back(op);
      // A claimant woken while an older one is on its way back from a retry that found
      // no MSHR may go first; it is counted, but only a new miss is an error
      foreach (mshr_waiting[other]) begin
        if (other != key && mshr_waiting[other] + OVERTAKE_MARGIN < accept_cycle[key]
            && req.mshr_grant) begin
          claim_overtakes++;
        end else if (other != key && mshr_waiting[other] + OVERTAKE_MARGIN < accept_cycle[key]) begin
          overtakes++;
          if (overtakes <= 5) begin
            $error("bank %0d: port %0d line %h accepted in cycle %0d took an MSHR before port %0d line %h accepted in cycle %0d",
                   b, req.port, req.line, accept_cycle[key], other[PORT_W+LINE_ADDR_W-1:LINE_ADDR_W],
                   other[LINE_ADDR_W-1:0], mshr_waiting[other]);
          end
          errors++;
        end
      end
      if (mshr_waiting.exists(key) && cyc - accept_cycle[key] > longest_wait) begin
        longest_wait = cyc - accept_cycle[key];
      end
      mshr_waiting.delete(key);
      if (req.port == '0) begin
        port0_allocs.push_back(req.line);
      end
    end else begin
      op.kind = RES_PARK;
      op.wait_kind = WAIT_MSHR_ANY;
      op.due = cyc + RES_DELAY;
      res_q[b].push_back(op);
      last_mshr_park = cyc;
      if (!mshr_waiting.exists(key)) begin
        mshr_waiting[key] = accept_cycle[key];
      end
    end
  endtask

  function automatic logic [DATA_W-1:0] mem_line(input logic [LINE_ADDR_W-1:0] line);
    return mem.exists(line) ? mem[line] : init_line(line);
  endfunction

  task automatic apply_write_data(input int b);
    wapply_t wa;
    if (wapply_q[b].size() > 0 && wapply_q[b][0].due == cyc) begin
      wa = wapply_q[b].pop_front();
      if (wa.apply) begin
        mem[wa.line] = merge(mem_line(wa.line), bank_wdata[b].data, bank_wdata[b].strb);
      end
    end
  endtask


  // Result visible in the cycle after this edge
  task automatic drive_result(input int b);
    bank_res_valid[b] <= 1'b0;
    if (res_q[b].size() > 0 && res_q[b][0].due == cyc + 1) begin
      bank_res_valid[b]     <= 1'b1;
      bank_res[b].port      <= res_q[b][0].port;
      bank_res[b].slot      <= res_q[b][0].slot;
      bank_res[b].kind      <= res_q[b][0].kind;
      bank_res[b].resp      <= res_q[b][0].resp;
      bank_res[b].wait_kind <= res_q[b][0].wait_kind;
      bank_res[b].wait_key  <= res_q[b][0].wait_key;
      bank_res_data[b]      <= mem_line(res_q[b][0].line);
      void'(res_q[b].pop_front());
    end
  endtask

  task automatic drive_delivery(input int b);
    int pick;
    logic [ATTEMPT_W-1:0] attempt;
    if (dlv_valid[b] && !dlv_ready[b]) begin
      dlv_wait[b]++;
      if (dlv_wait[b] > dlv_wait_max) begin
        dlv_wait_max = dlv_wait[b];
      end
      change_epoch(b);
    end
    if (dlv_valid[b] && dlv_ready[b]) begin
      check_released(b);
      if (dlv_mshr[b]) begin
        mshr_used--;
      end
      dlv_valid[b] <= 1'b0;
      dlv_wait[b] = 0;
      go_done[b]  = GO_NONE;
    end else if (!dlv_valid[b]) begin
      pick = -1;
      for (int i = 0; i < dlv_q[b].size(); i++) begin
        if (pick < 0 && dlv_q[b][i].due <= cyc) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        dlv_valid[b] <= 1'b1;
        dlv[b].port  <= dlv_q[b][pick].port;
        dlv[b].slot  <= dlv_q[b][pick].slot;
        dlv[b].kind  <= dlv_q[b][pick].kind;
        dlv[b].resp  <= dlv_q[b][pick].resp;
        dlv[b].spec  <= dlv_q[b][pick].spec;
        dlv[b].mshr  <= MSHR_W'(pick);
        dlv_mshr[b] = dlv_q[b][pick].mshr;
        attempt = ATTEMPT_W'($urandom);
        dlv[b].epoch <= '{attempt: attempt, go: 1'b0};
        epoch[b][MSHR_W'(pick)] <= '{attempt: attempt, go: 1'b0};
        dlv_data[b] <= mem_line(dlv_q[b][pick].line);
        dlv_q[b].delete(pick);
      end
    end
  endtask

  // Change the epoch of a held speculative delivery: GO of its own attempt, poison, or GO
  // of a later attempt after a poison. Only GO of its own attempt makes the data final.
  task automatic change_epoch(input int b);
    go_cmd_e cmd;
    cmd = go_cmd[b];
    go_cmd[b] = GO_NONE;
    if (cmd == GO_NONE && dlv[b].spec && go_done[b] == GO_NONE && $urandom_range(
            99
        ) < go_rate) begin
      cmd = go_cmd_e'($urandom_range(GO_LATER, GO_OWN));
    end
    if (cmd == GO_NONE || !dlv[b].spec || go_done[b] != GO_NONE) begin
      return;
    end
    case (cmd)
      GO_OWN:    epoch[b][dlv[b].mshr] <= '{attempt: dlv[b].epoch.attempt, go: 1'b1};
      GO_POISON: epoch[b][dlv[b].mshr] <= '{attempt: dlv[b].epoch.attempt + 1'b1, go: 1'b0};
      default:   epoch[b][dlv[b].mshr] <= '{attempt: dlv[b].epoch.attempt + 1'b1, go: 1'b1};
    endcase
    go_done[b]  = cmd;
    go_cycle[b] = cyc;
  endtask

  // A delivery whose own attempt had GO while it was held must not take a speculation
  // ID; in the first cycle of the new epoch it still may. A stale one stays speculative.
  task automatic check_released(input int b);
    int p;
    p = int'(dlv[b].port);
    if (!dlv[b].spec || go_done[b] == GO_NONE) begin
      return;
    end
    if (port_res[p].slot != dlv[b].slot || !port_res_valid[p]) begin
      $error("bank %0d: delivery taken but port %0d shows no result for slot %0d", b, p,
             dlv[b].slot);
      errors++;
    end
    if (go_done[b] == GO_OWN && cyc > go_cycle[b] + 1) begin
      go_released++;
      if (spec_alloc_valid[p] || port_res[p].ruser != '0) begin
        $error("bank %0d: delivery to port %0d slot %0d sent speculatively %0d cycles after GO", b,
               p, dlv[b].slot, cyc - go_cycle[b]);
        errors++;
      end
    end
    if (go_done[b] != GO_OWN && (!spec_alloc_valid[p] || !port_res[p].ruser[RUSER_W-1])) begin
      $error("bank %0d: delivery of a discarded attempt to port %0d slot %0d sent as final", b, p,
             dlv[b].slot);
      errors++;
    end
  endtask

  // Final results seen by each port release the same-line check
  task automatic observe_results();
    logic [PORT_W+LINE_ADDR_W-1:0] key;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_res_valid[p] && port_res[p].kind != RES_PARK) begin
        key = {PORT_W'(p), slot_line[p][port_res[p].slot]};
        line_owner.delete(key);
        park_count[p][port_res[p].slot] = 0;
      end
      if (spec_alloc_valid[p]) begin
        if (spec_out[p][spec_id[p]]) begin
          $error("port %0d: speculation ID %0d allocated twice", p, spec_id[p]);
          errors++;
        end
        spec_out[p][spec_id[p]] = 1'b1;
        spec_next[p] = spec_next[p] + 1'b1;
      end
    end
  endtask

  // Grant a free MSHR when a claimant is reported
  task automatic drive_grant(input int b, output logic grant);
    logic claimant;
    int spare;
    claimant = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      claimant |= mshr_oldest_valid[p][b];
    end
    if (mshr_bank == b) begin
      spare = mshr_total - mshr_used - granted_out[b];
    end else if (full_bank == b || herd_bank == b) begin
      spare = grant_free[b];
    end else begin
      spare = 1;
    end
    grant_gap[b]  = grant_gap[b] > 0 ? grant_gap[b] - 1 : 0;
    grant_hold[b] = grant_hold[b] > 0 ? grant_hold[b] - 1 : 0;
    grant = claimant && spare > 0 && grant_gap[b] == 0 && grant_hold[b] == 0;
    if (grant) begin
      granted_out[b]++;
      grants_given++;
      grant_gap[b] = GRANT_GAP;
      if (mshr_bank != b && (full_bank == b || herd_bank == b)) begin
        grant_free[b]--;
      end
    end
  endtask

  task automatic drive_wakes();
    wake_t [NUM_BANKS-1:0] next;
    logic grant;
    next = '0;
    for (int i = wake_q.size() - 1; i >= 0; i--) begin
      if (wake_q[i].due == cyc + 1) begin
        case (wake_q[i].kind)
          WAIT_MSHR_ANY: grant_free[wake_q[i].bank]++;
          WAIT_MSHR:     next[wake_q[i].bank].mshr[wake_q[i].key] = 1'b1;
          WAIT_WBB_ANY:  next[wake_q[i].bank].wbb_any = 1'b1;
          WAIT_WBB:      next[wake_q[i].bank].wbb[wake_q[i].key[WBB_W-1:0]] = 1'b1;
          default:       ;
        endcase
        wake_q.delete(i);
      end
    end
    if (herd_bank >= 0 && cyc % 4 == 0 && grant_free[herd_bank] < MSHRS) begin
      grant_free[herd_bank]++;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      drive_grant(b, grant);
      next[b].mshr_grant = grant;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ($urandom_range(999) < spurious_wake_rate) begin
        next[b].mshr[$urandom_range(MSHRS-1)] = 1'b1;
      end
    end
    wake <= next;
  endtask

  task automatic drive_spec_ids();
    for (int p = 0; p < NUM_PORTS; p++) begin
      spec_id[p]    <= spec_next[p];
      spec_avail[p] <= !spec_out[p][spec_next[p]] && ($urandom_range(99) < spec_avail_rate);
    end
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // Stimulus tasks
  task automatic send_read(input int p, input int id, input logic [ADDR_W-1:0] addr, input int len,
                           input int size = 6, input int burst = 1);
    ar_q[p].push_back({ID_W'(id), addr, 8'(len), 3'(size), 2'(burst)});
  endtask

  task automatic send_write(input int p, input int id, input logic [ADDR_W-1:0] addr, input int len,
                            input int size = 6, input int burst = 1, input bit partial = 0);
    wbeat_t beat;
    aw_q[p].push_back({ID_W'(id), addr, 8'(len), 3'(size), 2'(burst)});
    for (int i = 0; i <= len; i++) begin
      beat.data = rand_data();
      beat.strb = partial ? {$urandom, $urandom} : '1;
      beat.last = i == len;
      w_q[p].push_back(beat);
    end
  endtask

  function automatic bit idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ar_q[p].size() != 0 || aw_q[p].size() != 0 || w_q[p].size() != 0 || arvalid[p] || awvalid[p]) begin
        return 0;
      end
      for (int i = 0; i < IDS; i++) begin
        if (rexp_q[p][i].size() != 0 || bexp_q[p][i].size() != 0) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  task automatic wait_idle(input string name);
    int start;
    start = cyc;
    while (!idle()) begin
      @(posedge clk);
      if (cyc - start > IDLE_TIMEOUT) begin
        $error("%s: not idle after %0d cycles", name, IDLE_TIMEOUT);
        errors++;
        dump_pending();
        return;
      end
    end
    repeat (10) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (spec_out[p] != '0) begin
        $error("%s: port %0d speculative IDs never returned on R: %h", name, p, spec_out[p]);
        errors++;
      end
    end
    $display("[%0d] %s done, errors so far %0d", cyc, name, errors);
  endtask

  task automatic dump_pending();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < IDS; i++) begin
        if (rexp_q[p][i].size() != 0) begin
          $display("  port %0d ID %0d: %0d R beats pending, next line %h", p, i,
                   rexp_q[p][i].size(), rexp_q[p][i][0].line);
        end
        if (bexp_q[p][i].size() != 0) begin
          $display("  port %0d ID %0d: %0d B pending", p, i, bexp_q[p][i].size());
        end
      end
    end
  endtask

  task automatic set_quiet();
    ar_rate = 100;
    w_rate = 100;
    rready_rate = 100;
    bready_rate = 100;
    bank_ready_rate = 100;
    park_rate = 0;
    miss_rate = 0;
    spec_rate = 0;
    spec_avail_rate = 100;
    wake_min = 0;
    wake_max = 12;
    miss_min = 6;
    miss_max = 60;
    spurious_wake_rate = 0;
    go_rate = 0;
    full_bank = -1;
    herd_bank = -1;
    mshr_bank = -1;
    mshr_total = MSHRS;
    host_latency = 300;
  endtask

  // Tests
  task automatic test_hit_latency();
    $display("[%0d] hit latency", cyc);
    set_quiet();
    last_latency[0] = -1;
    r_beats = 0;
    send_read(0, 3, line_addr(REGION_SHARED, 17), 0);
    wait_idle("hit latency");
    if (last_latency[0] != 6) begin
      $error("hit latency %0d cycles from AR handshake to R transfer, expected 6", last_latency[0]);
      errors++;
    end
  endtask

  // A read offered to its bank before its same-line search has ended is cancelled in the
  // bank's C2 when the search finds an unfinished read or write of its line
  task automatic test_cancel();
    int cancels;
    int beats;
    $display("[%0d] early offers cancelled behind a request of the same line", cyc);
    set_quiet();
    cancels = bank_cancels;
    beats = r_beats;
    for (int n = 0; n < 16; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_read(p, n % 3, line_addr(3'(p + 1), 16 + p + 4 * ((n / 4) % 2)), 0);
      end
    end
    for (int n = 0; n < 8; n++) begin
      send_write(1, 4, line_addr(3'd2, 24 + 4 * n), 0, 6, 1, 1'(n % 2));
      send_read(1, 5, line_addr(3'd2, 24 + 4 * n), 0);
    end
    miss_rate = 30;
    park_rate = 20;
    wait_idle("cancel");
    $display("[%0d] %0d reads cancelled", cyc, bank_cancels - cancels);
    if (bank_cancels - cancels < NUM_PORTS * 8) begin
      $error("cancel: %0d reads cancelled, expected at least %0d", bank_cancels - cancels,
             NUM_PORTS * 8);
      errors++;
    end
    if (r_beats - beats != NUM_PORTS * 16 + 8) begin
      $error("cancel: %0d R beats, expected %0d", r_beats - beats, NUM_PORTS * 16 + 8);
      errors++;
    end
  endtask

  task automatic test_unsupported();
    $display("[%0d] unsupported bursts", cyc);
    set_quiet();
    for (int p = 0; p < NUM_PORTS; p++) begin
      send_read(p, 1, line_addr(REGION_ILLEGAL, 0), 3, 6, 0);
      send_read(p, 1, line_addr(REGION_ILLEGAL, 8), 1, 5, 1);
      send_read(p, 2, line_addr(REGION_ILLEGAL, 16), 4, 6, 2);
      send_read(p, 1, line_addr(REGION_SHARED, 3 + p), 1);
      send_write(p, 1, line_addr(REGION_ILLEGAL, 0), 2, 6, 0);
      send_write(p, 2, line_addr(REGION_ILLEGAL, 4), 0, 4, 1);
      send_write(p, 2, line_addr(REGION_ILLEGAL, 32), 2, 6, 2);
      send_write(p, 1, line_addr(3'(p + 1), 40), 1);
    end
    rready_rate = 50;
    bready_rate = 50;
    wait_idle("unsupported bursts");
  endtask

  task automatic test_bursts();
    $display("[%0d] INCR and WRAP bursts", cyc);
    set_quiet();
    for (int p = 0; p < NUM_PORTS; p++) begin
      send_write(p, 0, line_addr(3'(p + 1), 0), 7);
      send_write(p, 1, line_addr(3'(p + 1), 18), 3, 6, 2);
      send_write(p, 2, line_addr(3'(p + 1), 37), 15, 6, 2, 1);
      send_read(p, 0, line_addr(3'(p + 1), 0), 15);
      send_read(p, 3, line_addr(3'(p + 1), 21), 7, 6, 2);
      send_read(p, 3, line_addr(3'(p + 1), 38), 15, 6, 2);
      send_read(p, 4, line_addr(REGION_SHARED, 60), 63);
    end

    // Bursts longer than the slot table retire lines before the rest is allocated
    send_write(1, 5, line_addr(3'd2, 10), 99, 6, 1, 1);
    send_read(1, 5, line_addr(3'd2, 12), 99);
    send_write(2, 6, line_addr(3'd3, 0), 119);
    rready_rate = 70;
    wait_idle("bursts");
  endtask

  task automatic test_same_line();
    $display("[%0d] same-line serialization", cyc);
    set_quiet();
    park_rate = 30;
    miss_rate = 40;
    spec_rate = 50;
    for (int n = 0; n < 40; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_write(p, $urandom_range(3), line_addr(3'(p + 1), 100 + $urandom_range(3)), 0, 6, 1,
                   $urandom_range(1));
        send_read(p, $urandom_range(3), line_addr(3'(p + 1), 100 + $urandom_range(3)), 0);
        send_read(p, $urandom_range(3), line_addr(3'(p + 1), 100 + $urandom_range(3)), 1);
      end
    end
    wait_idle("same line");
  endtask

  task automatic test_park_window();
    $display("[%0d] wake inside the park window", cyc);
    set_quiet();
    park_rate = 100;
    wake_min  = 0;
    wake_max  = 3;
    for (int n = 0; n < 30; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_read(p, $urandom_range(IDS - 1), line_addr(REGION_SHARED, $urandom_range(90)), 0);
        send_write(p, $urandom_range(IDS - 1), line_addr(3'(p + 1), $urandom_range(90)), 0);
      end
    end
    wait_idle("park window");
  endtask

  task automatic test_random(input int rounds);
    int id;
    int kind;
    logic [ADDR_W-1:0] own;
    logic [ADDR_W-1:0] shared;
    $display("[%0d] random traffic with back-pressure", cyc);
    set_quiet();
    ar_rate = 70;
    w_rate = 60;
    rready_rate = 60;
    bready_rate = 60;
    bank_ready_rate = 80;
    park_rate = 15;
    miss_rate = 30;
    spec_rate = 50;
    spec_avail_rate = 80;
    wake_min = 0;
    wake_max = 20;
    spurious_wake_rate = 50;
    for (int n = 0; n < rounds; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        id = $urandom_range(IDS - 1);
        own = line_addr(3'(p + 1), $urandom_range(127));
        shared = line_addr(REGION_SHARED, $urandom_range(127));
        kind = $urandom_range(5);
        case (kind)
          0: send_read(p, id, shared, $urandom_range(3));
          1: send_read(p, id, own, $urandom_range(7));
          2: send_write(p, id, own, $urandom_range(3), 6, 1, 1'($urandom_range(1)));
          3: send_read(p, id, own, 3, 6, 2);
          4: send_write(p, id, own, 1, 6, 2);
          default: send_read(p, id, line_addr(REGION_ILLEGAL, 0), $urandom_range(2), 6, 0);
        endcase
      end
    end
    wait_idle("random");
  endtask

  // One beat waits in the R register, 63 in slots: a write burst retires line by line before its next line has a slot
  task automatic test_slot_exhaustion();
    $display("[%0d] write burst through the last free slot", cyc);
    set_quiet();
    rready_rate = 0;
    for (int n = 0; n < SLOTS; n++) begin
      send_read(3, n % 4, line_addr(3'd4, n), 0);
    end
    while (ar_q[3].size() != 0 || arvalid[3]) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    send_write(3, 9, line_addr(3'd4, ERR_INDEX - 3), 7);
    send_write(3, 9, line_addr(3'd4, 100), 3);
    repeat (400) @(posedge clk);
    if (bexp_q[3][9].size() != 0) begin
      $error("write bursts through one free slot did not complete");
      errors++;
    end
    rready_rate = 100;
    wait_idle("slot exhaustion");
  endtask

  // A single-ID burst waiting in the response buffer leaves one R beat per cycle
  task automatic test_burst_rate();
    int first;
    int beats;
    $display("[%0d] R beat rate of a single-ID burst", cyc);
    set_quiet();
    rready_rate = 0;
    beats = r_beats;
    send_read(0, 7, line_addr(REGION_SHARED, 0), 47);
    repeat (100) @(posedge clk);
    rready_rate = 100;
    while (r_beats == beats) begin
      @(posedge clk);
    end
    first = cyc;
    while (r_beats < beats + 48) begin
      @(posedge clk);
    end
    if (cyc - first > 48) begin
      $error("48-beat burst took %0d cycles on R", cyc - first);
      errors++;
    end
    wait_idle("burst rate");
  endtask

  // Deliveries must get through while the same port streams hits
  task automatic test_delivery_gap();
    $display("[%0d] deliveries to a port that streams hits", cyc);
    set_quiet();
    miss_min = 6;
    miss_max = 12;
    dlv_wait_max = 0;
    for (int n = 0; n < 8; n++) begin
      send_read(0, 1, line_addr(REGION_MISS, n), 0);
    end
    for (int n = 0; n < 600; n++) begin
      send_read(0, $urandom_range(IDS - 1, 2), line_addr(REGION_SHARED, $urandom_range(127)), 0);
    end
    wait_idle("delivery gap");
    $display("[%0d] longest delivery wait %0d cycles", cyc, dlv_wait_max);
    if (dlv_wait_max > 32) begin
      $error("a delivery waited %0d cycles behind pipeline results", dlv_wait_max);
      errors++;
    end
  endtask

  task automatic test_throughput();
    int  start_beats;
    int  start_cycle;
    real rate;
    $display("[%0d] hit throughput, four ports, uniform random lines", cyc);
    set_quiet();
    for (int n = 0; n < 1500; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_read(p, $urandom_range(IDS - 1), line_addr(REGION_SHARED, $urandom_range(127)), 0);
      end
    end
    repeat (200) @(posedge clk);
    start_beats = r_beats;
    start_cycle = cyc;
    repeat (1000) @(posedge clk);
    rate = real'(r_beats - start_beats) / real'(cyc - start_cycle);
    $display("[%0d] hit throughput %0.3f lines per cycle", cyc, rate);
    if (rate < 2.6) begin
      $error("hit throughput %0.3f lines per cycle, below 2.6", rate);
      errors++;
    end
    wait_idle("throughput");
  endtask

  // Lines that differ but share the port's same-line key must still complete in order.
  // Each port has its own lines, as in the same-line test.
  task automatic test_shared_key();
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] lines[NUM_PORTS][3];
    $display("[%0d] different lines with one same-line key", cyc);
    set_quiet();
    park_rate = 20;
    miss_rate = 30;
    spec_rate = 50;
    for (int p = 0; p < NUM_PORTS; p++) begin
      line = '0;
      line[30:28] = 3'(p + 1);
      line[6:0] = 7'd40;
      lines[p][0] = line;
      lines[p][1] = line ^ (LINE_ADDR_W'(1) << 18) ^ (LINE_ADDR_W'(1) << 2);
      lines[p][2] = line ^ (LINE_ADDR_W'(1) << 34) ^ (LINE_ADDR_W'(1) << 2);
    end
    for (int n = 0; n < 30; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_write(p, $urandom_range(3), {lines[p][$urandom_range(2)], 6'd0}, 0, 6, 1,
                   $urandom_range(1));
        send_read(p, $urandom_range(3), {lines[p][$urandom_range(2)], 6'd0}, 0);
      end
    end
    rready_rate = 60;
    bready_rate = 60;
    wait_idle("shared key");
  endtask

  // Parked requests must get back in while new reads stream to the same bank
  task automatic test_bank_stream();
    $display("[%0d] wakes under a read stream to one bank", cyc);
    set_quiet();
    park_rate = 25;
    wake_min  = 2;
    wake_max  = 20;
    for (int n = 0; n < 200; n++) begin
      send_read(0, n % IDS, line_addr(3'd1, (n * 4) % 128), 0);
      if (n % 8 == 0) begin
        send_write(0, 1, line_addr(3'd1, (n * 4 + 64) % 128), 0);
      end
    end
    wait_idle("bank stream");
  endtask

  // A delivery held for want of a speculation ID is released by GO of its own attempt,
  // without an ID. Deliveries of a poisoned attempt keep waiting for an ID.
  task automatic test_go_release();
    int   beats;
    logic all_held;
    $display("[%0d] held speculative deliveries and GO", cyc);
    set_quiet();
    spec_avail_rate = 0;
    spec_rate = 100;
    miss_min = 6;
    miss_max = 6;
    beats = r_beats;
    go_released = 0;
    for (int n = 0; n < NUM_BANKS + 1; n++) begin
      send_read(0, n + 1, line_addr(REGION_MISS, n), 0);
    end

    // Let every bank hold a delivery
    all_held = 1'b0;
    for (int t = 0; t < 200 && !all_held; t++) begin
      @(posedge clk);
      all_held = dlv_valid == '1;
    end
    repeat (40) @(posedge clk);
    if (!all_held || r_beats != beats || dlv_valid != '1) begin
      $error("go release: deliveries not held without speculation IDs (valid %b, %0d beats)",
             dlv_valid, r_beats - beats);
      errors++;
    end

    // GO banks 0 and 3, poison bank 1, GO a later attempt on bank 2
    go_cmd[0] = GO_OWN;
    go_cmd[1] = GO_POISON;
    go_cmd[2] = GO_LATER;
    go_cmd[3] = GO_OWN;
    repeat (12) @(posedge clk);
    if (r_beats != beats + 2 || rexp_q[0][1].size() != 0 || rexp_q[0][4].size() != 0) begin
      $error("go release: %0d beats after GO, expected the two reads with GO", r_beats - beats);
      errors++;
    end else if (last_ruser[0][1] != '0 || last_ruser[0][4] != '0) begin
      $error("go release: RUSER %h and %h after GO, expected 0", last_ruser[0][1],
             last_ruser[0][4]);
      errors++;
    end

    // The next delivery of bank 0 has no GO and must wait
    repeat (20) @(posedge clk);
    if (r_beats != beats + 2) begin
      $error("go release: %0d beats delivered without GO or speculation ID", r_beats - beats - 2);
      errors++;
    end

    // Free the IDs: the rest leave speculatively
    spec_avail_rate = 100;
    wait_idle("go release");
    for (int id = 2; id <= 5; id++) begin
      if (id != 4 && !last_ruser[0][id][RUSER_W-1]) begin
        $error("go release: read ID %0d without GO delivered with RUSER %h", id, last_ruser[0][id]);
        errors++;
      end
    end
    if (go_released != 2) begin
      $error("go release: %0d deliveries checked after GO, expected 2", go_released);
      errors++;
    end
  endtask

  // Random GO, poison and later GO on held deliveries, with few speculation IDs
  task automatic test_random_go(input int rounds);
    $display("[%0d] random traffic, held deliveries given GO", cyc);
    set_quiet();
    rready_rate = 70;
    miss_rate = 50;
    spec_rate = 80;
    spec_avail_rate = 10;
    park_rate = 10;
    go_rate = 5;
    go_released = 0;
    for (int n = 0; n < rounds; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_read(p, $urandom_range(IDS - 1), line_addr(3'(p + 1), $urandom_range(127)),
                  $urandom_range(3));
        if (n % 4 == 0) begin
          send_write(p, $urandom_range(IDS - 1), line_addr(3'(p + 1), $urandom_range(127)), 0);
        end
      end
    end
    wait_idle("random go");
    $display("[%0d] %0d deliveries released by GO", cyc, go_released);
    if (go_released == 0) begin
      $error("random go: no delivery was released by GO");
      errors++;
    end
  endtask

  // Send reads of port 0 to banks 1 to 3 and return the cycles until they have all left on R
  task automatic time_other_banks(input string name, output int cycles);
    int beats;
    int start;
    int other;
    beats = r_beats;
    other = 0;
    for (int n = 0; n < 120; n++) begin
      if (n % 4 != 0) begin
        send_read(0, 4 + n % 12, line_addr(3'd1, n), 0);
        other++;
      end
    end
    start = cyc;
    while (r_beats < beats + other && cyc - start < 2000) begin
      @(posedge clk);
    end
    cycles = cyc - start;
    $display("[%0d] %s: %0d reads to banks 1 to 3 took %0d cycles", cyc, name, r_beats - beats,
             cycles);
    if (r_beats != beats + other) begin
      $error("%s: %0d of %0d reads to banks 1 to 3 returned", name, r_beats - beats, other);
      errors++;
    end
  endtask

  // A bank whose MSHRs are all busy parks every request and frees an MSHR every four
  // cycles. Reads to the other banks must keep at least 80 % of the rate they have with
  // bank 0 idle.
  task automatic test_full_bank();
    int alone;
    int beside;
    $display("[%0d] requests to other banks while one bank has no free MSHR", cyc);
    set_quiet();
    time_other_banks("bank 0 idle", alone);
    wait_idle("bank 0 idle");

    full_bank = 0;
    herd_bank = 0;
    for (int n = 0; n < 32; n++) begin
      send_read(0, n % 4, line_addr(3'd1, n * 4), 0);
    end
    while (ar_q[0].size() != 0 || arvalid[0]) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    time_other_banks("bank 0 full", beside);
    if (beside > alone + alone / 4) begin
      $error("full bank: reads to other banks took %0d cycles, %0d with bank 0 idle", beside,
             alone);
      errors++;
    end
    full_bank = -1;
    wait_idle("full bank");
    herd_bank = -1;
    grant_free[0] = 0;
  endtask

  // Whether the reads of the first IDs of a port have all returned
  function automatic logic reads_done(input int p, input int ids);
    for (int i = 0; i < ids; i++) begin
      if (rexp_q[p][i].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Send a freed-MSHR wake of a bank in a number of cycles
  task automatic free_mshr(input int b, input int delay);
    wake_ev_t ev;
    ev.due  = cyc + delay;
    ev.bank = BANK_W'(b);
    ev.kind = WAIT_MSHR_ANY;
    ev.key  = '0;
    wake_q.push_back(ev);
  endtask

  task automatic free_bank0_mshr(input int delay);
    free_mshr(0, delay);
  endtask

  // Check that every retry from the first one counted went to the oldest parked request.
  // The reads of the test are numbered by line, oldest first, and a read retried less
  // than ROUND_TRIP cycles before has not parked again yet.
  localparam int ROUND_TRIP = 12;

  task automatic check_retry_oldest(input string name, input int first,
                                    input logic [LINE_ADDR_W-1:0] oldest);
    int n;
    logic in_flight;
    for (int k = first; k < bank0_sent.size(); k++) begin
      n = int'((bank0_sent[k] - oldest) >> 2);
      for (int older = 0; older < n; older++) begin
        in_flight = 1'b0;
        for (int j = 0; j < k; j++) begin
          in_flight |= bank0_sent[j] == oldest + LINE_ADDR_W'(older * 4)
                       && bank0_sent_cycle[k] - bank0_sent_cycle[j] < ROUND_TRIP;
        end
        if (!in_flight) begin
          $error("%s: retry %0d sent read %0d while read %0d waited", name, k, n, older);
          errors++;
          return;
        end
      end
    end
  endtask

  // Each grant of a freed MSHR wakes one request that parked for want of an MSHR, the
  // oldest, and nothing wakes them without a grant
  task automatic test_wake_one();
    localparam int PARKED = 8;
    localparam int QUIET = 16;
    localparam int QUIET_RUN = 170;
    localparam int FREES = 10;
    localparam int FREE_GAP = 14;
    localparam int BURST = 4;
    int start;
    int sent;
    logic [LINE_ADDR_W-1:0] oldest;
    $display("[%0d] one wake-up for each freed MSHR", cyc);
    set_quiet();
    full_bank = 0;
    bank0_sent.delete();
    bank0_sent_cycle.delete();
    watch_bank0 = 1'b1;
    for (int n = 0; n < PARKED; n++) begin
      send_read(0, n, line_addr(3'd2, n * 4), 0);
    end
    while (ar_q[0].size() != 0 || arvalid[0] || bank0_sent.size() < PARKED) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    oldest = line_addr(3'd2, 0) >> LINE_OFFSET_W;

    // No retry without a grant
    grant_free[0] = 0;
    bank0_sent.delete();
    bank0_sent_cycle.delete();
    repeat (QUIET_RUN) @(posedge clk);
    sent = bank0_sent.size();
    $display("[%0d] %0d retries in %0d cycles without a grant", cyc, sent, QUIET_RUN);
    if (sent != 0) begin
      $error("wake one: %0d retries in %0d cycles without a grant", sent, QUIET_RUN);
      errors++;
    end

    // Freed MSHRs, one retry each
    sent = bank0_sent.size();
    start = bank0_sent.size();
    for (int n = 0; n < FREES; n++) begin
      free_bank0_mshr(1 + n * FREE_GAP);
    end
    repeat ((FREES - 1) * FREE_GAP + 12) @(posedge clk);
    $display("[%0d] %0d retries after %0d freed MSHRs", cyc, bank0_sent.size() - sent, FREES);
    if (bank0_sent.size() - sent != FREES) begin
      $error("wake one: %0d retries after %0d freed MSHRs", bank0_sent.size() - sent, FREES);
      errors++;
    end
    check_retry_oldest("wake one, freed MSHRs", start, oldest);

    // Freed MSHRs in consecutive cycles, still one retry each
    sent = bank0_sent.size();
    for (int n = 0; n < BURST; n++) begin
      free_bank0_mshr(1 + n);
    end
    repeat (BURST * (REPARK_HOLD + 12) + 12) @(posedge clk);
    $display("[%0d] %0d retries after %0d MSHRs freed together", cyc, bank0_sent.size() - sent,
             BURST);
    if (bank0_sent.size() - sent != BURST) begin
      $error("wake one: %0d retries after %0d MSHRs freed together", bank0_sent.size() - sent,
             BURST);
      errors++;
    end
    check_retry_oldest("wake one, MSHRs freed together", sent, oldest);

    // Parked requests finish without any wake once the bank takes them
    full_bank = -1;
    start = cyc;
    while (!reads_done(
        0, PARKED
    ) && cyc - start < PARKED * (QUIET + 8)) begin
      @(posedge clk);
    end
    $display("[%0d] parked reads done %0d cycles after the bank took them", cyc, cyc - start);
    for (int n = 0; n < PARKED; n++) begin
      if (rexp_q[0][n].size() != 0) begin
        $error("wake one: read %0d parked without a wake not done after %0d cycles", n,
               cyc - start);
        errors++;
      end
    end
    watch_bank0 = 1'b0;
    wait_idle("wake one");
  endtask

  // Line of bank 0 for MSHR tests, one per port and number
  function automatic logic [ADDR_W-1:0] miss_addr(input int p, input int n);
    logic [LINE_ADDR_W-1:0] line;
    line = '0;
    line[30:28] = REGION_MISS;
    line[27:26] = 2'(p);
    line[14:2] = 13'(n);
    return {line, 6'd0};
  endfunction

  // Start the MSHR model of bank 0
  task automatic start_mshr_model(input int latency);
    set_quiet();
    mshr_bank = 0;
    host_latency = latency;
    mshr_used = 0;
    last_mshr_park = -MSHR_PARK_WINDOW - 1;
    mshr_waiting.delete();
    port0_allocs.delete();
    overtakes = 0;
    claim_overtakes = 0;
    longest_wait = 0;
  endtask

  // Reads of port 0 that find every MSHR of bank 0 busy take the MSHRs as they are
  // freed, in the order the port accepted them
  task automatic test_mshr_order();
    localparam int READS = 40;
    $display("[%0d] reads parked for want of an MSHR take freed MSHRs oldest first", cyc);
    start_mshr_model(300);
    for (int n = 0; n < READS; n++) begin
      send_read(0, n % 2, miss_addr(0, n), 0);
    end
    wait_idle("MSHR order");
    $display("[%0d] %0d reads took an MSHR, longest wait %0d cycles", cyc, port0_allocs.size(),
             longest_wait);
    if (port0_allocs.size() != READS) begin
      $error("MSHR order: %0d of %0d reads took an MSHR", port0_allocs.size(), READS);
      errors++;
    end
    for (int n = 0; n < port0_allocs.size(); n++) begin
      if (port0_allocs[n] != (miss_addr(0, n) >> LINE_OFFSET_W)) begin
        $error("MSHR order: MSHR %0d went to line %h, expected read %0d", n, port0_allocs[n], n);
        errors++;
        break;
      end
    end
    mshr_bank = -1;
  endtask

  // New misses of other ports never take a freed MSHR ahead of a read that has waited
  // for one since well before they were accepted
  task automatic test_mshr_overtake();
    localparam int READS = 40;
    localparam int RUN = 3000;
    localparam int RATE = 30;
    int count[NUM_PORTS];
    $display("[%0d] new misses of other ports behind parked reads", cyc);
    start_mshr_model(200);
    for (int n = 0; n < READS; n++) begin
      send_read(0, n % 2, miss_addr(0, n), 0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      count[p] = 0;
    end
    repeat (RUN) begin
      @(posedge clk);
      for (int p = 1; p < NUM_PORTS; p++) begin
        if ($urandom_range(99) < RATE) begin
          send_read(p, $urandom_range(3), miss_addr(p, count[p]), 0);
          count[p]++;
        end
      end
    end
    wait_idle("MSHR overtake");
    $display("[%0d] %0d new misses and %0d claimants overtook a waiting request, longest wait %0d cycles",
             cyc, overtakes, claim_overtakes, longest_wait);
    mshr_bank = -1;
  endtask

  task automatic clear_grants();
    for (int b = 0; b < NUM_BANKS; b++) begin
      granted_out[b] = 0;
      grant_free[b]  = 0;
      grant_gap[b]   = 0;
      grant_hold[b]  = 0;
    end
  endtask

  // Drop everything the models hold, as the block loses it in reset
  task automatic clear_models();
    for (int p = 0; p < NUM_PORTS; p++) begin
      ar_q[p].delete();
      aw_q[p].delete();
      w_q[p].delete();
      wpend_q[p].delete();
      for (int i = 0; i < IDS; i++) begin
        rexp_q[p][i].delete();
        bexp_q[p][i].delete();
      end
      spec_out[p] = '0;
      spec_next[p] = '0;
      last_latency[p] = -1;
      for (int s = 0; s < SLOTS; s++) begin
        park_count[p][s] = 0;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      dlv_wait[b] = 0;
      go_cmd[b]   = GO_NONE;
      go_done[b]  = GO_NONE;
      res_q[b].delete();
      dlv_q[b].delete();
      wapply_q[b].delete();
    end
    c2_valid = '0;
    clear_grants();
    wake_q.delete();
    wlog.delete();
    mem.delete();
    line_owner.delete();
  endtask

  task automatic test_reset_in_traffic();
    $display("[%0d] reset in mid-traffic", cyc);
    set_quiet();
    rready_rate = 50;
    park_rate   = 20;
    miss_rate   = 40;
    spec_rate   = 50;
    for (int n = 0; n < 60; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send_read(p, $urandom_range(IDS - 1), line_addr(3'(p + 1), $urandom_range(127)),
                  $urandom_range(3));
        send_write(p, $urandom_range(IDS - 1), line_addr(3'(p + 1), $urandom_range(127)),
                   $urandom_range(3));
      end
    end
    repeat (150 + $urandom_range(50)) @(posedge clk);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    clear_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (rvalid != '0 || bvalid != '0 || port_req_valid != '0 || port_wdata_valid != '0) begin
      $error("outputs active after reset: R %b B %b requests %h", rvalid, bvalid, port_req_valid);
      errors++;
    end

    // Present requests in the first cycle after reset and hold them until init is done
    set_quiet();
    send_read(0, 1, line_addr(3'd1, 4), 0);
    send_write(0, 1, line_addr(3'd1, 4), 0);
    send_read(0, 2, line_addr(3'd1, 4), 0);
    repeat (8) @(posedge clk);
    if (arready != '0 || awready != '0 || wready != '0) begin
      $error("address or data channel ready before init done");
      errors++;
    end
    init_done <= 1'b1;
    wait_idle("reset in traffic");
  endtask

  initial begin
    errors = 0;
    watch_bank0 = 1'b0;
    cyc = 0;
    r_beats = 0;
    b_resps = 0;
    bank_grants = 0;
    bank_cancels = 0;
    cancels_free = 0;
    c2_valid = '0;
    dlv_wait_max = 0;
    go_released = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      dlv_wait[b] = 0;
      go_cmd[b]   = GO_NONE;
      go_done[b]  = GO_NONE;
      go_cycle[b] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < IDS; i++) begin
        last_ruser[p][i] = '0;
      end
      spec_out[p] = '0;
      spec_next[p] = '0;
      last_latency[p] = -1;
      ar_cycle[p] = 0;
      for (int s = 0; s < SLOTS; s++) begin
        park_count[p][s] = 0;
        slot_line[p][s]  = '0;
      end
    end
    set_quiet();
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Request waiting in the first cycle after reset, accepted after init
    send_read(1, 5, line_addr(REGION_SHARED, 9), 1);
    send_write(2, 5, line_addr(3'd3, 9), 0);
    repeat (20) @(posedge clk);
    if (arready != '0 || awready != '0 || wready != '0) begin
      $error("address or data channel ready before init done");
      errors++;
    end
    init_done <= 1'b1;
    wait_idle("first requests");

    test_hit_latency();
    test_cancel();
    test_unsupported();
    test_bursts();
    test_same_line();
    test_park_window();
    test_random(400);
    test_reset_in_traffic();
    test_random(100);
    test_slot_exhaustion();
    test_burst_rate();
    test_delivery_gap();
    test_throughput();
    test_shared_key();
    test_bank_stream();
    test_go_release();
    test_random_go(150);
    test_full_bank();
    test_wake_one();
    test_mshr_order();
    test_mshr_overtake();

    $display("R beats %0d, B responses %0d, bank grants %0d, cancels %0d (%0d with the older request finishing)",
             r_beats, b_resps, bank_grants, bank_cancels, cancels_free);
    if (errors == 0) begin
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

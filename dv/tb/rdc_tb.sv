// Top-level testbench

module rdc_tb;

  import rdc_pkg::NUM_PORTS;
  import rdc_pkg::ADDR_W;
  import rdc_pkg::LINE_ADDR_W;
  import rdc_pkg::DATA_W;
  import rdc_pkg::STRB_W;
  import rdc_pkg::SPEC_ID_W;
  import rdc_pkg::RUSER_W;
  import rdc_pkg::HOST_TAG_W;
  import rdc_pkg::SNP_ID_W;
  import rdc_pkg::DM_ID_W;
  import rdc_pkg::APB_ADDR_W;
  import rdc_tb_pkg::*;

  localparam int AXI_ID_W = 8;
  localparam longint DEFAULT_MAX_CYCLES = 200000;

  logic clk;
  logic rst_n;

  // Lookup ports
  logic [NUM_PORTS-1:0] axi_arvalid;
  logic [NUM_PORTS-1:0] axi_arready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] axi_araddr;
  logic [NUM_PORTS-1:0][7:0] axi_arlen;
  logic [NUM_PORTS-1:0][2:0] axi_arsize;
  logic [NUM_PORTS-1:0][1:0] axi_arburst;
  logic [NUM_PORTS-1:0] axi_rvalid;
  logic [NUM_PORTS-1:0] axi_rready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] axi_rdata;
  logic [NUM_PORTS-1:0][1:0] axi_rresp;
  logic [NUM_PORTS-1:0] axi_rlast;
  logic [NUM_PORTS-1:0][RUSER_W-1:0] axi_ruser;
  logic [NUM_PORTS-1:0] axi_awvalid;
  logic [NUM_PORTS-1:0] axi_awready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] axi_awaddr;
  logic [NUM_PORTS-1:0][7:0] axi_awlen;
  logic [NUM_PORTS-1:0][2:0] axi_awsize;
  logic [NUM_PORTS-1:0][1:0] axi_awburst;
  logic [NUM_PORTS-1:0] axi_wvalid;
  logic [NUM_PORTS-1:0] axi_wready;
  logic [NUM_PORTS-1:0][DATA_W-1:0] axi_wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0] axi_wstrb;
  logic [NUM_PORTS-1:0] axi_wlast;
  logic [NUM_PORTS-1:0] axi_bvalid;
  logic [NUM_PORTS-1:0] axi_bready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_bid;
  logic [NUM_PORTS-1:0][1:0] axi_bresp;
  logic [NUM_PORTS-1:0] spec_valid;
  logic [NUM_PORTS-1:0] spec_squash;
  logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] spec_id;

  // Host coherence port
  logic req_rd_valid;
  logic req_rd_ready;
  logic [1:0] req_rd_opcode;
  logic [LINE_ADDR_W-1:0] req_rd_addr;
  logic [HOST_TAG_W-1:0] req_rd_tag;
  logic req_ev_valid;
  logic req_ev_ready;
  logic req_ev_opcode;
  logic [LINE_ADDR_W-1:0] req_ev_addr;
  logic [DATA_W-1:0] req_ev_data;
  logic rsp_go_valid;
  logic [HOST_TAG_W-1:0] rsp_go_tag;
  logic [1:0] rsp_go_kind;
  logic rsp_data_valid;
  logic [HOST_TAG_W-1:0] rsp_data_tag;
  logic [DATA_W-1:0] rsp_data;
  logic rsp_ready;
  logic snp_valid;
  logic snp_ready;
  logic [1:0] snp_opcode;
  logic [LINE_ADDR_W-1:0] snp_addr;
  logic [SNP_ID_W-1:0] snp_id;
  logic snprsp_valid;
  logic snprsp_ready;
  logic [1:0] snprsp_opcode;
  logic [SNP_ID_W-1:0] snprsp_id;
  logic [DATA_W-1:0] snprsp_data;

  // Device memory port
  logic dm_arvalid;
  logic dm_arready;
  logic [DM_ID_W-1:0] dm_arid;
  logic [ADDR_W-1:0] dm_araddr;
  logic [7:0] dm_arlen;
  logic [2:0] dm_arsize;
  logic [1:0] dm_arburst;
  logic dm_rvalid;
  logic dm_rready;
  logic [DM_ID_W-1:0] dm_rid;
  logic [DATA_W-1:0] dm_rdata;
  logic [1:0] dm_rresp;
  logic dm_rlast;
  logic dm_awvalid;
  logic dm_awready;
  logic [DM_ID_W-1:0] dm_awid;
  logic [ADDR_W-1:0] dm_awaddr;
  logic [7:0] dm_awlen;
  logic [2:0] dm_awsize;
  logic [1:0] dm_awburst;
  logic dm_wvalid;
  logic dm_wready;
  logic [DATA_W-1:0] dm_wdata;
  logic [STRB_W-1:0] dm_wstrb;
  logic dm_wlast;
  logic dm_bvalid;
  logic dm_bready;
  logic [DM_ID_W-1:0] dm_bid;
  logic [1:0] dm_bresp;

  // APB and interrupt
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  // Design under test
  rdc_top #(
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_arvalid   (axi_arvalid),
      .o_axi_arready   (axi_arready),
      .i_axi_arid      (axi_arid),
      .i_axi_araddr    (axi_araddr),
      .i_axi_arlen     (axi_arlen),
      .i_axi_arsize    (axi_arsize),
      .i_axi_arburst   (axi_arburst),
      .o_axi_rvalid    (axi_rvalid),
      .i_axi_rready    (axi_rready),
      .o_axi_rid       (axi_rid),
      .o_axi_rdata     (axi_rdata),
      .o_axi_rresp     (axi_rresp),
      .o_axi_rlast     (axi_rlast),
      .o_axi_ruser     (axi_ruser),
      .i_axi_awvalid   (axi_awvalid),
      .o_axi_awready   (axi_awready),
      .i_axi_awid      (axi_awid),
      .i_axi_awaddr    (axi_awaddr),
      .i_axi_awlen     (axi_awlen),
      .i_axi_awsize    (axi_awsize),
      .i_axi_awburst   (axi_awburst),
      .i_axi_wvalid    (axi_wvalid),
      .o_axi_wready    (axi_wready),
      .i_axi_wdata     (axi_wdata),
      .i_axi_wstrb     (axi_wstrb),
      .i_axi_wlast     (axi_wlast),
      .o_axi_bvalid    (axi_bvalid),
      .i_axi_bready    (axi_bready),
      .o_axi_bid       (axi_bid),
      .o_axi_bresp     (axi_bresp),
      .o_spec_valid    (spec_valid),
      .o_spec_squash   (spec_squash),
      .o_spec_id       (spec_id),
      .o_req_rd_valid  (req_rd_valid),
      .i_req_rd_ready  (req_rd_ready),
      .o_req_rd_opcode (req_rd_opcode),
      .o_req_rd_addr   (req_rd_addr),
      .o_req_rd_tag    (req_rd_tag),
      .o_req_ev_valid  (req_ev_valid),
      .i_req_ev_ready  (req_ev_ready),
      .o_req_ev_opcode (req_ev_opcode),
      .o_req_ev_addr   (req_ev_addr),
      .o_req_ev_data   (req_ev_data),
      .i_rsp_go_valid  (rsp_go_valid),
      .i_rsp_go_tag    (rsp_go_tag),
      .i_rsp_go_kind   (rsp_go_kind),
      .i_rsp_data_valid(rsp_data_valid),
      .i_rsp_data_tag  (rsp_data_tag),
      .i_rsp_data      (rsp_data),
      .o_rsp_ready     (rsp_ready),
      .i_snp_valid     (snp_valid),
      .o_snp_ready     (snp_ready),
      .i_snp_opcode    (snp_opcode),
      .i_snp_addr      (snp_addr),
      .i_snp_id        (snp_id),
      .o_snprsp_valid  (snprsp_valid),
      .i_snprsp_ready  (snprsp_ready),
      .o_snprsp_opcode (snprsp_opcode),
      .o_snprsp_id     (snprsp_id),
      .o_snprsp_data   (snprsp_data),
      .o_dm_arvalid    (dm_arvalid),
      .i_dm_arready    (dm_arready),
      .o_dm_arid       (dm_arid),
      .o_dm_araddr     (dm_araddr),
      .o_dm_arlen      (dm_arlen),
      .o_dm_arsize     (dm_arsize),
      .o_dm_arburst    (dm_arburst),
      .i_dm_rvalid     (dm_rvalid),
      .o_dm_rready     (dm_rready),
      .i_dm_rid        (dm_rid),
      .i_dm_rdata      (dm_rdata),
      .i_dm_rresp      (dm_rresp),
      .i_dm_rlast      (dm_rlast),
      .o_dm_awvalid    (dm_awvalid),
      .i_dm_awready    (dm_awready),
      .o_dm_awid       (dm_awid),
      .o_dm_awaddr     (dm_awaddr),
      .o_dm_awlen      (dm_awlen),
      .o_dm_awsize     (dm_awsize),
      .o_dm_awburst    (dm_awburst),
      .o_dm_wvalid     (dm_wvalid),
      .i_dm_wready     (dm_wready),
      .o_dm_wdata      (dm_wdata),
      .o_dm_wstrb      (dm_wstrb),
      .o_dm_wlast      (dm_wlast),
      .i_dm_bvalid     (dm_bvalid),
      .o_dm_bready     (dm_bready),
      .i_dm_bid        (dm_bid),
      .i_dm_bresp      (dm_bresp),
      .i_apb_psel      (apb_psel),
      .i_apb_penable   (apb_penable),
      .i_apb_pwrite    (apb_pwrite),
      .i_apb_paddr     (apb_paddr),
      .i_apb_pwdata    (apb_pwdata),
      .i_apb_pstrb     (apb_pstrb),
      .i_apb_pprot     (apb_pprot),
      .o_apb_pready    (apb_pready),
      .o_apb_prdata    (apb_prdata),
      .o_apb_pslverr   (apb_pslverr),
      .o_irq           (irq)
  );

  // Host model for the tests
  rdc_host_pkg::rdc_host_model host;

  // Lookup engines, and their models for the tests
  rdc_lookup_pkg::rdc_lookup_model #(AXI_ID_W) lookup[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    rdc_lookup_bfm #(
        .PORT(port),
        .ID_W(AXI_ID_W)
    ) u_lookup (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .o_arvalid    (axi_arvalid[port]),
        .i_arready    (axi_arready[port]),
        .o_arid       (axi_arid[port]),
        .o_araddr     (axi_araddr[port]),
        .o_arlen      (axi_arlen[port]),
        .o_arsize     (axi_arsize[port]),
        .o_arburst    (axi_arburst[port]),
        .i_rvalid     (axi_rvalid[port]),
        .o_rready     (axi_rready[port]),
        .i_rid        (axi_rid[port]),
        .i_rdata      (axi_rdata[port]),
        .i_rresp      (axi_rresp[port]),
        .i_rlast      (axi_rlast[port]),
        .i_ruser      (axi_ruser[port]),
        .o_awvalid    (axi_awvalid[port]),
        .i_awready    (axi_awready[port]),
        .o_awid       (axi_awid[port]),
        .o_awaddr     (axi_awaddr[port]),
        .o_awlen      (axi_awlen[port]),
        .o_awsize     (axi_awsize[port]),
        .o_awburst    (axi_awburst[port]),
        .o_wvalid     (axi_wvalid[port]),
        .i_wready     (axi_wready[port]),
        .o_wdata      (axi_wdata[port]),
        .o_wstrb      (axi_wstrb[port]),
        .o_wlast      (axi_wlast[port]),
        .i_bvalid     (axi_bvalid[port]),
        .o_bready     (axi_bready[port]),
        .i_bid        (axi_bid[port]),
        .i_bresp      (axi_bresp[port]),
        .i_spec_valid (spec_valid[port]),
        .i_spec_squash(spec_squash[port]),
        .i_spec_id    (spec_id[port])
    );
  end

  // Host home agent
  rdc_host_agent u_host (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_rd_valid  (req_rd_valid),
      .o_req_rd_ready  (req_rd_ready),
      .i_req_rd_opcode (req_rd_opcode),
      .i_req_rd_addr   (req_rd_addr),
      .i_req_rd_tag    (req_rd_tag),
      .i_req_ev_valid  (req_ev_valid),
      .o_req_ev_ready  (req_ev_ready),
      .i_req_ev_opcode (req_ev_opcode),
      .i_req_ev_addr   (req_ev_addr),
      .i_req_ev_data   (req_ev_data),
      .o_rsp_go_valid  (rsp_go_valid),
      .o_rsp_go_tag    (rsp_go_tag),
      .o_rsp_go_kind   (rsp_go_kind),
      .o_rsp_data_valid(rsp_data_valid),
      .o_rsp_data_tag  (rsp_data_tag),
      .o_rsp_data      (rsp_data),
      .i_rsp_ready     (rsp_ready),
      .o_snp_valid     (snp_valid),
      .i_snp_ready     (snp_ready),
      .o_snp_opcode    (snp_opcode),
      .o_snp_addr      (snp_addr),
      .o_snp_id        (snp_id),
      .i_snprsp_valid  (snprsp_valid),
      .o_snprsp_ready  (snprsp_ready),
      .i_snprsp_opcode (snprsp_opcode),
      .i_snprsp_id     (snprsp_id),
      .i_snprsp_data   (snprsp_data)
  );

  // Device memory
  rdc_dmem_model u_dmem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(dm_arvalid),
      .o_arready(dm_arready),
      .i_arid   (dm_arid),
      .i_araddr (dm_araddr),
      .i_arlen  (dm_arlen),
      .i_arsize (dm_arsize),
      .i_arburst(dm_arburst),
      .o_rvalid (dm_rvalid),
      .i_rready (dm_rready),
      .o_rid    (dm_rid),
      .o_rdata  (dm_rdata),
      .o_rresp  (dm_rresp),
      .o_rlast  (dm_rlast),
      .i_awvalid(dm_awvalid),
      .o_awready(dm_awready),
      .i_awid   (dm_awid),
      .i_awaddr (dm_awaddr),
      .i_awlen  (dm_awlen),
      .i_awsize (dm_awsize),
      .i_awburst(dm_awburst),
      .i_wvalid (dm_wvalid),
      .o_wready (dm_wready),
      .i_wdata  (dm_wdata),
      .i_wstrb  (dm_wstrb),
      .i_wlast  (dm_wlast),
      .o_bvalid (dm_bvalid),
      .i_bready (dm_bready),
      .o_bid    (dm_bid),
      .o_bresp  (dm_bresp)
  );

  // Register master
  rdc_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_pready (apb_pready),
      .i_prdata (apb_prdata),
      .i_pslverr(apb_pslverr)
  );

  // Cover points of the test plan
  rdc_cover #(
      .AXI_ID_W(AXI_ID_W)
  ) u_cover (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_arid(axi_arid),
      .i_axi_araddr(axi_araddr),
      .i_axi_arlen(axi_arlen),
      .i_axi_arsize(axi_arsize),
      .i_axi_arburst(axi_arburst),
      .i_axi_rvalid(axi_rvalid),
      .i_axi_rready(axi_rready),
      .i_axi_rid(axi_rid),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .i_axi_ruser(axi_ruser),
      .i_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .i_axi_awid(axi_awid),
      .i_axi_awaddr(axi_awaddr),
      .i_axi_awlen(axi_awlen),
      .i_axi_awsize(axi_awsize),
      .i_axi_awburst(axi_awburst),
      .i_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .i_axi_wstrb(axi_wstrb),
      .i_axi_bvalid(axi_bvalid),
      .i_axi_bready(axi_bready),
      .i_axi_bid(axi_bid),
      .i_axi_bresp(axi_bresp),
      .i_spec_valid(spec_valid),
      .i_spec_squash(spec_squash),
      .i_spec_id(spec_id),
      .i_req_rd_valid(req_rd_valid),
      .i_req_rd_ready(req_rd_ready),
      .i_req_rd_opcode(req_rd_opcode),
      .i_req_rd_addr(req_rd_addr),
      .i_req_rd_tag(req_rd_tag),
      .i_req_ev_valid(req_ev_valid),
      .i_req_ev_ready(req_ev_ready),
      .i_req_ev_opcode(req_ev_opcode),
      .i_req_ev_addr(req_ev_addr),
      .i_rsp_go_valid(rsp_go_valid),
      .i_rsp_go_tag(rsp_go_tag),
      .i_rsp_go_kind(rsp_go_kind),
      .i_rsp_data_valid(rsp_data_valid),
      .i_rsp_data_tag(rsp_data_tag),
      .i_rsp_ready(rsp_ready),
      .i_snp_valid(snp_valid),
      .i_snp_ready(snp_ready),
      .i_snp_opcode(snp_opcode),
      .i_snp_addr(snp_addr),
      .i_snprsp_valid(snprsp_valid),
      .i_snprsp_ready(snprsp_ready),
      .i_snprsp_opcode(snprsp_opcode),
      .i_dm_arvalid(dm_arvalid),
      .i_dm_arready(dm_arready),
      .i_dm_arid(dm_arid),
      .i_dm_araddr(dm_araddr),
      .i_dm_rvalid(dm_rvalid),
      .i_dm_rready(dm_rready),
      .i_dm_rid(dm_rid),
      .i_dm_rresp(dm_rresp),
      .i_dm_awvalid(dm_awvalid),
      .i_dm_awready(dm_awready),
      .i_dm_awid(dm_awid),
      .i_dm_awaddr(dm_awaddr),
      .i_dm_wvalid(dm_wvalid),
      .i_dm_wready(dm_wready),
      .i_dm_bvalid(dm_bvalid),
      .i_dm_bready(dm_bready),
      .i_dm_bid(dm_bid),
      .i_dm_bresp(dm_bresp),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pready(apb_pready),
      .i_apb_prdata(apb_prdata),
      .i_apb_pslverr(apb_pslverr),
      .i_irq(irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Cycle count and watchdog
  longint cycle;
  longint max_cycles;
  longint cycles_since_reset;
  logic   rst_n_q;

  // The reset check starts one edge into reset, when the block's outputs have taken it
  initial begin
    cycle = 0;
    cycles_since_reset = 0;
    rst_n_q = 1'b1;
  end

  // Copy the cycle count for the class models at the falling edge. Written by a
  // nonblocking assignment at the rising edge, the copy read one cycle ahead in
  // the models under Verilator, so it is written where no model reads it.
  always @(negedge clk) tb_cycle = cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n_q <= rst_n;
    cycles_since_reset <= rst_n ? cycles_since_reset + 1 : 0;
    if (cycle >= max_cycles) begin
      foreach (lookup[port]) lookup[port].dump();
      host.dump();
      $display("FAIL %s", test_name);
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
    end
  end

  // Nothing moves while the block is in reset
  always @(posedge clk) begin
    if (!rst_n && rst_n_q === 1'b0) begin
      if ({axi_arready, axi_awready, axi_wready, axi_rvalid, axi_bvalid, spec_valid} !== '0 ||
          {req_rd_valid, req_ev_valid, rsp_ready, snp_ready, snprsp_valid} !== '0 ||
          {dm_arvalid, dm_awvalid, dm_wvalid, dm_rready, dm_bready} !== '0) begin
        tb_error("a ready or valid of the block is not 0 during reset");
      end
    end
  end

  // Nothing is accepted or requested during the reset walk
  always @(posedge clk) begin
    if (rst_n && cycles_since_reset < longint'(RESET_WALK_CYCLES) - 8) begin
      if ({axi_arready, axi_awready, axi_wready} !== '0 ||
          {req_rd_valid, req_ev_valid, dm_arvalid, dm_awvalid, dm_wvalid} !== '0) begin
        tb_error($sformatf(
                 "port ready or device request %0d cycles into the reset walk", cycles_since_reset
                 ));
      end
    end
  end

  // Reference model, called at every handshake in the order it asks for
  bit ref_in_reset;

  initial ref_in_reset = 1'b0;

  always @(posedge clk) begin
    if (ref_model != null) begin
      if (!rst_n) begin
        if (!ref_in_reset) ref_model.reset_begin();
        ref_in_reset = 1'b1;
      end else begin
        if (ref_in_reset) ref_model.reset_end();
        ref_in_reset = 1'b0;

        // Host-side writes from earlier cycles
        while (ref_host_writes.size() > 0 && ref_host_writes[0].cycle < cycle) begin
          host_write_t write;
          write = ref_host_writes.pop_front();
          ref_model.host_write(addr_of(write.line), write.data, write.strobe);
        end

        // Host coherence port
        if (rsp_go_valid && rsp_ready) ref_model.host_go(rsp_go_tag, int'(rsp_go_kind));
        if (rsp_data_valid && rsp_ready) ref_model.host_data(rsp_data_tag, rsp_data);
        if (req_rd_valid) ref_model.host_rd_present(int'(req_rd_opcode), req_rd_addr, req_rd_tag);
        if (req_ev_valid) ref_model.host_ev_present(int'(req_ev_opcode), req_ev_addr);
        if (snp_valid && snp_ready) ref_model.snoop(int'(snp_opcode), snp_addr, snp_id);
        if (req_ev_valid && req_ev_ready) begin
          ref_model.host_ev_req(int'(req_ev_opcode), req_ev_addr, req_ev_data);
        end
        if (req_rd_valid && req_rd_ready) begin
          ref_model.host_rd_req(int'(req_rd_opcode), req_rd_addr, req_rd_tag);
        end
        if (snprsp_valid && snprsp_ready) begin
          ref_model.snoop_rsp(int'(snprsp_opcode), snprsp_id, snprsp_data);
        end

        // Device-memory port
        if (dm_bvalid && dm_bready) ref_model.dm_b(int'(dm_bid), dm_bresp);
        if (dm_arvalid && dm_arready) ref_model.dm_ar(int'(dm_arid), dm_araddr);
        if (dm_rvalid && dm_rready) ref_model.dm_r(int'(dm_rid), dm_rdata, dm_rresp);
        if (dm_awvalid && dm_awready) ref_model.dm_aw(int'(dm_awid), dm_awaddr);
        if (dm_wvalid && dm_wready) ref_model.dm_w(dm_wdata, dm_wstrb, dm_wlast);

        // Lookup ports
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (spec_valid[port]) ref_model.spec_event(port, spec_id[port], spec_squash[port]);
          if (axi_arvalid[port] && axi_arready[port]) begin
            ref_model.axi_ar(port, int'(axi_arid[port]), axi_araddr[port], axi_arlen[port],
                             axi_arsize[port], axi_arburst[port]);
          end
          if (axi_rvalid[port] && axi_rready[port]) begin
            ref_model.axi_r(port, int'(axi_rid[port]), axi_rdata[port], axi_rresp[port],
                            axi_rlast[port], axi_ruser[port]);
          end
          if (axi_awvalid[port] && axi_awready[port]) begin
            ref_model.axi_aw(port, int'(axi_awid[port]), axi_awaddr[port], axi_awlen[port],
                             axi_awsize[port], axi_awburst[port]);
          end
          if (axi_wvalid[port] && axi_wready[port]) begin
            ref_model.axi_w(port, axi_wdata[port], axi_wstrb[port], axi_wlast[port]);
          end
          if (axi_bvalid[port] && axi_bready[port]) begin
            ref_model.axi_b(port, int'(axi_bid[port]), axi_bresp[port]);
          end
        end

        // Registers
        if (apb_psel && apb_penable && apb_pready) begin
          if (apb_pwrite) ref_model.apb_write(int'(apb_paddr), apb_pwdata, apb_pstrb, apb_pslverr);
          else ref_model.apb_read(int'(apb_paddr), apb_prdata, apb_pslverr);
        end
      end
      ref_sync();
    end
  end

  // Never present a read-type request and an evict of one line together
  a_rd_ev_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_rd_valid && req_ev_valid && req_rd_addr == req_ev_addr))
  else tb_error("read-type request and evict of one line presented together");

  // Device-memory write responses are never back-pressured after the first cycle out of reset
  a_dm_bready_first_cycle :
  assert property (@(posedge clk) (rst_n && rst_n_q === 1'b0) |-> dm_bready === 1'b0)
  else tb_error("o_dm_bready high in the first cycle after reset");

  a_dm_bready :
  assert property (@(posedge clk) (rst_n && rst_n_q === 1'b1) |-> dm_bready === 1'b1)
  else tb_error("o_dm_bready low outside reset after the first cycle");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else tb_error("o_irq unknown");

  `include "rdc_tests.svh"

  // Select and run the test
  initial begin
    int unsigned seed_arg;
    longint cycles_arg;
    rst_n = 1'b0;
    reset_ending = 1'b0;
    error_count = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "read_hit_miss";
    verbose = $test$plusargs("VERBOSE");
    if ($value$plusargs("SEED=%d", seed_arg)) seed = seed_arg;
    else seed = 1;
    if ($value$plusargs("MAX_CYCLES=%d", cycles_arg)) max_cycles = cycles_arg;
    else max_cycles = DEFAULT_MAX_CYCLES;
    $display("RUN %s seed %0d", test_name, seed);
    host = u_host.model;
    lookup[0] = g_port[0].u_lookup.model;
    lookup[1] = g_port[1].u_lookup.model;
    lookup[2] = g_port[2].u_lookup.model;
    lookup[3] = g_port[3].u_lookup.model;
    ref_model = new();
    ref_model.verbose = $test$plusargs("REF_VERBOSE");
    ref_model.quiet = 1'b1;
    ref_errors_seen = 0;
    run_test(test_name);
    finish_test();
  end

endmodule

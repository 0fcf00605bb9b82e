// Reset from unknown state, gate level

module rdc_gate_reset_tb;

  import rdc_pkg::*;

  localparam int AXI_ID_W = 8;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 600;

  logic clk;
  logic rst_n;

  // Lookup ports
  logic [NUM_PORTS-1:0] axi_arready;
  logic [NUM_PORTS-1:0] axi_rvalid;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] axi_rdata;
  logic [NUM_PORTS-1:0][1:0] axi_rresp;
  logic [NUM_PORTS-1:0] axi_rlast;
  logic [NUM_PORTS-1:0][RUSER_W-1:0] axi_ruser;
  logic [NUM_PORTS-1:0] axi_awready;
  logic [NUM_PORTS-1:0] axi_wready;
  logic [NUM_PORTS-1:0] axi_bvalid;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_bid;
  logic [NUM_PORTS-1:0][1:0] axi_bresp;

  // Commit and squash sideband
  logic [NUM_PORTS-1:0] spec_valid;
  logic [NUM_PORTS-1:0] spec_squash;
  logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] spec_id;

  // Host channels
  logic req_rd_valid;
  logic [1:0] req_rd_opcode;
  logic [LINE_ADDR_W-1:0] req_rd_addr;
  logic [HOST_TAG_W-1:0] req_rd_tag;
  logic req_ev_valid;
  logic req_ev_opcode;
  logic [LINE_ADDR_W-1:0] req_ev_addr;
  logic [DATA_W-1:0] req_ev_data;
  logic rsp_ready;
  logic snp_ready;
  logic snprsp_valid;
  logic [1:0] snprsp_opcode;
  logic [SNP_ID_W-1:0] snprsp_id;
  logic [DATA_W-1:0] snprsp_data;

  // Device memory master
  logic dm_arvalid;
  logic [DM_ID_W-1:0] dm_arid;
  logic [ADDR_W-1:0] dm_araddr;
  logic [7:0] dm_arlen;
  logic [2:0] dm_arsize;
  logic [1:0] dm_arburst;
  logic dm_rready;
  logic dm_awvalid;
  logic [DM_ID_W-1:0] dm_awid;
  logic [ADDR_W-1:0] dm_awaddr;
  logic [7:0] dm_awlen;
  logic [2:0] dm_awsize;
  logic [1:0] dm_awburst;
  logic dm_wvalid;
  logic [DATA_W-1:0] dm_wdata;
  logic [STRB_W-1:0] dm_wstrb;
  logic dm_wlast;
  logic dm_bready;

  // Register port
  logic apb_pready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  // Design under test, every input idle
  rdc_top #(
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_arvalid   ('0),
      .o_axi_arready   (axi_arready),
      .i_axi_arid      ('0),
      .i_axi_araddr    ('0),
      .i_axi_arlen     ('0),
      .i_axi_arsize    ('0),
      .i_axi_arburst   ('0),
      .o_axi_rvalid    (axi_rvalid),
      .i_axi_rready    ('1),
      .o_axi_rid       (axi_rid),
      .o_axi_rdata     (axi_rdata),
      .o_axi_rresp     (axi_rresp),
      .o_axi_rlast     (axi_rlast),
      .o_axi_ruser     (axi_ruser),
      .i_axi_awvalid   ('0),
      .o_axi_awready   (axi_awready),
      .i_axi_awid      ('0),
      .i_axi_awaddr    ('0),
      .i_axi_awlen     ('0),
      .i_axi_awsize    ('0),
      .i_axi_awburst   ('0),
      .i_axi_wvalid    ('0),
      .o_axi_wready    (axi_wready),
      .i_axi_wdata     ('0),
      .i_axi_wstrb     ('0),
      .i_axi_wlast     ('0),
      .o_axi_bvalid    (axi_bvalid),
      .i_axi_bready    ('1),
      .o_axi_bid       (axi_bid),
      .o_axi_bresp     (axi_bresp),
      .o_spec_valid    (spec_valid),
      .o_spec_squash   (spec_squash),
      .o_spec_id       (spec_id),
      .o_req_rd_valid  (req_rd_valid),
      .i_req_rd_ready  (1'b1),
      .o_req_rd_opcode (req_rd_opcode),
      .o_req_rd_addr   (req_rd_addr),
      .o_req_rd_tag    (req_rd_tag),
      .o_req_ev_valid  (req_ev_valid),
      .i_req_ev_ready  (1'b1),
      .o_req_ev_opcode (req_ev_opcode),
      .o_req_ev_addr   (req_ev_addr),
      .o_req_ev_data   (req_ev_data),
      .i_rsp_go_valid  (1'b0),
      .i_rsp_go_tag    ('0),
      .i_rsp_go_kind   ('0),
      .i_rsp_data_valid(1'b0),
      .i_rsp_data_tag  ('0),
      .i_rsp_data      ('0),
      .o_rsp_ready     (rsp_ready),
      .i_snp_valid     (1'b0),
      .o_snp_ready     (snp_ready),
      .i_snp_opcode    ('0),
      .i_snp_addr      ('0),
      .i_snp_id        ('0),
      .o_snprsp_valid  (snprsp_valid),
      .i_snprsp_ready  (1'b1),
      .o_snprsp_opcode (snprsp_opcode),
      .o_snprsp_id     (snprsp_id),
      .o_snprsp_data   (snprsp_data),
      .o_dm_arvalid    (dm_arvalid),
      .i_dm_arready    (1'b1),
      .o_dm_arid       (dm_arid),
      .o_dm_araddr     (dm_araddr),
      .o_dm_arlen      (dm_arlen),
      .o_dm_arsize     (dm_arsize),
      .o_dm_arburst    (dm_arburst),
      .i_dm_rvalid     (1'b0),
      .o_dm_rready     (dm_rready),
      .i_dm_rid        ('0),
      .i_dm_rdata      ('0),
      .i_dm_rresp      ('0),
      .i_dm_rlast      (1'b0),
      .o_dm_awvalid    (dm_awvalid),
      .i_dm_awready    (1'b1),
      .o_dm_awid       (dm_awid),
      .o_dm_awaddr     (dm_awaddr),
      .o_dm_awlen      (dm_awlen),
      .o_dm_awsize     (dm_awsize),
      .o_dm_awburst    (dm_awburst),
      .o_dm_wvalid     (dm_wvalid),
      .i_dm_wready     (1'b1),
      .o_dm_wdata      (dm_wdata),
      .o_dm_wstrb      (dm_wstrb),
      .o_dm_wlast      (dm_wlast),
      .i_dm_bvalid     (1'b0),
      .o_dm_bready     (dm_bready),
      .i_dm_bid        ('0),
      .i_dm_bresp      ('0),
      .i_apb_psel      (1'b0),
      .i_apb_penable   (1'b0),
      .i_apb_pwrite    (1'b0),
      .i_apb_paddr     ('0),
      .i_apb_pwdata    ('0),
      .i_apb_pstrb     ('0),
      .i_apb_pprot     ('0),
      .o_apb_pready    (apb_pready),
      .o_apb_prdata    (apb_prdata),
      .o_apb_pslverr   (apb_pslverr),
      .o_irq           (irq)
  );

  // Clock at 575 MHz
  initial clk = 1'b0;
  always #0.87ns clk = ~clk;

  int unknown_count;

  // Report one control output that is not known
  task automatic check_known(string name, logic [NUM_PORTS-1:0] value, int cycle);
    if ($isunknown(value)) begin
      unknown_count++;
      if (unknown_count <= 20) begin
        $display("ERROR cycle %0d after reset: %s is %b", cycle, name, value);
      end
    end
  endtask

  // Check every control output on each cycle after reset
  task automatic check_controls(int cycle);
    check_known("o_axi_arready", axi_arready, cycle);
    check_known("o_axi_rvalid", axi_rvalid, cycle);
    check_known("o_axi_awready", axi_awready, cycle);
    check_known("o_axi_wready", axi_wready, cycle);
    check_known("o_axi_bvalid", axi_bvalid, cycle);
    check_known("o_spec_valid", spec_valid, cycle);
    check_known("o_req_rd_valid", NUM_PORTS'(req_rd_valid), cycle);
    check_known("o_req_ev_valid", NUM_PORTS'(req_ev_valid), cycle);
    check_known("o_rsp_ready", NUM_PORTS'(rsp_ready), cycle);
    check_known("o_snp_ready", NUM_PORTS'(snp_ready), cycle);
    check_known("o_snprsp_valid", NUM_PORTS'(snprsp_valid), cycle);
    check_known("o_dm_arvalid", NUM_PORTS'(dm_arvalid), cycle);
    check_known("o_dm_rready", NUM_PORTS'(dm_rready), cycle);
    check_known("o_dm_awvalid", NUM_PORTS'(dm_awvalid), cycle);
    check_known("o_dm_wvalid", NUM_PORTS'(dm_wvalid), cycle);
    check_known("o_dm_bready", NUM_PORTS'(dm_bready), cycle);
    check_known("o_apb_pready", NUM_PORTS'(apb_pready), cycle);
    check_known("o_apb_pslverr", NUM_PORTS'(apb_pslverr), cycle);
    check_known("o_irq", NUM_PORTS'(irq), cycle);
  endtask

  initial begin
    unknown_count = 0;
    rst_n = 1'b0;
    $display("RUN gate_reset: %0d reset cycles, then %0d checked cycles", RESET_CYCLES,
             CHECK_CYCLES);

    // Hold reset from the unknown start
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Check the control outputs while the reset walk runs and after it
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
      if (cycle % 100 == 0) begin
        $display("gate_reset: cycle %0d, %0d unknown control outputs so far", cycle, unknown_count);
      end
    end

    if (unknown_count == 0) begin
      $display("PASS gate_reset");
    end else begin
      $error("%0d unknown control outputs after reset", unknown_count);
      $display("FAIL gate_reset");
    end
    $finish;
  end

endmodule

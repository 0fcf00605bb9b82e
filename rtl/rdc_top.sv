// Rosella-DCOH coherent device cache

module rdc_top
  import rdc_pkg::*;
#(
    parameter int AXI_ID_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 lookup ports
    input  logic [NUM_PORTS-1:0]               i_axi_arvalid,
    output logic [NUM_PORTS-1:0]               o_axi_arready,
    input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] i_axi_arid,
    input  logic [NUM_PORTS-1:0][  ADDR_W-1:0] i_axi_araddr,
    input  logic [NUM_PORTS-1:0][         7:0] i_axi_arlen,
    input  logic [NUM_PORTS-1:0][         2:0] i_axi_arsize,
    input  logic [NUM_PORTS-1:0][         1:0] i_axi_arburst,
    output logic [NUM_PORTS-1:0]               o_axi_rvalid,
    input  logic [NUM_PORTS-1:0]               i_axi_rready,
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] o_axi_rid,
    output logic [NUM_PORTS-1:0][  DATA_W-1:0] o_axi_rdata,
    output logic [NUM_PORTS-1:0][         1:0] o_axi_rresp,
    output logic [NUM_PORTS-1:0]               o_axi_rlast,
    output logic [NUM_PORTS-1:0][ RUSER_W-1:0] o_axi_ruser,
    input  logic [NUM_PORTS-1:0]               i_axi_awvalid,
    output logic [NUM_PORTS-1:0]               o_axi_awready,
    input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] i_axi_awid,
    input  logic [NUM_PORTS-1:0][  ADDR_W-1:0] i_axi_awaddr,
    input  logic [NUM_PORTS-1:0][         7:0] i_axi_awlen,
    input  logic [NUM_PORTS-1:0][         2:0] i_axi_awsize,
    input  logic [NUM_PORTS-1:0][         1:0] i_axi_awburst,
    input  logic [NUM_PORTS-1:0]               i_axi_wvalid,
    output logic [NUM_PORTS-1:0]               o_axi_wready,
    input  logic [NUM_PORTS-1:0][  DATA_W-1:0] i_axi_wdata,
    input  logic [NUM_PORTS-1:0][  STRB_W-1:0] i_axi_wstrb,
    input  logic [NUM_PORTS-1:0]               i_axi_wlast,
    output logic [NUM_PORTS-1:0]               o_axi_bvalid,
    input  logic [NUM_PORTS-1:0]               i_axi_bready,
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] o_axi_bid,
    output logic [NUM_PORTS-1:0][         1:0] o_axi_bresp,

    // Commit and squash sideband
    output logic [NUM_PORTS-1:0]                o_spec_valid,
    output logic [NUM_PORTS-1:0]                o_spec_squash,
    output logic [NUM_PORTS-1:0][SPEC_ID_W-1:0] o_spec_id,

    // Device request channel
    output logic                   o_req_rd_valid,
    input  logic                   i_req_rd_ready,
    output logic [            1:0] o_req_rd_opcode,
    output logic [LINE_ADDR_W-1:0] o_req_rd_addr,
    output logic [ HOST_TAG_W-1:0] o_req_rd_tag,
    output logic                   o_req_ev_valid,
    input  logic                   i_req_ev_ready,
    output logic                   o_req_ev_opcode,
    output logic [LINE_ADDR_W-1:0] o_req_ev_addr,
    output logic [     DATA_W-1:0] o_req_ev_data,

    // Host response channel
    input  logic                  i_rsp_go_valid,
    input  logic [HOST_TAG_W-1:0] i_rsp_go_tag,
    input  logic [           1:0] i_rsp_go_kind,
    input  logic                  i_rsp_data_valid,
    input  logic [HOST_TAG_W-1:0] i_rsp_data_tag,
    input  logic [    DATA_W-1:0] i_rsp_data,
    output logic                  o_rsp_ready,

    // Host snoop channel
    input  logic                   i_snp_valid,
    output logic                   o_snp_ready,
    input  logic [            1:0] i_snp_opcode,
    input  logic [LINE_ADDR_W-1:0] i_snp_addr,
    input  logic [   SNP_ID_W-1:0] i_snp_id,

    // Device snoop response channel
    output logic                o_snprsp_valid,
    input  logic                i_snprsp_ready,
    output logic [         1:0] o_snprsp_opcode,
    output logic [SNP_ID_W-1:0] o_snprsp_id,
    output logic [  DATA_W-1:0] o_snprsp_data,

    // Device memory AXI4 master
    output logic               o_dm_arvalid,
    input  logic               i_dm_arready,
    output logic [DM_ID_W-1:0] o_dm_arid,
    output logic [ ADDR_W-1:0] o_dm_araddr,
    output logic [        7:0] o_dm_arlen,
    output logic [        2:0] o_dm_arsize,
    output logic [        1:0] o_dm_arburst,
    input  logic               i_dm_rvalid,
    output logic               o_dm_rready,
    input  logic [DM_ID_W-1:0] i_dm_rid,
    input  logic [ DATA_W-1:0] i_dm_rdata,
    input  logic [        1:0] i_dm_rresp,
    input  logic               i_dm_rlast,
    output logic               o_dm_awvalid,
    input  logic               i_dm_awready,
    output logic [DM_ID_W-1:0] o_dm_awid,
    output logic [ ADDR_W-1:0] o_dm_awaddr,
    output logic [        7:0] o_dm_awlen,
    output logic [        2:0] o_dm_awsize,
    output logic [        1:0] o_dm_awburst,
    output logic               o_dm_wvalid,
    input  logic               i_dm_wready,
    output logic [ DATA_W-1:0] o_dm_wdata,
    output logic [ STRB_W-1:0] o_dm_wstrb,
    output logic               o_dm_wlast,
    input  logic               i_dm_bvalid,
    output logic               o_dm_bready,
    input  logic [DM_ID_W-1:0] i_dm_bid,
    input  logic [        1:0] i_dm_bresp,

    // APB4 register port
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    output logic o_irq
);

  // Configuration and status
  cfg_t                                         cfg;
  logic                                         commit;
  bias_e     [    REGIONS-1:0]                  bias_shadow;
  bias_e     [    REGIONS-1:0]                  bias_live;
  logic      [  NUM_BANKS-1:0]                  bank_init_done;
  logic                                         init_done;
  logic                                         own_busy;
  logic                                         op_start;
  op_cmd_t                                      op_cmd;
  logic                                         op_done;
  logic                                         op_fail;
  walk_ctl_t                                    walk;
  logic      [  NUM_BANKS-1:0]                  walk_done;
  logic      [  NUM_BANKS-1:0]                  walk_mshr_avail;
  logic      [  NUM_BANKS-1:0]                  walk_wbb_avail;
  logic      [  NUM_BANKS-1:0]                  snap_busy;
  logic      [  NUM_BANKS-1:0]                  mshr_match_busy;
  logic      [  NUM_BANKS-1:0]                  wbb_match_busy;
  logic      [  NUM_BANKS-1:0]                  wbb_walk_busy;

  // Port to crossbar
  logic      [  NUM_PORTS-1:0][  NUM_BANKS-1:0] port_req_valid;
  bank_req_t [  NUM_PORTS-1:0][  NUM_BANKS-1:0] port_req;
  logic      [  NUM_PORTS-1:0][  NUM_BANKS-1:0] port_grant;
  logic      [  NUM_PORTS-1:0]                  port_cancel;
  logic      [  NUM_PORTS-1:0]                  port_wdata_valid;
  wdata_t    [  NUM_PORTS-1:0]                  port_wdata;
  logic      [  NUM_PORTS-1:0]                  port_res_valid;
  port_res_t [  NUM_PORTS-1:0]                  port_res;
  logic      [  NUM_PORTS-1:0][     DATA_W-1:0] port_res_data;
  logic      [  NUM_PORTS-1:0]                  rbeat_valid;
  logic      [  NUM_PORTS-1:0][  SPEC_ID_W-1:0] rbeat_id;

  // Crossbar to banks
  logic      [  NUM_BANKS-1:0]                  bank_req_valid;
  bank_req_t [  NUM_BANKS-1:0]                  bank_req;
  logic      [  NUM_BANKS-1:0]                  bank_req_ready;
  logic      [  NUM_BANKS-1:0]                  bank_cancel;
  wdata_t    [  NUM_BANKS-1:0]                  bank_wdata;
  logic      [  NUM_BANKS-1:0]                  bank_res_valid;
  bank_res_t [  NUM_BANKS-1:0]                  bank_res;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] bank_res_data;
  wake_t     [  NUM_BANKS-1:0]                  wake;
  bank_evt_t [  NUM_BANKS-1:0]                  bank_evt;

  // Bias lookups
  logic      [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bias_line;
  bias_e     [  NUM_BANKS-1:0]                  bias;
  logic      [LINE_ADDR_W-1:0]                  snp_bias_line;
  bias_e                                        snp_bias;

  // Tag pipeline and miss tracker
  logic      [  NUM_BANKS-1:0][BANK_LINE_W-1:0] cam_line;
  mshr_cam_t [  NUM_BANKS-1:0]                  cam;
  logic      [  NUM_BANKS-1:0][      MSHRS-1:0] way_held;
  logic      [  NUM_BANKS-1:0]                  mshr_free_avail;
  logic      [  NUM_BANKS-1:0][     MSHR_W-1:0] mshr_free_idx;
  logic      [  NUM_BANKS-1:0][ MSHR_CNT_W-1:0] mshr_free_count;
  logic      [  NUM_BANKS-1:0]                  mshr_cmd_valid;
  mshr_cmd_t [  NUM_BANKS-1:0]                  mshr_cmd;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] mshr_wdata;
  logic      [  NUM_BANKS-1:0]                  fill_valid;
  fill_t     [  NUM_BANKS-1:0]                  fill;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] fill_data;
  logic      [  NUM_BANKS-1:0]                  fill_ready;
  logic      [  NUM_BANKS-1:0]                  fill_done_valid;
  logic      [  NUM_BANKS-1:0][     MSHR_W-1:0] fill_done_idx;

  // Miss tracker to host, device memory and ports
  logic      [  NUM_BANKS-1:0]                  rd_valid;
  req_rd_t   [  NUM_BANKS-1:0]                  rd;
  logic      [  NUM_BANKS-1:0]                  rd_take;
  logic      [  NUM_BANKS-1:0]                  mshr_ev_valid;
  req_ev_t   [  NUM_BANKS-1:0]                  mshr_ev;
  logic      [  NUM_BANKS-1:0]                  mshr_ev_take;
  logic      [  NUM_BANKS-1:0]                  mshr_ev_done;
  logic      [  NUM_BANKS-1:0]                  go_valid;
  logic      [  NUM_BANKS-1:0][     MSHR_W-1:0] go_idx;
  go_kind_e  [  NUM_BANKS-1:0]                  go_kind;
  logic      [  NUM_BANKS-1:0]                  host_data_valid;
  logic      [  NUM_BANKS-1:0][     MSHR_W-1:0] host_data_idx;
  logic      [     DATA_W-1:0]                  host_data;
  logic      [  NUM_BANKS-1:0]                  dm_rd_valid;
  dm_rd_t    [  NUM_BANKS-1:0]                  dm_rd;
  logic      [  NUM_BANKS-1:0]                  dm_rd_ready;
  logic      [  NUM_BANKS-1:0]                  dm_rdata_valid;
  logic      [  NUM_BANKS-1:0]                  dm_rdata_ready;
  logic      [     MSHR_W-1:0]                  dm_rdata_idx;
  logic      [     DATA_W-1:0]                  dm_rdata;
  logic                                         dm_rdata_err;
  logic      [  NUM_BANKS-1:0]                  dlv_valid;
  dlv_t      [  NUM_BANKS-1:0]                  dlv;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] dlv_data;
  logic      [  NUM_BANKS-1:0]                  dlv_ready;

  // Speculation tracker
  logic      [  NUM_PORTS-1:0]                  spec_avail;
  logic      [  NUM_PORTS-1:0][  SPEC_ID_W-1:0] spec_id;
  logic      [  NUM_PORTS-1:0]                  spec_alloc_valid;
  logic      [  NUM_PORTS-1:0][    GMSHR_W-1:0] spec_alloc_mshr;
  epoch_t    [  NUM_PORTS-1:0]                  spec_alloc_epoch;
  logic      [  NUM_BANKS-1:0]                  commit_valid;
  logic      [  NUM_BANKS-1:0][     MSHR_W-1:0] commit_idx;
  logic      [  NUM_BANKS-1:0]                  squash_valid;
  logic      [  NUM_BANKS-1:0][     MSHR_W-1:0] squash_idx;
  epoch_t    [  NUM_BANKS-1:0][      MSHRS-1:0] epoch;
  logic      [  NUM_PORTS-1:0]                  squash_evt;

  // Writeback buffers
  logic      [  NUM_BANKS-1:0][BANK_LINE_W-1:0] wbb_cam_line;
  wbb_cam_t  [  NUM_BANKS-1:0]                  wbb_cam;
  logic      [  NUM_BANKS-1:0]                  wbb_free_avail;
  logic      [  NUM_BANKS-1:0][      WBB_W-1:0] wbb_free_idx;
  logic      [  NUM_BANKS-1:0]                  vict_valid;
  vict_t     [  NUM_BANKS-1:0]                  vict;
  logic      [  NUM_BANKS-1:0]                  vict_data_valid;
  logic      [  NUM_BANKS-1:0][      WBB_W-1:0] vict_data_idx;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] vict_data;
  logic      [  NUM_BANKS-1:0]                  wbb_snp_valid;
  logic      [  NUM_BANKS-1:0][      WBB_W-1:0] wbb_snp_idx;
  snp_op_e   [  NUM_BANKS-1:0]                  wbb_snp_op;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] wbb_snp_data;
  logic      [  NUM_BANKS-1:0]                  wbb_ev_valid;
  req_ev_t   [  NUM_BANKS-1:0]                  wbb_ev;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] wbb_ev_data;
  logic      [  NUM_BANKS-1:0]                  wbb_ev_take;
  logic      [  NUM_BANKS-1:0]                  wbb_ev_done;
  logic      [  NUM_BANKS-1:0]                  dm_wr_valid;
  dm_wr_t    [  NUM_BANKS-1:0]                  dm_wr;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] dm_wr_data;
  logic      [  NUM_BANKS-1:0]                  dm_wr_ready;
  logic      [  NUM_BANKS-1:0]                  dm_b_valid;
  logic      [      WBB_W-1:0]                  dm_b_idx;
  logic                                         dm_b_err;

  // Snoop engine
  logic      [  NUM_BANKS-1:0]                  snp_chk_valid;
  logic      [BANK_LINE_W-1:0]                  snp_chk_line;
  snp_op_e                                      snp_chk_op;
  snp_chk_t  [  NUM_BANKS-1:0]                  snp_chk;
  logic      [     SNOOPS-1:0]                  snp_pend_valid;
  logic      [     SNOOPS-1:0][LINE_ADDR_W-1:0] snp_pend_line;
  logic                                         snp_new_valid;
  logic      [LINE_ADDR_W-1:0]                  snp_new_line;
  logic      [  NUM_BANKS-1:0]                  snp_op_valid;
  snp_op_t   [  NUM_BANKS-1:0]                  snp_op;
  logic      [  NUM_BANKS-1:0]                  snp_op_ready;
  logic      [  NUM_BANKS-1:0]                  snp_res_valid;
  snp_res_t  [  NUM_BANKS-1:0]                  snp_res;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] snp_res_data;

  // Data arrays
  logic      [  NUM_BANKS-1:0]                  data_en;
  logic      [  NUM_BANKS-1:0]                  data_we;
  logic      [  NUM_BANKS-1:0][      SET_W-1:0] data_set;
  logic      [  NUM_BANKS-1:0][   NUM_WAYS-1:0] data_way_en;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] data_wdata;
  logic      [  NUM_BANKS-1:0][     DATA_W-1:0] data_rdata;

  // Errors and events
  logic                                         host_req_proto_err;
  logic                                         snoop_proto_err;
  logic      [  NUM_BANKS-1:0]                  mshr_proto_err;
  logic      [  NUM_BANKS-1:0]                  dm_rd_err;
  logic      [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] dm_rd_err_line;
  logic      [  NUM_BANKS-1:0]                  dm_wr_err;
  logic      [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] dm_wr_err_line;
  logic      [  NUM_BANKS-1:0]                  retry_evt;
  logic                                         proto_err;
  logic                                         dm_rd_err_any;
  logic      [LINE_ADDR_W-1:0]                  dm_rd_err_addr;
  logic                                         dm_wr_err_any;
  logic      [LINE_ADDR_W-1:0]                  dm_wr_err_addr;

  assign init_done = &bank_init_done;

  // MSHR claimants between the ports and to the banks
  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] port_mshr_wait_any;
  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] port_mshr_oldest_valid;
  claim_age_t [NUM_PORTS-1:0][NUM_BANKS-1:0] port_mshr_oldest_age;
  logic       [NUM_BANKS-1:0]                mshr_waiting;
  logic       [NUM_BANKS-1:0]                mshr_claimant;

  always_comb begin
    mshr_waiting  = '0;
    mshr_claimant = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mshr_waiting |= port_mshr_wait_any[p];
      mshr_claimant |= port_mshr_oldest_valid[p];
    end
  end

  // Lookup ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    rdc_port #(
        .AXI_ID_W(AXI_ID_W),
        .PORT    (p)
    ) u_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_init_done        (init_done),
        .i_part             (cfg.port_part[p]),
        .i_axi_arvalid      (i_axi_arvalid[p]),
        .o_axi_arready      (o_axi_arready[p]),
        .i_axi_arid         (i_axi_arid[p]),
        .i_axi_araddr       (i_axi_araddr[p]),
        .i_axi_arlen        (i_axi_arlen[p]),
        .i_axi_arsize       (i_axi_arsize[p]),
        .i_axi_arburst      (i_axi_arburst[p]),
        .o_axi_rvalid       (o_axi_rvalid[p]),
        .i_axi_rready       (i_axi_rready[p]),
        .o_axi_rid          (o_axi_rid[p]),
        .o_axi_rdata        (o_axi_rdata[p]),
        .o_axi_rresp        (o_axi_rresp[p]),
        .o_axi_rlast        (o_axi_rlast[p]),
        .o_axi_ruser        (o_axi_ruser[p]),
        .i_axi_awvalid      (i_axi_awvalid[p]),
        .o_axi_awready      (o_axi_awready[p]),
        .i_axi_awid         (i_axi_awid[p]),
        .i_axi_awaddr       (i_axi_awaddr[p]),
        .i_axi_awlen        (i_axi_awlen[p]),
        .i_axi_awsize       (i_axi_awsize[p]),
        .i_axi_awburst      (i_axi_awburst[p]),
        .i_axi_wvalid       (i_axi_wvalid[p]),
        .o_axi_wready       (o_axi_wready[p]),
        .i_axi_wdata        (i_axi_wdata[p]),
        .i_axi_wstrb        (i_axi_wstrb[p]),
        .i_axi_wlast        (i_axi_wlast[p]),
        .o_axi_bvalid       (o_axi_bvalid[p]),
        .i_axi_bready       (i_axi_bready[p]),
        .o_axi_bid          (o_axi_bid[p]),
        .o_axi_bresp        (o_axi_bresp[p]),
        .o_req_valid        (port_req_valid[p]),
        .o_req              (port_req[p]),
        .i_req_grant        (port_grant[p]),
        .o_req_cancel       (port_cancel[p]),
        .o_wdata_valid      (port_wdata_valid[p]),
        .o_wdata            (port_wdata[p]),
        .i_res_valid        (port_res_valid[p]),
        .i_res              (port_res[p]),
        .i_res_data         (port_res_data[p]),
        .i_wake             (wake),
        .o_mshr_wait_any    (port_mshr_wait_any[p]),
        .o_mshr_oldest_valid(port_mshr_oldest_valid[p]),
        .o_mshr_oldest_age  (port_mshr_oldest_age[p]),
        .i_mshr_oldest_valid(port_mshr_oldest_valid),
        .i_mshr_oldest_age  (port_mshr_oldest_age),
        .o_rbeat_valid      (rbeat_valid[p]),
        .o_rbeat_id         (rbeat_id[p])
    );
  end

  // Port and bank crossbar
  rdc_dispatch u_dispatch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    rdc_tag_bank #(
        .BANK(BANK_W'(b))
    ) u_tag_bank (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (bank_init_done[b]),
        .i_way_mask       (cfg.way_mask),
        .i_req_valid      (bank_req_valid[b]),
        .i_req            (bank_req[b]),
        .o_req_ready      (bank_req_ready[b]),
        .i_req_cancel     (bank_cancel[b]),
        .i_wdata          (bank_wdata[b]),
        .o_res_valid      (bank_res_valid[b]),
        .o_res            (bank_res[b]),
        .o_res_data       (bank_res_data[b]),
        .o_bias_line      (bias_line[b]),
        .i_bias           (bias[b]),
        .o_cam_line       (cam_line[b]),
        .i_cam            (cam[b]),
        .i_way_held       (way_held[b]),
        .i_mshr_free_avail(mshr_free_avail[b]),
        .i_mshr_free_idx  (mshr_free_idx[b]),
        .o_mshr_cmd_valid (mshr_cmd_valid[b]),
        .o_mshr_cmd       (mshr_cmd[b]),
        .o_mshr_wdata     (mshr_wdata[b]),
        .i_fill_valid     (fill_valid[b]),
        .i_fill           (fill[b]),
        .i_fill_data      (fill_data[b]),
        .o_fill_ready     (fill_ready[b]),
        .o_fill_done_valid(fill_done_valid[b]),
        .o_fill_done_idx  (fill_done_idx[b]),
        .o_wbb_cam_line   (wbb_cam_line[b]),
        .i_wbb_cam        (wbb_cam[b]),
        .i_wbb_free_avail (wbb_free_avail[b]),
        .i_wbb_free_idx   (wbb_free_idx[b]),
        .o_vict_valid     (vict_valid[b]),
        .o_vict           (vict[b]),
        .o_vict_data_valid(vict_data_valid[b]),
        .o_vict_data_idx  (vict_data_idx[b]),
        .o_vict_data      (vict_data[b]),
        .o_wbb_snp_valid  (wbb_snp_valid[b]),
        .o_wbb_snp_idx    (wbb_snp_idx[b]),
        .o_wbb_snp_op     (wbb_snp_op[b]),
        .i_wbb_snp_data   (wbb_snp_data[b]),
        .i_snp_valid      (snp_op_valid[b]),
        .i_snp            (snp_op[b]),
        .o_snp_ready      (snp_op_ready[b]),
        .o_snp_res_valid  (snp_res_valid[b]),
        .o_snp_res        (snp_res[b]),
        .o_snp_res_data   (snp_res_data[b]),
        .o_data_en        (data_en[b]),
        .o_data_we        (data_we[b]),
        .o_data_set       (data_set[b]),
        .o_data_way_en    (data_way_en[b]),
        .o_data_wdata     (data_wdata[b]),
        .i_data_rdata     (data_rdata[b]),
        .o_evt            (bank_evt[b]),
        .i_walk           (walk),
        .i_walk_mshr_avail(walk_mshr_avail[b]),
        .i_walk_wbb_avail (walk_wbb_avail[b]),
        .o_walk_done      (walk_done[b]),
        .o_wake_hold      (wake[b].hold),
        .o_wake_line      (wake[b].line),
        .o_wake_line_key  (wake[b].line_key),
        .i_mshr_waiting   (mshr_waiting[b]),
        .i_mshr_claimant  (mshr_claimant[b]),
        .i_mshr_free_count(mshr_free_count[b]),
        .o_wake_mshr_grant(wake[b].mshr_grant),
        .i_snp_pend_valid (snp_pend_valid),
        .i_snp_pend_line  (snp_pend_line),
        .i_snp_new_valid  (snp_new_valid),
        .i_snp_new_line   (snp_new_line)
    );

    rdc_data_bank u_data_bank (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_en    (data_en[b]),
        .i_we    (data_we[b]),
        .i_way_en(data_way_en[b]),
        .i_set   (data_set[b]),
        .i_wdata (data_wdata[b]),
        .o_rdata (data_rdata[b])
    );

    rdc_mshr_slice #(
        .BANK(BANK_W'(b))
    ) u_mshr_slice (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_cam_line       (cam_line[b]),
        .o_cam            (cam[b]),
        .o_way_held       (way_held[b]),
        .o_free_avail     (mshr_free_avail[b]),
        .o_free_idx       (mshr_free_idx[b]),
        .i_cmd_valid      (mshr_cmd_valid[b]),
        .i_cmd            (mshr_cmd[b]),
        .i_cmd_wdata      (mshr_wdata[b]),
        .o_fill_valid     (fill_valid[b]),
        .o_fill           (fill[b]),
        .o_fill_data      (fill_data[b]),
        .i_fill_ready     (fill_ready[b]),
        .i_fill_done_valid(fill_done_valid[b]),
        .i_fill_done_idx  (fill_done_idx[b]),
        .o_rd_valid       (rd_valid[b]),
        .o_rd             (rd[b]),
        .i_rd_take        (rd_take[b]),
        .o_ev_valid       (mshr_ev_valid[b]),
        .o_ev             (mshr_ev[b]),
        .i_ev_take        (mshr_ev_take[b]),
        .i_ev_done        (mshr_ev_done[b]),
        .i_go_valid       (go_valid[b]),
        .i_go_idx         (go_idx[b]),
        .i_go_kind        (go_kind[b]),
        .i_data_valid     (host_data_valid[b]),
        .i_data_idx       (host_data_idx[b]),
        .i_data           (host_data),
        .o_dm_rd_valid    (dm_rd_valid[b]),
        .o_dm_rd          (dm_rd[b]),
        .i_dm_rd_ready    (dm_rd_ready[b]),
        .i_dm_rdata_valid (dm_rdata_valid[b]),
        .o_dm_rdata_ready (dm_rdata_ready[b]),
        .i_dm_rdata_idx   (dm_rdata_idx),
        .i_dm_rdata       (dm_rdata),
        .i_dm_rdata_err   (dm_rdata_err),
        .o_dlv_valid      (dlv_valid[b]),
        .o_dlv            (dlv[b]),
        .o_dlv_data       (dlv_data[b]),
        .i_dlv_ready      (dlv_ready[b]),
        .o_commit_valid   (commit_valid[b]),
        .o_commit_idx     (commit_idx[b]),
        .o_squash_valid   (squash_valid[b]),
        .o_squash_idx     (squash_idx[b]),
        .o_epoch          (epoch[b]),
        .i_snp_chk_valid  (snp_chk_valid[b]),
        .i_snp_chk_line   (snp_chk_line),
        .i_snp_chk_op     (snp_chk_op),
        .o_snp_chk        (snp_chk[b]),
        .o_free_count     (mshr_free_count[b]),
        .o_wake_mshr      (wake[b].mshr),
        .o_proto_err      (mshr_proto_err[b]),
        .o_dm_rd_err      (dm_rd_err[b]),
        .o_dm_rd_err_line (dm_rd_err_line[b]),
        .o_retry_evt      (retry_evt[b]),
        .i_walk           (walk),
        .i_walk_quota     (cfg.walk_quota),
        .o_walk_avail     (walk_mshr_avail[b]),
        .o_snap_busy      (snap_busy[b]),
        .o_match_busy     (mshr_match_busy[b])
    );

    rdc_wbb #(
        .BANK(BANK_W'(b))
    ) u_wbb (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_cam_line       (wbb_cam_line[b]),
        .o_cam            (wbb_cam[b]),
        .o_free_avail     (wbb_free_avail[b]),
        .o_free_idx       (wbb_free_idx[b]),
        .i_snp_op_valid   (snp_op_valid[b]),
        .i_snp_op_ready   (snp_op_ready[b]),
        .i_vict_valid     (vict_valid[b]),
        .i_vict           (vict[b]),
        .i_vict_data_valid(vict_data_valid[b]),
        .i_vict_data_idx  (vict_data_idx[b]),
        .i_vict_data      (vict_data[b]),
        .i_snp_valid      (wbb_snp_valid[b]),
        .i_snp_idx        (wbb_snp_idx[b]),
        .i_snp_op         (wbb_snp_op[b]),
        .o_snp_data       (wbb_snp_data[b]),
        .o_ev_valid       (wbb_ev_valid[b]),
        .o_ev             (wbb_ev[b]),
        .o_ev_data        (wbb_ev_data[b]),
        .i_ev_take        (wbb_ev_take[b]),
        .i_ev_done        (wbb_ev_done[b]),
        .o_dm_wr_valid    (dm_wr_valid[b]),
        .o_dm_wr          (dm_wr[b]),
        .o_dm_wr_data     (dm_wr_data[b]),
        .i_dm_wr_ready    (dm_wr_ready[b]),
        .i_dm_b_valid     (dm_b_valid[b]),
        .i_dm_b_idx       (dm_b_idx),
        .i_dm_b_err       (dm_b_err),
        .o_wake_wbb_any   (wake[b].wbb_any),
        .o_wake_wbb       (wake[b].wbb),
        .o_dm_wr_err      (dm_wr_err[b]),
        .o_dm_wr_err_line (dm_wr_err_line[b]),
        .i_walk           (walk),
        .i_walk_quota     (cfg.walk_quota),
        .o_walk_avail     (walk_wbb_avail[b]),
        .o_match_busy     (wbb_match_busy[b]),
        .o_walk_busy      (wbb_walk_busy[b])
    );
  end

  // Host request lanes and response routing
  rdc_host_req u_host_req (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (rd_valid),
      .i_rd            (rd),
      .o_rd_take       (rd_take),
      .i_wbb_ev_valid  (wbb_ev_valid),
      .i_wbb_ev        (wbb_ev),
      .i_wbb_ev_data   (wbb_ev_data),
      .o_wbb_ev_take   (wbb_ev_take),
      .o_wbb_ev_done   (wbb_ev_done),
      .i_mshr_ev_valid (mshr_ev_valid),
      .i_mshr_ev       (mshr_ev),
      .o_mshr_ev_take  (mshr_ev_take),
      .o_mshr_ev_done  (mshr_ev_done),
      .i_snp_pend_valid(snp_pend_valid),
      .i_snp_pend_line (snp_pend_line),
      .i_snp_new_valid (snp_new_valid),
      .i_snp_new_line  (snp_new_line),
      .o_req_rd_valid  (o_req_rd_valid),
      .i_req_rd_ready  (i_req_rd_ready),
      .o_req_rd_opcode (o_req_rd_opcode),
      .o_req_rd_addr   (o_req_rd_addr),
      .o_req_rd_tag    (o_req_rd_tag),
      .o_req_ev_valid  (o_req_ev_valid),
      .i_req_ev_ready  (i_req_ev_ready),
      .o_req_ev_opcode (o_req_ev_opcode),
      .o_req_ev_addr   (o_req_ev_addr),
      .o_req_ev_data   (o_req_ev_data),
      .i_rsp_go_valid  (i_rsp_go_valid),
      .i_rsp_go_tag    (i_rsp_go_tag),
      .i_rsp_go_kind   (i_rsp_go_kind),
      .i_rsp_data_valid(i_rsp_data_valid),
      .i_rsp_data_tag  (i_rsp_data_tag),
      .i_rsp_data      (i_rsp_data),
      .o_rsp_ready     (o_rsp_ready),
      .o_go_valid      (go_valid),
      .o_go_idx        (go_idx),
      .o_go_kind       (go_kind),
      .o_data_valid    (host_data_valid),
      .o_data_idx      (host_data_idx),
      .o_data          (host_data),
      .o_proto_err     (host_req_proto_err)
  );

  // Device memory master
  rdc_dmem_master u_dmem_master (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (dm_rd_valid),
      .i_rd         (dm_rd),
      .o_rd_ready   (dm_rd_ready),
      .o_rdata_valid(dm_rdata_valid),
      .i_rdata_ready(dm_rdata_ready),
      .o_rdata_idx  (dm_rdata_idx),
      .o_rdata      (dm_rdata),
      .o_rdata_err  (dm_rdata_err),
      .i_wr_valid   (dm_wr_valid),
      .i_wr         (dm_wr),
      .i_wr_data    (dm_wr_data),
      .o_wr_ready   (dm_wr_ready),
      .o_b_valid    (dm_b_valid),
      .o_b_idx      (dm_b_idx),
      .o_b_err      (dm_b_err),
      .o_dm_arvalid (o_dm_arvalid),
      .i_dm_arready (i_dm_arready),
      .o_dm_arid    (o_dm_arid),
      .o_dm_araddr  (o_dm_araddr),
      .o_dm_arlen   (o_dm_arlen),
      .o_dm_arsize  (o_dm_arsize),
      .o_dm_arburst (o_dm_arburst),
      .i_dm_rvalid  (i_dm_rvalid),
      .o_dm_rready  (o_dm_rready),
      .i_dm_rid     (i_dm_rid),
      .i_dm_rdata   (i_dm_rdata),
      .i_dm_rresp   (i_dm_rresp),
      .i_dm_rlast   (i_dm_rlast),
      .o_dm_awvalid (o_dm_awvalid),
      .i_dm_awready (i_dm_awready),
      .o_dm_awid    (o_dm_awid),
      .o_dm_awaddr  (o_dm_awaddr),
      .o_dm_awlen   (o_dm_awlen),
      .o_dm_awsize  (o_dm_awsize),
      .o_dm_awburst (o_dm_awburst),
      .o_dm_wvalid  (o_dm_wvalid),
      .i_dm_wready  (i_dm_wready),
      .o_dm_wdata   (o_dm_wdata),
      .o_dm_wstrb   (o_dm_wstrb),
      .o_dm_wlast   (o_dm_wlast),
      .i_dm_bvalid  (i_dm_bvalid),
      .o_dm_bready  (o_dm_bready),
      .i_dm_bid     (i_dm_bid),
      .i_dm_bresp   (i_dm_bresp)
  );

  // Speculation tracker
  rdc_spec u_spec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_id_avail    (spec_avail),
      .o_id          (spec_id),
      .i_alloc_valid (spec_alloc_valid),
      .i_alloc_mshr  (spec_alloc_mshr),
      .i_alloc_epoch (spec_alloc_epoch),
      .i_rbeat_valid (rbeat_valid),
      .i_rbeat_id    (rbeat_id),
      .i_commit_valid(commit_valid),
      .i_commit_idx  (commit_idx),
      .i_squash_valid(squash_valid),
      .i_squash_idx  (squash_idx),
      .i_epoch       (epoch),
      .o_spec_valid  (o_spec_valid),
      .o_spec_squash (o_spec_squash),
      .o_spec_id     (o_spec_id),
      .o_squash_evt  (squash_evt)
  );

  // Snoop engine
  rdc_snoop u_snoop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done),
      .i_snp_valid      (i_snp_valid),
      .o_snp_ready      (o_snp_ready),
      .i_snp_opcode     (i_snp_opcode),
      .i_snp_addr       (i_snp_addr),
      .i_snp_id         (i_snp_id),
      .o_snprsp_valid   (o_snprsp_valid),
      .i_snprsp_ready   (i_snprsp_ready),
      .o_snprsp_opcode  (o_snprsp_opcode),
      .o_snprsp_id      (o_snprsp_id),
      .o_snprsp_data    (o_snprsp_data),
      .o_bias_line      (snp_bias_line),
      .i_bias           (snp_bias),
      .o_chk_valid      (snp_chk_valid),
      .o_chk_line       (snp_chk_line),
      .o_chk_op         (snp_chk_op),
      .i_chk            (snp_chk),
      .o_op_valid       (snp_op_valid),
      .o_op             (snp_op),
      .i_op_ready       (snp_op_ready),
      .i_res_valid      (snp_res_valid),
      .i_res            (snp_res),
      .i_res_data       (snp_res_data),
      .i_fill_done_valid(fill_done_valid),
      .i_fill_done_idx  (fill_done_idx),
      .i_wake           (wake),
      .o_pend_valid     (snp_pend_valid),
      .o_pend_line      (snp_pend_line),
      .o_proto_err      (snoop_proto_err)
  );

  // Take the line of a snoop being accepted straight from the block inputs.
  // It is compared by the banks and the host request unit in the same cycle,
  // and passing it through the snoop engine's layout would cost that path
  // the engine's port delays on both sides.
  assign snp_new_valid = i_snp_valid && o_snp_ready;
  assign snp_new_line  = i_snp_addr;

  // Ownership unit
  rdc_own u_own (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hdm_base       (cfg.hdm_base),
      .i_commit         (commit),
      .i_bias_shadow    (bias_shadow),
      .i_bank_line      (bias_line),
      .o_bank_bias      (bias),
      .i_snp_line       (snp_bias_line),
      .o_snp_bias       (snp_bias),
      .o_bias_live      (bias_live),
      .o_busy           (own_busy),
      .i_op_start       (op_start),
      .i_op_cmd         (op_cmd),
      .i_walk_done      (walk_done),
      .i_snap_busy      (snap_busy),
      .i_mshr_match_busy(mshr_match_busy),
      .i_wbb_match_busy (wbb_match_busy),
      .i_wbb_walk_busy  (wbb_walk_busy),
      .i_dm_wr_err      (dm_wr_err_any),
      .o_walk           (walk),
      .o_op_done        (op_done),
      .o_op_fail        (op_fail)
  );

  // Error collection
  always_comb begin
    proto_err      = host_req_proto_err | snoop_proto_err | (|mshr_proto_err);
    dm_rd_err_any  = |dm_rd_err;
    dm_wr_err_any  = |dm_wr_err;
    dm_rd_err_addr = '0;
    dm_wr_err_addr = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (dm_rd_err[b]) begin
        dm_rd_err_addr = dm_rd_err_line[b];
      end
      if (dm_wr_err[b]) begin
        dm_wr_err_addr = dm_wr_err_line[b];
      end
    end
  end

  // Register block
  rdc_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_psel      (i_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr),
      .i_apb_pwdata    (i_apb_pwdata),
      .i_apb_pstrb     (i_apb_pstrb),
      .i_apb_pprot     (i_apb_pprot),
      .o_apb_pready    (o_apb_pready),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_cfg           (cfg),
      .o_commit        (commit),
      .o_bias_shadow   (bias_shadow),
      .i_bias_live     (bias_live),
      .i_init_done     (init_done),
      .i_busy          (own_busy),
      .i_proto_err     (proto_err),
      .i_dm_rd_err     (dm_rd_err_any),
      .i_dm_rd_err_line(dm_rd_err_addr),
      .i_dm_wr_err     (dm_wr_err_any),
      .i_dm_wr_err_line(dm_wr_err_addr),
      .i_bank_evt      (bank_evt),
      .i_squash_evt    (squash_evt),
      .i_retry_evt     (retry_evt),
      .o_irq           (o_irq),
      .o_op_start      (op_start),
      .o_op_cmd        (op_cmd),
      .i_op_done       (op_done),
      .i_op_fail       (op_fail)
  );

endmodule

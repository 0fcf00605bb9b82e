// APB4 master

module rdc_apb_master
  import rdc_pkg::APB_ADDR_W;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [          31:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic                  i_pready,
    input  logic [          31:0] i_prdata,
    input  logic                  i_pslverr
);

  localparam int TIMEOUT_CYCLES = 1000;

  // Serialize callers
  bit busy;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    busy = 1'b0;
  end

  // Run one transfer
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [31:0] write_data, input logic [3:0] strobe,
                          output logic [31:0] read_data, output logic slave_error);
    int waited;
    while (busy) @(posedge i_clk);
    busy = 1'b1;

    // Drive the setup phase from the falling edge. Verilator can order the
    // release of a previous transfer, made at the same rising edge, after
    // this transfer's select and drop it.
    @(negedge i_clk);
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= address;
    o_pwdata <= write ? write_data : '0;
    o_pstrb <= write ? strobe : '0;
    o_pprot <= 3'b000;
    @(posedge i_clk);

    // Drive the access phase and wait for PREADY
    o_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        rdc_tb_pkg::tb_error($sformatf("APB transfer to 0x%0h got no PREADY", address));
        break;
      end
    end while (!(i_pready === 1'b1));
    read_data = i_prdata;
    if (rdc_tb_pkg::verbose) begin
      $display("APB %s 0x%0h: 0x%08h%s", rdc_tb_pkg::pick(write, "write", "read"), address,
               write ? write_data : i_prdata, rdc_tb_pkg::pick(i_pslverr, " PSLVERR", ""));
    end
    slave_error = i_pslverr;
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hf);
    logic [31:0] unused_data;
    logic slave_error;
    transfer(1'b1, address, data, strobe, unused_data, slave_error);
    if (slave_error !== 1'b0) begin
      rdc_tb_pkg::tb_error($sformatf("APB write to 0x%0h answered PSLVERR", address));
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    logic slave_error;
    transfer(1'b0, address, '0, '0, data, slave_error);
    if (slave_error !== 1'b0) begin
      rdc_tb_pkg::tb_error($sformatf("APB read of 0x%0h answered PSLVERR", address));
    end
  endtask

  task automatic expect_value(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                              input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      rdc_tb_pkg::tb_error($sformatf(
                           "APB read of 0x%0h gave 0x%08h, expected 0x%08h (mask 0x%08h)",
                           address,
                           data,
                           expected,
                           mask
                           ));
    end
  endtask

  // Protocol checks
  property p_stable_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) (o_psel && o_penable && !i_pready) |=>
      (o_psel && o_penable && $stable(
        o_paddr
    ) && $stable(
        o_pwrite
    ) && $stable(
        o_pwdata
    ));
  endproperty
  a_stable_in_access :
  assert property (p_stable_in_access)
  else rdc_tb_pkg::tb_error("APB master changed a transfer in its access phase");

  a_pready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_psel && o_penable) |-> !$isunknown(
      i_pready
  ))
  else rdc_tb_pkg::tb_error("PREADY unknown in an access phase");

endmodule

rtl/macros/fakeregfile_64x64.sv
rtl/rdc_pkg.sv
rtl/rdc_sram_1r1w.sv
rtl/rdc_fifo.sv
rtl/rdc_rr_arb.sv
rtl/rdc_port_queue.sv
rtl/rdc_port_resp.sv
rtl/rdc_port_split.sv
rtl/rdc_port_wdata.sv
rtl/rdc_port_oldest.sv
rtl/rdc_port_wake.sv
rtl/rdc_port.sv
formal/rdc_port_fv.sv
formal/rdc_port_fv_tb.sv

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
rtl/rdc_dispatch.sv
dv/unit/rdc_port_tb.sv

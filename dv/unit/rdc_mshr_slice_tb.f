rtl/rdc_pkg.sv
rtl/rdc_sram_sp.sv
rtl/rdc_fifo.sv
rtl/rdc_mshr_pkg.sv
rtl/rdc_rr_arb.sv
rtl/rdc_mshr_fbuf.sv
rtl/rdc_mshr_table.sv
rtl/rdc_mshr_lookup.sv
rtl/rdc_mshr_pick.sv
rtl/rdc_mshr_issue.sv
rtl/rdc_mshr_read.sv
rtl/rdc_mshr_slice.sv
dv/unit/rdc_mshr_slice_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_sram_sp.sv
rtl/macros/fakeram7_64x256.sv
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
formal/rdc_mshr_slice_fv.sv
formal/rdc_mshr_slice_fv_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_wbb.sv
formal/rdc_wbb_fv.sv
formal/rdc_wbb_fv_tb.sv

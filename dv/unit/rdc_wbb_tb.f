rtl/rdc_pkg.sv
rtl/rdc_wbb.sv
dv/unit/rdc_wbb_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_own.sv
formal/rdc_own_fv.sv
formal/rdc_own_fv_tb.sv

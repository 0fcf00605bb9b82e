rtl/rdc_pkg.sv
rtl/rdc_own.sv
dv/unit/rdc_own_tb.sv

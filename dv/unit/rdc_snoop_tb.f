rtl/rdc_pkg.sv
rtl/rdc_wbb.sv
rtl/rdc_snoop.sv
dv/unit/rdc_snoop_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_snoop.sv
formal/rdc_snoop_fv.sv
formal/rdc_snoop_fv_tb.sv

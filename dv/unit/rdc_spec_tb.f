rtl/rdc_pkg.sv
rtl/rdc_rr_arb.sv
rtl/rdc_spec_port.sv
rtl/rdc_spec.sv
dv/unit/rdc_spec_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_rr_arb.sv
rtl/rdc_spec_port.sv
formal/rdc_spec_port_progress_fv.sv
formal/rdc_spec_port_progress_fv_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_rr_arb.sv
rtl/rdc_host_req.sv
dv/unit/rdc_host_req_tb.sv

rtl/rdc_rr_arb.sv
formal/rdc_rr_arb_fv.sv
formal/rdc_rr_arb_fv_tb.sv

rtl/rdc_pkg.sv
rtl/rdc_rr_arb.sv
rtl/rdc_dmem_master.sv
dv/unit/rdc_dmem_master_tb.sv

-f rtl/rdc_top.f
-f rtl/rdc_macros_sim.f
+incdir+dv/tb
dv/tb/rdc_ref_pkg.sv
dv/tb/rdc_tb_pkg.sv
dv/tb/rdc_lookup_model.sv
dv/tb/rdc_host_model.sv
dv/tb/rdc_apb_master.sv
dv/tb/rdc_dmem_model.sv
dv/tb/rdc_host_agent.sv
dv/tb/rdc_lookup_bfm.sv
dv/tb/rdc_cover.sv
dv/tb/rdc_tb.sv

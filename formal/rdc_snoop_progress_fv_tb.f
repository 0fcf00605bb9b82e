rtl/rdc_pkg.sv
rtl/rdc_snoop.sv
formal/rdc_snoop_progress_fv.sv
formal/rdc_snoop_progress_fv_tb.sv

dv/tb/rdc_ref_pkg.sv
dv/tests/rdc_ref_selftest.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_rr_arb.sv rdc_spec_port.sv rdc_spec_port_fv.sv --top rdc_spec_port_fv
prep -top rdc_spec_port_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_rr_arb.sv
../rtl/rdc_spec_port.sv
rdc_spec_port_fv.sv

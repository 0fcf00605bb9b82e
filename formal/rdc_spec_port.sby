[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL rdc_pkg.sv rdc_rr_arb.sv rdc_spec_port.sv rdc_spec_port_fv.sv --top rdc_spec_port_fv
cover: read_slang -DFORMAL rdc_pkg.sv rdc_rr_arb.sv rdc_spec_port.sv rdc_spec_port_fv.sv --top rdc_spec_port_fv -G LIVE_IDS=3
prep -top rdc_spec_port_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_rr_arb.sv
../rtl/rdc_spec_port.sv
rdc_spec_port_fv.sv

[tasks]
prove
passes
cover

[options]
prove: mode prove
prove: depth 3
passes: mode bmc
passes: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
passes: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL rdc_pkg.sv rdc_rr_arb.sv rdc_spec_port.sv rdc_spec_port_progress_fv.sv --top rdc_spec_port_progress_fv
passes: read_slang -DFORMAL rdc_pkg.sv rdc_rr_arb.sv rdc_spec_port.sv rdc_spec_port_progress_fv.sv --top rdc_spec_port_progress_fv -G LIVE_IDS=3 -G CHECK_PASSES=1
cover: read_slang -DFORMAL rdc_pkg.sv rdc_rr_arb.sv rdc_spec_port.sv rdc_spec_port_progress_fv.sv --top rdc_spec_port_progress_fv -G LIVE_IDS=3
prep -top rdc_spec_port_progress_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_rr_arb.sv
../rtl/rdc_spec_port.sv
rdc_spec_port_progress_fv.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 9

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_wbb.sv rdc_wbb_fv.sv --top rdc_wbb_fv
prep -top rdc_wbb_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_wbb.sv
rdc_wbb_fv.sv

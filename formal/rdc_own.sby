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
read_slang -DFORMAL rdc_pkg.sv rdc_own.sv rdc_own_fv.sv --top rdc_own_fv
prep -top rdc_own_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_own.sv
rdc_own_fv.sv

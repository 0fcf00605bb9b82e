[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_snoop.sv rdc_snoop_fv.sv --top rdc_snoop_fv
prep -top rdc_snoop_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_snoop.sv
rdc_snoop_fv.sv

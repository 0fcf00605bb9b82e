[tasks]
prove
cover
progress

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10
progress: mode cover
progress: depth 21

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
progress: smtbmc yices

[script]
~progress: read_slang -DFORMAL rdc_pkg.sv rdc_snoop.sv rdc_snoop_fv.sv --top rdc_snoop_fv
progress: read_slang -DFORMAL rdc_pkg.sv rdc_snoop.sv rdc_snoop_fv.sv --top rdc_snoop_fv -G PROGRESS=1 -G SMALL=1
prep -top rdc_snoop_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_snoop.sv
rdc_snoop_fv.sv

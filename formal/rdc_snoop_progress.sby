[tasks]
cover

[options]
cover: mode cover
cover: depth 21

[engines]
cover: smtbmc yices

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_snoop.sv rdc_snoop_progress_fv.sv --top rdc_snoop_progress_fv -G SMALL=1
prep -top rdc_snoop_progress_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_snoop.sv
rdc_snoop_progress_fv.sv

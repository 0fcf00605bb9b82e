[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -DFORMAL rdc_pkg.sv rdc_snoop.sv rdc_snoop_progress_fv.sv --top rdc_snoop_progress_fv -G SMALL=1
cover: read_slang -DFORMAL rdc_pkg.sv rdc_snoop.sv rdc_snoop_progress_fv.sv --top rdc_snoop_progress_fv -G SMALL=1
prep -top rdc_snoop_progress_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_snoop.sv
rdc_snoop_progress_fv.sv

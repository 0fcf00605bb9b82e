[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 9

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_wbb.sv rdc_wbb_fv.sv --top rdc_wbb_fv
prep -top rdc_wbb_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_wbb.sv
rdc_wbb_fv.sv

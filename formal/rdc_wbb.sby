[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 9

[engines]
bmc: abc bmc3

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_wbb.sv rdc_wbb_fv.sv --top rdc_wbb_fv
prep -top rdc_wbb_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_wbb.sv
rdc_wbb_fv.sv

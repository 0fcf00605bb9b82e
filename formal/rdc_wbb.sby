[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 8
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -DFORMAL rdc_pkg.sv rdc_wbb.sv rdc_wbb_fv.sv --top rdc_wbb_fv
prep -top rdc_wbb_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_wbb.sv
rdc_wbb_fv.sv

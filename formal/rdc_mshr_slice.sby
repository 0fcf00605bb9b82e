[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -DFORMAL rdc_pkg.sv rdc_sram_sp.sv fakeram7_64x256.sv rdc_fifo.sv rdc_mshr_pkg.sv rdc_rr_arb.sv rdc_mshr_fbuf.sv rdc_mshr_table.sv rdc_mshr_lookup.sv rdc_mshr_pick.sv rdc_mshr_issue.sv rdc_mshr_read.sv rdc_mshr_slice.sv rdc_mshr_slice_fv.sv --top rdc_mshr_slice_fv
cover: read_slang -DFORMAL rdc_pkg.sv rdc_sram_sp.sv fakeram7_64x256.sv rdc_fifo.sv rdc_mshr_pkg.sv rdc_rr_arb.sv rdc_mshr_fbuf.sv rdc_mshr_table.sv rdc_mshr_lookup.sv rdc_mshr_pick.sv rdc_mshr_issue.sv rdc_mshr_read.sv rdc_mshr_slice.sv rdc_mshr_slice_fv.sv --top rdc_mshr_slice_fv
prep -top rdc_mshr_slice_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_sram_sp.sv
../rtl/macros/fakeram7_64x256.sv
../build/formal/src/rdc_fifo.sv
../rtl/rdc_mshr_pkg.sv
../rtl/rdc_rr_arb.sv
../rtl/rdc_mshr_fbuf.sv
../rtl/rdc_mshr_table.sv
../rtl/rdc_mshr_lookup.sv
../rtl/rdc_mshr_pick.sv
../rtl/rdc_mshr_issue.sv
../rtl/rdc_mshr_read.sv
../rtl/rdc_mshr_slice.sv
rdc_mshr_slice_fv.sv

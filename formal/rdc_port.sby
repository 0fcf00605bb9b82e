[tasks]
reads
writes
cover

[options]
reads: mode bmc
reads: depth 11
writes: mode bmc
writes: depth 14
cover: mode cover
cover: depth 13

[engines]
reads: smtbmc yices
writes: smtbmc yices
cover: smtbmc yices

[script]
reads: read_slang -DFORMAL rdc_pkg.sv rdc_sram_1r1w.sv fakeregfile_64x64.sv rdc_fifo.sv rdc_rr_arb.sv rdc_port_queue.sv rdc_port_resp.sv rdc_port_split.sv rdc_port_wdata.sv rdc_port_oldest.sv rdc_port_wake.sv rdc_port.sv rdc_port_fv.sv --top rdc_port_fv -G WRITES=0
writes: read_slang -DFORMAL rdc_pkg.sv rdc_sram_1r1w.sv fakeregfile_64x64.sv rdc_fifo.sv rdc_rr_arb.sv rdc_port_queue.sv rdc_port_resp.sv rdc_port_split.sv rdc_port_wdata.sv rdc_port_oldest.sv rdc_port_wake.sv rdc_port.sv rdc_port_fv.sv --top rdc_port_fv -G READS=0
cover: read_slang -DFORMAL rdc_pkg.sv rdc_sram_1r1w.sv fakeregfile_64x64.sv rdc_fifo.sv rdc_rr_arb.sv rdc_port_queue.sv rdc_port_resp.sv rdc_port_split.sv rdc_port_wdata.sv rdc_port_oldest.sv rdc_port_wake.sv rdc_port.sv rdc_port_fv.sv --top rdc_port_fv -G WRITES=0
prep -top rdc_port_fv

[files]
../rtl/rdc_pkg.sv
../rtl/rdc_sram_1r1w.sv
../rtl/macros/fakeregfile_64x64.sv
../build/formal/src/rdc_fifo.sv
../rtl/rdc_rr_arb.sv
../rtl/rdc_port_queue.sv
../rtl/rdc_port_resp.sv
../rtl/rdc_port_split.sv
../rtl/rdc_port_wdata.sv
../rtl/rdc_port_oldest.sv
../rtl/rdc_port_wake.sv
../rtl/rdc_port.sv
rdc_port_fv.sv

[tasks]
d4
d3
d1

[options]
mode prove

[engines]
abc pdr

[script]
d4: read_slang -DFORMAL rdc_fifo.sv rdc_fifo_fv.sv --top rdc_fifo_fv -G DEPTH=4
d3: read_slang -DFORMAL rdc_fifo.sv rdc_fifo_fv.sv --top rdc_fifo_fv -G DEPTH=3
d1: read_slang -DFORMAL rdc_fifo.sv rdc_fifo_fv.sv --top rdc_fifo_fv -G DEPTH=1
prep -top rdc_fifo_fv

[files]
../build/formal/src/rdc_fifo.sv
rdc_fifo_fv.sv

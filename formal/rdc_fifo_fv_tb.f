rtl/rdc_fifo.sv
formal/rdc_fifo_fv.sv
formal/rdc_fifo_fv_tb.sv

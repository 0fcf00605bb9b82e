rtl/rdc_pkg.sv
rtl/rdc_own.sv
rtl/rdc_regs_cnt.sv
rtl/rdc_regs_commit.sv
rtl/rdc_regs_bias.sv
rtl/rdc_regs.sv
dv/unit/rdc_regs_tb.sv

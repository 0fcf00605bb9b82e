rtl/rdc_pkg.sv
rtl/rdc_sram_sp.sv
rtl/rdc_data_bank_group.sv
rtl/rdc_data_bank.sv
rtl/rdc_tag_bank_pkg.sv
rtl/rdc_tag_bank_victim.sv
rtl/rdc_tag_bank_decide.sv
rtl/rdc_tag_bank_rsv.sv
rtl/rdc_tag_bank_array.sv
rtl/rdc_tag_bank_walk.sv
rtl/rdc_tag_bank_lookup.sv
rtl/rdc_tag_bank_resolve.sv
rtl/rdc_tag_bank_result.sv
rtl/rdc_tag_bank.sv
dv/unit/rdc_tag_bank_tb.sv

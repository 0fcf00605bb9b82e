rtl/rdc_pkg.sv
rtl/rdc_sram_sp.sv
rtl/rdc_sram_1r1w.sv
rtl/rdc_fifo.sv
rtl/rdc_rr_arb.sv
rtl/rdc_port_queue.sv
rtl/rdc_port_resp.sv
rtl/rdc_port_split.sv
rtl/rdc_port_wdata.sv
rtl/rdc_port_oldest.sv
rtl/rdc_port_wake.sv
rtl/rdc_port.sv
rtl/rdc_dispatch.sv
rtl/rdc_tag_bank_pkg.sv
rtl/rdc_tag_bank_decide.sv
rtl/rdc_tag_bank_victim.sv
rtl/rdc_tag_bank_rsv.sv
rtl/rdc_tag_bank_array.sv
rtl/rdc_tag_bank_walk.sv
rtl/rdc_tag_bank_lookup.sv
rtl/rdc_tag_bank_resolve.sv
rtl/rdc_tag_bank_result.sv
rtl/rdc_tag_bank.sv
rtl/rdc_data_bank_group.sv
rtl/rdc_data_bank.sv
rtl/rdc_mshr_pkg.sv
rtl/rdc_mshr_fbuf.sv
rtl/rdc_mshr_table.sv
rtl/rdc_mshr_lookup.sv
rtl/rdc_mshr_pick.sv
rtl/rdc_mshr_issue.sv
rtl/rdc_mshr_read.sv
rtl/rdc_mshr_slice.sv
rtl/rdc_wbb.sv
rtl/rdc_host_req.sv
rtl/rdc_dmem_master.sv
rtl/rdc_spec_port.sv
rtl/rdc_spec.sv
rtl/rdc_snoop.sv
rtl/rdc_own.sv
rtl/rdc_regs_cnt.sv
rtl/rdc_regs_commit.sv
rtl/rdc_regs_bias.sv
rtl/rdc_regs.sv
rtl/rdc_top.sv

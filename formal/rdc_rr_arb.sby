[tasks]
n4
n3
n5_grant

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -DFORMAL rdc_rr_arb.sv rdc_rr_arb_fv.sv --top rdc_rr_arb_fv -G N=4
n3: read_slang -DFORMAL rdc_rr_arb.sv rdc_rr_arb_fv.sv --top rdc_rr_arb_fv -G N=3
n5_grant: read_slang -DFORMAL rdc_rr_arb.sv rdc_rr_arb_fv.sv --top rdc_rr_arb_fv -G N=5 -G ADVANCE_ONLY_ON_GRANT=1
prep -top rdc_rr_arb_fv

[files]
../rtl/rdc_rr_arb.sv
rdc_rr_arb_fv.sv

# Write-data routing loop one past the last bank

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top rdc_dispatch rtl/rdc_pkg.sv rtl/rdc_rr_arb.sv rtl/rdc_dispatch.sv
prep -top rdc_dispatch
memory_map
dffunmap

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top rdc_dispatch rtl/rdc_pkg.sv build/mutants/M30/rtl/rdc_rr_arb.sv build/mutants/M30/rtl/rdc_dispatch.sv
prep -top rdc_dispatch
memory_map
dffunmap

[strategy sat]
use sat
depth 10

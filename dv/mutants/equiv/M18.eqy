# Free-ID scan one past the last ID

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top rdc_spec_port rtl/rdc_pkg.sv rtl/rdc_rr_arb.sv rtl/rdc_spec_port.sv
prep -top rdc_spec_port
memory_map
dffunmap

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top rdc_spec_port rtl/rdc_pkg.sv build/mutants/M18/rtl/rdc_rr_arb.sv build/mutants/M18/rtl/rdc_spec_port.sv
prep -top rdc_spec_port
memory_map
dffunmap

[strategy sat]
use sat
depth 10

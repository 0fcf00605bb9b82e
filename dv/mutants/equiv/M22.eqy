# Same-line order scan one past the last tracker

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top rdc_snoop rtl/rdc_pkg.sv rtl/rdc_snoop.sv
prep -top rdc_snoop
memory_map
dffunmap

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top rdc_snoop rtl/rdc_pkg.sv build/mutants/M22/rtl/rdc_snoop.sv
prep -top rdc_snoop
memory_map
dffunmap

[strategy sat]
use sat
depth 10

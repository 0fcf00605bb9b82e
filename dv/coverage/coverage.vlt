`verilator_config

// Count lines and branches of the RTL only. The testbench and the RAM macro
// models are left out, which also keeps their large tasks uninstrumented.
// Cover properties are user coverage, so those of the testbench still count.
coverage_off -file "dv/*"
coverage_off -file "rtl/macros/*"

`verilator_config
// Line coverage is taken of the RTL only, so the testbench is left uninstrumented
coverage_off -file "*/dv/*"

`verilator_config
// The power manager sits in this bench with its bank and page-take ports tied off, so its
// lines are left to the top-level tests
coverage_off -file "*/rtl/pdl_pwr*"

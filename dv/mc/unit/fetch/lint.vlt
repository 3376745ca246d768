`verilator_config
// The unit is linted alone, so the package's other build configurations are unread.
lint_off -rule UNUSEDPARAM -file "*/pdl_mc_pkg.sv"
// Package functions read only a few fields of the configuration struct.
lint_off -rule UNUSEDSIGNAL -file "*/pdl_pkg.sv"

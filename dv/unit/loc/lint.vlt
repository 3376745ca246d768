`verilator_config
// Package functions read only a few fields of the configuration struct.
lint_off -rule UNUSEDSIGNAL -file "*/pdl_pkg.sv"
// The address range assertions are constant when the depth is a power of two.
lint_off -rule UNSIGNED -file "*/pdl_ram_1r1w.sv"

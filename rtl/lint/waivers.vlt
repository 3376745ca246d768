`verilator_config
// Package constants and helper functions serve both builds, so each build leaves some unread.
lint_off -rule UNUSEDPARAM -file "*/pdl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/pdl_pkg.sv"
// The asynchronous reset also feeds the disable clause of the concurrent assertions.
lint_off -rule SYNCASYNCNET
// The engine's command and job field "explicit" is named by its interface specification, and Verilator renames the C++ symbol itself.
lint_off -rule SYMRSVDWORD -file "*/pdl_mc_pkg.sv" -match "*explicit*"
// The engine's package constants serve every build, so each build leaves some unread.
lint_off -rule UNUSEDPARAM -file "*/pdl_mc_pkg.sv"
// The RAM wrapper's Macro parameter picks the ASAP7 mapping, which only the synthesis define compiles.
lint_off -rule UNUSEDPARAM -file "*/pdl_ram_1r1w.sv" -match "*'Macro'*"

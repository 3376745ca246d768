# Mutants

Every row of `table.tsv` is a deliberate test bug: one line of the RTL with one
operator changed. The rows were drawn by `draw.sh` (lines picked with `shuf`
from a fixed seed per unit, half of them in control logic, the fault taken from
a fixed operator list) and committed before any run. A row leaves the table only
if it no longer builds or its line is gone, and later draws only add rows.

`run.sh` copies the repository to `build/mutants/<id>`, applies one row to the
copy and runs the row's test. A mutant counts as killed only when the test's own
checks or its cycle watchdog fail it. A build error or a wall-clock time-out is
not a kill. The units whose tests pass are listed in `ci_units`, and `make
mutants` runs their rows.

The test column reads `bench build test seed args`, where bench is `top`
(args is the clock budget), `pack`, `loc`, `regs` or `rc`.

# Mutants

Every row of `table.tsv` is a deliberate test bug: one line of the RTL with one
operator changed. A row is only ever applied to a copy of the repository under
`build/mutants/`, never to the product RTL. The rows were drawn by `draw.sh`
(lines picked with `shuf` from a fixed seed per unit, half of them in control
logic, the fault taken from a fixed operator list) and committed before any
run. A row leaves the table only if it no longer builds or its line is gone,
and later draws only add rows.

## Draws

Every draw is `mutants/draw.sh UNIT CONTROL DATA SEED`. The seeds of the frame
store's rows (M01 to M30) were not written down when they were drawn. The
engine's first draw took one control and one data line per unit.

| Rows | Unit | Seed |
|---|---|---|
| M31, M32 | mc_cmd | 6101 |
| M33, M34 | mc_fetch | 6102 |
| M35, M36 | mc_band | 6103 |
| M37, M38 | mc_filt | 6104 |
| M39, M40 | mc_wp | 6105 |
| M41, M42 | mc_out | 6106 |
| M43, M44 | mc_regs | 6107 |

A second draw added 16 rows to the engine's share, 8 in control logic and 8
in data. The band and the filter, the two largest units, gave three rows each
and the other five units two each (one control and one data line).

| Rows | Unit | Control | Data | Seed |
|---|---|---|---|---|
| M45, M46 | mc_cmd | 1 | 1 | 6201 |
| M47, M48 | mc_fetch | 1 | 1 | 6202 |
| M49 to M51 | mc_band | 2 | 1 | 6203 |
| M52 to M54 | mc_filt | 1 | 2 | 6204 |
| M55, M56 | mc_wp | 1 | 1 | 6205 |
| M57, M58 | mc_out | 1 | 1 | 6206 |
| M59, M60 | mc_regs | 1 | 1 | 6207 |

The second draw ran on a clean checkout of the committed tree, because the
file pattern of a unit also matches layout wrappers (`rtl/pdl_mc_*_small.sv`)
that are not part of the engine.

The files of a unit are `rtl/pdl_UNIT.sv` and `rtl/pdl_UNIT_*.sv`, so the
share of `mc_fetch` also holds `pdl_mc_fetch_port.sv`.

## Table

| Column | Content |
|---|---|
| id | row name, M01 to M60 |
| unit | unit whose share the row belongs to |
| kind | control or data, as drawn |
| file | RTL file that holds the line |
| old | the drawn line without its indent |
| new | the same line with the fault |
| test | `bench build test seed args`, the test that must catch the fault |
| occurrence | `n/m`: the fault goes on the n-th of the m lines of the file that hold the old text |

The bench is `top` (args is the clock budget), `pack`, `loc`, `regs`, `rc` or
`mc`. The `mc` bench is the engine's own testbench in `dv/mc`, built through its
makefile for the named build, and args is the clock budget of the test, as in
the engine's test lists.

The table keeps a line without its indent, and the text can also be part of
another line. `draw.sh` checked that the drawn line, indent included, was
unique, so the occurrence column says which of the lines holding the text was
drawn. Every row is `1/1` except M15 and M43. The text of M43, `if (!rst_ni)
begin`, opens each of the six reset branches of `rtl/pdl_mc_regs.sv`, and the
row names the sixth. The text of M15, `if (pick_first && (first_slot
== SlotW'(s))) begin`, is held by two lines of `rtl/pdl_pwr.sv`, in the drawing
commit as now: the chain install of the first bank, which begins with that
text, and the `end else if` that clears `need_first_q`. The row is the first
of the two, because only that line carries the text after its indent. If the
count of lines holding a row's text changes, `run.sh` refuses the row until the
table is brought up to date.

A row follows its statement when the formatter only realigns it. M12 was drawn
as `run_q   <= 1'b0;` and now reads `run_q <= 1'b0;` in the reset branch of
`pdl_bsch`, after the age clock beside it was removed, so its old and new text
were brought up to date. The rows of `pdl_pwr` (M13 to M16) were checked again
after the chain bound was added and still name the same statements.

## Running

`make mutants` runs `run.sh` on the units listed in `ci_units`, `JOBS` jobs
at a time, or as many as the job server of the calling make allows. `mutants/run.sh UNIT ...` runs the rows of the named units.

1. The unmutated tree is copied to `build/mutants/base`. Each model that the
   selected rows use is built there once, and each distinct test is run there.
   All of them must pass, otherwise a kill would mean nothing and the run fails.
2. Each row is copied to `build/mutants/<id>`, the fault is put on its line,
   only the model its test uses is built (one build of one bench), and the test
   is run with its own seed. Top-level rows reuse the test content in
   `build/vtop/content` and engine rows the content in `build/mc/content`,
   each made if missing.
3. A row with a configuration `eqy/<id>.eqy` is proved instead of simulated.
   The proof compares the product RTL (`gold/`) with the mutated copy
   (`gate/`).

| Verdict | Meaning | Run fails |
|---|---|---|
| KILLED | the test's checks, an assertion or its cycle watchdog failed | no |
| SURVIVED | the test passed | yes, unless the row is in `waived` |
| GONE | no line of the file holds the old text any more | no |
| NOBUILD | the mutated copy does not build (the row then leaves the table) | no |
| NOTAPPLIED | the count of lines holding the text changed, or nothing changed | yes |
| NOVERDICT | crash, wall-clock time-out or no result line | yes |
| EQUIVALENT | the row's eqy proof passed | no |
| UNPROVED | the row's eqy proof failed, was undecided or did not run | yes |

A build error or a wall-clock time-out is never a kill. The wall-clock limit of
one test run is `MUTANT_TIMEOUT` seconds (3,600 by default).

## Rows whose line is gone

M01 and M03 were drawn in the compressor's report of slots with beats in its
pipeline (`slot_busy_o`). The report was removed from `pdl_cmp` and `pdl_pack`,
because a beat of a slot that leaves ALLOCATED is discarded in the compressor
in the next clock, before the release sequence first asks the packer whether
the slot is idle.

M37 was drawn in the filter's input skid register (`if (advance &&
src_valid) begin`). The register was removed when the filter's stalls were
moved to a spare output register, and stage A now loads straight from the
segment input.

The three rows stay in the table and `run.sh` reports them as GONE.

## Waivers and proofs

`waived` lists the rows that survive because no stimulus can show the fault,
each with its written reason. They are M05 and M12, both in the frame store,
and the mutant rule allows two. None of the engine's rows is waived. A row that
survives its test and is proved equivalent by eqy (M36, M39, M49, M50 and
M58) is not listed in `waived`, because `run.sh` takes its verdict from the
proof alone and fails the run if the proof does not pass.

eqy was tried on the pattern of M05 and M12 and does not apply to them. It
proves equivalence partition by partition between matched nets, and a matched
net is a free input of every partition that reads it. Both mutants change a
register only where an invariant from reset hides it (stage 3 is empty, or no
requester offers a transfer in reset and the clock after it). Keeping that
invariant inside one partition means leaving every net derived from those
registers unmatched and resetting both designs from an initialized register.
A small model of M05 still failed at its first step that way, because a wide
output is split into bits and the valid bit becomes a free input again. On
`pdl_pack` itself the default matching made 14,917 partitions, and the run was
stopped while they were being written. The two rows therefore keep their
written arguments.

M39 is proved with the default matching and the SAT strategy (`eqy/M39.eqy`).
The mutant saturates a value equal to the limit, which the product passes
unchanged, and both give the same sample.

M36 changes only the reset value of `started_q` in `pdl_mc_band`, which a
proof with every net matched cannot show equivalent, because `held_q` would be
a free input of the partition that reads `started_q`. `eqy/M36.eqy` therefore
leaves `started_q`, `can_fill` and `held_q` unmatched, so the partitions of
`take`, `row_done` and `blocks_here` carry the fill state from reset. The SAT
strategy leaves those three undecided and abc pdr proves them. The bits of
each net are joined into one partition. Since the band keeps its block rows in
the RAM wrappers, the proof reads `pdl_ram_1r1w.sv` too and has 267
partitions.

M49 and M50 move a clamp boundary of `pdl_mc_band` onto a value that both
branches map to the same result. In M49 a window origin equal to the plane's
last row gives that row as the first fetched row in either branch, because the
origin (16 bits) is wider than the row index (12 bits). In M50 a segment base
of exactly -15 gives a left padding of 15 samples in either branch. Both are
combinational, so `eqy/M49.eqy` and `eqy/M50.eqy` match every net, join the
bits of each net and use the SAT strategy.

M58 sets the lint sink `unused_bits` of `pdl_mc_out` to one on builds whose
output samples are as wide as the engine's (10 bits), where the sink is read
by nothing. A proof that matches `unused_bits` itself fails on that net, so
`eqy/M58.eqy` leaves it unmatched, joins the bits of each net (the output
queues otherwise give 4,132 partitions) and proves every net that reaches an
output with the SAT strategy.

Every proof uses the default configuration of its unit (`McCfgLarge`, which
has both bit depths), so M58's line is the one that configuration elaborates.
The other faulted lines do not depend on the configuration.

## Results of the engine's rows

`JOBS=2 mutants/run.sh mc_cmd mc_fetch mc_band mc_filt mc_wp mc_out mc_regs`
ran the 30 engine rows (M31 to M60) with the test in each row. Every base test
passed, 24 rows were killed, M37 is gone, and M36 and M39 were proved
equivalent. M49, M50 and M58 survived their tests, as their faults cannot
change any output, and the run failed on them. Their proofs were then added.
M58's first proof, with a partition per bit, was stopped after eight minutes.
With the present proofs the whole command was run again. It killed the same 24
rows, proved M36, M39, M49, M50 and M58 equivalent and passed, in 823 s of
wall time. The five proofs took 897 s of process time together, M39 the
longest at 322 s.

| Row | Unit | Verdict | Caught by |
|---|---|---|---|
| M31 | mc_cmd | KILLED | assertion `a_unfinished_count` |
| M32 | mc_cmd | KILLED | scoreboard, luma beats of half width |
| M33 | mc_fetch | KILLED | assertion `a_storage_room` |
| M34 | mc_fetch | KILLED | assertion `a_rsp_ready` |
| M35 | mc_band | KILLED | assertion `a_job_raster` of the filter |
| M36 | mc_band | EQUIVALENT | eqy (SAT and abc pdr) |
| M37 | mc_filt | GONE | |
| M38 | mc_filt | KILLED | scoreboard |
| M39 | mc_wp | EQUIVALENT | eqy (SAT) |
| M40 | mc_wp | KILLED | scoreboard, 8-bit beats on the large build |
| M41 | mc_out | KILLED | scoreboard, illegal command answered without error |
| M42 | mc_out | KILLED | scoreboard |
| M43 | mc_regs | KILLED | counter read back as zero |
| M44 | mc_regs | KILLED | `STATUS.IDLE` read back inverted |
| M45 | mc_cmd | KILLED | assertion `a_no_underflow` of a job queue |
| M46 | mc_cmd | KILLED | read port model, block outside the plane |
| M47 | mc_fetch | KILLED | scoreboard, samples of good answers dropped |
| M48 | mc_fetch | KILLED | assertion `a_walk_in_range` |
| M49 | mc_band | EQUIVALENT | survived mc_far_mv, eqy (SAT) |
| M50 | mc_band | EQUIVALENT | survived mc_far_mv, eqy (SAT) |
| M51 | mc_band | KILLED | scoreboard |
| M52 | mc_filt | KILLED | assertion `a_history_one_job` |
| M53 | mc_filt | KILLED | assertion `a_beat_order` |
| M54 | mc_filt | KILLED | scoreboard |
| M55 | mc_wp | KILLED | assertion `a_beat_order` |
| M56 | mc_wp | KILLED | scoreboard |
| M57 | mc_out | KILLED | assertion `a_no_underflow` of an output queue |
| M58 | mc_out | EQUIVALENT | survived mc_smoke (large), eqy (SAT) |
| M59 | mc_regs | KILLED | `FAIL_ID.VALID` set after reset |
| M60 | mc_regs | KILLED | `cmd_ready_o` high with `CTRL.ENABLE` clear |

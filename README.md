# Pardalote-RFC

Pardalote-RFC is a lossless compressed reference-frame store for HEVC decoder
back ends. It compresses 4x4 blocks to a minimum and 16 deltas, packs them into
4 KB pages of power-gated frame-memory banks, keeps an address table so that any
block is found with one prefix sum, and serves four or eight in-order read
ports through a non-blocking cache of decompressed blocks.

This is release 1.0. What it does not yet meet is listed, with the best
figure measured, in `doc/known_issues.rst`.

```
            write port (1 beat/clk)                        read ports (4 or 8)
                   |                                              |
              +----v----+     +-----------+  page take    +-------v--------+
              | pdl_cmp |---->| pdl_pack  |-------------->| pdl_rc         |
              +---------+     | per-ctx   |   pdl_pwr     | ingress, ROBs, |
                              | state     |               | tags, data,    |
                              +-----+-----+               | MSHRs          |
                     data and table |                     +---+--------^---+
                     word writes    |                miss     |        | refill
                              +-----v------------------+  +---v----+ +-+--------+
   APB4 --> pdl_regs          |        pdl_bsch        |<-| pdl_loc| | pdl_dcmp |
   irq  <-- (table, counters, | per-bank queues, aging,|  | AW     | | gather,  |
             watermarks)      | drain mark, returns    |->| cache, |->| shift,   |
                              +-----+------------------+  | resolve| | expand   |
   pdl_pwr: pool, chains,           | 28 or 32 bank       +--------+ +----------+
   thresholds, pwr req/ack  ------->| interfaces (128-bit words, 2-cycle reads)
```

## Features

- One write port, one 4x4 block per clock, from up to 8 write contexts with
  interleaved CTU-row streams (CTU 16, 32 or 64; partial bottom and right CTUs
  are filled in by the block).
- Compressed layout: M plus 16 deltas of R bits per block, one 128-bit address
  word per 24 blocks, chain-logical bit addresses, blocks split across pages and
  banks.
- Committed-row bitmap per picture and a watermark that read ports wait on.
- Bank chains of up to 8 banks per picture, taken from a free pool on demand with
  a wake threshold computed from the wake latency and fill rate, four-phase power
  handshake on every bank.
- APB4 registers with a picture table, counters, interrupts and a C header
  (`sw/pdl_regs.h`).
- Two builds of one top module: `pdl_rfc_small` (1080p 8-bit, 4 contexts,
  4 read ports, 28 banks) and `pdl_rfc_large` (2160p 10-bit, 8 contexts,
  8 read ports, 32 banks).

The specification is `doc/interface.rst`. Design notes are in
`doc/microarchitecture.rst`, the review findings in `doc/design_review.rst` and
open items in `doc/known_issues.rst`.

## Motion-compensation engine

`pdl_mc` is the first companion block. It takes one inter-prediction command
per prediction unit, reads the reference windows as 4x4 blocks through read
ports of the frame store's protocol, runs HEVC's luma and chroma
interpolation and default or explicit weighted prediction, and returns the
predicted samples in beats of up to 8 samples, in command order. It drives
any memory that keeps the read-port protocol, and is tested alone against a
read-port model and on both builds of the frame store.

```
 commands (1 per clock)                      read ports, pipe 0 | pipe 1
      |                                               ^ |
 +----v-------+  jobs   +--------------+  requests    | |
 | pdl_mc_cmd |-------->| pdl_mc_fetch |--------------+ |
 | check,     |  (x2)   | walk, credits|<---------------+ answers
 | split,     |         | answer queues|
 | pipe pick  |         +------+-------+
 +----+-------+                | blocks in stream order
      | order          +-------v------+  segments  +-------------+
      | (per command)  | pdl_mc_band  |----------->| pdl_mc_filt |  (two pipes)
      |                | window rows, |            | H then V,   |
      |                | edge padding |            | 8 lanes     |
      |                +--------------+            +------+------+
      |                                                   | 17-bit predSamples
      |                +--------------+            +------v------+
      +--------------->| pdl_mc_out   |<-----------| pdl_mc_wp   |
                       | command order|            | weighting,  |
  APB4 -> pdl_mc_regs  | PU status    |            | clip        |
  irq  <-              +------+-------+            +-------------+
                              v  beats of up to 8 samples
```

- Luma 8-tap and chroma 4-tap interpolation at every fraction, picture-edge
  padding for any vector in the 16-bit range, 17-bit predSamples, default and
  explicit weighting for one or both lists.
- Every PU shape of HEVC from 8x4 and 4x8 to 64x64, bi-prediction where the
  standard allows it, in two pipes that run bi-predicted PUs in lockstep and
  uni-predicted PUs side by side.
- Read errors flag the beats computed from the failed blocks and the PU's
  status; illegal commands are answered with one beat. Commands finish in
  order, so a read held at the memory delays later commands of the same
  engine and loses nothing.
- APB4 registers (geometry, bit depth, status, interrupts, the first failed
  command, counters) and a C header (`sw/pdl_mc_regs.h`).
- Three builds of one top module: `pdl_mc_small` (4 ports, 8-bit, 1920x1088),
  `pdl_mc_large` (8 ports, 8 or 10-bit, 3840x2176) and `pdl_mc_dual`
  (2 ports, so two engines share the small frame store's 4 ports).

The specification is `doc/mc_interface.rst`, the design notes
`doc/mc_microarchitecture.rst`, the tests `doc/mc_test_plan.rst` and
`doc/mc_integration.rst`. Like the frame store, the engine is laid out unit
by unit, because the flow on this machine manages about 60,000 cells and the
engine has 289,364.

The engine is not yet complete: its area, the layout of its fetch, band,
filter and weighting units, its progress proof and a top-level test on its
netlist are open, as listed in `doc/known_issues.rst`.

## Running the checks

```
make ci
```

runs `lint` (Verilator -Wall and slang on both builds), `elab` (Yosys checks for
latches, combinational loops, undriven and multiply driven nets), `test` (every
unit testbench and the top-level test lists on both builds, except the lines
marked long, on models built with line coverage), `coverage` (the 90% line
and branch gates and the test plans' cover points of the frame store and the
engine, from the data of those same runs), `mutants` (the mutant table)
and `formal` (the SymbiYosys proofs and their simulation runs), and for the
engine `test-mc` (its unit testbenches, the model's self-test and its test
lists on the three builds) and `test-int` (the engine on both builds of the
frame store). `.ci/run`
installs the packages the tests need (ffmpeg for the test content, ccache for
the model builds) and calls `make ci`. Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys and eqy must be on the path.

```
make test-long
```

runs, outside CI, the lines of the test lists marked `long` and the engine's
target 2 on full-size pictures (`test-int-target`). A long line is a large
clock budget whose rule a shorter line of the same list checks in CI. The
long lines and their reasons are listed in the test plan, under Long runs.

All stages run under one make with one job server. The mutant runs and
the proofs start beside the tests, each top-level test is a make target of its
own, started longest first by the times in `dv/scripts/run_times.tsv`
(written by `make -f dv/tb.mk top-times`), and the coverage report waits for
the data of every test. The Verilator models compile through ccache, and a
mutant copy reuses the objects of the unmutated model unless its fault changes
the model's declarations.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Writer wake stalls over 16 pictures, 1920x1080, wake latency 4,096 | 0 | 0 | `make test` (`pwr_target1`) |
| Bank-on cycles against ideal over the same sequence | within 5% | +0.95% | `make test` (`pwr_target1`) |
| Bank word reads, cache disabled / enabled, smooth motion trace, 640x360 | at least 2 | 3.50 small, 3.77 large | `make test` (`rd_trace_smooth`) |
| The same over CTU rows 1 to 4 of a 1920x1080 8-bit (small) and 3840x2160 10-bit (large) reference pair | at least 2 | 3.55 small, 3.68 large | `make test-long` (`rd_trace_full`) |
| The same for independent random vectors, 640x360 | reported only | 1.82 small, 1.98 large | `make test` (`rd_trace_random`, small), `make test-long` (large) |
| Latency of a head hit, every port active | at most 8 clocks | 7 clocks | `make test` (`rd_hit_latency`, `rd_dr17`) |
| Word reads of a bank written at the full write rate, acceptance at the bank scheduler to return | within the specification's read bound, 486 small, 814 large | 39 small, 47 large; the writes within 86 and 92 of the 182 allowed | `make test` (`rd_starve`) |
| Lookups per clock, all hits, every port active, requests spread over the lookup banks | 2 small, 4 large | 2.000 small, 4.000 large | `make -C dv/unit/rc test` (`lookup_rate_hits`) |
| The same with random blocks | 2 small, 4 large | 1.981 small, 3.946 large (missed) | `make -C dv/unit/rc test` (`lookup_rate_hits.random`) |
| Lookups per clock at a 50% miss rate | 2 small, 4 large | 1.86 small, 3.75 large (missed) | `make -C dv/unit/rc test` (`lookup_rate`) |
| Lookups per clock on the smooth trace, cache enabled | reported only | 640x360: 1.52 small, 2.96 large; full-size band: 1.55 small, 2.79 large | `make test` (`rd_trace_smooth`), `make test-long` (`rd_trace_full`) |
| Write port rate, noisy testsrc2 640x368 | 1 beat per clock | 1.000 small; 0.908 large, which is what the banks allow for that 10-bit content | `make test` (`wr_rate`) |
| Write port rate, full-range blocks | 1 beat per clock | 0.906 small, 0.731 large (banks allow 0.906 and 0.730) | `make test` (`wr_rate`) |
| Line and branch coverage of `rtl/`, both builds, unit and top-level tests | at least 90% each | lines 1,224 of 1,224 (100%), branches 975 of 980 (99.5%), 5 exclusions; 99 of 99 cover-point bins | `make coverage` |
| Slow-corner setup slack at 333 MHz before placement, small build | at least 0 | +529.5 ps, 593,102 cells; read port ready +529.5 ps; synthesis 42 minutes on a shared machine | `make synth-small` |
| The same, large build | at least 0 | +360.8 ps (read port ready), 1,171,955 cells; cache data address and enables from per-row registers +2,698.0 ps (+175.9 ps before); synthesis 153 minutes on a shared machine | `make synth-large` |
| Layout at 333 MHz, both corners, units of the small build | routed, no DRC, no negative slack | pdl_cmp: setup +1,395 ps, hold +54.7 ps (slow), +1,713 ps and +40.6 ps (fast); pdl_pwr: +1,103 ps and +71.7 ps (slow), +1,909 ps and +33.5 ps (fast); both routed with 0 DRC; pdl_loc_lane, with its own port constraints (`syn/constraint_unit.sdc`): +1,481 ps and +63.2 ps (slow), +1,633 ps and +32.5 ps (fast), routed with 0 DRC | `make pnr` (`syn/pnr.sh <unit>`) |
| Layout at 333 MHz, one lookup bank of the large build | routed, no DRC, no negative slack | second run: 89,405 cells, +121.3 ps after detailed placement; stopped in clock tree synthesis, where three buffers between the macros found no site; not routed (missed after two attempts) | `syn/pnr.sh rc_bank` |
| Layout at 333 MHz, bank scheduler of the small build | routed, no DRC, no negative slack | first run: 126,801 cells, -113.1 ps after detailed placement, +0.4 ps after clock tree synthesis and repair; not routed (missed) | `syn/pnr.sh bsch` |
| Reduced build `pdl_rfc_layout` | about 40,000 cells, laid out | 225,011 cells, not laid out (missed) | `make pnr` (`syn/synth.sh layout`) |
| Gate-level checks on the reduced build's netlist | reset from X with every control output known; one top-level test | reset from X passes (3,852 checks); six top-level tests pass | `make pnr` (`dv/gate/run.sh`) |
| Proofs at small sizes | exactly-once, in-order responses and the gating rule | proved unbounded: read cache order and in-flight limit, scheduler exactly-once delivery, write bound and read bound, power gating rule; undecided and listed: read cache progress; 6 min 44 s alone (9.9 CPU-minutes), 14 minutes beside the tests in `.ci/run`, both before the scheduler's read proof was added (its part alone, `make -C formal -j 2 bsch`, in `doc/formal.rst`) | `make formal` |
| Mutant table, 30 deliberate one-line test bugs of the frame store and 30 of the engine | all killed, at most 2 waived | frame store: 26 killed, 2 waived as equivalent by argument (M05, M12), 2 gone with their lines (M01, M03); engine: 24 killed, 5 proved equivalent by eqy (M36, M39, M49, M50, M58), 1 gone with its line (M37) | `make mutants` |
| CI run time (`make ci`) | about 30 minutes on 8 cores | 58.3 minutes and 316 CPU-minutes on 8 cores shared with two layout runs and a synthesis (clean clone, empty HOME, passed); 22.2 minutes before the engine's tests joined; a 2-core machine has not been tried (missed) | `.ci/run` |

### Engine

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Clocks per luma sample with ideal read ports (answer after 8 clocks), every CU size and partition mode, most expensive legal prediction, 65,536 luma samples per mode | at most 0.669, small and large builds | worst 0.503 (CU 8, Nx2N); CU 8 2Nx2N 0.454, 2NxN 0.329; CU 16 0.266 to 0.454; CU 32 0.227 to 0.266; CU 64 0.208 to 0.227; the same on both builds | `make test-mc` (`mc_rate_cu8` to `mc_rate_cu64`) |
| Every output sample equal to the reference model's | every sample of every test | 109 runs on three builds, every beat compared field by field | `make test-mc` |
| Command-to-first-beat latency, lone 8x8 command, ideal read ports | stated only | 41 to 44 clocks small, 40 to 42 large, 43 to 49 dual | `make test-mc` (`mc_latency`) |
| Band of CTU rows 1 to 4 on the smooth bi-predicted trace, driving the frame store | within the 60 pictures per second share | small, 1920x1080 8-bit: 284,617 of 1,315,555 clocks (21.6%), 1.33 lookups per clock; large, 3840x2160 10-bit: 455,377 of 657,777 clocks (69.2%), 1.67 lookups per clock; measured before the filter and band changes | `make test-int-target` |
| Engine on the frame store: trace, random vectors, reads held at the watermark, a release with reads waiting, two 2-port engines on the small frame store | every sample equal to the model's | all pass on both builds | `make test-int` |
| Slow-corner setup slack at 333 MHz before placement | at least 0 | small +722.2 ps, large +598.2 ps | `make synth-mc` |
| Engine area | at most 40,000 um2 small, 45,000 um2 large | small 43,752 um2 with 92 register files (34,406 um2 of standard cells), 289,364 cells, from 67,597 um2 and 504,890 cells; large 50,367 um2 (38,263 um2 of standard cells), 326,046 cells, from 74,785 um2; both missed after two designs | `make synth-mc` |
| Layout at 333 MHz, both corners, units of the small build | routed, no DRC, no negative slack, every unit | pdl_mc_cmd +1,349.5 / +79.0 ps (slow), +1,690.7 / +46.1 ps (fast); pdl_mc_out +1,241.1 / +50.0 ps and +1,553.9 / +48.4 ps; pdl_mc_regs +1,072.5 / +69.1 ps and +1,480.9 / +37.1 ps; pdl_mc_fetch +1,484.4 / +49.0 ps and +1,644.3 / +18.4 ps; all routed with 0 DRC; band, filter and weighting not laid out (missed) | `make pnr` (`syn/pnr.sh mc_<unit>`) |
| Line and branch coverage of the engine's RTL from its own tests | at least 90% each, with the test plan's cover points | lines 601 of 605 (99.3%), branches 378 of 382 (99.0%), no exclusions, 412 of 412 bins | `make coverage` |
| Proofs at a small size (2 ports, 64x64 picture) | one last beat per command, in order, port room, no answer dropped, lockstep, progress | proved unbounded: last beat once, ids in order, port room, answers taken and consumed, bi pairing; bounded at 20 steps: full beat order, lockstep, draining; progress undecided (listed) | `make formal` |

Synthesis, layout and the open items are described in `doc/synthesis.rst`,
`doc/layout.rst` and `doc/known_issues.rst`.

## Proofs

`make formal` proves, at small sizes with SymbiYosys, the power manager's
gating rule (abc pdr), the read cache's in-order responses and in-flight limit
(k-induction, depths 4 and 8), and the bank scheduler's exactly-once delivery
of a write and a read, its write bound and its read bound (k-induction). The
read cache's and the scheduler's properties also run as concurrent assertions
in Verilator simulation harnesses, the scheduler's also with one write
context; the power manager's proof has none. The read cache's progress is
undecided and is kept in `make -C formal open`. For the engine, at a 2-port
build on a 64x64 picture, it proves one last beat per command with ids in
command order, the answer queues' room, every answer taken and consumed and
the pairing of a bi-predicted PU's pipes (k-induction), checks the full beat
order, lockstep and draining to 20 steps, and runs the same properties in a
Verilator harness; its progress proof is undecided and kept in `make -C
formal mc-open`.

## Other targets

| Target | What it runs |
|---|---|
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover-point bins over the runs of `make test`, against the 90% goals (see `doc/coverage.rst`) |
| `make mutants` | the mutant table in `mutants/` (deliberate test bugs applied to copies) for the units listed in `mutants/ci_units` |
| `make formal` | the proofs above and their simulation runs |
| `make model` | the Murphi models of the cache protocol (needs the `rumur` package) |
| `make synth` | ASAP7 synthesis and slow-corner timing of both builds (see `doc/synthesis.rst`) |
| `make synth-mc` | the same for the engine's two builds |
| `make test-int-target` | the engine's target 2 on full-size pictures of both frame store builds (see `doc/mc_integration.rst`) |
| `make pnr` | the OpenROAD layout flow on ASAP7 for the units laid out so far, synthesis of the reduced layout build, and the gate-level checks (see `doc/layout.rst`) |

# Pardalote-RFC

Pardalote-RFC is a lossless compressed reference-frame store for HEVC decoder
back ends. It compresses 4x4 blocks to a minimum and 16 deltas, packs them into
4 KB pages of power-gated frame-memory banks, keeps an address table so that any
block is found with one prefix sum, and serves four or eight in-order read
ports through a non-blocking cache of decompressed blocks.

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

## Running the checks

```
make ci
```

runs `lint` (Verilator -Wall and slang on both builds), `elab` (Yosys checks for
latches, combinational loops, undriven and multiply driven nets) and `test`
(every unit testbench and the top-level test list on both builds). `.ci/run`
installs the packages the tests need (ffmpeg for the test content) and calls
`make ci`. Verilator 5.052, slang and Yosys with `read_slang` must be on the
path.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Writer wake stalls over 16 pictures, 1920x1080, wake latency 4,096 | 0 | 0 | `make test` (`pwr_target1`) |
| Bank-on cycles against ideal over the same sequence | within 5% | +0.95% | `make test` (`pwr_target1`) |
| Bank word reads, cache disabled / enabled, smooth motion trace | at least 2 | 3.46 small, 3.74 large | `make test` (`rd_trace_smooth`) |
| The same for independent random vectors | reported only | 1.82 small, 1.98 large | `make test` (`rd_trace_random`) |
| Latency of a head hit, every port active | at most 8 clocks | 7 clocks | `make test` (`rd_hit_latency`, `rd_dr17`) |
| Lookups per clock at a 50% miss rate | 2 small, 4 large | 1.86 small, 3.75 large (missed) | `make -C dv/unit/rc test` (`lookup_rate`) |
| Slow-corner setup slack at 333 MHz, small build | at least 0 | +368 ps, on older RTL | `make synth-small` |
| CI run time (lint, elab, test, mutants, formal) | about 10 minutes | 12 minutes on 8 cores, 80 CPU-minutes; lint, elab and test alone 7 minutes | `.ci/run` (`make ci`) |

The large build has not finished synthesis, and neither layout has been run.
These and the other open items are in `doc/known_issues.rst`.

## Other targets

| Target | What it runs |
|---|---|
| `make mutants` | the mutant table in `mutants/` for the units listed in `mutants/ci_units` |
| `make formal` | SymbiYosys proofs of the power manager's gating rule and the read cache's ordering at small sizes, and the same properties in Verilator |
| `make model` | the Murphi models of the cache protocol (needs the `rumur` package) |
| `make synth` | ASAP7 synthesis and slow-corner timing of both builds |
| `make -C dv cov` | functional coverage of the top-level test lists |

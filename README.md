# Ouzel-PKA

Ouzel-PKA (`ozp_pka`) is a public-key exponentiation engine in Verilog-2005. It
takes jobs from eight submission rings in host memory, loads their operands into
one of four SECDED-protected contexts, computes on a Montgomery array of
processing elements and an auxiliary ALU, and writes each result and a
completion record back through an AXI4 master. Every product is checked, every
CRT result is verified before release, and a job that sees a fault is retried
once from its stored operands. Software sees the block through an AXI4-Lite
register slave and one interrupt. It runs on one clock, targeted at 575 MHz on
ASAP7.

```
            s_axil                                       m_axi
              |                                            |
       +-----------+  rings, ctx   +-------------+   +-----------+
       | ozp_regs  |---------------| ozp_ring_mgr|---|  ozp_dma  |
       +-----------+               +-------------+   +-----------+
                                     |  job / done     |  ld / st   \
                             +---------------+   +-------------+    |
                             | ozp_fault_mgr |---| ozp_exp_seq |    |
                             +---------------+   +-------------+    |
                               | scrub, retry     | chains  | ops   |
                      +-------------+   +----------------+ +-------------+
                      | ozp_opstore |===| ozp_mont_array | | ozp_aux_alu |
                      +-------------+   +----------------+ +-------------+
                        8 banks, 5 ports: DMA, sequencer, ALU, two array slots
```

The interface (ports, registers, rings, descriptor, completion record, status
codes) is in `doc/interface.rst`, the units and their buses in
`doc/architecture.rst`, the review of the plan in `doc/design_review.rst` and
the verification plan in `doc/test_plan.rst`. Software uses
`sw/ozp_pka_regs.h`.

## Features that work

- All four job types: MODEXP (A^X mod N), CRT (RSA private operation from p, q,
  dp, dq and qinv, verified as s^e = c mod N before release), MULTIEXP
  (A^X·B^Y mod N by the simultaneous two-base method) and MODMUL, for moduli of
  1 to 64 words, CRT halves of 1 to 32 words, window widths 1 to 5 (a 64-word
  MODEXP runs w = 5 on the w = 4 table, so that its table stays in one bank),
  and every R² supplied or computed by the block.
- Folding mode (FOLD) for MODEXP, MULTIEXP and MODMUL with N = 2^k − c, c below
  2^32, exactly three folds per product on the ALU, and FOLD_FORM for the moduli
  that the interface note excludes.
- Argument checks in their specified order with distinct status codes, in a
  time that does not depend on the operand values. A job's cycle count depends
  only on its opcode, sizes, window and flags.
- Eight rings with two priority classes (applied at ring selection only), one
  job per ring in flight and four contexts, completion records,
  write-one-to-clear interrupts, per-ring abort and reset, halting on a
  completion write error.
- AXI4 master with several read bursts in flight, operands and results as
  big-endian strings at any byte alignment, SLVERR and DECERR ending a job with
  BUS_ERROR after its outstanding responses.
- Operand store of four contexts of two 2,048-word banks with Hsiao SECDED on
  `fakeram7_2048x39` macros, per-bank round robin over five ports, scrub of every
  context after reset and on every release.
- Montgomery array of `NUM_PE` processing elements (8, and 2 for the layout
  build), each with 64×64 multipliers whose partial products are reduced in one
  carry-save tree and registered, row-to-row skew D = 4, two
  chain slots interleaved row by row, chained products, plain-product mode,
  flush by slot tag. Slot buffers and the wrap FIFO sit on `fakeregfile_128x64`
  register files, and the RAM wrappers refuse any flop memory above 4,096 bits.
- Detection and recovery: residue check mod 2^16 − 1 and range check of every
  Montgomery product, a read-back residue of every result word written to the
  store, beat counts per row at the wrap entry and at element 0, a consistency
  check of the wrap FIFO that empties it and retries both slots' jobs, an
  independent row counter per slot, residue and range checks of the ALU's
  results (every RDBL pass included), CRT verification, SECDED, per-context
  watchdogs with a closed-form bound, retry once from the stored operands (or
  with a new load), fault status and scrub after a second failure, fault
  counters and the FAULT interrupt.

## Build and test

The tests need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
g++, ccache and OpenSSL's libcrypto headers (Debian `libssl-dev`).

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (`NUM_PE` 8 and 2) |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | array unit test (`test-array`), ALU unit test (`test-alu`), top-level tests (`test-top`) and the short fault campaign (`test-faults`), on coverage-instrumented models |
| `make coverage` | merges the coverage files that `make test` wrote and checks lines, branches and cover points against 90 % and `dv/cov/exclusions.tsv` |
| `make test-top TB_ONLY=modexp_s1,abort` | chosen top-level cases; the cases run one simulator process each, `TB_JOBS` at a time (default: the core count) |
| `make test-top TOP_SET=full` | the longer top-level regression |
| `make regress` | the 2,000-job acceptance regression (`dv/tests/cases/regress.list`, outside CI, about 45 minutes on one core) |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make equiv` | proofs of the mutants marked equivalent |
| `make mutants` | `make equiv`, then every killed mutant applied to a copy of the tree, built, and run against its catching case |
| `make faults` | the 10,000-flip fault campaign (outside CI, several hours) |
| `make synth` | the whole design through Yosys to ASAP7 cells and OpenSTA at the slow corner, 575 MHz |
| `make synth-unit UNIT=<module>` | the same for one unit |

Set `COVERAGE=0` for plain models, which build faster. Verilator builds use
ccache when it is installed, so a mutant rebuild takes about a minute.

The CI command is `bash .ci/run`, which installs the packages and runs
`make lint`, `make elab`, `make test`, `make coverage`, `make formal`,
`make equiv` and the mutant runs, printing the wall time of each step. The
mutant table is `dv/mutants/mutants.tsv`, with each row's catching case and
time-out. Its lines were drawn with shuf by `scripts/mutant_draw.py`. A row
leaves the table only when its line is gone from the RTL, and later draws only
add rows. After RTL edits, `scripts/mutant_lines.py` moves the rows' line
numbers to where their text now stands. The runner first checks every catching
case on an unmutated copy. A time-out, a build error or a simulator crash is
never a kill.

Proofs in `make formal`:

| Proof | What it shows | Depth |
| --- | --- | --- |
| `rr_arb_fair` | the round-robin arbiter grants a held request within N grants | unbounded (PDR) |
| `fault_ctx_scrub` | a context is handed out only after a scrub that finished after its last release | unbounded (PDR) |
| `fault_ctx_wdog` | a job that counts past its watchdog bound is stopped | unbounded (PDR), bounds below 64 cycles |
| `ring_order` | rings 0 and 1 fetch in order, complete each fetched descriptor once and in submission order | bounded, 32 cycles |

## Measured results

Figures from this machine. Each names the make target that measured it.

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Row-to-row skew D, one chain alone (`NUM_PE` 8) | 4.00 cycles per row plus 2.33 cycles per product | 4 | `make test-array` |
| Cycles per product, one chain alone, L = 17 / 33 / 65 | 70.5 / 138.5 / 526.0 | 72 / 140.1 / 532.1 | `make test-array` |
| Array busy, two interleaved 17-word chains (steady state / whole run) | 96.98 % / 92.37 % | 96.5 % | `make test-array` |
| Array busy, two interleaved 33-word chains (steady state / whole run) | 99.36 % / 97.23 % | 99.3 % | `make test-array` |
| Array busy, a 33-word chain beside a 17-word chain (steady state) | 98.17 % | | `make test-array` |
| RSA-2048 CRT, e = 65537, w = 5, R² supplied / absent | 101,877 / 118,356 cycles | 100,000 | `make test-top` (`crt_target_2048`) |
| RSA-4096 CRT, e = 65537, w = 5, R² supplied / absent | 703,415 / 736,775 cycles | 700,000 | `make test-top TOP_SET=full` (`crt_target_4096`) |
| Array busy, four rings full of RSA-2048 CRT jobs (hardware counter and the testbench's schedule count agree) | 94.2 % | 85 % | `make test-top TOP_SET=full TB_ONLY=crt_rings_2048_same` |
| Timing equality (every opcode and FOLD, exponents 1, all ones and random, alone and beside a background job) | equal CYCLES | equal | `make test-top` (`timing_*`, `fault_timing_*`) |
| Acceptance regression, 2,000 jobs of every opcode, size, window, R² and FOLD | 2,000 of 2,000 match the model and OpenSSL (9 bands, 9 passed, 0 failed) | all | `make regress REGRESS_JOBS=2` |
| Top-level CI set and fault cases (`ci.list`, `fault.list`) | 114 passed, 0 failed, 1 listed known failure (`crt_target_2048`) | | `make test-top` |
| Coverage, `make test`'s top-level, array and ALU runs | lines 4,434 / 4,446 (99.7 %), branches 1,374 / 1,390 (98.8 %), 19 lines excluded, 43 of 43 cover points hit | 90 % | `make coverage` |
| Top-level simulation speed | about 17,000 cycles a second (`modexp_s4`) | | `make test-top TB_ONLY=modexp_s4` |
| Array unit test (`NUM_PE` 8 and 2, checker self-test) | 72 passed, 0 failed | | `make test-array` |
| ALU unit test | 19 passed, 0 failed | | `make test-alu` |
| Short fault campaign (40 flips over MODEXP, MODMUL, MULTIEXP, FOLD and CRT) | 41 passed, 0 failed, 3 of 3 result-changing flips caught, 57 s of simulation | 99.9 % | `make test-faults` |
| Fault campaign, first 800 flips of seed merlin | 28 of 28 result-changing flips caught, none escaped | 99.9 % of 10,000 | `make faults FAULTS_FLIPS=800`, on an earlier merge |
| Proofs | 4 of 4 pass | | `make formal` |
| Mutants (30 rows) | 22 killed, 6 proved equivalent, 2 waived, none survived | 30 caught or proved, at most 2 waived | `make mutants` |

The steady-state busy fraction is taken between two runs that differ only in
their number of products, so it leaves out the first fill and the last write,
as the budget in `doc/architecture.rst` does. The whole-run fraction of a
12-product run is printed beside it.

Slow-corner setup slack at 575 MHz (1,739 ps), data pins only, each unit
synthesized alone with its ports constrained by `syn/constraints.sdc`
(`make synth-unit UNIT=<unit>`):

| Unit | Cells | Macros | Worst slack (ps) |
| --- | --- | --- | --- |
| `ozp_mont_pe` (eight in the array) | 103,855 | | +73.5 |
| `ozp_mont_check` (two in the array) | 7,860 | | +347.2 |
| `ozp_mont_slot` (two in the array) | 14,616 | 11 | +219.2 |
| `ozp_mont_wrap` | 9,272 | 6 | +166.2 |
| `ozp_aux_alu` | 38,230 | 2 | +132.6 |
| `ozp_exp_seq` | 69,565 | | +81.9 |
| `ozp_fault_mgr` | 3,138 | | +209.4 |
| `ozp_regs` | 10,393 | | +414.7 |
| `ozp_dma` | 43,726 | | +133.8 |
| `ozp_opstore` | 10,556 | 16 | +225.1 |
| `ozp_ring_mgr` | 12,066 | | +140.0 |

`make synth` of the whole design at `NUM_PE` 8 last ran on the RTL before the
multiplier recoding, the array's new checks, the sequencer's register stages
and the registered busy count: 1,078,279 cells, 46 macros (30
`fakeregfile_128x64`, 16 `fakeram7_2048x39`), 106,233 to 106,339 cells per
processing element, worst slack −711.6 ps, in about 2 hours. Its failing paths
and what became of them are in the known issues.

## Known issues

- The RSA-2048 CRT target is missed: 101,877 cycles with R² supplied against
  100,000 (`crt_target_2048`, listed in `dv/tests/known_failures.list`). The
  exponent chains alone take 93,871 cycles (the budget's 90,900 assumes no
  product boundary), the verification 4,879.
- The RSA-4096 CRT target is missed: 703,415 cycles with R² supplied against
  700,000 (`crt_target_4096` in the regression, listed).
- With R² absent the CRT jobs take 118,356 and 736,775 cycles. The plan
  expects this to miss, because R² mod p, q and N cost thousands of cycles.
- `make synth` of the whole design misses 575 MHz. On the RTL it last ran on:
  the busy count (−711.6 ps, registered since, not re-run), a path across
  units from the ALU's word register through the store port's ready to the
  DMA's beat FIFOs (−523.6 ps, not fixed), the sequencer's watchdog bound
  (−256.3 ps, registered since and +81.9 ps in `make synth-unit`, not re-run at
  the top) and the ALU's word register to its pass register (−275.5 ps in the
  whole design against +132.6 ps alone, not fixed). The run takes about two
  hours and has not been repeated on the current RTL.
- A result copy read by the next product is covered by that product's residue
  check through the carried T residue, not by a read-back of the words read.
  A flip there escapes only when the other operand's residue is 0 mod
  2^16 − 1. No test covers it.
- A flip of a wrap FIFO entry's slot tag is caught only later, by the counts
  or a beat count, as there is no parity per entry.
- A flip of an element's result-row flag on a product's last row
  (`fault_last_row`) is caught only by the watchdog (396,918 cycles against
  16,088 for a clean job), then the retry completes OK. A beat dropped at the
  wrap (`fault_wrap_drop`) is likewise caught only by the watchdog.
- Since the read-back and FIFO checks landed, a fault can raise more than one
  detection pulse per product. The fault manager acts on the first, but the
  residue counter counts every pulse. No top-level case checks counter values
  under these faults.
- Each written product waits 3 more cycles before it counts as written (the
  read-back compare), which lowers the whole-run busy fraction slightly.
- No case reaches an ALU range detection at the top level (the ALU cases flip
  a FOLD word off its residue), and `fault_length_check` switches all
  assertions off around its flip (the LENGTH cover point is reached by
  `fault_wrap_pointer`).
- The 10,000-flip campaign (`make faults`) has not been run in full. The CI
  subset (`make test-faults`, 40 flips) took 3 min 17 s on a loaded machine
  against a 3-minute aim.
- With w = 1 a table entry's A-stage staging slack is one product, which a
  worst-case store load can exceed.
- The parallel Horner reductions of a CRT job need the second chain slot, so
  they can wait for another context's chain.
- A CRT job whose m_q spans more than one chunk of p takes a separate Garner
  chain that no test is known to reach.
- FOLD jobs are limited by the ALU: a FOLD takes 11 L + 67 cycles, about three
  times an L = 33 product. Back-to-back ALU operations cost about 210 cycles
  each, because the ALU cannot start for about 130 cycles after one that writes
  a result.
- The RDBL residue check cannot tell which word holds the seed's power of
  2^64, and does not check the trial-subtraction bit itself: a skipped
  subtraction leaves an R² congruent to the right one but not below N.
- The `fakeregfile_128x64` read of a word written in the same cycle and its
  output hold between reads are assumed (old word, hold). The macro's Liberty
  and LEF do not state them.
- CI on a two-core machine is estimated at about 75 minutes against the
  half-hour aim (the top-level cases about 20 minutes and the mutant runs about
  30 of it, the coverage build about 3). The estimate is pieced together from
  separate timings on a loaded machine.
- Not built yet: `make pnr` (layout at `NUM_PE` 2) and a proof that every
  fetched descriptor completes (liveness).

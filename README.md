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
  check of the wrap FIFO (with a parity bit per entry and a descriptor check at
  each pick) that empties it and retries both slots' jobs, an independent row
  counter and a result deadline per product, residue and range checks of the
  ALU's results (every RDBL pass included), a limit on every ALU operation's
  busy time, CRT verification, SECDED in the store and in the DMA's staging
  buffer, a residue check of the released result against the residue of the
  ALU's final write, per-context watchdogs with a closed-form bound, retry once
  from the stored operands (or with a new load), fault status and scrub after a
  second failure, fault counters (one count per failed attempt) and the FAULT
  interrupt.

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
| `make faults` | the 10,000-flip fault campaign (outside CI, about two hours with `FAULTS_JOBS=5`) |
| `make synth` | the whole design through Yosys to ASAP7 cells and OpenSTA at the slow corner, 575 MHz |
| `make synth SYNTH_PARAMS="NUM_PE=2"` | the same with parameter overrides, here the two-element array, which synthesizes in about half the time |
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
| `fault_ctx_live` | a started job ends within its two attempts' watchdog bounds plus 2 (3 + D + 1) + R + 1 cycles (drain D = 16,384, restart R = 8), is restarted at most once, and ends with a fault or ABORTED status when it does not release a result (an uncorrectable staged word after release is left out) | unbounded (k-induction, depth 3), bounds below 64 cycles |
| `ring_order` | rings 0 and 1 fetch in order and complete each fetched descriptor at most once, in submission order | unbounded (PDR) |

## Measured results

Figures from this machine. Each names the make target that measured it.

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Row-to-row skew D, one chain alone (`NUM_PE` 8) | 4.00 cycles per row plus 2.33 cycles per product | 4 | `make test-array` |
| Cycles per product, one chain alone, L = 17 / 33 / 65 | 70.5 / 138.5 / 526.0 | 72 / 140.1 / 532.1 | `make test-array` |
| Array busy, two interleaved 17-word chains (steady state / whole run) | 96.98 % / 92.37 % | 96.5 % | `make test-array` |
| Array busy, two interleaved 33-word chains (steady state / whole run) | 99.36 % / 97.23 % | 99.3 % | `make test-array` |
| Array busy, a 33-word chain beside a 17-word chain (steady state) | 98.17 % | | `make test-array` |
| RSA-2048 CRT, e = 65537, w = 5, R² supplied / absent | 101,616 / 117,984 cycles | 100,000 | `make test-top` (`crt_target_2048`) |
| RSA-4096 CRT, e = 65537, w = 5, R² supplied / absent | 703,263 / 736,583 cycles | 700,000 | `make test-top TOP_SET=full` (`crt_target_4096`) |
| Array busy, four rings full of RSA-2048 CRT jobs (hardware counter and the testbench's schedule count agree) | 94.2 % | 85 % | `make test-top TOP_SET=full TB_ONLY=crt_rings_2048_same` |
| Timing equality (every opcode and FOLD, exponents 1, all ones and random, alone and beside a background job) | equal CYCLES | equal | `make test-top` (`timing_*`, `fault_timing_*`) |
| Acceptance regression, 2,000 jobs of every opcode, size, window, R² and FOLD | 2,000 of 2,000 match the model and OpenSSL (9 bands, 9 passed, 0 failed) | all | `make regress REGRESS_JOBS=2` |
| Top-level CI set and fault cases (`ci.list`, `fault.list`) | 149 passed, 0 failed, 1 listed known failure (`crt_target_2048`) | | `make test-top` |
| Coverage, `make test`'s top-level, array and ALU runs | lines 4,642 / 4,661 (99.6 %), branches 1,426 / 1,444 (98.8 %), 19 lines excluded, 43 of 43 cover points hit | 90 % | `make coverage` |
| Top-level simulation speed | about 17,000 cycles a second (`modexp_s4`) | | `make test-top TB_ONLY=modexp_s4` |
| Array unit test (`NUM_PE` 8 and 2, checker self-test) | 78 passed, 0 failed | | `make test-array` |
| ALU unit test | 21 passed, 0 failed | | `make test-alu` |
| Short fault campaign (120 flips over MODEXP, MODMUL, MULTIEXP, FOLD and CRT) | 121 passed, 0 failed, 4 of 4 result-changing flips caught, 1,151,253 cycles in 186 s with two threads during `make test` | 99.9 % | `make test-faults` |
| Fault campaign, 10,000 single-bit flips of seed merlin into array registers, accumulators, slot buffers, the wrap FIFO and store words | 367 of 367 result-changing flips caught (100.00 %), 453 caught, 9,547 masked, none escaped or hung, 190 store errors corrected | 99.9 % | `make faults FAULTS_JOBS=5`, on the RTL before the wrap FIFO parity, the result deadline, the ALU's store-port register and the release check |
| Fault campaign, first 1,000 flips of seed merlin on the current RTL | 34 of 34 result-changing flips caught (100.00 %), 40 caught, 960 masked, none escaped or hung, 13 store errors corrected | 99.9 % | `make faults FAULTS_FLIPS=1000` |
| Proofs | 5 of 5 pass | | `make formal` |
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
| `ozp_mont_slot` (two in the array) | 14,864 | 11 | +219.4 |
| `ozp_mont_wrap` | 11,069 | 6 | +77.1 |
| `ozp_aux_alu` | 39,040 | 2 | +99.7 |
| `ozp_exp_seq` | 69,872 | | +7.8 |
| `ozp_fault_mgr` | 3,195 | | +246.9 |
| `ozp_regs` | 10,393 | | +414.7 |
| `ozp_dma` | 47,594 | | +67.4 |
| `ozp_opstore` | 10,740 | 16 | +300.6 |
| `ozp_ring_mgr` | 12,200 | | +317.7 |

The processing element and the residue checker were last synthesized on an
earlier revision, and neither has changed since. The slot and the wrap were
synthesized with the entry parity and the result deadline, and the other units
on the current RTL. The whole-design run and its failing paths are in the
known issues.

## Known issues

- The RSA-2048 CRT target is missed: 101,616 cycles with R² supplied against
  100,000 (`crt_target_2048`, listed in `dv/tests/known_failures.list`). The
  exponent chains alone take 93,871 cycles (the budget's 90,900 assumes no
  product boundary), the verification 4,879.
- The RSA-4096 CRT target is missed: 703,263 cycles with R² supplied against
  700,000 (`crt_target_4096` in the full list, listed).
- With R² absent the CRT jobs take 117,984 and 736,583 cycles. The plan expects
  this to miss, because R² mod p, q and N cost thousands of cycles.
- `make synth` misses 575 MHz. Its last run, on the RTL before the changes
  below, gave 1,078,950 cells, 46 macros and a worst slack of −506.5 ps. Its
  failing paths: the ALU's length register through the store port's ready to
  the DMA's read-beat FIFO counts (−506.5 ps), the ALU's length register to its
  pass register (−271.1 ps), the CRT program's step register through the
  watchdog count enable to the fault manager's counts (−172.1 ps) and an
  element's row flags to the wrap's block register (−167.5 ps). Since then the
  ALU drives its store port from a register and flags its last read a cycle
  ahead, the store grants use registered requests only, the DMA's store port
  has a skid register, and the sequencer registers the count enable. These are
  checked with `make synth-unit` only. The path into the wrap is not fixed. A
  two-element run (`make synth SYNTH_PARAMS="NUM_PE=2"`) on the store and DMA
  changes without the ALU and sequencer ones gave 441,299 cells and −300.1 ps
  on the same paths. Neither run has been repeated on the current RTL (about
  two hours each).
- The sequencer's unit slack is down to +7.8 ps (`make synth-unit
  UNIT=ozp_exp_seq`) since the job context was split into three modules,
  because the synthesis keeps the hierarchy and the context's internal paths
  now cross two module boundaries. The wrap's is +77.1 ps since its entry
  parity, with the cut-through from `in_slot` to `out_b` the worst path.
- The plan review of detection and recovery found flips that still release a
  wrong result with status OK, none of them in the array, the accumulators or
  the store words that the fault campaign targets: a held window, `a_addr` or a
  slot's A-stage load address (a MODEXP or MULTIEXP multiplies by the wrong
  table entry), a result word written to a wrong store address, the DMA's load
  realignment registers (a flipped c passes CRT verification), a `ctx_clean`
  flip during a scrub, the held descriptor (PTR_RESULT, X_BITS, WINDOW), the
  sequencer's squaring counter, and the realignment registers after the
  staging buffer's decoders. In CRT jobs the verification catches the table,
  store-address, scrub and squaring cases, but not a flipped c, a flipped
  PTR_RESULT or the staging realignment. `doc/design_review.rst` gives each case and its
  proposed fix.
- A single flip of a CHECK or CMP flag can fail a valid job with an argument
  status, which is not retried.
- The ALU ends a stuck operation after 4,096 cycles, but an operation is not
  ended when its owner's context is stopped, and a flip that moves the ALU's
  idle state to another defined state is not caught. A flip of its highest
  written word or its wipe counter can leave buffer words unwiped.
- A flip that stops a product before its row 0 enters the array (the slot's
  loader, issue or chain state) is caught only by the watchdog, because the
  result deadline starts at row 0's entry. The deadline's margin over the worst
  sharing at `NUM_PE` 2 (81 % of the bound) is shown by analysis only.
- A result copy read by the next product is covered by that product's residue
  check through the carried T residue, not by a read-back of the words read.
  A flip there escapes only when the other operand's residue is 0 mod
  2^16 − 1. No test covers it.
- No case reaches the ALU's FOLD range check alone: the ALU flip point sees
  only the FOLD's copy of X, where a residue-neutral flip fails the range and
  residue checks together. A 16-bit pattern there, outside the single-bit fault
  model, folds back below 2N and is released with OK. `fault_length_check`
  switches all assertions off around its flip.
- Single-bit corrections in the staging buffer are not counted in
  CNT_ECC_COR. After release, an uncorrectable staged word ends the job with
  FAULT_ECC and the result partly written (its remaining strobes zero).
- The staging buffer holds 4,608 bits of flops, over the 4,096-bit flop rule,
  because it is a shift register with its SECDED codes.
- The DMA's store-port skid register is not filled by any test case, because
  no case stalls the DMA's store port.
- A DMA burst in the same cycle as the watchdog start gets no WD_ALLOW, so
  that job's bound is one allowance short.
- Each written product waits 3 more cycles before it counts as written (the
  read-back compare), which lowers the whole-run busy fraction slightly.
- With w = 1 a table entry's A-stage staging slack is one product, which a
  worst-case store load can exceed.
- The parallel Horner reductions of a CRT job need the second chain slot, so
  they can wait for another context's chain.
- A CRT job whose m_q spans more than one chunk of p takes a separate Garner
  chain that no test is known to reach.
- FOLD jobs are limited by the ALU: a FOLD takes 11 L + 67 cycles, about three
  times an L = 33 product, and back-to-back ALU operations also pay the wipe
  of the written words (a FOLD at L = 17 takes 290 cycles from request to
  request in `make test-alu`).
- The RDBL residue check cannot tell which word holds the seed's power of
  2^64, and does not check the trial-subtraction bit itself: a skipped
  subtraction leaves an R² congruent to the right one but not below N.
- The `fakeregfile_128x64` read of a word written in the same cycle and its
  output hold between reads are assumed (old word, hold). The macro's Liberty
  and LEF do not state them.
- CI on a two-core machine is estimated at over an hour against the half-hour
  aim; the top-level cases and the mutant rebuilds are most of it.
- Not built yet: `make pnr` (layout at `NUM_PE` 2). No proof shows that every
  fetched descriptor completes at the ring manager (a PDR proof with
  bounded-response assumptions did not close in 20 minutes); the top-level
  scoreboard reports any descriptor without a completion record.

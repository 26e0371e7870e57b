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
  1 to 64 words, CRT halves of 1 to 32 words, window widths 1 to 5, and every R²
  supplied or computed by the block.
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
  Montgomery product, an independent row counter per slot, residue and range
  checks of the ALU's results, CRT verification, SECDED, per-context watchdogs
  with a closed-form bound, retry once from the stored operands (or with a new
  load), fault status and scrub after a second failure, fault counters and the
  FAULT interrupt.

## Build and test

The tests need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
g++ and OpenSSL's libcrypto headers (Debian `libssl-dev`).

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (`NUM_PE` 8 and 2) |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | array unit test (`test-array`), ALU unit test (`test-alu`), top-level tests (`test-top`) and the short fault campaign (`test-faults`) |
| `make test-top TOP_SET=full` | the longer top-level regression |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make equiv` | proofs of the mutants marked equivalent |
| `make mutants` | every killed mutant applied to a copy of the tree and run against its test |
| `make faults` | the 10,000-flip fault campaign (outside CI, several hours) |
| `make synth` | the whole design through Yosys to ASAP7 cells and OpenSTA at the slow corner, 575 MHz |
| `make synth-unit UNIT=<module>` | the same for one unit |

The CI command is `bash .ci/run`, which installs the packages and runs
`make lint elab`, `make test`, `make formal` and `make mutants`. The mutant
table is `dv/mutants/mutants.tsv`. Its lines were drawn with shuf by
`scripts/mutant_draw.py`. A row leaves the table only when its line is gone from
the RTL, and later draws only add rows.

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
| Array busy, two interleaved 17-word chains (steady state / whole run) | 96.98 % / 92.5 % | 96.5 % | `make test-array` |
| Array busy, two interleaved 33-word chains (steady state / whole run) | 99.36 % / 97.3 % | 99.3 % | `make test-array` |
| Array busy, a 33-word chain beside a 17-word chain (steady state) | 98.17 % | | `make test-array` |
| RSA-2048 CRT, e = 65537, w = 5, R² supplied / absent | 105,819 / 122,354 cycles | 100,000 | `make test-top` (`crt_target_2048`) |
| RSA-4096 CRT, e = 65537, w = 5, R² supplied / absent | 705,096 / 738,685 cycles | 700,000 | `make test-top TOP_SET=full` (`crt_target_4096`) |
| Array busy, four rings full of RSA-2048 CRT jobs | 87.1 % | 85 % | `make test-top TOP_SET=full` (`crt_rings_2048_same`), on an earlier merge, not repeated on the final RTL |
| Timing equality (every opcode and FOLD, exponents 1, all ones and random) | equal CYCLES | equal | `make test-top` (`timing_*`, `fault_timing_*`) |
| Top-level CI set and fault cases (`ci.list`, `fault.list`) | 74 passed, 0 failed, 2 listed known failures (`crt_target_2048`, `fault_last_row`) | | `make test-top` |
| Array unit test (`NUM_PE` 8 and 2, checker self-test) | 62 passed, 0 failed | | `make test-array` |
| ALU unit test | 19 passed, 0 failed | | `make test-alu` |
| Proofs | 4 of 4 pass | | `make formal` |
| Fault campaign, first 800 flips of seed merlin | 28 of 28 result-changing flips caught, none escaped | 99.9 % of 10,000 | `make faults FAULTS_FLIPS=800` |
| Mutants (30 rows) | 20 killed, 4 proved equivalent, 2 waived, 3 survived, 1 not yet decided | 30 caught or proved, at most 2 waived | `make mutants`, `make equiv` |

The steady-state busy fraction is taken between two runs that differ only in
their number of products, so it leaves out the first fill and the last write,
as the budget in `doc/architecture.rst` does. The whole-run fraction of a
12-product run is printed beside it.

Slow-corner setup slack at 575 MHz (1,739 ps), data pins only, each unit
synthesized alone with its ports constrained by `syn/constraints.sdc`
(`make synth-unit UNIT=<unit>`):

| Unit | Cells | Macros | Worst slack (ps) |
| --- | --- | --- | --- |
| `ozp_mont_pe` (eight in the array) | 106,333 | | +63.3 |
| `ozp_mont_check` (two in the array) | 7,217 | | +352.3 |
| `ozp_mont_slot` (two in the array) | 13,869 | 11 | +244.2 |
| `ozp_mont_wrap` | 8,906 | 6 | +63.3 |
| `ozp_aux_alu` | 38,138 | 2 | +93.1 |
| `ozp_exp_seq` | 66,956 | | −154.2 |
| `ozp_fault_mgr` | 3,138 | | +209.4 |
| `ozp_regs` | 10,393 | | +414.7 |
| `ozp_dma` | 43,726 | | +133.8 |
| `ozp_opstore` | 10,556 | 16 | +225.1 |
| `ozp_ring_mgr` | 12,066 | | +140.0 |


`make synth` of the whole design at `NUM_PE` 8 ran once, on the RTL of the
register-file mapping before the array, check and ALU pipelining landed:
903,915 cells, 46 macros (30 `fakeregfile_128x64`, 16 `fakeram7_2048x39`), one
processing element about 87,300 cells, worst slack −890.5 ps (3,625 failing
endpoints), in 129 minutes. It has not been repeated on the current RTL.

## Known issues

- The RSA-2048 CRT target is missed: 105,819 cycles with R² supplied against
  100,000 (`crt_target_2048`, listed in `dv/tests/known_failures.list`). The
  two exponent chains would fill the array in about 90,700 cycles. The rest is
  the loads, the Horner reductions, Garner, the verification (about 4,800
  cycles) and the product boundaries that do not chain.
- The RSA-4096 CRT target is missed: 705,096 cycles with R² supplied against
  700,000 (`crt_target_4096` in the regression, listed).
- With R² absent the CRT jobs take 122,354 and 738,685 cycles. The plan
  expects this to miss, because R² mod p, q and N cost thousands of cycles.
- `ozp_exp_seq` misses 575 MHz in `make synth-unit` by 154 ps: the closing sum
  of the watchdog bound (from the length registers through the chain and word
  counts into `total_reg`) and the CRT step into the chain engines' command
  queues. Both need a register stage.
- `make synth` of the whole design has run once, on RTL before the array, check
  and ALU pipelining landed, with −890.5 ps worst slack. It has not been
  repeated on the current RTL (129 minutes a run). That run also showed a path
  across units, from the ALU's operation register through the store port's
  ready to the DMA's beat queue, at −580 ps, which is not fixed.
- A flip in a slot's result buffer after the product's residue was taken is not
  caught: the store write encodes the flipped word with fresh ECC and later
  residues are taken from it. A residue of the words the writer reads is the
  planned fix.
- A spurious or dropped beat at element 0 is not checked beat by beat (the
  length check counts rows). An earlier build let a flip of the wrap output's
  valid bit release a wrong result with OK. It has not been seen on the current
  RTL, but nothing rules it out.
- A flip of the wrap FIFO's read pointer raised a watchdog expiry and the job
  then never completed (campaign flip 375 of seed harrier on an earlier merge):
  the flush of one slot does not repair the FIFO that both slots share.
- The 10,000-flip campaign (`make faults`) has not been run in full (about 5.5
  hours). Its first 800 flips caught all 28 result-changing flips. The CI subset
  (`make test-faults`, 200 flips) sees one result-changing flip, takes about 5
  minutes, and covers MODEXP and MODMUL only.
- MODEXP with s = 64 and w = 5 still keeps its 32-entry table in two banks, so
  which bank a table read touches depends on the top window bit. The timing
  tests beside a background job (`fault_timing_s64`) show equal counts, but
  store arbitration is not proved unable to expose it. With w = 1 the table
  staging slack is one product, which a worst-case stage load can exceed.
- FOLD jobs are limited by the ALU: a FOLD takes 11 L + 67 cycles, about three
  times an L = 33 product.
- The fault case `fault_last_row` flips a result-row flag that the reworked
  element no longer reads at that point, so the flip is masked (the result is
  right) and the case fails for want of a detection. It needs a new aim and is
  listed in `dv/tests/known_failures.list`.
- One flip that trips two checks in one attempt has no directed test (review
  row). A corrected store error not setting INT_STATUS.FAULT is specified but
  not checked by a test.
- Mutant survivors without a test or proof yet: M35 (an element takes a row
  whose parameters are missing as live), and M33 and M34 (reset values of
  sequencer registers that every job overwrites before reading them, so likely
  equivalent), whose top-level runs passed the runner's 15-minute limit on a
  loaded machine. M03 and M07 are the two waivers.
  M37, drawn with the other new rows, had not finished its run, so the
  runner skips it until its status is set.
- The `fakeregfile_128x64` read of a word written in the same cycle and its
  output hold between reads are assumed (old word, hold). The macro's Liberty
  and LEF do not state them.
- Top-level simulation is slow (about 2,000 cycles a second), mostly in the
  element's carry-save trees, so `make mutants` rebuilds take several minutes
  each and CI takes most of an hour on eight cores.
- Repeated code still to fold: the miters of M21 and M22, `ozp_mul64` and
  `ozp_mul64_lo`, and parts of the top-level and fault tests.
- Not built yet: `make pnr` (layout at `NUM_PE` 2), `make coverage`, the
  2,000-job acceptance regression, and a proof that every fetched descriptor
  completes (liveness).

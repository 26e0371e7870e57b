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
- Argument checks with distinct status codes, each started as soon as the
  operands it reads have loaded, in a time that does not depend on the operand
  values. A job that fails a check runs every check again, and a second run
  that disagrees is a detection that is retried. A job's cycle count depends
  only on its opcode, sizes, window and flags.
- Eight rings with two priority classes (applied at ring selection only), one
  job per ring in flight and four contexts, completion records,
  write-one-to-clear interrupts, per-ring abort and reset, halting on a
  completion write error, and a read-only VERSION register (0x01C) with the
  release (1.0) and the build's `NUM_PE`, contexts and rings.
- AXI4 master with several read bursts in flight, operands and results as
  big-endian strings at any byte alignment, SLVERR and DECERR ending a job with
  BUS_ERROR after its outstanding responses.
- Operand store of four contexts of two 2,048-word banks with Hsiao SECDED on
  `fakeram7_2048x39` macros, per-bank round robin over five ports, scrub of every
  context after reset and on every release.
- Montgomery array of `NUM_PE` processing elements (8, and 2 for the layout
  build), each with three full and two low-half 64×64 multipliers (single
  carry-save trees, registered once), row-to-row skew D = 4, two chain slots
  interleaved row by row, chained products (a chained first row starts one
  cycle after its result beats), plain-product mode, flush by slot tag. Slot
  buffers and the wrap FIFO sit on `fakeregfile_128x64` register files, and the
  RAM wrappers refuse any flop memory above 4,096 bits.
- Detection and recovery: residue check mod 2^16 − 1 and range check of every
  Montgomery product, a read-back residue of every result word written to the
  store, beat counts per row at the wrap entry and at element 0, a consistency
  check of the wrap FIFO (with a parity bit per entry and a descriptor check at
  each pick) that empties it and retries both slots' jobs, an independent row
  counter, a result deadline and an entry timer per product, residue and range
  checks of the ALU's results (every RDBL pass included), a limit on every ALU
  operation's busy time, CRT verification, SECDED in the store and in the DMA's
  staging buffer (corrections counted in CNT_ECC_COR), a residue check of the
  released result against the residue of the ALU's final write, per-context
  watchdogs with a closed-form bound (WD_ALLOW for every burst of the attempt,
  and no count while a transfer of the job waits behind another in the DMA),
  retry once from the stored operands (or with a new load), fault status and
  scrub after a second failure, fault counters (one count per failed attempt)
  and the FAULT interrupt.
- Checks of control and address state: even parity on every product command,
  inverted by the chain program on a fault of its window answers, held table
  addresses, squaring counters or window count; parity on the slots' load,
  port and store addresses and on every result copy word; a word count and
  parity in the window reader; a residue check of every operand load (the
  bytes as they arrive against the words and addresses the store accepts);
  parity and address-sum checks of the DMA's read and store commands, its
  staging realignment and W registers and the completion address; parity on
  each context's held descriptor and on PTR_RESULT; two copies of the fault
  manager's job state, held abort and scrub request; an inverted copy of the
  ring manager's completion state and parity on each CQ_TAIL; an ALU operation
  ended when its owner is stopped, a flipped ALU idle state caught, and the
  ALU's wipe range and counter kept twice; allocation and store access blocked
  while a context is scrubbed.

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
| `make faults FAULTS_SET=control` | 2,000 flips of seed kestrel into the sequencer, the DMA's command and realignment state, the ring manager and the fault manager (outside CI), with stray writes and changed or lost completions counted as escapes, printed apart from the requirement's figure |
| `make pnr UNIT=<unit>` | one unit through the OpenROAD flow on ASAP7 (`syn/pnr/config.mk`, `syn/pnr/constraint.sdc`), its hardened blocks first, then `syn/pnr/check_reports.py` on every block and on the unit, which fails on an unrouted net, a router DRC violation, negative setup or hold slack at the WC or BC corner, or a corner with no constrained path |
| `make pnr` | every unit of `ozp_pka` in turn, with every core (`PNR_THREADS`); the array runs at `NUM_PE` 2 from the same config (see Layout below) |
| `make gate` | the `NUM_PE` 2 netlist in Icarus with the ASAP7 cell models, started from X: every control output must be known after reset, then a MODEXP and a CRT job are checked against the model and OpenSSL (outside CI, about an hour) |

Set `COVERAGE=0` for plain models, which build faster. Verilator builds use
ccache when it is installed, so a mutant rebuild takes about a minute.

The CI command is `bash .ci/run`, which installs the packages and runs
`make lint`, `make elab`, `make test`, `make coverage`, the `registers`,
`crt_abort_sweep`, one-cycle reset and `wdog_idle_held_record` cases on the
`NUM_PE` 2 build,
`make formal`, `make equiv` and the mutant runs, printing the wall time of
each step. The mutant table is `dv/mutants/mutants.tsv`, with each row's catching case and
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
| `fault_ctx_wdog` | a job that counts past its watchdog bound is stopped, and never before, with the allowance of bursts issued before the start | unbounded (PDR), bounds below 64 cycles |
| `fault_ctx_live` | a started job ends within its two attempts' watchdog bounds plus 2 (3 + D + 1) + R + 1 cycles (drain D = 16,384 cycles in which the DMA holds nothing of the context, restart R = 8), is restarted at most once, and ends with a fault or ABORTED status when it does not release a result (an uncorrectable staged word after release is left out) | unbounded (k-induction, depth 3), bounds below 64 cycles |
| `ring_order` | rings 0 and 1 fetch in order and complete each fetched descriptor at most once, in submission order | unbounded (PDR) |
| `ring_live` | every descriptor fetched on rings 0 and 1 ends in exactly one completion record unless a ring reset drops it, and the ring manager holds it at most 12 cycles of its own outside waits on the bus, the sequencer and earlier records; the same properties run as SVA (`ozp_ring_live_chk`, eight rings) in every top-level test | unbounded (k-induction, depth 4) |

## Measured results

Figures from this machine. The `.ci/run` rows are from 3e52176, and the other
rows from 1318837 unless a row says otherwise. Between the two, the DMA's
watchdog pause and quiet limit changed, which alters timing only while a
transfer waits on the bus, tests were added, and paths were shortened for
synthesis and layout without moving a cycle figure that the tests print. Each figure names
the make target that measured it. The memory model
returns the first beat of a read burst 100 cycles after its AR handshake, or
later behind the beats of an earlier burst, and the write response 100 cycles
after the AW handshake once the last W beat has arrived.

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Row-to-row skew D, one chain alone (`NUM_PE` 8) | 4.00 cycles per row plus 1.42 cycles per product | 4 | `make test-array` |
| Cycles per product, one chain alone, L = 17 / 33 / 65 | 69.6 / 137.6 / 525.0 | 72 / 140.1 / 532.1 | `make test-array` |
| Array busy, two interleaved 17-word chains (steady state / whole run) | 98.13 % / 93.39 % | 96.5 % | `make test-array` |
| Array busy, two interleaved 33-word chains (steady state / whole run) | 99.68 % / 97.53 % | 99.3 % | `make test-array` |
| Array busy, a 33-word chain beside a 17-word chain (steady state) | 99.02 % | | `make test-array` |
| Idle element-cycles per product, two 17-word chains, steady state, by cause | chained-row shift 1.75, previous result 1.19, ring not filled 1.56, wrap FIFO path 1.00 | | `make test-array` |
| RSA-2048 CRT, e = 65537, w = 5, R² supplied / absent | 100,198 / 116,184 cycles | 100,000 | `make test-top` (`crt_target_2048`) |
| RSA-4096 CRT, e = 65537, w = 5, R² supplied / absent | 700,439 / 733,426 cycles | 700,000 | `make test-top TOP_SET=full` (`crt_target_4096`) |
| Array busy, four rings full of RSA-2048 CRT jobs (hardware counter and the testbench's schedule count agree) | 95.7 % (12 jobs, 1,191,853 cycles) | 85 % | `make test-top TOP_SET=full TB_ONLY=crt_rings_2048_same` |
| Timing equality (every opcode and FOLD, exponents 1, all ones and random, alone and beside a background job) | equal CYCLES | equal | `make test-top` (`timing_*`, `fault_timing_*`) |
| Top-level CI set and fault cases (`ci.list`, `fault.list`) | 206 passed, 0 failed, 3 listed known failures (`crt_target_2048`, `fault_load_split_addr`, `fault_row_count`) | | `make test-top` |
| Array unit test (`NUM_PE` 8 and 2, checker self-test) | 80 passed, 0 failed | | `make test-array` |
| ALU unit test | 21 passed, 0 failed | | `make test-alu` |
| Short fault campaign (120 flips over MODEXP, MODMUL, MULTIEXP, FOLD and CRT) | 121 passed, 0 failed, 8 of 8 result-changing flips caught | 99.9 % | `make test-faults` |
| Coverage of `make test`'s top-level, array and ALU runs | lines 5,292 / 5,300 (99.8 %), branches 1,657 / 1,672 (99.1 %), 19 lines excluded, 43 of 43 cover points hit | 90 % | `make coverage` |
| Acceptance regression, 2,000 jobs of every opcode, size, window, R² and FOLD | 2,000 of 2,000 match the model and OpenSSL (9 bands, 9 passed, 0 failed) | all | `make regress COVERAGE=0 REGRESS_JOBS=2` |
| Proofs | 6 of 6 pass in 166 s | | `make formal` |
| Mutants (30 rows) | 22 killed, 6 proved equivalent, 2 waived, none survived | 30 caught or proved, at most 2 waived | `make mutants` |
| `.ci/run` wall time, 8 cores shared with one whole-design synthesis and two layouts, clean clone, empty HOME, end to end with exit 0 | lint 27 s, elab 56 s, test 746 s, coverage 26 s, `NUM_PE` 2 cases 156 s, formal 166 s, equiv 168 s, mutants 462 s, 1,807 s in all | 30 min | `bash .ci/run` |

RSA-2048 CRT by phase, R² supplied, cycles from the descriptor fetch
(`crt_target_2048` prints them):

| Phase | Cycle | Step |
| --- | --- | --- |
| first load issued | 112 | 112 |
| last load done | 555 | 443 |
| argument checks done | 714 | 159 |
| Horner reductions done | 1,385 | 671 |
| exponent chains done | 94,171 | 92,786 |
| Garner done | 95,512 | 1,341 |
| verification done | 100,040 | 4,528 |
| first result AW | 100,086 | 46 |
| completion AW | 100,198 | 112 |

The steady-state busy fraction is taken between two runs that differ only in
their number of products, so it leaves out the first fill and the last write,
as the budget in `doc/architecture.rst` does. The whole-run fraction of a
12-product run is printed beside it.

Figures measured on earlier commits of this release's work, not repeated on
this one:

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Fault campaign, 10,000 single-bit flips of seed merlin into array registers, accumulators, slot buffers, the wrap FIFO and store words | 367 of 367 result-changing flips caught (100.00 %), 453 caught, 9,547 masked, none escaped or hung, 190 store errors corrected, on an older RTL | 99.9 % | `make faults FAULTS_JOBS=5` |
| Fault campaign, control set, first 297 of 2,000 flips of seed kestrel, on the RTL before the control-state fixes | 2 of 35 result-changing flips caught; 20 caught, 244 masked, 24 escaped, 9 hung | | `make faults FAULTS_SET=control FAULTS_JOBS=2 FAULTS_SECONDS=4181` |
| Gate level, MODEXP and CRT on the `NUM_PE` 2 netlist of the RTL before this release's changes, from X | both match the model and OpenSSL, 12,352 cycles, every control output known from the first cycle after reset | pass | `make gate` |

Synthesis at the slow corner, 575 MHz (1,739 ps), data pins only
(`make synth`, whole design, `NUM_PE` 8):

| Commit | Cells | Macros | Worst slack | Five worst path groups (ps, endpoints) |
| --- | --- | --- | --- | --- |
| 2a92cea (before this release's changes) | 1,090,433 | 46 | −121.2 ps | element flags to the wrap's `block_reg` (−121.2, 8), to a slot's `inj_idx_reg` (−28.1, 14), to an element's parameter FIFO count (−18.4, 4), to the wrap's `slot_count_reg` (+11.5, 18), to an element's `result_row_reg` (+39.2, 1) |
| 8baaf2c (every change of this release except the ring and fault manager copies, whose units were synthesized alone, and the tests and documents) | 1,113,491 | 46 | −281.3 ps | a slot's `res_idx_reg` to a slot's `inj_idx_reg` (−281.3, 14), to the wrap's `slot_count_reg` (−227.7, 18), to the wrap's `rd_ptr_reg` (−171.8, 8), to a B-stage macro's read enable (−144.6, 4), to a B-stage row register (−121.8, 2) |
| b02ac42 (passes, 84 min on eight loaded cores) | 1,107,362 | 46 | +139.4 ps | the ALU's n' register to its buffer write data (+139.4, 14), a context's `q_len_reg` to its program's queue copies (+223.8, 22), the ALU's fold quotient to its product register (+230.8, 12), a program's `fetch_y_reg` to its queue copies (+231.8, 22), the ALU's `pass_reg` to its datapath (+234.8, 29) |
| 3e52176 (passes, 49 min on eight shared cores) | 1,110,221 | 46 | +218.9 ps | a context's `q_len_reg` to its program's queue copies (+218.9, 22, and +230.5, 24), the ALU's fold quotient to its product register (+230.8, 10), a program's `fetch_y_reg` to its queue copies (+231.8, 22), the ALU's `pass_reg` to its datapath (+234.8, 29) |

ABC maps each module with a delay target of the period less 120 ps, the
flops' clock-to-Q and setup time, which it does not see. Between b02ac42 and
3e52176 the DMA (release path and reset gates) and the ALU's n' unit (split
borrow chains) changed for the layout.

Each unit synthesized alone with its ports constrained by
`syn/constraints.sdc` (`make synth-unit UNIT=<unit>`), on the unit's RTL of
this release unless a row names a commit, all with ABC's earlier delay target
of the whole period:

| Unit | Cells | Macros | Worst slack (ps) |
| --- | --- | --- | --- |
| `ozp_mont_pe` (eight in the array), on 8f6c9fb | 105,707 | | +38.6 |
| `ozp_mont_check` (two in the array) | 7,860 | | +347.2 |
| `ozp_mont_slot` (two in the array), on 94f7c2a | 16,507 | 11 | +240.8 |
| `ozp_mont_wrap`, on 94f7c2a | 11,566 | 6 | +147.6 |
| `ozp_mul64` with both widths in one module, on 2ef68a3 | 23,839 | | +96.8 |
| `ozp_mont_array` at `NUM_PE` 2 (`SYNTH_PARAMS="NUM_PE=2" syn/synth.sh ozp_mont_array`) | 252,869 | 28 | +18.9 |
| `ozp_aux_alu` | 39,102 | 2 | +139.9 |
| `ozp_exp_seq`, on 1318837 | 82,722 | | +84.5 |
| `ozp_exp_ctx` (four in the sequencer), before its last path changes of 9fcac77 | 19,139 | | +178.9 |
| `ozp_fault_mgr`, on 1318837 | 4,799 | | +185.9 |
| `ozp_regs` | 10,379 | | +450.2 |
| `ozp_dma`, on 175d8c5 | 54,167 | | +93.3 |
| `ozp_opstore` | 10,777 | 16 | +298.4 |
| `ozp_ring_mgr` | 12,457 | | +311.4 |


Layout on ASAP7 at 575 MHz (`make pnr`). Every unit of `ozp_pka` is its own
design, from one `syn/pnr/config.mk` and one `syn/pnr/constraint.sdc`. Units
past 40,000 cells go unit by unit through the flow's `BLOCKS`: their large
sub-units are laid out first as blocks of their own, checked like any unit,
and placed as macros in the unit's run.

- The array runs at `NUM_PE` 2. Its multipliers (`ozp_mul64` and
  `ozp_mul64_low`, five per element) and its two chain slots (`ozp_mont_slot`)
  are blocks, and the array's run holds the elements' own logic, the wrap
  FIFO and the glue (about 36,000 cells and 18 macros).
- The DMA's read and write sides (`ozp_dma_rd`, `ozp_dma_wr`) are blocks.
- The sequencer's four job contexts are one block (`ozp_exp_ctx`), placed
  four times, with the context number on a port.
- The other units (`ozp_fault_mgr`, `ozp_regs`, `ozp_opstore`,
  `ozp_ring_mgr`, `ozp_aux_alu`) are laid out whole.

The runs below were made one design at a time with the flow's make targets
and `syn/pnr/check_reports.py`, several at once on eight cores, and not as one
plain `make pnr`. Slack is in ps as worst / total.

| Design | Commit and config | Cells | Area | Util. | WC setup | WC hold | BC setup | BC hold | DRC | Wall time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ozp_fault_mgr` | 7848ac5 | 6,445 | 778 µm² | 40.9 % | +189.1 / 0 | +15.0 / 0 | +649.7 / 0 | +29.2 / 0 | 0 | 83 min | 2.4 GB | pass |
| `ozp_regs` | 7848ac5 | 13,791 | 1,785 µm² | 44.7 % | +327.8 / 0 | +18.8 / 0 | +496.4 / 0 | +23.3 / 0 | 0 | 210 min | 4.3 GB | pass |
| `ozp_mul64` block | 4dae695 | 20,436 | 2,538 µm² | 40.2 % | +270.5 / 0 | +58.7 / 0 | +757.8 / 0 | +44.1 / 0 | 0 | 129 min | 6.2 GB | pass |
| `ozp_mul64_low` block | 4dae695 | 10,296 | 1,262 µm² | 40.3 % | +255.8 / 0 | +114.7 / 0 | +747.5 / 0 | +76.0 / 0 | 0 | 57 min | 3.7 GB | pass |
| `ozp_mont_slot` block, `NUM_PE` 2 | 4dae695 | 26,240 (11 macros) | 6,195 µm² | 43.2 % | −35.8 / −36.9 | +65.2 / 0 | +382.7 / 0 | −5.1 / −5.3 | 0 | 181 min | 8.8 GB | fail |

Runs that did not reach the end are listed in the known issues. The RTL
changed after several of these runs (the fault context's bound adder, the
array's result-word flags and entry pick, the element's column adds, the
sequencer, the DMA and the ALU's n' unit), and the config was merged after
them; no layout has been run on the last commit.

## Known issues

- The RSA-2048 CRT target is missed: 100,198 cycles with R² supplied against
  100,000 (`crt_target_2048`, listed in `dv/tests/known_failures.list`). The
  exponent chains take 92,786 cycles of it, against 90,960 for 1,259 pairs of
  17-word products with no boundary loss. The loads take 443 cycles because
  the DMA's read-beat buffer of 31 beats keeps about a third of the 100-cycle
  latency's data in flight.
- The RSA-4096 CRT target is missed: 700,439 cycles with R² supplied against
  700,000 (`crt_target_4096` in the full list, listed). The exponent chains
  take 679,457 cycles of it and the verification 15,666.
- With R² absent the CRT jobs take 116,184 and 733,426 cycles. The plan
  expects this to miss, because R² mod p, q and N cost thousands of cycles.
- The verification's T0 and c·R mod N run beside Garner only when the second
  slot is free, and they slow Garner's chains, so they save about 70 cycles at
  RSA-2048.
- The array misses the requirement's multipliers, two 64×64 multipliers per
  element built from pipelined 16×16 tiles (16 in the array). Each element has
  five multipliers, three full (`ozp_mul64`) and two low-half
  (`ozp_mul64_low`), so the array has 40 at
  `NUM_PE` 8 and 10 at `NUM_PE` 2. Each is a single-stage carry-save tree of
  64 partial-product rows, not a pipeline of 16×16 tiles. The quotient unit and
  the two low-half units form q_i beside the column, because with two
  multipliers the row-to-row skew would exceed D = 4 (architecture note,
  Processing element). In `make synth` on b02ac42 an element has about 105,000
  cells, most of them in the five multipliers.
- `make pnr` fails. No plain `make pnr` has been run, and no unit has been
  laid out on the last commit. Of the designs it lays out, `ozp_fault_mgr`,
  `ozp_regs` and the two multiplier blocks passed on earlier commits (table
  above). The others missed or did not finish:
  - `ozp_mont_slot` as a block misses WC setup by 35.8 ps (an `ev_low` input
    to the check's `ev_low_word_reg`) and BC hold by 5.1 ps. The block's clock
    tree adds about 270 ps of insertion delay against the SDC's 60 ps minimum
    input delay, so the hold repair puts about 390 ps of buffers on such
    inputs ahead of about 1,100 ps of residue logic.
  - The array's own run was taken to its power grid only. After floorplan it
    shows −406.8 ps (total −5,089 ps) on a path that crosses the slot block
    twice: the element's result valid through the slot's parameter select,
    the element's parameter ready, the slot's row 0 request, the wrap and back
    into the slot's injection read. The slot's inputs reach its outputs
    through logic, and hardened they also carry the hold buffers above. A
    slot with registered outputs, or a flat array run of about 53,000 cells,
    would be needed.
  - `ozp_opstore` was stopped in global route: WC setup −158.1 ps after
    repair, and hold at the RAM data inputs −252.8 ps with the repair still
    running. The clock tree reaches the `fakeram7_2048x39` clock pins about
    912 ps after the port and the flops about 427 ps, because each leaf
    buffer drives several RAM clock pins up to 300 µm apart on the 375 µm die.
    Other clock tree settings (macro cluster size and diameter) were tried on
    its placement without a better skew, and a cluster size of one crashed.
  - `ozp_ring_mgr` (about 3,900 ports, 4,802 hold buffers after the clock
    tree) met setup after global route (worst +224.4 ps) and was stopped in
    detailed route with 5,688 violations after its initial pass, to free memory
    for other runs.
  - The sequencer's context block failed global route on congestion (GRT-0232)
    at 35 % utilisation after its timing repair; the sequencer's own run was
    not started.
  - `ozp_aux_alu` met setup after global route (worst +1.2 ps at WC) and was
    stopped twice in detailed route when the machine ran out of memory. The
    DMA's blocks met setup after global route (`ozp_dma_rd` +29.7 ps,
    `ozp_dma_wr` +174.1 ps) and were stopped in the first pass of detailed
    route, at about 9 and 10 GB each, to free memory. The DMA's own run was
    not started.
  - The array's synthesis drops the parameter overrides on block instances,
    and nothing checks that the slot block's parameters in `config.mk`
    (`NUM_PE` 2, `PE_W` 1, `PRM_W` 75) still match its instances.
- The gate-level check ran on the `NUM_PE` 2 netlist of the RTL before this
  release's changes, and uses 32-bit CRT halves, below the 64-bit minimum of
  the top-level CRT cases.
- Flips still not caught, from the control-state campaign and from reading the
  RTL: a flip of the ring manager's `owner_reg` (a ring hangs with its result
  written) or `done_valid_reg` (status UNKNOWN), of its `fetch_state_reg`, and
  of its `tag_reg`, `index_reg`, `status_reg` or completion base (a wrong
  record, or a status flipped to OK for a job that wrote nothing); of the
  DMA's `cpl_wait_reg` (a record written to address 0), its write-order and
  load FIFOs, a beat count of its read split or unpacker (later loads take
  the wrong beats), and its descriptor assembly register; of the sequencer's
  load request register (no parity on its host address, destination and word
  count) and its done channel (OK with no result); of the chain program's
  window position and table-build counters and FOLD's window count; of a
  window reader's `engine_reg` (the waiting context hangs). A flip that turns
  a failing argument check into a pass (a base not below N, for example)
  completes the job OK with a result that the interface forbids for that
  descriptor.
- The control-state campaign has run only its first 297 flips, and those on
  the RTL before the control-state fixes. The 10,000-flip campaign of the
  requirement has not run on this RTL.
- A flip of the DMA's read split address in the cycle its AR is loaded sends
  that burst to a wrong address. The load check refuses its data and the job
  is retried (`fault_load_split_addr`, listed).
- `fault_row_count` fails and is listed: its flip of slot 0's pushed-row count
  from 32 to 33 lands, since the one-cycle chain shift and the checks beside
  the loads, where it is masked (right result, OK, no detection). The same
  flip 3,000 cycles later is detected (`fault_row_count_late`). Its aim has
  not been derived again.
- With seed osprey at `NUM_PE` 2, the array unit case `element0_beat_extra`
  sees its detection 5 cycles after the flip against its bound of 4, because
  the added beat carries a stale first flag and is caught at the next beat.
  No wrong result is written. The CI seed (heron) passes.
- The watchdog's pause behind other transfers in the DMA is coarse: every
  context's loads pause while any descriptor read is in the DMA, and its
  stores while any completion write is, even one that runs beside its own
  transfer. The pause ends after 15 answers to other contexts, or once that
  side of the bus has held a transfer for WD_ALLOW or 1,024 cycles (whichever
  is more) with no new AR or AW and no handshake. That a legal wait never meets
  the second limit rests on WD_ALLOW covering one burst and on the DMA's
  longest step of its own, and was reasoned, not measured at small WD_ALLOW
  values.
- Descriptor reads and completion writes are not counted by the first limit,
  and each restarts the second. A request lost to an upset while completion
  writes (or descriptor reads) follow each other, each held by the memory
  close to WD_ALLOW, is counted only between them, so its detection can come
  many bounds late while its ring waits.
- A transfer stuck in the DMA by an upset keeps its owner in its drain after
  its watchdog detection, so that context is never freed and the block needs a
  reset. Until then, every later job whose store or load queues behind the
  stuck transfer expires twice and ends FAULT_WATCHDOG without its result
  (reasoned from the design, not run). CNT_WDOG and INT_STATUS.FAULT tell
  software. A flip of a dropped request's
  held context onto another stopped context leaves the real owner unanswered,
  and its drain waits in the same way.
- No assertion checks that every request the DMA takes at its load or store
  port is answered exactly once.
- A flip that clears one copy of a held abort drops the abort: the job is
  retried and completes OK with RETRIED instead of ABORTED. A flip that starts
  a scrub in an idle bank restarts a full pass, and a job that meets it twice
  fails with FAULT_ECC. A flip of the ALU buffer's write register during the
  wipe can leave one word unwiped.
- After release, an uncorrectable staged word ends the job with FAULT_ECC and
  the result partly written (its remaining strobes zero).
- No case reaches the ALU's FOLD range check alone. A 16-bit pattern there,
  outside the single-bit fault model, folds back below 2N and is released
  with OK. `fault_length_check` switches all assertions off around its flip.
- The RDBL residue check cannot tell which word holds the seed's power of
  2^64, and does not check the trial-subtraction bit itself: a skipped
  subtraction leaves an R² congruent to the right one but not below N.
- With w = 1 and L up to 4, a product can wait a few cycles for its table
  entry. The wait depends on the sizes only.
- Each written product waits 3 more cycles before it counts as written (the
  read-back compare), which lowers the whole-run busy fraction slightly.
- The parallel Horner reductions of a CRT job need the second chain slot, so
  they can wait for another context's chain. A CRT job whose m_q spans more
  than one chunk of p takes a separate Garner chain that no test is known to
  reach.
- FOLD jobs are limited by the ALU: a FOLD takes 11 L + 67 cycles, about three
  times an L = 33 product, and back-to-back ALU operations also pay the wipe
  of the written words.
- The `fakeregfile_128x64` read of a word written in the same cycle and its
  output hold between reads are assumed (old word, hold). The macro's Liberty
  and LEF do not state them.
- Files over the split point of about 600 lines of logic: `ozp_mont_slot.v`,
  `ozp_exp_crt.v`, `ozp_exp_ctx.v` and `ozp_exp_prog.v`.
- `make test-top TOP_SET=full` as a whole, `make regress`, the fault
  campaigns, `make gate` and `make pnr` have not been run on this commit.
- The flip campaigns flip a slot's `res_idx_reg` but not the `res_first_reg`
  kept beside it, so a flip that changes whether the index is zero now
  leaves the flag stale until the next result word.
- `.ci/run` has not been timed on two cores. It took 1,807 s on eight, beside a
  whole-design synthesis and, for part of it, two layouts.
- `timing_fold_modmul` names two different cases, one in `ci.list` (seed
  bittern) and one in `full.list` (seed godwit), so `TOP_SET=full` runs both
  twice and keeps one time for the two.

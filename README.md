# Ouzel-PKA

Ouzel-PKA (`ozp_pka`) is a public-key exponentiation engine in Verilog-2005. It
takes jobs from eight submission rings in host memory, loads their operands into
one of four SECDED-protected contexts, computes on a Montgomery array of
processing elements and an auxiliary ALU, and writes each result and a
completion record back through an AXI4 master. Software sees it through an
AXI4-Lite register slave and one interrupt. It runs on one clock, targeted at
575 MHz on ASAP7.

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
                               | scrub            | chains  | ops   |
                      +-------------+   +----------------+ +-------------+
                      | ozp_opstore |===| ozp_mont_array | | ozp_aux_alu |
                      +-------------+   +----------------+ +-------------+
                        8 banks, 5 ports: DMA, sequencer, ALU, two array slots
```

The interface (ports, registers, rings, descriptor, completion record, status
codes) is in `doc/interface.rst`, the units and their buses in
`doc/architecture.rst`, and the review of the plan in `doc/design_review.rst`.
Software uses `sw/ozp_pka_regs.h`.

## Features that work

- MODEXP (A^X mod N) and MODMUL (A·B mod N) for moduli of 1 to 64 words, window
  widths 1 to 5, with R² mod N supplied or computed by the block.
- Argument checks in their specified order with BAD_OPCODE, BAD_SIZE,
  EVEN_MODULUS, ZERO_EXPONENT and BASE_RANGE, in a time that does not depend on
  the operand values. The job's cycle count depends only on its sizes, window
  and flags.
- Eight rings with two priority classes, one job per ring in flight and four
  contexts, completion records, write-one-to-clear interrupts, per-ring abort
  and reset, halting on a completion write error.
- AXI4 master with several read bursts in flight, operands and results as
  big-endian strings at any byte alignment, SLVERR and DECERR ending a job with
  BUS_ERROR after its outstanding responses.
- Operand store of four contexts of two 2,048-word banks with Hsiao SECDED,
  per-bank round robin over five ports, scrub of every context after reset and
  on every release.
- Montgomery array with `NUM_PE` processing elements (8, and 2 for the layout
  build) built from pipelined 16×16 tiles, two chain slots, chained products,
  plain-product mode, flush, and residue, range and length checks per product.
- Fault manager with per-context watchdogs, double-bit ECC, residue and range
  detections, the result-release gate and context scrub.

Not built yet: CRT, MULTIEXP and the FOLD flag (such descriptors complete with
BAD_OPCODE), the retry after a first failed attempt (the first detection ends
the job with its fault status), and the fault-injection campaign.

## Build and test

The tests need Verilator 5.052, slang, Yosys with `read_slang`, g++ and
OpenSSL's libcrypto headers (Debian `libssl-dev`).

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (`NUM_PE` 8 and 2) |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | array unit test (`test-array`) and top-level tests (`test-top`) |
| `make test-top TOP_SET=full` | the longer top-level regression |
| `make synth` | Yosys and OpenSTA at the slow corner, 575 MHz |

The CI command is `bash .ci/run`, which installs the packages and runs
`make lint elab test` and then `make mutants`. The mutant table is
`dv/mutants/mutants.tsv`. Its lines were drawn with shuf by
`scripts/mutant_draw.py`, and `make mutants` applies every killed mutant to a
copy of the tree and checks that its test still fails, after `make equiv` has
proved the two mutants marked equivalent.

## Measured results

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Row-to-row skew D, one chain alone (`NUM_PE` 8) | 4.00 cycles per row plus 6 cycles per product | 4 | `make test-array` |
| Cycles per product, one chain alone, L = 17 / 33 / 65 | 74 / 150 / 530 | 68 / 136 / 528 | `make test-array` |
| Array busy, two interleaved 17-word chains | 86.9 % | 85 % | `make test-array` |
| Array busy, one 33-word chain | 85.4 % | | `make test-array` |
| Array busy, eight 2,048-bit MODEXP jobs (w = 5) on four rings | 96.6 % | | `make test-top TOP_SET=full` |
| Top-level CI set | 42 passed, 0 failed | | `make test-top` |
| Top-level regression | 146 passed, 0 failed | | `make test-top TOP_SET=full` |
| Mutants | 22 killed, 2 proved equivalent, 2 waived, 4 survived | 30 caught or proved, at most 2 waived | `make mutants` |

Slow-corner setup slack at 575 MHz (1,739 ps), each unit synthesized alone with
its ports constrained by `syn/constraints.sdc`, from `make synth-unit UNIT=<unit>`.
The whole design has not been synthesized yet (see the known issues).

| Unit | Cells | Worst slack (ps) |
| --- | --- | --- |
| `ozp_regs` | 10,372 | +428 |
| `ozp_ring_mgr` | 12,066 | +140 |
| `ozp_dma` | 44,045 | +131 |
| `ozp_opstore` (16 macros) | 10,556 | +225 |
| `ozp_aux_alu` | 67,002 | −21 |
| `ozp_exp_seq` | 27,858 | +307 |
| `ozp_fault_mgr` | 2,985 | +221 |
| `ozp_mont_wrap` | 252,317 | +27 |
| `ozp_mont_slot` (two in the array) | 490,143 | −1,199 |
| `ozp_mont_pe` (eight in the array) | 87,123 | −353 |

## Known issues

- One chain alone pays about 6 cycles at every product boundary (2 for the
  first quotient of a squaring, 4 in the slot's path), so `row_rate` in
  `make test-array` fails at `NUM_PE` 8: 74, 150 and 530 cycles per product at
  L = 17, 33 and 65 against 68, 136 and 528. It is listed in
  `dv/tests/known_failures.list`.
- Timing at 575 MHz is not met. The processing element misses by 353 ps (the
  operand select sits in the same cycle as the 16×16 tiles, and the 64-bit
  negate of the quotient path), the slot's residue check by 1,199 ps (a 16×16
  multiply and the fold in one cycle), and the ALU by 21 ps (buffer write
  fan-out). These paths must be pipelined in the RTL.
- The full design has not been through `make synth`. Flop memories make it
  about 2.1 million cells, and the run did not finish in the time available.
- CRT, MULTIEXP and FOLD are not built, so the RSA-2048 and RSA-4096 CRT targets
  and the four-ring utilization target are not measured yet.
- The retry after a first failed attempt is not built. At the top level the
  fault path is exercised only by a watchdog expiry (`watchdog` cases), and no
  fault has been injected by force from a bound module yet.
- `ozp_ram_2p` is a flop array. The array slot buffers (128 × 64 and 256 × 64)
  and the ALU buffer (130 × 64) exceed the 4,096 bits that the layout flow
  accepts as flops, so they need register-file macros before `make pnr`.
- FOLD in the ALU is not built. For a one-word modulus with c near 2^(k−1)
  repeated folding does not settle below 2N, which the specification must
  settle before it is built.
- Four mutants survive their tests and have no proof yet: M16 (DMA load
  response context while no response is valid), M21 and M23 (ALU registers
  reloaded before they are read) and M22 (an ALU response that was never
  requested). Each needs a unit check or an equivalence proof. M03 and M07 are
  the two waivers, with their reasons in the table.
- MODEXP tables with w = 5 use both banks while the window reads use bank 0, so
  store contention could make the cycle count depend on exponent bits under
  other traffic. The timing-equality tests pass on the single-job cases run.

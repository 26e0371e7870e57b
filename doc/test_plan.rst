=========
Test plan
=========

Verification works from the interface and architecture notes. The top-level
testbench (``dv/tb``) drives the block through its ports with a C++ AXI memory,
a register driver and a transaction-level model, and checks every result
against the model's own big-number code and OpenSSL. The Montgomery array has a
unit testbench of its own (``dv/array``). Bound checkers in ``dv/sva`` carry the
protocol rules and unit invariants into every simulation.

Top level
=========

The CI set is ``dv/tests/cases/ci.list`` (``make test-top``) and the regression
adds ``dv/tests/cases/full.list`` (``make test-top TOP_SET=full``). Seeds have
names, and a case line gives its test, seed and arguments.

.. list-table::
   :header-rows: 1

   * - Group
     - What is checked
     - Cases
   * - MODEXP
     - every modulus length from 1 to 64 words, every w, base 0 and N − 1, exponents 1 and all ones, top window unlike the last table entry, R² supplied and absent
     - ``modexp_*``, ``sweep_modexp_s1`` to ``s64``, ``special_*``
   * - MODMUL
     - lengths 1 to 64 words, R² supplied and absent
     - ``modmul_*``
   * - CRT
     - 256 to 4,096 bits at every w, p below and above q, equal and very unequal halves, N_WORDS equal to P_WORDS + Q_WORDS and one less, every combination of R² supplied and absent for p, q and N, c = 0, 1 and N − 1, dp = dq = e = 1, dp and dq all ones, junk in the unused X_BITS and Y_BITS
     - ``crt_*``
   * - CRT checks
     - each status of checks 1 to 7 that applies to CRT and their order, SLVERR and DECERR halfway through a key load
     - ``crt_args*``
   * - CRT verification
     - dp, qinv and R² mod p that do not belong to the key give FAULT_VERIFY with RETRIED, two verification counts, one retry count and no result
     - ``crt_verify``
   * - MULTIEXP
     - every w, zero windows, exponents 1 and all ones, X and Y of different lengths, bases 0 and N − 1, 1 to 64 words
     - ``multiexp_*``
   * - FOLD
     - MODEXP, MULTIEXP and MODMUL at every w for N = 2^k − c with k = 64 s and k not a multiple of 64, c = 1, c at the largest accepted length and one bit past it, c = 2^32 − 1, 2^32 and 2^32 + 1, and N = 2^4096 − 17 with A = N − 5 and X = 4 at w = 2
     - ``fold_*``
   * - Alignment
     - operands and results at every byte offset modulo 16
     - ``align_*``
   * - Argument checks
     - each status of checks 1 to 8 that applies to MODEXP and MODMUL, in order
     - ``args*``
   * - Bus errors
     - SLVERR and DECERR in the middle of a key load, on a descriptor read, on a completion write
     - ``bus_errors*``, ``cq_error``
   * - Timing equality
     - for every opcode and for FOLD, jobs of equal sizes, w and flags with exponents 1, all ones and random and with different bases give equal CYCLES (for CRT, dp = dq = e = 1, dp and dq all ones, e = 65537, e all ones and random e, c from 0 to N − 1; for FOLD, c and the bit length of N vary within one word count)
     - ``timing_*``
   * - CRT targets
     - RSA-2048 and RSA-4096 CRT with e = 65537, w = 5 and no backpressure, counted from the descriptor's AR to the completion's AW, with R² supplied (held to 100,000 and 700,000 cycles) and absent (printed beside it)
     - ``crt_target_2048``, ``crt_target_4096``
   * - Shared array
     - a 4,096-bit MODEXP and a stream of 256-bit MODEXP jobs on two rings, with at least one small job inside the big one's span, all OK and no watchdog expiry
     - ``share_*``
   * - Four rings of CRT jobs
     - three high-class rings and one low-class ring of RSA CRT jobs, all OK, with the low-class ring done before the high-class rings drain, and four full rings of RSA-2048 CRT jobs (R² supplied) with the array busy at least 85% of the cycles from the first descriptor read to the last completion, by BUSY_LO and by the testbench's own count, which must agree
     - ``crt_rings_*``
   * - Mixed modes
     - two FOLD jobs and an R²-absent MODEXP submitted together on three rings, in flight together, all OK
     - ``fold_mix*``
   * - Rings
     - every ring at once with random jobs, backpressure and argument and bus errors, priority classes, full completion ring holding only its own ring, abort and ring reset of each ring at random points while the other rings run
     - ``rings_*``, ``priority*``, ``cq_full``, ``abort*``, ``ring_reset``
   * - Window independence under contention
     - a CRT job beside the same background MODEXP on another ring, run from reset with dp = dq = 1, all ones and random, both jobs' CYCLES equal across the runs (the MODEXP form at s = 64 and w = 5 is ``fault_timing_s64``)
     - ``timing_beside_*``
   * - Reset
     - block reset in mid-traffic with the memory reset too, an access in the first cycle after reset, outputs low from the first reset cycle
     - ``reset_*``, ``registers``
   * - Random traffic
     - random job mixes with backpressure on every channel, MODEXP and MODMUL (``random_*``) and every opcode with FOLD now and then, 2,000 jobs in the regression (``random_all_*``)
     - ``random_*``
   * - Utilization
     - array busy count against the testbench's own count with four rings of 2,048-bit jobs
     - ``utilization_2048``

Rings
-----

The ring cases work from the ring rules of the interface note. Each ring has
its own submission and completion bases, 64 KB apart, and its own sizes,
class and interrupt enable.

* ``rings_*`` put jobs on four or eight rings at once. With ``errors=1`` a
  third of the jobs carry a base not below N, an even modulus, a zero exponent,
  or a SLVERR or DECERR on one byte of an operand read or of the result write.
  The other jobs on the same ring must still complete OK.
* ``priority`` fills eight rings before ENABLE, and no low-class descriptor may
  be fetched before the last high-class one. ``priority_slots`` checks that the
  class picks only the ring that gets a free context. Two high-class jobs take
  both slots, a low-class job is then fetched, and three high-class rings fill
  up behind it. The low-class job must complete before the last high-class job.
  ``priority_alu`` does the same with FOLD jobs, whose every product waits for
  a FOLD on the ALU, so the ALU queue is contended as well.
* ``cq_full`` holds ring 0's two-entry completion ring full while ring 1 runs,
  and no descriptor of ring 0 may be fetched while it is full.
* ``abort_random`` issues CMD.ABORT or CMD.RESET at a random point of a job's
  life (loads, products, result write, after the completion). With ``rings``
  above 1 the command goes to each ring in turn while the other rings keep two
  random jobs each in flight.
* ``reset_*`` reset the block and the memory model in mid-traffic, and the
  first register access is made in the first cycle after reset.
* ``fold_mix`` submits two FOLD jobs and an R²-absent job together on three
  rings, and ``share_*`` a 4,096-bit job beside a stream of 256-bit jobs.

The throughput case ``crt_rings_2048_same`` fills four rings with three RSA-2048
CRT jobs each (w = 5, R² supplied, no backpressure). It prints the array busy
share from BUSY_LO and from the testbench's own count. The testbench count is
the number of products of each length in the CRT schedule of the architecture
note times L² (L rows of L beats), summed over the jobs. The two counts must be
equal when every job completes OK without RETRIED, and the case fails if either
share is below 85 %. It simulates about 1.2 million cycles, so it is in
``full.list``, not in the CI set. On the current RTL both counts gave 9,121,800
beats in 1,222,049 cycles, a busy share of 93.3 %, and the case took 513 s.

Regression
----------

``make regress`` runs ``dv/tests/cases/regress.list``: 2,000 jobs on fixed
seeds over every opcode, with FOLD on a third of the non-CRT jobs, R² supplied
and absent, w = 1 to 5, alignments at every byte offset, moduli from one word
to 4,096 bits and two to eight rings with every backpressure level. Every
result is compared with the model, and the model with OpenSSL. Eight bands of
the ``random`` test with ``types=all`` hold 1,999 jobs, and one RSA-4096 CRT
job completes the 2,000. A CRT job's exponents are as long as its halves, so
``crtmin`` and ``crtmax`` bound the CRT modulus of a band in words, and the
exponent lengths of the other jobs fall as the moduli grow. The whole run is
about 20 million cycles, a few hours at the top level's speed on one core.
``make test-top`` runs ``regress_ci`` in CI, the first 30 jobs of
``regress_02`` (the same seed and arguments, so the same jobs).

The first run was made on one core at low priority beside other builds. It was
started with ``make regress``, and its last cases ran in a second process of
the same build, from the same lines in reverse order, so that every case
finished in time. Each case passed with no error, and the run time summed
over the cases was about 2.5 hours.

.. list-table::
   :header-rows: 1

   * - Case
     - Jobs
     - Seconds
   * - ``regress_00``
     - 300
     - 941
   * - ``regress_01``
     - 300
     - 839
   * - ``regress_02``
     - 300
     - 1,171
   * - ``regress_03``
     - 250
     - 1,003
   * - ``regress_04``
     - 250
     - 909
   * - ``regress_05``
     - 200
     - 1,007
   * - ``regress_06``
     - 200
     - 1,164
   * - ``regress_07``
     - 199
     - 695
   * - ``regress_crt_4096``
     - 1
     - 2,564, of which the process was stopped for about 22 minutes while other cases ran

Every memory write must be a result that matches the model at its descriptor's
result address, or a completion record in its slot. Anything else fails the
test.

The model computes every result with its own big-number code and compares it
with OpenSSL before the job is run. CRT results are compared with
``RSA_private_decrypt`` without padding on the same key, and the model's Garner
step with c^d mod N from OpenSSL's inverse of e. CRT primes are searched upward
from candidates drawn from the case's named seed with ``BN_check_prime``, so no
key material is stored. ``make test-top-model`` runs the model's own cases
without the design.

The model ignores the values of supplied R², so the ``crt_verify`` case that
supplies a wrong R² mod p sets its FAULT_VERIFY expectation in the test.

A case named in ``dv/tests/known_failures.list`` under the suite ``top`` is
reported as KNOWN when it fails. It neither stops a run with
``--stop-on-failure`` nor fails ``make test-top``, and the summary says when it
starts to pass.

The array's own range check is live in every top-level test, so a Montgomery
result at or above 2N ends its job with FAULT_RANGE and fails the test. The array
unit test checks every product below 2N on its own.

The ``watchdog`` cases hold one operand read far beyond the job's watchdog bound
with WD_ALLOW at 0. The expiry comes before the load has finished, so the job is
retried with a new load. Where the memory holds that read again, the job ends
with FAULT_WATCHDOG and RETRIED, two watchdog counts and one retry count. In
``watchdog_once`` only the first read is held and the retry completes OK with
RETRIED. Each case also checks the FAULT interrupt bit and its clearing, and
that the context is reused cleanly.

Array unit
==========

``make test-array`` runs the array at ``NUM_PE`` 8 and 2 against OpenSSL: every
A and B source, fences, plain products, destination writes, both slots at once,
flush in mid-chain and during the modulus load, reset in mid-traffic, and the
range detection. It prints the row-to-row skew, the cycles per product against
L·max(4, L/8), and the busy fraction of two interleaved 17-word chains and of
one 33-word chain.

Fault injection
===============

Faults are injected by ``dv/sva/ozp_fault_inject.sv``, a test module bound
into ``ozp_pka`` next to the checkers. The testbench steers it through DPI in
every cycle, and nothing in the design is switched or changed for it. A
register fault is a ``force`` of the inverted bits followed at once by a
``release``, in the low half of the clock. The register therefore holds the
wrong value for the rest of that cycle, and its own next-state logic takes over
at the next edge, as after a real upset. A store fault is written into the word
of the SRAM macro model, because a macro has no register to force. The same
module reports what the tests need to aim a fault and judge it: the job
hand-off with its context and tag, load responses, array detections, slot
flushes, double-bit errors, ``fm_stop``, ``init_done`` and the first AR after
reset. It also reads every store word for the scrub checks.

The cases are in ``dv/tests/cases/fault.list`` and run with ``make test-top``.

Injection points
----------------

.. list-table::
   :header-rows: 1

   * - Index
     - Register (under ``u_mont_array``)
     - Bits
     - Used by
   * - 0, 1
     - ``g_slot[i].u_slot.u_issue.pushed_rows_reg`` (row parameters pushed, 0 to L)
     - 7
     - ``fault_row_count``
   * - 2, 3
     - ``g_slot[i].u_slot.u_issue.rd_rows_reg``
     - 7
     - probes
   * - 4, 5
     - ``g_pe[i].u_pe.high3_reg`` (high column sum, stage 3)
     - 65
     - ``fault_residue``
   * - 6
     - ``u_wrap.run_active_reg``
     - 1
     - ``fault_lost_row_wrap``
   * - 7
     - ``u_wrap.run_left_reg``
     - 7
     - probes
   * - 8, 9
     - ``g_pe[i].u_pe.meta_reg[1]`` (bit 0 beat valid, bit 1 slot)
     - 6
     - ``fault_lost_row_pe``
   * - 10, 11
     - ``g_pe[i].u_pe.q_reg`` (row quotient)
     - 64
     - ``fault_residue`` with ``reg=quotient``
   * - 12, 13
     - ``g_pe[i].u_pe.word_reg``
     - 64
     - ``fault_residue`` with ``reg=word``
   * - 14
     - ``u_wrap.cut_active_reg``
     - 1
     - probes
   * - 15 to 22
     - ``g_pe[i].u_pe.result_row_reg``, polled with ``row1_reg``
     - 1
     - probes
   * - 23
     - all eight ``result_row_reg`` at once
     - 8
     - ``fault_last_row``
   * - 24, 25
     - ``g_slot[i].u_slot.u_check.rows_reg[0]`` and ``[1]`` (length-check row counters)
     - 7
     - ``fault_length_check``

Store words are addressed by context, half and word. Half *h* of context *c* is
``u_opstore.gen_bank[2c + h]``, and its 72-bit code sits in the low bits of the
macro pair ``u_macro_lo`` and ``u_macro_hi``.

Cases
-----

Every case runs the fault through the top-level bench, so every result that
reaches memory is compared with the model, and a faulted job must leave its
result bytes untouched unless it completes OK. A transient fault must give the
outcome of the interface note: the job is retried once and completes OK with
RETRIED, and CNT_RETRY counts it.

.. list-table::
   :header-rows: 1

   * - Case
     - Fault
     - What is checked
   * - ``fault_row_count``
     - ``pushed_rows_reg`` of the job's slot flipped from 32 to 33 in a 2,048-bit MODEXP (w = 5)
     - an array detection or a watchdog expiry, one detection count, OK with RETRIED, the next job on the ring, every context zero when idle
   * - ``fault_last_row``
     - result-row flag set on the element that begins row 31 of a product
     - as above
   * - ``fault_length_check``
     - the length check's own row counter flipped from 16 to 17 in a healthy product
     - a LENGTH detection first, then as above
   * - ``fault_lost_row_pe``, ``fault_lost_row_wrap``
     - valid flag of every beat of one row of the job's slot cleared in element 1, or the wrap FIFO's row in progress dropped, twice in a row, with a second ring busy
     - CNT_WDOG, a flush of the slot, ``slot_free`` back within 4 L + 2 ``NUM_PE`` + 300 cycles, OK with RETRIED, the second ring's jobs, every context zero when idle, both slots serving new jobs
   * - ``fault_reset_scrub``
     - ``rst_n`` asserted while four rings run, every context holding operands
     - every store word zero at the first descriptor AR after reset, STATUS.INIT_DONE 0 in the first read after reset and until the scrub ends, no descriptor read while it reads 0, INIT_DONE within 12,289 cycles
   * - ``fault_grant_wait``
     - none. Three high-class rings full of 2,048-bit MODEXP jobs (w = 5) and one low-class job
     - the low-class job completes OK within its own watchdog bound plus three high-class bounds, no watchdog expiry, the high-class rings still busy when it ends
   * - ``fault_timing_s64``
     - none. A 4,096-bit MODEXP (w = 5) beside a fixed background job on another ring, with exponents 1, all ones and random, each run from reset
     - equal CYCLES for the measured job, and for the background job, across the three runs
   * - ``fault_ecc_double``, ``fault_ecc_single``
     - two bits, or one, of the lowest exponent word of the job's context flipped once its loads have ended, with three other rings running
     - double: FAULT_ECC with RETRIED, a double-bit error reported for that context only, CNT_ECC_UNC, the other jobs OK. Single: OK, CNT_ECC_COR, no double-bit error. Both: every context zero when idle
   * - ``fault_residue``, ``fault_residue_word``
     - bit 20 of element 1's high column sum, or bit 40 of its column output word, flipped for one cycle during a MODEXP, in a cycle in which the register took a new value
     - a RESIDUE detection first, CNT_RESIDUE, OK with RETRIED, the next job on the ring, every context zero when idle

The interface note reports a length detection as FAULT_RESIDUE and counts it in
CNT_RESIDUE. The row-count cases still accept any one detection counter and
print which one rose, and checking CNT_RESIDUE alone is planned. The row-count and result-row flips are caught by the residue check in the
product that they cut short, which outranks the length check, so the length
check is exercised by ``fault_length_check`` alone. Its flip sits inside
``ozp_mont_check``, whose bound checker models the check from its ports, so the
case turns assertions off from the flip until the detection is reported.
A corrected error does not set INT_STATUS.FAULT, which ``fault_ecc_single``
does not check yet.

A faulted job must complete within two attempts of its watchdog bound. A case
also ends early when a context stopped by the fault manager still holds its
array slot 20,000 cycles later, because the flush that must free the slot is
bounded by 4 L + 2 ``NUM_PE`` + 300 cycles and nothing else can hold it.

A case line can add ``probe=N`` to ``fault_row_count`` to print the first N
values of its point instead of flipping it, and ``events=1`` to any case to
print the events the bound module saw.

Fault campaign
==============

The campaign measures how many single-bit upsets in the array, its
accumulators, its buffers and the operand store are caught before a result is
released. It has a Verilator build of its own (``dv/faults``): the top level
with the flip module ``ozp_flip_inject`` bound in, the top-level testbench's
AXI memory, register driver and model linked in, and no bound checkers,
because a checker would stop on the very state that a flip creates. No
product mode is involved. A register flip is a force of the value with one bit
inverted, made in the low half of a clock cycle and released at once, so the
register holds the wrong value until its next write. A memory flip is a
deposit of the word with one bit inverted into the macro model's array. The
module reads every flipped value back after the release, and a flip that was
not made or not held fails the run. Before the flips, a self-test holds one
bit of four registers that every row passes through (the column output word,
the a·b sum register, the stage-3 high sum and the wrap FIFO's B output)
inverted for a whole job, and each must be detected or change the result.

Jobs and flips
--------------

The job pool holds one MODEXP per modulus length s = 2 to 8 words and window
width w = 1 to 5, with 64-bit exponents, and one MODMUL per length, each on
operands from the campaign seed. R² is supplied for half of them.
Every job first runs once without a flip. It must complete OK with the model's
result, and its span from the descriptor fetch to the completion write is
where its flips go. For each flip the driver draws a job from the pool, an
injection class (each class equally often), a point in that class, a bit, a
word for a memory point, and a cycle in the job's span. The job then runs
alone on ring 0 of a freshly reset block, with the same bench seed as its
clean run, so everything up to the flip repeats exactly.

.. list-table::
   :header-rows: 1

   * - Class
     - Points
   * - Array
     - per element the A word, row flags, beat flags of the first and last
       stage, B and N words of the first and last stage, row indices, the
       quotient, the n' copies and the tail flags, and per slot the issue registers, the row
       counts, the length, n' and the result and write indices
   * - Accumulators
     - per element the carry-save sum and carry registers of the a·b, quotient
       and q·n multipliers, the stage-3 a·b low word, T word and high sum, the
       previous high sum, the carries, the q·n high word and the column output
       word
   * - Slot buffers
     - a word of the modulus, both A stages, both rows of the B stage, the
       result copies and both rows of the high and low result buffers, drawn
       from the first 2 L + 2 words
   * - Wrap FIFO
     - a word of any of the six B, N and T macros, and the line, output and
       pointer registers
   * - Operand store
     - a 72-bit word (data or code bit) of one of the two banks of the job's
       context, drawn from the table entries and the regions a MODEXP or MODMUL
       uses in the region map

Classification
--------------

A flip is judged from the result bytes in memory, the completion record and
the fault counters.

* Escaped: a result byte was written that differs from the model, or the job
  completed OK without the model's result. This is decided first, so a late
  detection does not excuse a wrong result.
* Caught: a detection before release, that is any fault counter other than
  CNT_ECC_COR, a FAULT status or the RETRIED flag.
* Hung: no detection and no completion within two watchdog bounds and the
  span of the clean run. This is counted with the escapes.

A caught flip whose job never completes is still caught, because nothing wrong
was released, but the ring is stuck, so the driver prints a note for it.
* Masked: no detection and the model's result written.

A flip changes the result when the same job with the same flip, run again
with the residue, range, length, verification, ECC and ALU detections and
every watchdog expiry forced low from the bound module, writes a wrong result,
writes no result, or does not complete within three times its clean span. The
rerun is made for caught flips only, since without a detection both runs are
the same. Escaped and hung flips change the result by definition, and masked
ones do not. A rerun in which a fault counter still moves fails the campaign,
because then the forcing did not reach every detection.

The figure of merit is the number of caught result-changing flips over all
result-changing flips, against the requirement of 99.9 %. The driver prints
the outcomes per class, the result-changing count and the corrected ECC count,
and one line per escaped or hung flip giving the point, bit, word, cycle and
job. Every such line and a fraction below target is one failure.

Running it
----------

* ``make test-faults`` runs 200 flips from seed ``harrier`` in two threads, on
  lengths 2 and 3 with 32-bit exponents, and is part of ``make test``.
* ``make faults`` runs 10,000 flips from seed ``merlin`` outside CI. The seed
  and the count are ``FAULTS_SEED`` and ``FAULTS_FLIPS``, and the threads
  ``FAULTS_JOBS``. A flip depends only on the seed and its index, so a shorter
  run is a prefix of the full one, and ``--only N`` on the campaign binary
  repeats flip N alone.

Each flip runs on a freshly reset block, which spends about 2,000 cycles in the
store scrub before its job, and the top level simulates at about 2,000 cycles a
second per thread on a shared machine. The short subset takes about 5 minutes,
over its 3-minute aim, and the full campaign several hours with two threads.

Most single-cycle flips are masked, because at s = 2 to 8 a product has 3 to 9
rows, so most of the eight elements, and most buffer and FIFO words, hold no
live value in a given cycle. Only the result-changing flips enter the figure.

Results
-------

The full 10,000-flip run has not been made yet. Its first 800 flips (``make
faults FAULTS_FLIPS=800``, seed ``merlin``, the retry in place) took 25
minutes with two threads and gave the following.

.. list-table::
   :header-rows: 1

   * - Class
     - Flips
     - Caught
     - Masked
     - Escaped
     - Hung
     - Result-changing
     - ECC corrected
   * - Array
     - 159
     - 8
     - 151
     - 0
     - 0
     - 6
     - 0
   * - Accumulators
     - 157
     - 13
     - 144
     - 0
     - 0
     - 13
     - 0
   * - Slot buffers
     - 174
     - 3
     - 171
     - 0
     - 0
     - 3
     - 0
   * - Wrap FIFO
     - 161
     - 6
     - 155
     - 0
     - 0
     - 6
     - 0
   * - Operand store
     - 149
     - 0
     - 149
     - 0
     - 0
     - 0
     - 9
   * - All
     - 800
     - 30
     - 770
     - 0
     - 0
     - 28
     - 9

All 28 result-changing flips were caught (100 %). With so few result-changing
flips this bounds the escape rate only loosely, and 99.9 % needs the full run.
One caught flip (wrap FIFO read pointer, bit 4) raised a watchdog expiry but
its job never completed, which leaves the ring stuck.

The short subset finds only one result-changing flip in 200, so its fraction
line checks little beyond the self-test and the absence of escapes.

Exclusions
----------

* The residue accumulators, the length-check row counters and the detection
  event registers that feed the residue check are not flipped. They are the
  check itself, so a flip there can only raise a false detection.
* Sequencer, DMA, ring and register-block state is outside the classes that
  the requirement names.
* CRT and MULTIEXP jobs are not in the pool because they are not built yet,
  and neither is the retry, so a caught flip ends its job with a FAULT status.
* A slot's result buffer is read for the store write after its residue has been
  taken, so a flip there between the two is not seen by the residue check. The
  campaign counts such flips as they fall.

Formal
======

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Each harness
constrains the unit's inputs to what its neighbours can do and asserts the
property with immediate assertions.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine and depth
   * - ``rr_arb_fair``
     - ``ozp_rr_arb`` with four requesters grants a request held until it is taken within four grants, one request at a time, never an idle one
     - ABC PDR, unbounded
   * - ``fault_ctx_scrub``
     - a fault-manager context is clean only when a scrub has finished since its last release or reset, and never while allocated
     - ABC PDR, unbounded
   * - ``fault_ctx_wdog``
     - a job that has counted more than its bound plus three cycles is stopped, with bounds below 64 cycles, no burst allowance and the retry's restart
     - ABC PDR, unbounded
   * - ``ring_order``
     - with rings 0 and 1 of four entries in use, software moving its pointers by at most one entry a cycle and every response arbitrary in time, each ring fetches in order, has at most one job open, and completes each fetched descriptor once with its index, in submission order
     - Bitwuzla BMC, 32 cycles (about three jobs per ring)

Each was checked against a planted fault on a copy of the unit (a fixed
priority, a skipped scrub, a watchdog eight cycles late, a completion index one
too high), and each fails on it. The scrub property is also a concurrent
assertion in the bound checker of the fault manager, so it runs in every
top-level test. Liveness (every fetched descriptor completes) is not proved.

Planned cases
=============

These cases belong to features that are not built yet, or need fault injection
by force and release from a bound module, which is not written yet.

* A product that ends one row early (row counter flip) raises a LENGTH
  detection and the job is retried.
* A row whose valid bit is cleared in a processing element or the wrap FIFO
  leaves the job retried or completed with FAULT_WATCHDOG after the slot is
  flushed, while other rings run.
* After a block reset in the middle of a CRT job, the store of every context
  reads zero before the first descriptor fetch.
* Each detection at each phase, one flip tripping two checks (completes OK with
  RETRIED), a persistent fault (completes with the error and a scrubbed
  context), and a double-bit error in one context while three others run.
* A write stall and a write SLVERR in the middle of a result.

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
names, and a case line gives its test, seed and arguments. The CI set keeps at
least one case of every group below and every fault case. A longer case whose
group the CI set already covers with a shorter one is in the full list, which
runs before a release.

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
   * - Slow loads
     - a one-word MODMUL whose operand reads answer 8,000 cycles after AR, at WD_ALLOW 20,000, 1,000,000 and 2^31 − 1, OK without RETRIED, no watchdog or retry count, FAULT clear
     - ``wdog_slow_load``
   * - Slow loads in four contexts
     - a small MODEXP or MODMUL on each of rings 0 to 3, in flight together on the same memory, all OK without a count
     - ``wdog_four_slow``
   * - Retry on slow loads
     - a load check detection in the first attempt of that MODMUL, so that the retry loads again on the slow memory, OK with RETRIED, one residue and one retry count, no watchdog count
     - ``wdog_retry_slow_load``
   * - Store behind a held AW
     - AWREADY held low for 22,000 cycles from ring 0's result AW, an eight-word MODMUL submitted on ring 1 in that cycle, both OK without a watchdog count
     - ``wdog_held_write``
   * - Loads queued in the DMA
     - a memory that takes one burst at a time and answers reads 1,500 cycles after AR, eight MODMUL jobs of 64 and one word on four rings, all OK without a watchdog count
     - ``wdog_dma_queue``
   * - Drain behind a held write response
     - ring 0's result B withheld for 37,000 cycles, CMD.ABORT or CMD.RESET of ring 1's eight-word MODMUL 3,000 cycles later, ABORTED or no record and RESET_DONE, ring 0 OK, no assertion failure, later ring 1 jobs OK
     - ``drain_held_write_*``
   * - Slow address handshakes
     - ARREADY (or AWREADY) held low for 20,000 cycles on every AR (or AW) at WD_ALLOW 100,000, a one-word MODMUL and then a one-word MODEXP, both OK without RETRIED, no watchdog or retry count, FAULT clear
     - ``wdog_slow_arready``, ``wdog_slow_awready``
   * - Store behind a held completion write
     - every AW held 22,000 cycles at WD_ALLOW 30,000, ring 0 completing descriptors with a bad opcode while ring 1 runs an eight-word MODMUL, ring 1 OK without RETRIED, every ring 0 record BAD_OPCODE, no watchdog count, and the case fails unless ring 1's result AW was presented just after a held ring 0 record AW
     - ``wdog_behind_completion``
   * - Store behind a record after an idle write side
     - WD_ALLOW 20,000, a one-word MODMUL on ring 0 with every operand AR held 19,700 cycles, a 2,048-bit MODEXP on ring 1 with every completion AW held as long, and ring 1 aborted 3,888 cycles before ring 0's last operand AR handshake, so that ring 1's ABORTED record AW is the first write of the case and is held ahead of ring 0's result store. Ring 0 OK without RETRIED, ring 1 ABORTED, no watchdog or retry count, FAULT clear, and the case fails unless ring 0's result AW followed the held record at once with its operands loaded for at least half the hold. It is run on both array sizes
     - ``wdog_idle_held_record``
   * - Retry behind the first write after an idle spell
     - WD_ALLOW 20,000, every AW held 19,700 cycles, and the operand reads of a one-word MODEXP (w = 1, 16-bit X) on ring 0 answered 19,700 cycles after AR. Bit 8 of the source address of its first store request is flipped after every load has answered, so the release residue check fails. A 2,048-bit MODEXP on ring 1 is aborted as soon as the one-word job's context is seen to stop, and its record is the first write of the run, more than WD_ALLOW cycles after reset. The case fails unless that record rose before the retry's store request, the store waited behind it for at least 90 % of the hold, and no operand was read again. The 2,048-bit job is ABORTED, and the one-word job is OK with RETRIED and the model's and OpenSSL's result, CNT_RESIDUE 1, CNT_RETRY 1, no other count, and a watchdog count at its release no larger than the cycles from its stop to its store request plus 64
     - ``wdog_retry_idle_record``
   * - Loads behind held descriptor reads
     - a one-word MODMUL on ring 0 with every operand AR held 11,700 cycles at WD_ALLOW 12,000, and a one-word MODMUL on each of rings 1 to 3, all submitted before ENABLE, with each of their descriptor reads held 11,700 cycles, so that ring 0's second, third and fourth loads each wait behind one of them. Every job OK without RETRIED, no watchdog or retry count, FAULT clear. The case fails unless each held descriptor read is followed at once by a ring 0 load that was requested before 10% of the hold had gone by, which a reference run of ring 0 alone bounds
     - ``wdog_read_behind_fetch``
   * - Retry loads behind held descriptor reads
     - the same jobs, except that ring 0's first N read answers only after the job's whole bound, so that the first attempt expires with a load outstanding and the retry loads every operand again. Rings 1 to 3 are submitted 300 cycles before that read's data is due, so that ring 1's held descriptor read is ahead of the retry's first load. Ring 0 OK with RETRIED, one watchdog and one retry count, the other rings OK without RETRIED, and the same check of each wait as above
     - ``wdog_read_retry_behind_fetch``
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
  ``cq_full_ring1`` to ``cq_full_ring7`` do the same with each other ring held
  and the next ring beside it.
* ``abort_random`` issues CMD.ABORT or CMD.RESET at a random point of a job's
  life (loads, products, result write, after the completion). With ``rings``
  above 1 the command goes to each ring in turn while the other rings keep two
  random jobs each in flight.
* ``reset_*`` reset the block and the memory model in mid-traffic, and the
  first register access is made in the first cycle after reset.
* ``reset_one_cycle`` holds ``rst_n`` low for one rising edge of ``clk`` from
  random initial state, and ``reset_one_cycle_busy`` does so with jobs of four
  rings in flight. Each then runs a MODEXP and a CRT job.
* ``crt_abort_sweep`` runs a CRT job whose qinv is one too large from reset once
  per offset, with CMD.ABORT at each cycle from 70 to 30 before the middle of its
  two-attempt span. Every run ends ABORTED with no result byte, and four MODEXP
  jobs after it must take every context. It is run on both array sizes
  (``TB_NUM_PE=2`` for the layout build).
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
beats in 1,188,823 cycles, a busy share of 95.9 %, and the case took 132 s
with ``COVERAGE=0``.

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
L·max(4, L/8), and the busy fraction, steady state and whole run, of two
interleaved 17-word chains, two interleaved 33-word chains, a 33-word chain
beside a 17-word chain, and one chain alone at L = 17, 33 and 65.

``flush_last_written`` flushes each slot in exactly the cycle in which its
chain's last product counts as written, once for a last product that writes its
result and once for one that does not. No ``chain_done`` may follow, and the
slot must then run a new chain while the other slot's chain finishes. A small
bound probe (``dv/array/ozp_array_written_probe.sv``) reports that cycle to the
testbench. Each flushed chain is run first without the flush, and its
``chain_done`` must come in the next cycle, which checks the probe's aim at the
port.

A probe bound into the array (``dv/array/ozp_array_idle_probe.sv``) sorts each
idle element-cycle of these runs by the cause of its hole, and the test prints
the counts per product. A hole is tagged where it is made and keeps its tag as
it moves down the ring. At element 0 it is sorted by the state of the entry two
cycles before, when the pick for that cycle would have been made.

.. list-table::
   :header-rows: 1

   * - Cause
     - Hole
   * - ``chain_shift``
     - the result beats at an element before a chained first row starts there
   * - ``gap_hold``
     - a row waits at element 0 only for the hold after a shifted round
   * - ``entry_wait``
     - a row waits at element 0 for any other reason
   * - ``fifo_path``
     - a row is queued in the wrap FIFO or picked, but not yet at element 0
   * - ``prev_result``, ``written``, ``row0_params``
     - no row waits, and a slot's first row waits for its previous result to
       begin, for an earlier product to count as written, or for its first
       parameters
   * - ``result_exit``
     - a result row leaves the ring with no chained row in its place
   * - ``ring_short``, ``no_chain``
     - every row of the running chains is in the ring, or no chain runs

A run fails when its sorted holes differ from the idle element-cycles that
the busy count gives by more than 4 ``NUM_PE``, which allows for the busy
count's two-cycle lag at both ends of the run.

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
flushes, double-bit errors, ALU detections, verification mismatches,
watchdog expiries, ``fm_stop``, ``init_done`` and the first AR after reset. It
also reads every store word for the scrub checks. Two small modules in the
same file are bound into ``ozp_aux_alu`` and ``ozp_dma_stage`` and read the
ALU working buffer and the DMA staging buffer on request, and the main module
reads every slot buffer macro, so a case can check that nothing is left behind
once the engine is idle.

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
     - ``fault_row_count``, ``fault_row_count_late``, ``fault_row_count_skip2``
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
     - all eight ``result_row_reg`` at once, polled with ``row1_reg`` and the first-beat flags of ``meta_reg[1]``
     - 8
     - ``fault_last_row``
   * - 24, 25
     - ``g_slot[i].u_slot.u_check.rows_reg[0]`` and ``[1]`` (length-check row counters)
     - 7
     - ``fault_length_check``
   * - 26
     - ``u_wrap.out_valid_reg`` (beat valid into element 0)
     - 1
     - ``fault_wrap_drop``, ``fault_wrap_extra``
   * - 27
     - ``u_wrap.rd_ptr_reg``
     - all
     - ``fault_wrap_pointer``
   * - 28, 29
     - a word of ``g_slot[i].u_slot.u_result_high`` or ``u_result_low``, polled with ``wr_read`` and ``wr_idx_reg``
     - 64
     - ``fault_result_buffer``
   * - 30
     - ``u_aux_alu.u_datapath.sa_r1_reg`` (the ALU's first adder result, outside the array), polled with ``sa_valid_reg``, ``op_reg`` and ``ctx_reg``
     - 64
     - ``fault_alu_once``, ``fault_alu_twice``
   * - 80
     - ``u_aux_alu.state_reg``, polled with the ALU's state, ownership, context, operation, ``fm_stop`` and ``alu_rsp_valid``
     - 4
     - ``fault_alu_stop`` (poll only), ``fault_alu_idle``, ``fault_alu_illegal``
   * - 81, 82
     - ``u_aux_alu.u_buffer.dirty_top_reg`` and ``zero_reg`` (highest written word, wipe counter)
     - 8
     - ``fault_alu_wipe_top``, ``fault_alu_wipe_count``
   * - 83
     - ``u_aux_alu.u_port.wr_done_reg`` (words written by the write pass)
     - 8
     - ``fault_alu_stuck``
   * - 84
     - ``u_fault_mgr.g_ctx[i].u_ctx.pool_reg``
     - 2
     - ``fault_scrub_pool``
   * - 85
     - ``ctx_clean``, held for one cycle
     - 4
     - ``fault_scrub_alloc``
   * - 86
     - ``u_opstore.gen_bank[b].u_bank.scrub_word_reg`` (b 0 or 1)
     - 11
     - ``fault_scrub_word``
   * - 87
     - ``dma_burst``, held for one cycle
     - 4
     - ``fault_burst_at_start``
   * - 70, 71
     - ``u_dma.u_unpack.beat_reg``, ``prev_reg`` and ``shift_reg`` (outside the array, the shift with the mask's high word), polled with the unpacker state, beat valid and context
     - 128, 64, 4
     - ``fault_load_beat_crt``, ``fault_load_prev``, ``fault_load_shift``
   * - 72
     - no flip: the DMA's store port is held off for a number of cycles, its request hidden from the store and its ready forced low, polled as 70 with the skid valid
     - none
     - ``fault_port_stall_load``
   * - 73 to 77
     - ``u_dma.u_wr.group_reg``, ``carry_reg``, ``offset_reg``, ``w_data_reg`` and ``aw_addr_reg``, polled as point 40 with the W beat valid
     - 128, 128, 4, 128, 60
     - ``fault_store_*``
   * - 78
     - ``u_exp_seq.g_ctx[i].u_ctx.u_job.ptr_result_reg`` (held PTR_RESULT), or the host address field of ``u_exp_seq.u_st_chan.out_data_reg``
     - 64
     - ``fault_held_ptr_result``, ``fault_store_req_haddr``
   * - 79
     - ``u_dma.u_rd.split_addr_reg`` (next beat address of a load), polled with the split's active flag and context
     - 60
     - ``fault_load_split_addr``
   * - 80
     - no flip of a register: the DMA's ``ctx_drop`` input of the target context inverted for one cycle, polled with the load port's valid, ready and context
     - 1
     - ``fault_port_drop_load``
   * - 46
     - ``u_dma.u_unpack.beats_left_reg`` (read beats the load still takes), polled as 70 with the load port and the loads the DMA holds for each context
     - 7
     - ``fault_dma_stuck_load``
   * - 47
     - ``u_dma.u_wr.rsp_left_reg`` (staging reads still to answer), polled as point 40 with the store port
     - 7
     - ``fault_dma_stuck_store``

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
     - an array detection or a watchdog expiry, one detection count, OK with RETRIED, the next job on the ring, every context zero when idle (listed as failing: the flip is masked where it now lands)
   * - ``fault_row_count_late``, ``fault_row_count_skip2``
     - the same flip 3,000 cycles later, and the same count flipped from 32 to 34
     - as ``fault_row_count``, and ``fault_row_count_skip2`` must give a LENGTH detection, which its entry timer raises
   * - ``fault_last_row``
     - result-row flag set on the element that begins row 31 of a product, in the cycle after the row's first beat (the only cycle in which ``row1_reg`` names that row, and the flag is read for the row's later beats), so the row's later beats leave as result beats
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

   * - ``fault_two_checks``
     - bit 63 of the top word of a result in a one-word MODEXP (w = 2), on element 1, which runs the last row of every product at L = 2
     - the value is both out of range and off its residue in one product. One RESIDUE detection (it outranks RANGE), CNT_RESIDUE 1, CNT_RANGE 0, OK with RETRIED, CNT_RETRY 1
   * - ``fault_range_only``
     - bits 0 to 15 of a zero top word of a result, as above, which adds 65,535 · 2^64 and so keeps the residue
     - a RANGE detection, CNT_RANGE 1 and no other detection count, OK with RETRIED
   * - ``fault_range_twice``
     - the flip of ``fault_range_only`` in both attempts
     - FAULT_RANGE with RETRIED, CNT_RANGE 2, CNT_RETRY 1, no result, buffers zero
   * - ``fault_persistent``
     - the flip of ``fault_two_checks`` in both attempts
     - FAULT_RESIDUE (the first detection of the failing attempt) with RETRIED, CNT_RESIDUE 2, CNT_RETRY 1, no result byte written, then every store word of every context, every slot buffer word, the ALU working buffer and the DMA staging buffer zero
   * - ``fault_phase_table``, ``fault_crt_*``
     - bit 20 of element 1's column output word flipped in the first live cycle after an aim in the table build, the exponentiation, Garner's Montgomery product or the verification (see below)
     - a RESIDUE detection, CNT_RESIDUE 1, OK with RETRIED, buffers zero when idle
   * - ``fault_crt_verify_wdog``
     - the valid flag of the next five beats of the job's slot cleared in element 1 during the verification chain, WD_ALLOW 0
     - one detection count (watchdog or an array detection), OK with RETRIED
   * - ``fault_ecc_*``
     - two bits of one store word of a CRT job (N, dp, qinv, R² mod N or m) flipped after the loads or at a phase aim
     - a double-bit error for that context only, at least one CNT_ECC_UNC per attempt, FAULT_ECC with RETRIED and no result, or OK with RETRIED where the retry writes the word again (``fault_ecc_result``)
   * - ``fault_release_stall``, ``fault_release_cpl``
     - W held once the first result AW of a two-burst result is out (the result crosses a 4 KB boundary), or AW held once the result's responses are in, for three watchdog bounds with WD_ALLOW 0
     - OK without RETRIED and the model's result, no retry or other count. An expiry after release may be counted in CNT_WDOG, once
   * - ``fault_release_slverr``
     - as ``fault_release_stall``, with SLVERR on the second burst
     - BUS_ERROR without RETRIED after every issued beat
   * - ``fault_result_buffer``
     - bit 7 of the result word three ahead of the store writer's first read, in both rows of the buffer, during a MODEXP table build. Assertions are held off from the flip to the detection, because the RAM checker's shadow copy disagrees with the deposited word
     - a RESIDUE detection, OK with RETRIED
   * - ``fault_wrap_drop``, ``fault_wrap_extra``
     - the valid of one beat into element 0 cleared, or set in the cycle after a row's last beat, in a MODEXP of L = 9
     - one detection count of any kind, OK with RETRIED
   * - ``fault_wrap_pointer``
     - bit 4 of the wrap FIFO read pointer flipped 2,000 cycles after the hand-off, with a MODEXP on a second ring
     - one detection count per failed attempt, OK with RETRIED for the job and for the other ring's job if its chain was caught too, CNT_RETRY equal to the RETRIED completions, no hang
   * - ``fault_wrap_tag``
     - the slot tag of the wrap FIFO's head entry flipped while the FIFO holds an entry, in a MODEXP of L = 33 with a MODEXP on a second ring
     - a LENGTH detection on both slots a few cycles after the flip (entry parity), CNT_RESIDUE counting each failed attempt, OK with RETRIED for both jobs
   * - ``fault_release_src_addr``
     - bit 7 of the DMA's staging read address while an RSA-2048 CRT result is staged, so that m_q would be staged in place of m
     - a RESIDUE detection before the first result AW (release residue check), no result byte written in the first attempt, OK with RETRIED and the model's result, CNT_RESIDUE 1
   * - ``fault_release_req_src``
     - bit 8 of the source address in the sequencer's store request of a MODEXP
     - as ``fault_release_src_addr``
   * - ``fault_staging_flip``
     - one bit of a staged result word while the result waits to be sent
     - corrected by the staging buffer's SECDED: OK without RETRIED and the model's result, CNT_ECC_COR 1
   * - ``fault_staging_double``
     - two bits of one staged word before the first AW
     - an ECC detection, no result byte written in the first attempt, OK with RETRIED
   * - ``fault_staging_late``
     - two bits of a staged word after the first AW
     - FAULT_ECC without a retry, the beats from that word on written with WSTRB zero, no wrong byte in memory
   * - ``fault_fm_stop_flip``
     - the fault manager's job state of the target context moved to its stop state with no detection
     - taken as a watchdog detection: CNT_WDOG 1, FAULT set, OK with RETRIED and the model's result
   * - ``fault_seq_pc``
     - the sequencer's program step of a MODEXP moved from its chain step straight to the release step
     - the release residue check refuses the unwritten result: CNT_RESIDUE 1, OK with RETRIED and the model's result
   * - ``fault_load_beat_crt``
     - bit 100 of the unpacker's beat register in the first beat of c of an RSA CRT job (byte-misaligned operands)
     - the load check fails before ``ld_rsp``, CNT_RESIDUE 1, OK with RETRIED and the model's result
   * - ``fault_load_prev``, ``fault_load_shift``
     - bit 40 of the unpacker's lower chunk in the load of N of a CRT job, or bit 1 of its shift in a MODEXP load
     - as ``fault_load_beat_crt``
   * - ``fault_port_stall_load``
     - the DMA's store port held off for 12 cycles while the unpacker writes c of a CRT job
     - the skid register fills, OK without RETRIED and the model's result, nothing counted
   * - ``fault_port_drop_load``
     - ``ctx_drop`` of the running context high for one cycle while the first load of a four-word MODMUL is at the DMA's port, reads answered 3,000 cycles after AR
     - the load is answered as failed and detected, CNT_RESIDUE 1, OK with RETRIED and the model's result
   * - ``fault_dma_stuck_load``
     - bit 6 of the unpacker's beat count in the first load of a four-word MODMUL on ring 0, so it waits for beats that never come, with a one-word MODMUL on ring 1 loading behind it, WD_ALLOW 2,000
     - each context expires by its bound (with WD_ALLOW for every burst of the job) after the latest of the flip, its hand-off plus 512 cycles and WD_ALLOW after the last burst the memory held, plus 512 cycles. CNT_WDOG is at least 2 and FAULT is set at that limit, no result byte is written, and after a block reset a new job on each ring ends OK with the model's and OpenSSL's result
   * - ``fault_dma_stuck_store``
     - bit 6 of the store engine's count of staging reads to answer as the result of a one-word MODMUL on ring 0 is staged, with a four-word MODEXP on ring 1 storing behind it
     - as ``fault_dma_stuck_load``
   * - ``fault_load_split_addr``
     - bit 0 of the next beat address of the first load of a MODEXP, before its AR
     - the split's address sum fails, CNT_RESIDUE 1, OK with RETRIED
   * - ``fault_store_group``, ``fault_store_offset``, ``fault_store_aw_addr``
     - one bit of the store's group register, window offset or next beat address during the staged residue check
     - a double-bit detection before release, no result byte written in the first attempt, CNT_ECC_UNC 1, OK with RETRIED
   * - ``fault_store_carry_late``, ``fault_store_beat_late``
     - one bit of the carry register or of the held W beat after the first result AW
     - FAULT_ECC without a retry, no wrong byte in memory, at least one result byte left unwritten
   * - ``fault_store_req_haddr``
     - bit 6 of the host address in the sequencer's store request of a MODEXP, checked against the parity bit that PTR_RESULT carries with it
     - a double-bit detection before release, nothing written at either address in the first attempt, CNT_ECC_UNC 1, OK with RETRIED
   * - ``fault_held_ptr_result``
     - bit 6 of the target's held PTR_RESULT 1,500 cycles after the hand-off
     - a residue detection in each attempt, FAULT_RESIDUE with RETRIED, CNT_RESIDUE 2, nothing written at either address
   * - ``fault_table_queue``, ``fault_table_load_addr``, ``fault_window_bits``
     - in a MODEXP of L = 8 (entry i at word 8 i), bit 3 of a held table address, bit 3 of slot 0's A load address in the first cycle of a table entry's load, or bit 0 of the window reader's answer, each 3,000 cycles after the hand-off. Assertions are held off from the flip to the detection
     - a RESIDUE detection, CNT_RESIDUE 1, CNT_RETRY 1 and no other count, OK with RETRIED and the model's result
   * - ``fault_window_state``, ``fault_window_low``
     - in the first cycle of the window reader's wait for the target's engine, its state moved from WAIT to the unused code 7, or ``got_low_reg`` set before the low word is back
     - as ``fault_table_queue``
   * - ``fault_table_store_addr``
     - bit 3 of slot 0's store address as the top table entry of w = 4 is written, with X all ones, so that T15 lands on T14
     - as ``fault_table_queue``
   * - ``fault_square_count``
     - the exponent squaring counter moved from 2 to 3 in CP_EXP, one squaring too many
     - as ``fault_table_queue``
   * - ``fault_fold_square_count``
     - FOLD's squaring counter moved from 2 to 3 in the cycle of the ALU answer that counts a squaring down, in a two-word FOLD MODEXP with X all ones
     - as ``fault_table_queue``
   * - ``fault_result_copy``
     - one bit of word 1 of slot 0's result copy for B words as M(R², PREV) of a two-word MODMUL reads it. N is drawn until R² mod N is 0 modulo 2^16 − 1, so the product identity holds for any B
     - as ``fault_table_queue``
   * - ``fault_entry_stall``
     - slot 0's loader state moved from ready to an unused code while a product of a MODEXP of L = 8 is in flight
     - a LENGTH detection within 6,104 cycles of the flip (entry timer, 2 (L + 16)(L + 74) plus one product), CNT_RESIDUE 1, OK with RETRIED
   * - ``fault_check_flip_crt``, ``fault_check_flip_modexp``
     - the LT flag of the first CMP answer of a valid RSA-512 CRT job (c < N), or the ODD flag of the first CHECK answer of a valid MODEXP (N), inverted for one cycle at the ALU's answer
     - the rerun of the checks disagrees: CNT_VERIFY 1, no argument status, OK with RETRIED and the model's result, CNT_RETRY 1
   * - ``fault_alu_once``
     - bit 5 of the ALU's first adder result in the first word of the FOLD of a two-word FOLD MODMUL. The word's input residue is already taken, and the word is the copy of X that the fold runs on
     - one ALU detection with the range flag clear and no array detection, CNT_RESIDUE 1 and no other detection count, OK with RETRIED and the model's result, CNT_RETRY 1
   * - ``fault_alu_twice``
     - the flip of ``fault_alu_once`` in both attempts
     - an ALU residue detection in each attempt, FAULT_RESIDUE with RETRIED, CNT_RESIDUE 2, CNT_RETRY 1, no result byte written, then every store word, slot buffer, the ALU working buffer and the DMA staging buffer zero
   * - ``fault_alu_fold_top``, ``fault_alu_fold_top_twice``
     - bits 48 to 63 of the top word of X (a zero field) as the FOLD of a two-word FOLD MODMUL copies it, once or in both attempts. This adds 65,535 · 2^368 and keeps the residue of X, and the first fold then leaves a word above ``len`` + 1, which the next fold does not read
     - one ALU detection per attempt with the range flag clear (the range check fails, but the residue check fails too and outranks it), CNT_RESIDUE 1 or 2 and no other detection count, OK with RETRIED, or FAULT_RESIDUE with RETRIED and no result
   * - ``fault_wrap_pointer_slots``
     - the flip of ``fault_wrap_pointer``
     - a LENGTH detection, and RETRIED for exactly the jobs whose context held an array slot at the flip, each counted once in CNT_RESIDUE and in CNT_RETRY
   * - ``fault_beside_slot``
     - the flip of ``fault_result_buffer`` while a MODEXP of another ring holds the other array slot
     - a RESIDUE detection, OK with RETRIED for the target, and OK without RETRIED for the other job
   * - ``fault_abort_same_flip``, ``fault_abort_same_meet``, ``fault_abort_same_det``, ``fault_reset_same``, ``fault_reset_same_meet``
     - bit 20 of element 1's column output word, with CMD.ABORT or CMD.RESET of the same ring written 0, 68 or 69 cycles after the flip or right after the detection, while a second ring's job waits on a held read
     - ABORTED (no record for RESET), RETRIED or not, at most one CNT_RESIDUE, CNT_RETRY only with a counted detection and matching the flag, INT_STATUS.FAULT set exactly when a detection is counted, the ring and context reusable
   * - ``fault_abort_other``, ``fault_abort_other_meet``, ``fault_reset_other``, ``fault_reset_other_during``
     - the same flip, with CMD.ABORT or CMD.RESET of the second ring right after the detection, 68 cycles after the flip (landing just before the detection), or at the flip (the ring reset still waits for its job at the detection)
     - OK with RETRIED for the target, CNT_RESIDUE 1, CNT_RETRY 1, the second ring's job ABORTED or without a record
   * - ``abort_in_drain``, ``reset_in_drain``
     - the same flip, with the command of the same ring landing while ``fm_stop`` is high
     - ABORTED without RETRIED (no record for RESET), CNT_RESIDUE 1, CNT_RETRY 0, and no array slot taken by the context after its flush
   * - ``fault_verify_end``
     - bit 20 of element 1's column output word in its last live cycle of the CRT verification chain, 330 cycles before that chain's ``slot_free`` in a clean run
     - a RESIDUE detection less than 300 cycles before the clean run's first result AW, OK with RETRIED
   * - ``fault_load_slverr``, ``fault_load_slverr_n``
     - the read of X (or N) of a two-word MODEXP held past the watchdog bound with WD_ALLOW 0, then answered with SLVERR
     - BUS_ERROR after the held read has answered, RETRIED or not, CNT_WDOG 1, CNT_RETRY matching the flag, no result
   * - ``fault_retry_load``
     - the read of X held past the bound, then the retry's read of A held past it
     - FAULT_WATCHDOG with RETRIED, CNT_WDOG 2, CNT_RETRY 1, no result
   * - ``fault_drain_count``
     - the read of X held for more than two watchdog bounds after the expiry
     - OK with RETRIED, CNT_WDOG 1, CNT_RETRY 1
   * - ``fault_release_same_cycle``, ``fault_release_cycle_before``
     - the read of X held so that the first cycle of the watchdog expiry is the cycle of ``st_released`` (the bound module samples both at one clock edge, and the memory model sees the AW a cycle later), or one cycle before it, in the first attempt. The hold comes from two reference runs of the same job (the watchdog count at an expiry, and the cycle of the release and the counts before it with a shorter hold), and the case fails when the expiry or the release misses its aimed cycle
     - OK with the model's result written once, either not retried with CNT_WDOG 0 or 1, or RETRIED with CNT_WDOG 1 and CNT_RETRY 1
   * - ``fault_release_same_cycle_retry``, ``fault_release_cycle_before_retry``
     - the same in the second attempt, after an expiry in the first attempt's load
     - OK with RETRIED and the model's result, or FAULT_WATCHDOG with RETRIED and no result, CNT_RETRY 1
   * - ``fault_lost_row_pe_counts``, ``fault_lost_row_wrap_counts``
     - the faults of ``fault_lost_row_pe`` and ``fault_lost_row_wrap``
     - exactly one detection count and one CNT_RETRY per lost row, and INT_STATUS.FAULT
   * - ``fault_length_check_counts``
     - the flip of ``fault_length_check``
     - the LENGTH detection counted once in CNT_RESIDUE (the row-count check of the interface), INT_STATUS.FAULT, OK with RETRIED

Points 80 to 87 are served through their own DPI calls by the cases in
``dv/tb/alu_fault_tests.cpp``, which also ask the bound module for the nonzero
words of the ALU working buffer and of every store bank.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Case
     - Fault
     - Expected
   * - ``fault_alu_stop``
     - CMD.ABORT of the ring while the ALU forms R² of a 32-word MODEXP
     - the ALU answers within 16 cycles of the context's ``fm_stop``, ABORTED, the ring's next job OK, the ALU working buffer zero
   * - ``fault_alu_idle``, ``fault_alu_idle_drain``
     - the idle ALU moved to the write or drain state in the first idle cycle after R²
     - one ALU detection before any store write, CNT_RESIDUE 1, OK with RETRIED and the model's result
   * - ``fault_alu_illegal``
     - an unused state code in the read pass of R²
     - CNT_RESIDUE 1, OK with RETRIED
   * - ``fault_alu_stuck``
     - bit 7 of the write count of R², so the write pass never ends
     - the dwell limit answers with a detection, CNT_RESIDUE 1, OK with RETRIED, the buffer zero afterwards
   * - ``fault_alu_wipe_top``, ``fault_alu_wipe_count``
     - the highest written word cleared in the response cycle of R², or the wipe counter moved from 1 to 5
     - every buffer word zero once the ALU is idle, OK without RETRIED
   * - ``fault_scrub_pool``
     - the pool state of the scrubbed context moved from SCRUB to CLEAN while the other three contexts are busy and a job waits
     - the job is allocated only after the scrub, OK without RETRIED
   * - ``fault_scrub_alloc``
     - ``ctx_clean`` of the scrubbed context held high for one cycle, 20 cycles into its scrub, while a job waits
     - the job goes to the scrubbed context, its accesses during the scrub are counted in CNT_ECC_UNC, FAULT_ECC with RETRIED and no result byte written
   * - ``fault_scrub_word``
     - the scrub address of bank 0 moved from 0x410 to 0x510 after a MODEXP
     - both banks zero after the scrub, one CNT_ECC_UNC count for the restart
   * - ``fault_burst_at_start``
     - ``dma_burst`` of the context held high in the cycle of its ``wd_start``
     - the bound is the architecture note's plus one WD_ALLOW for that burst and one for every operand read burst offered before it

The flip cases (``fault_flip``) share one bench. A clean MODMUL runs first on
ring 0, so that the staging buffer has held and dropped a result before the
target. A phase aim comes from a clean run of the same jobs with the same
seed, which gives the target's chains from the ``slot_free`` events. The
exponentiation is the longest chain, the table its first 2^w − 1 (CRT) or 2^w
(MODEXP) products by count, Garner's Montgomery product the third chain from
the end and the verification the last. The faulted run must reach the hand-off
in the same cycle as the clean run, or the case fails. Every failed attempt
counts once in the named counter, every RETRIED completion once in CNT_RETRY,
and no other detection counter moves.

Detections by phase
-------------------

.. list-table::
   :header-rows: 1

   * - Phase
     - Residue and length
     - Range
     - Verification
     - ECC (double-bit)
     - Watchdog
   * - Load and checks
     - not reached (a)
     - not reached (a)
     - not applicable
     - ``fault_ecc_load``
     - ``watchdog*`` in the CI list
   * - Table build
     - ``fault_phase_table``, ``fault_crt_table``, ``fault_result_buffer``
     - ``fault_range_only`` (b)
     - not applicable
     - not reached (c)
     - not reached (d)
   * - Exponentiation
     - ``fault_crt_exp``, ``fault_residue*``, ``fault_wrap_*``, ``fault_two_checks``, ``fault_alu_*`` (ALU)
     - ``fault_range_only`` (b)
     - not applicable
     - ``fault_ecc_exp``, ``fault_ecc_double``
     - ``fault_lost_row_*``
   * - Garner
     - ``fault_crt_garner``
     - not reached (b)
     - not applicable
     - ``fault_ecc_garner``
     - not reached (d)
   * - Verification
     - ``fault_crt_verify``
     - not reached (b)
     - ``crt_verify`` in the CI list
     - ``fault_ecc_verify``
     - ``fault_crt_verify_wdog``
   * - Result write
     - not acted on after release (e)
     - not acted on after release (e)
     - not applicable
     - ``fault_ecc_result`` (before release)
     - ``fault_release_stall``, ``fault_release_slverr``
   * - Completion write
     - not applicable
     - not applicable
     - not applicable
     - not applicable
     - ``fault_release_cpl``

* (a) No product runs while the operands load, and the ALU operations of the
  checks (CHECK, CMP, NPRIME) write no checked result. The ALU's residue check
  is provoked only in the FOLD of a FOLD MODMUL (``fault_alu_*``). Garner's
  FINSUB, MODSUB and MODADD and FOLD's range check are not aimed yet. Note that
  ``sa_r1_reg`` in a FINSUB holds X − M, which is written only when X ≥ M, so
  a flip there is masked whenever FINSUB keeps X.
* (b) A range detection alone needs the top result word on the element that
  runs a product's last row. That is element 1 for every product at L = 2, so
  the range cases use a one-word MODEXP, whose products are all table and
  exponent products. At L ≥ 3 the last row moves across the elements from
  product to product, and no case aims there.
* (c) The table build reads the store only in its first products (R² and A),
  closer together than the clean-run aim resolves.
* (d) A lost row in the table build or Garner is not aimed. The lost-row cases
  flip 3,000 cycles after the hand-off, which is in the MODEXP chain without
  telling table from exponent.
* (e) After the first result AW a detection is not acted on, and the
  ``fault_release_*`` cases show that the watchdog, the only detection still
  able to fire then, changes nothing.

With the array's read-back and wrap checks, ``fault_result_buffer`` ends in a
RESIDUE detection and ``fault_wrap_pointer`` in a LENGTH detection on both
slots, and both jobs retry to a correct result. In ``fault_last_row`` and
``fault_wrap_drop`` the job is caught only by the watchdog (about 397,000 and
91,000 cycles), which the cases accept.

``fault_alu_rdbl`` flips the ALU's adder result during RDBL in a MODEXP with R²
absent. Every RDBL pass is residue-checked, so the flip ends in a RESIDUE
detection and the retry completes OK with the model's result.

The interface note reports a length detection as FAULT_RESIDUE and counts it in
CNT_RESIDUE. The row-count cases still accept any one detection counter and
print which one rose, and checking CNT_RESIDUE alone is planned. The row-count and result-row flips are caught by the residue check in the
product that they cut short, which outranks the length check, so the length
check is exercised by ``fault_length_check`` alone. Its flip sits inside
``ozp_mont_check``, whose bound checker models the check from its ports, so the
case turns assertions off from the flip until the detection is reported.
``fault_ecc_single`` reads INT_STATUS after the run, because a corrected
error must count in CNT_ECC_COR alone and set no FAULT bit, and
``fault_ecc_double`` checks that the three other rings each had a job in flight
when the word was flipped. Both end with the buffer checks of the flip cases.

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

The job pool holds, for each modulus length s = 2 to 8 words, one MODEXP per
window width w = 1 to 5 with 64-bit exponents, one MODMUL, one MULTIEXP (w = 1
or 2, Y about half as long as X), one FOLD MODEXP (N = 2^(64 s) − c with c
below 2^31) and one CRT (p and q of 64 ⌊s/2⌋ and 64 ⌈s/2⌉ bits, e = 65537),
each on operands from the campaign seed. R² is supplied for about half of them
(for CRT, all three or none). The lengths are ``--smin`` to ``--smax``.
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
       context, drawn from the table entries and the regions that the job's
       opcode uses in the region map (for CRT every region of both banks, for
       FOLD also c, k, its accumulator and its plain product)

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

* ``make test-faults`` runs 120 flips from seed ``harrier`` in two threads, on
  the nine jobs of length 8 with 16-bit exponents (``--smin 8 --smax 8 --xbits
  16``), and is part of ``make test``. Its 120 flips fall on 67 MODEXP, 16
  MODMUL, 13 MULTIEXP, 10 FOLD and 14 CRT jobs. It ran 40 flips until the
  release check and the ALU's shorter wipe moved the jobs' timing, after which
  those 40 held no result-changing flip and the run failed for want of one, so
  it was lengthened. The first 40 flips are the same as before.
* ``make faults`` runs 10,000 flips from seed ``merlin`` outside CI. The seed
  and the count are ``FAULTS_SEED`` and ``FAULTS_FLIPS``, and the threads
  ``FAULTS_JOBS``. A flip depends only on the seed and its index, so a shorter
  run is a prefix of the full one, and ``--only N`` on the campaign binary
  repeats flip N alone.

Each flip runs on a freshly reset block, which spends about 2,000 cycles in the
store scrub before its job. At length 8 every element holds a live row for most
of a product, so about one flip in seven changes a result there (8 of the
first 60 flips of seed ``harrier``), against none in 200 at lengths 2 and 3.
The short subset therefore runs at the largest length with short exponents.
Its 120 flips simulated 1,151,253 cycles in 186 s with two threads in CI's
``make test`` (53 s with seven threads on an idle machine) and
caught 4 of its 4 result-changing flips (flips 60, 68, 86 and 103). The full
campaign takes about two hours with five threads.

Most single-cycle flips are masked, because at s = 2 to 8 a product has 3 to 9
rows, so most of the eight elements, and most buffer and FIFO words, hold no
live value in a given cycle. Only the result-changing flips enter the figure.

Results
-------

The full run (``make faults FAULTS_JOBS=5``, seed ``merlin``, 10,000 flips
over the 63 jobs of lengths 2 to 8 and 422 points) took 1 hour 55 minutes with
five threads and simulated 111,940,200 cycles. It was made on the RTL before
the wrap FIFO's entry parity, the result deadline, the ALU's store-port
register and stuck-operation limit, and the release residue check. It gave the
following.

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
     - 2,027
     - 156
     - 1,871
     - 0
     - 0
     - 144
     - 0
   * - Accumulators
     - 1,947
     - 111
     - 1,836
     - 0
     - 0
     - 111
     - 0
   * - Slot buffers
     - 2,014
     - 31
     - 1,983
     - 0
     - 0
     - 31
     - 0
   * - Wrap FIFO
     - 2,038
     - 155
     - 1,883
     - 0
     - 0
     - 81
     - 0
   * - Operand store
     - 1,974
     - 0
     - 1,974
     - 0
     - 0
     - 0
     - 190
   * - All
     - 10,000
     - 453
     - 9,547
     - 0
     - 0
     - 367
     - 190

All 367 result-changing flips were caught (100.00 %), and no flip escaped or
hung. Every operand-store flip was corrected by SECDED or fell on a word that
was not read again. At 367 result-changing flips the run shows no escape, and
a single escape would have put the figure at 99.73 %, so the run supports the
99.9 % requirement only as far as 367 samples can.

On the current RTL, the first 1,000 flips of the same seed (``make faults
FAULTS_FLIPS=1000 FAULTS_JOBS=3``, 19 minutes) caught 34 of 34 result-changing
flips (40 caught, 960 masked, none escaped or hung, 13 store errors
corrected).


Control set
-----------

``make faults FAULTS_SET=control`` flips the control state that decides where
and when a job's values go, rather than the values themselves. Its figures are
printed apart from the requirement's, which counts only the array,
accumulator, buffer, wrap FIFO and store classes. The default set keeps its
classes, points and draw order, so its figures are unchanged.

.. list-table::
   :header-rows: 1

   * - Class
     - Registers
   * - Sequencer
     - per context the job state, held descriptor fields and sizes, argument
       flags, the watchdog bound calculation, the CRT, FOLD and engine steps
       and both chain programs, and for the whole unit the request channels,
       the slot grants and the window reader
   * - DMA
     - the store port and its skid register, the descriptor and load read
       commands, the burst split, the load realignment, the result write
       path with its staging pointers, realignment and residue check, the
       completion write, the order FIFOs and every arbiter pointer
   * - Ring manager
     - the fetch and completion state, the held descriptor, the done channel,
       the context owners, and per ring the state, pointers, tag, index,
       status and cycle count
   * - Fault manager
     - the scrub and init state, and per context the pool state, job and
       stop flags, retry state, status, event flags and watchdog count and
       bound

The registers are listed in one table in ``ozp_flip_inject.sv``, by their
names in the RTL, so a renamed register fails the campaign build. Three groups
are left out. The read-beat FIFO words and the staging words hold operand data
(the staging words under SECDED). The watchdog's ``expired_reg`` is the
detection itself, and the rerun with the checks held off forces it low.

Each class is drawn equally often, then a register of the job's own context
and ring or of the whole unit. One flip in four into a per-context or per-ring
register is moved to the same register of an idle context or ring, where a flip
can start work that no job asked for. Flips fall from the descriptor fetch to
the completion's write response, because the completion record is still held
in the ring manager and the DMA until then.

A flip is classified as in the default set, and the following also count as
escapes, ahead of any detection:

* a byte written outside the job's result and the completion slot that ring 0
  expects,
* a second completion record,
* no completion while STATUS.IDLE is set (a lost completion),
* a completion record whose TAG, INDEX, FLAGS (RETRIED aside) or reserved word
  differs from the model's, whose STATUS is neither the model's nor a fault
  status, or whose CYCLES is further from the port span than the top-level
  testbench allows.

After a completion the job runs on until STATUS.IDLE, so that a second
completion or a late stray write is seen. The self-test flips bit 3 of ring 0's
tag and bit 20 of the job's result pointer once, halfway through the first
job, and each must be detected or counted as an escape. The run prints every
escape and hang as it is found, then the table per class and the escapes and
hangs per register. It passes only when none is left.

The default seed of the control set is ``kestrel`` with 2,000 flips.
``FAULTS_SECONDS`` stops a run after the flips started within that wall time.
Flips are started in index order, so the flips done are a prefix of the
seed's list, the same as a run with that ``FAULTS_FLIPS``, and the stop itself
is one failure.

Control set results
-------------------

The control set was run on the RTL of this revision with ``make faults
FAULTS_SET=control FAULTS_JOBS=2 FAULTS_SECONDS=4181``. On a shared machine it
finished the first 297 of the 2,000 flips of seed ``kestrel`` in 4,547 s and
16,562,069 cycles, so the figures below are that prefix, and the stop counts as
one failure. The rest of the 2,000 was not run.

.. list-table::
   :header-rows: 1

   * - Class
     - Flips
     - Caught
     - Masked
     - Escaped
     - Hung
     - Result-changing
   * - Sequencer
     - 65
     - 0
     - 64
     - 1
     - 0
     - 1
   * - DMA
     - 72
     - 1
     - 66
     - 4
     - 1
     - 6
   * - Ring manager
     - 77
     - 0
     - 61
     - 12
     - 4
     - 16
   * - Fault manager
     - 83
     - 19
     - 53
     - 7
     - 4
     - 12
   * - All
     - 297
     - 20
     - 244
     - 24
     - 9
     - 35

Two of the 35 result-changing flips were caught. The escapes and hangs fall on
14 registers.

.. list-table::
   :header-rows: 1

   * - Register
     - Escaped
     - Hung
     - What the flips did
   * - ``fault.ctx.scrub_req_reg``
     - 4
     - 0
     - a scrub of the job's own context during the job, which released a wrong result with OK twice and failed a valid job with BAD_SIZE twice
   * - ``seq.u_done_chan.out_valid_reg``
     - 1
     - 0
     - a done without a result, completed OK with no result written
   * - ``ring.cpl_state_reg``
     - 3
     - 1
     - a completion record written far outside every ring, or no completion
   * - ``ring.ring0.cq_tail_reg``
     - 2
     - 0
     - a completion record written outside the completion ring (bits 9 and 10 are not masked by the ring size)
   * - ``dma.u_wr.cpl_wait_reg``
     - 2
     - 0
     - a completion record written to address 0
   * - ``ring.ring0.drop_reg``
     - 3
     - 0
     - no completion record, with STATUS.IDLE set
   * - ``ring.ring0.index_reg``
     - 2
     - 0
     - a completion record with a wrong INDEX
   * - ``dma.u_wr.u_w_order.count_reg``
     - 1
     - 0
     - a completion record with TAG 0
   * - ``ring.done_valid_reg``
     - 2
     - 0
     - a completion with an undefined status code
   * - ``fault.ctx.abort_pending_reg``
     - 3
     - 0
     - ABORTED with no abort command
   * - ``dma.u_rd.u_load_fifo.mem_reg``
     - 1
     - 0
     - a changed load command, which failed a valid job with BASE_RANGE
   * - ``fault.ctx.job_reg``
     - 0
     - 4
     - no completion and no detection
   * - ``ring.ctx.owner_reg``
     - 0
     - 3
     - the result is written and ring 0 gets no completion
   * - ``dma.u_wr.u_b_order.wr_ptr_reg``
     - 0
     - 1
     - the result is written and no completion follows

A further 17 flips failed the run without an escape. They fell on the fault
manager's event registers (``ev_reg``, ``ev_ecc_unc_reg``) and its
``retry_reg``, which are the detection and the retry themselves, so the rerun
with the checks held off still saw a detection. Each of those jobs released
the model's result. The event registers should leave the table, as the default
set leaves out the check's own registers, and the retry register needs a rule
of its own. This has not been done, so the table and the run above agree.

Exclusions
----------

* The residue accumulators, the length-check row counters and the detection
  event registers that feed the residue check are not flipped. They are the
  check itself, so a flip there can only raise a false detection.
* Sequencer, DMA, ring and register-block state is outside the classes that
  the requirement names. The control set flips all but the register block.
* A slot's result buffer is read for the store write after its residue has been
  taken, so a flip there between the two is not seen by the residue check. The
  campaign counts such flips as they fall.

Formal
======

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Each harness
constrains the unit's inputs to what its neighbours can do and asserts the
property with immediate assertions. A proof passes only when the engine
closes it. ``run.sh`` prints each proof's time and fails on anything else.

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
     - a job that has counted more than its bound plus three cycles is stopped, and no watchdog expiry comes before the count has passed the bound, with bounds below 64 cycles, up to three allowances below 16 before each start and the retry's restart
     - ABC PDR, unbounded
   * - ``fault_ctx_live``
     - a job started in a fault-manager context ends within the bounds of its attempts plus the job slack below, is restarted at most once, and ends with a fault or ABORTED status, with bounds below 64 cycles, allowances below 16 and up to three bursts per attempt, before or after its start
     - Yices k-induction, depth 3, unbounded
   * - ``ring_order``
     - with rings 0 and 1 of four entries in use, software moving its pointers by at most one entry a cycle and every response arbitrary in time, each ring fetches in order, has at most one job open, and completes each fetched descriptor once with its index, in submission order
     - ABC PDR, unbounded
   * - ``ring_live``
     - with rings 0 and 1 of four entries in use and pointers, commands, responses and the sequencer free in time, every fetched descriptor ends in exactly one completion record unless a ring reset drops it, and the manager holds it for at most 12 cycles of its own
     - Yices k-induction, depth 4, unbounded

Completion within the watchdog bound
------------------------------------

A job starts at the first ``wd_start`` of its context and ends with
``fm_end``, with ``st_released`` (its result is on its way out) or with the
release of the context (a descriptor rejected by the checks). We count its
cycles on a job clock, which runs in every cycle after the start except two
kinds of wait that have no fixed bound:

* an attempt that runs with ``wd_count_en`` low, waiting for a slot, an ALU
  grant or another context's transfer in the DMA, which the watchdog does not
  count either;
* a stopped context whose bursts are still outstanding (``ctx_busy`` high),
  because the answers come from the bus, whose latency the specification does
  not bound.

The proof assumes two bounded responses from the neighbours:

* once stopped, the sequencer raises ``seq_drained`` within D = 16,384 cycles
  in which ``ctx_busy`` is low, and ``seq_drained`` stays high and
  ``ctx_busy`` low while the context is stopped;
* after ``fm_retry`` the sequencer gives the context's ``wd_start`` within
  R = 8 cycles.

Apart from the bus, a drain waits for the context's ALU operation and its
flushed slot, and both started with the stop. A request of the context still at
a DMA port is answered within two cycles. The longest ALU operation is the
RDBL that builds R² at L = 65 (arg = 128 + 65), which answers within
(arg + 1)(L + 8) + L + 10 = 14,237 cycles. A flushed slot frees within
4 L + 2 ``NUM_PE`` + 300 = 576 cycles at L = 65 and ``NUM_PE`` = 8, so D
leaves about 15 % over the RDBL. R follows from the sequencer.
The context requests the start one cycle after ``fm_retry``, the start channel
serves four contexts by round robin with its output always taken, and
``wd_start`` leaves its register one cycle after the request is taken, so the
start comes within six cycles.

With these, a job's clock stays within B1 + B2 + 2 (3 + D + 1) + R + 1
cycles, where B1 and B2 are the bounds of its two attempts, each the
``wd_bound`` of its start plus WD_ALLOW for every burst of the attempt, from
the allocation or the retry on. Three
cycles per attempt cover the expiry (two counted cycles past the bound and the
cycle of ``expired_reg``), and D + 1 the drain with the cycle that leaves the
stop. A job that is aborted while it waits for its restart drains twice and
has no second attempt, and stays inside the same sum. With small drain and
restart bounds, a bounded run finds a job of two attempts whose clock comes
within one cycle of the sum, so the sum is tight.

The harness ties its counters to the context's state with helper invariants,
so the induction closes at depth 3. Each of the following faults on a copy of
``ozp_fault_ctx`` makes the proof fail. A restart allowed in the second attempt
breaks the one-restart assertion 14 cycles after reset, and an expiry eight
counts late breaks the invariants that tie the count to the bound.

Every descriptor completes once
-------------------------------

``ring_order`` shows that a fetched descriptor completes at most once, and
only after its fetch. A completion index one too high, on a copy of
``ozp_ring_mgr``, fails it 10 cycles after reset.

``ring_live`` shows that the record comes. We assume no bound on the
neighbours. Instead the harness counts the cycles in which the manager alone
holds a fetched descriptor. A cycle does not count while the descriptor read,
the job hand-off, the job in the sequencer or a completion write of any ring
waits on the outside. With R rings in use the count stays at or below
7 + 5 (R − 1):

* one cycle for the job hand-off and one for the done stage;
* four for the descriptor's own record up to its AW request, and one spare;
* five for each record of another ring ahead of it, and the completion
  engine's round robin lets at most R − 1 go first.

Every wait on the outside ends, because the bus answers and the fault manager
ends each job within its watchdog bounds (``fault_ctx_live``), so every
fetched descriptor gets its record. Software may write CMD.ABORT and CMD.RESET
at any time. A descriptor whose ring has seen CMD.RESET since it left rest is
marked dropped, and from then on only a second record is an error. A ring that
reaches RESET_DONE with an open descriptor must have seen the reset.

Helper invariants tie the scoreboard to the manager's ring, fetch and
completion states, its context owners and its address registers, and cap the
count in each state by the own cycles still ahead, so the induction closes at
depth 4 in about 10 s. Two faults on copies of ``ozp_ring_mgr`` make the proof
fail, and a bounded run from reset reaches each: a done ignored for rings of
the high class (10 cycles), and a completion engine that passes over ring 0
while ring 1 also waits (23 cycles). With the limit lowered to 9, a bounded
run finds a descriptor held 10 own cycles, 23 cycles after reset.

The bound checker ``ozp_ring_live_chk`` runs the same properties as concurrent
SVA in every top-level case, for all eight rings (a limit of 42). It tells the
rings apart by the engines' ring registers, where the harness uses the
addresses.

Assertions in simulation
------------------------

The bound checker of the fault manager (``dv/sva/ozp_fault_mgr_sva.sv``) runs
the same job clock for each context in every top-level test, with the bounds
read from ``wd_bound``, ``cfg_wd_allow`` and ``dma_burst``:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_wdog_counted``
     - a running attempt counts at most its bound plus three cycles
   * - ``a_drain_bound``
     - a stopped context has at most D = 16,384 cycles with ``ctx_busy`` low, the drain assumption of the proof
   * - ``a_restart_bound``
     - ``wd_start`` follows ``fm_retry`` within R = 8 cycles, the restart assumption of the proof
   * - ``a_start_expected``
     - a context is started only when allocated or after ``fm_retry``
   * - ``a_retry_once``
     - ``fm_retry`` only in the first attempt
   * - ``a_job_bound``
     - the job clock stays within B1 + B2 + 2 (3 + D + 1) + R + 1
   * - ``a_end_status``
     - ``fm_end`` carries a fault or ABORTED status
   * - ``a_no_drop_live``
     - ``ctx_drop[c]`` is low from the allocation of context *c*, or its ``fm_retry``, until its next stop, so the DMA drops no request of an attempt that runs

With an expiry eight counts late on a copy of ``ozp_fault_ctx``,
``a_wdog_counted`` fires in ``watchdog_once`` for seven cycles, while the case's
own checks still pass. The scrub property is also a concurrent assertion
there. For the ring
properties the testbench's scoreboard already matches every completion record
to its descriptor and reports a descriptor without one when the case ends.

The bound checker of the DMA (``dv/sva/ozp_dma_pause_chk.sv``) keeps its own
quiet count for each side of the bus. A cycle adds one when the side holds a
descriptor read or load (a completion write or store) and shows neither a new
AR (AW) nor a handshake on its channels. A cycle in which the side holds no
transfer sets the count to zero, and so does a new AR (AW) or a handshake. The
limit is WD_ALLOW or 1,024, whichever is more.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_pause_limit_ld``, ``a_pause_limit_st``
     - ``ld_other`` (``st_other``) is low for every context while the count of its side is above the limit
   * - ``a_pause_kept_ld``, ``a_pause_kept_st``
     - ``ld_other[c]`` (``st_other[c]``) is high while the count of its side is below the limit and a descriptor read (completion write) is in the DMA or the oldest load (the store in progress) belongs to another context

Each assertion was seen to fire on a deliberate test bug, applied to a scratch
copy of ``ozp_dma`` and never to the product:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Case
     - Fires
   * - The count never ends the pause (``rd_live`` and ``wr_live`` tied high)
     - ``fault_dma_stuck_load``, ``fault_dma_stuck_store``
     - ``a_pause_limit_ld`` and ``a_pause_limit_st`` once the side has counted 2,001 quiet cycles at WD_ALLOW 2,000
   * - The count runs through idle cycles and restarts only at a handshake
     - ``wdog_behind_completion``, ``fault_dma_stuck_store``
     - ``a_pause_kept_ld`` when a descriptor read follows more than 30,000 idle read cycles (the case's own checks pass), ``a_pause_kept_st`` as the stuck store starts

Coverage
========

The top-level, array and ALU test builds carry Verilator line coverage
(``--coverage-line``) and the cover points below (``--coverage-user``). This is
the default (``COVERAGE=1``), so ``make test`` writes the data and ``make
coverage`` only merges and reports it. Every model writes one file into
``build/cov/dat`` when its testbench ends it, which for the top level is one
file per case. ``verilator_coverage`` merges them into an lcov file, and
``dv/cov/report.py`` prints lines and branches per RTL file, per unit (the
``rtl/*.f`` lists) and in total. ``make coverage-run`` runs the three test
targets instrumented and then reports, and ``COVERAGE=0`` gives the plain
builds.

The figures count the files in ``rtl/`` except the macro simulation models in
``rtl/models``, and a point is hit when any instance of its module reached it.

* A line is a source line inside a Verilator line point (an ``always`` or
  ``initial`` block, a case item, an ``if`` or ``else`` arm), taken from the
  ``DA`` records of the lcov file. Continuous assignments carry no line point,
  so only procedural code is measured.
* A branch is a Verilator branch point: either arm of an ``if`` (the ``else``
  arm counts even when it is not written) or of a ``?:`` inside an ``always``
  block. The report reads them from the merged ``.dat`` file, because the lcov
  file also lists every line with several points as a branch. A case item is
  counted as lines only.

``make coverage`` fails when:

* lines or branches are below 90 % in total,
* a testbench wrote no file, or a file is older than the newest RTL file,
* a row of ``dv/cov/exclusions.tsv`` names a file or line that does not exist,
  a first line whose text no longer matches, or a line that is not a coverage
  point, or has no reason,
* a cover point listed below is absent from the data or not hit in every
  instance, or a ``cp_`` point in the data is not listed.

Exclusions
----------

A row of ``dv/cov/exclusions.tsv`` gives the file, a line or range, the text of
its first line and the reason, separated by tabs. Only code that cannot be
reached by design is excluded, such as a defensive default, and each row says
why. Excluded lines leave both the line and the branch counts.

Cover points
------------

The points are ``cover property`` statements in ``dv/sva/ozp_cover.sv``,
bound into ``ozp_pka``. A job is counted at its hand-off to the sequencer and a
completion when the sequencer's done is taken. A point inside a generate loop
is hit only when every one of its instances is, so the files are written per
instance. Data in which Verilator merged the instances of a generate loop fails
the point.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition
     - Cases expected to reach it
   * - ``cp_job_modexp``, ``cp_job_multiexp``, ``cp_job_modmul``
     - a job of that opcode without FOLD
     - ``modexp_*``, ``multiexp_*``, ``modmul_*``
   * - ``cp_job_crt``
     - a CRT job
     - ``crt_*``
   * - ``cp_job_fold_modexp``, ``cp_job_fold_multiexp``, ``cp_job_fold_modmul``
     - a FOLD job of that opcode
     - ``fold_*``, ``timing_fold_*``
   * - ``cp_job_window``
     - a MODEXP, CRT or MULTIEXP job at each w from 1 to 5 (five instances)
     - ``modexp_s1``
   * - ``cp_job_one_word``, ``cp_job_max_words``
     - a MODEXP with a 1-word and with a 64-word modulus
     - ``modexp_s1``, ``modexp_s64_*``
   * - ``cp_job_r2_supplied``, ``cp_job_r2_absent``
     - a job with FLAGS.R2N set and clear
     - ``modexp_s64_short``, ``modexp_s64_no_r2``
   * - ``cp_job_crt_unequal``
     - a CRT job with P_WORDS unlike Q_WORDS
     - ``crt_small``
   * - ``cp_done_status``
     - a completion with each status code from OK to ABORTED (fourteen instances)
     - ``args``, ``bus_errors``, ``crt_verify``, ``fault_ecc_double``, ``watchdog``, ``abort``, and a job that fails its retry with FAULT_RESIDUE or FAULT_RANGE
   * - ``cp_done_retried_ok``, ``cp_done_retried_fault``
     - a completion with RETRIED and OK, and with RETRIED and an error
     - ``fault_residue``, ``crt_verify``
   * - ``cp_det_residue``, ``cp_det_range``, ``cp_det_length``
     - an array detection of that kind
     - ``fault_residue``, a flip that leaves a product at or above 2N, ``fault_length_check``
   * - ``cp_det_alu``
     - an ALU detection
     - ``fault_alu_once``, ``fault_alu_twice``
   * - ``cp_det_verify``
     - a failed CRT verification
     - ``crt_verify``
   * - ``cp_ecc_corrected``, ``cp_ecc_double``
     - a corrected single-bit and a double-bit store error
     - ``fault_ecc_single``, ``fault_ecc_double``
   * - ``cp_ecc_double_four_live``
     - a double-bit error while all four contexts hold jobs
     - ``fault_ecc_double``
   * - ``cp_watchdog``, ``cp_slot_flush``, ``cp_retry``
     - a watchdog expiry, a slot flush and a retry
     - ``watchdog``, ``fault_lost_row_*``, ``fault_residue``
   * - ``cp_ctx_four_live``, ``cp_slots_both_busy``
     - four contexts holding jobs, and both array slots taken, at once
     - ``rings_four``, ``share_4096_256``
   * - ``cp_ring_completion``
     - a completion on each of the eight rings (eight instances)
     - ``rings_eight``
   * - ``cp_ring_cq_full``
     - an enabled ring with a pending descriptor and a full completion ring, on each of the eight rings (eight instances)
     - ``cq_full``, ``cq_full_ring1`` to ``cq_full_ring7``
   * - ``cp_ring_both_classes``
     - a ring selected while both priority classes wait
     - ``priority``
   * - ``cp_ring_abort_busy``, ``cp_ring_abort_job``, ``cp_ring_reset``
     - an abort of a busy ring, an abort that reaches a running job, a ring reset
     - ``abort``, ``abort_random``, ``ring_reset``
   * - ``cp_bus_desc_error``, ``cp_bus_load_error``, ``cp_bus_store_error``, ``cp_bus_cpl_error``
     - SLVERR or DECERR on a descriptor read, an operand load, a result write and a completion write
     - ``bus_errors``, ``cq_error``, and a write error in the middle of a result
   * - ``cp_reset_busy``, ``cp_reset_first_access``
     - block reset while a ring is busy, and a register access in the first cycle after reset
     - ``reset_*``, ``registers``
   * - ``cp_init_done``, ``cp_irq``
     - the end of the store scrub, and a rising interrupt
     - every case, ``random_irq_clear``

Results
-------

One run on this machine of the CI top-level cases (``ci.list`` and
``fault.list``, each case as its own process with ``--only``, two at a time, on
the instrumented model that ``make test-top`` builds), ``make test-array`` and
``make test-alu`` with ``COVERAGE=1``, reported by ``make coverage``, gave the
following. The RTL was that of the merge before the coverage work.

.. list-table::
   :header-rows: 1

   * - Unit (file list)
     - Lines
     - Branches
     - Excluded lines
   * - ``alu``
     - 728 / 728 (100.0 %)
     - 220 / 220 (100.0 %)
     - 0
   * - ``array``
     - 838 / 839 (99.9 %)
     - 343 / 346 (99.1 %)
     - 30
   * - ``common``
     - 42 / 42 (100.0 %)
     - 22 / 22 (100.0 %)
     - 0
   * - ``dma``
     - 358 / 367 (97.5 %)
     - 145 / 152 (95.4 %)
     - 0
   * - ``fault``
     - 123 / 125 (98.4 %)
     - 46 / 48 (95.8 %)
     - 0
   * - ``opstore``
     - 75 / 75 (100.0 %)
     - 14 / 14 (100.0 %)
     - 0
   * - ``regs``
     - 372 / 372 (100.0 %)
     - 162 / 168 (96.4 %)
     - 2
   * - ``seq``
     - 1,560 / 1,565 (99.7 %)
     - 319 / 322 (99.1 %)
     - 2
   * - Total
     - 4,096 / 4,113 (99.6 %)
     - 1,271 / 1,292 (98.4 %)
     - 34

The top-level cases alone reach 4,096 lines and 1,268 branches, so the unit
tests add three branches. That first run predates the cases that now reach
the array RANGE detection (``fault_range_only``), the LENGTH detection with
assertions on (``fault_wrap_pointer``) and the ALU detection
(``fault_alu_once``), and its top-level model merged the instances of
``cp_job_window``, ``cp_done_status``, ``cp_ring_completion`` and
``cp_ring_cq_full``. The README gives the figures of the latest run.

The missed lines are a store read of a result that meets a double-bit error
(``ozp_dma_wr``, ``ozp_exp_ctx``), a load with no beats (``ozp_dma_unpack``),
the range detection (``ozp_fault_mgr``, ``ozp_fault_ctx``), a split FOLD table
(``ozp_exp_fold``), a chain that ends while its program still runs
(``ozp_exp_engine``) and the idle arm of a slot's load state
(``ozp_mont_slot``). Most missed branches are arms in which a handshake is not
taken at once (``ozp_ring_mgr``, ``ozp_regs``).

Cost
----

The instrumented top-level model ran ``modexp_s16``, ``crt_small`` and
``multiexp_s4`` in 180.5 s of CPU time against 144.6 s for the plain model
(25 % more), both on the same loaded machine at the same time. Its build took
49.9 minutes of CPU time against 9.3 minutes, because of the compile of the
instrumented code. One build and one run in ``make test`` is still cheaper
than a second build and a second run of the same cases, so coverage is on in
``make test`` and ``make coverage`` only merges (about 8 s). Builds that do not
feed the report, such as the mutant runs, pass ``COVERAGE=0``.

Planned cases
=============

These cases are not written yet.

* After a block reset in the middle of a CRT job, the store of every context
  reads zero before the first descriptor fetch.


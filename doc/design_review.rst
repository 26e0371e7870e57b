==============
Design review
==============

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added five more cases.
Each row gives the failing case, how bad it was, what changed, and the test or
run that covers it. "Not yet written" means the covering test belongs to work
that has not landed. The last table holds faults that were found while the
design was built, by unit tests, fault injection or reading, rather than in a
review of the plan.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 2,048-bit job sharing the array with a 4,096-bit job runs about three times its schedule, so a watchdog sized from its own schedule expires on a healthy job. Grant waits were also uncounted and unbounded.
     - high
     - The watchdog bound charges every row with a 65-word partner row. Grant waits are not counted, and the grant bound is proved separately.
     - top-level cases ``share_4096_256``, ``share_long`` and ``share_high``; ``make formal`` proof ``rr_arb_fair`` (a held request is granted within N grants)
   * - Two FOLD chains hold both slots and wait on folds queued behind a third context's R² request, which waits for a slot.
     - high
     - No ALU operation waits for the array. The R² squarings, entry 0 and Garner products are chain products of the owning context.
     - top-level cases ``fold_mix`` and ``fold_mix_long``
   * - After the table build the first squaring took B from the last table entry instead of T[x_top], so A^5 came out as A^13 with status OK.
     - medium
     - A product whose B is not the previous result takes it from the B stage, and the first exponent product is fenced.
     - top-level MODEXP cases ``modexp_*`` and ``sweep_modexp_*``, whose top window differs from the last table entry at every w
   * - A MULTIEXP with w = 3 was rejected with BAD_SIZE.
     - medium
     - MULTIEXP accepts w = 1 to 5 and runs w above 2 on the w = 2 joint table.
     - top-level cases ``multiexp_*`` (every w) and ``timing_multiexp``
   * - CRT with R² absent was budgeted at 99,400 cycles, and entry 0 was unbudgeted ALU work.
     - high
     - Entry 0 is M(R², 1) on the array. Targets are measured with R² supplied, and the R²-absent figures are printed beside them.
     - top-level cases ``crt_target_2048`` and ``crt_target_4096``, which print both figures
   * - An expiry or SLVERR during a load restarted or scrubbed the context while bursts were in flight, so late beats landed after the scrub.
     - high
     - A context waits for every AXI response of its own before a restart, end or scrub, and late data is dropped.
     - top-level cases ``bus_errors`` and ``bus_errors_s64`` (SLVERR and DECERR in the middle of a key load, memory and status checked)
   * - A watchdog expiry after 7 of 16 result beats either let the result out or gave two completions.
     - high
     - Once the result is released and its first burst issued, detections are not acted on. A write error is BUS_ERROR.
     - top-level fault cases ``fault_release_stall`` (write held for three watchdog bounds), ``fault_release_slverr`` (BUS_ERROR, no retry) and ``fault_release_cpl``
   * - Nothing reduced c modulo a smaller p, so every CRT job faulted twice.
     - high
     - Horner's rule over L-word chunks with M(·, R²) and ALU additions.
     - top-level cases ``crt_small``, ``crt_unequal`` and ``crt_one_less``
   * - In FOLD mode the range check rejected plain products, and entry 0 = R scaled zero windows.
     - high
     - FOLD has no Montgomery domain. Entry 0 is 1, and the range check applies to Montgomery results and folded values only.
     - top-level cases ``fold_*`` with zero windows; ALU range check of folded values in ``make test-alu``
   * - A block reset in the middle of a write burst, with the memory side not reset, let the next write fill the old burst.
     - medium
     - ``rst_n`` resets both AXI interfaces, and the global enable and idle bit let software quiesce first.
     - top-level cases ``reset_mid``, ``reset_early``, ``reset_in_result`` and ``reset_random``, with the memory model reset too and a register access in the first cycle after reset
   * - One upset tripped a residue and a range check and was counted as two failures, so the job failed without its retry.
     - medium
     - Failures are counted per attempt, not per detection.
     - top-level fault cases ``fault_two_checks`` (one flip off its residue and out of range: OK with RETRIED, one count), ``fault_range_only`` and ``fault_range_twice``

Second reading
==============

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A flip in a row count ends a 2,048-bit product after row 31. The output is the right value times 2^64 mod N, which passes the residue check (2^64 ≡ 1 mod 2^16 − 1) and the range check, and the wrong value is released with OK.
     - high
     - Each slot has a second, independent row counter compared with L at the end of every product. A mismatch is a LENGTH detection.
     - top-level fault cases ``fault_row_count`` and ``fault_length_check`` (the residue check catches the cut-short product first, so the length check has a flip of its own counter), and the bound checker ``ozp_mont_check_sva`` on every product
   * - A flip clears a row's valid bit, the row never leaves, and the watchdog recovery waits for that row forever, so the job never completes and its slot is never freed.
     - high
     - ``flush`` clears a slot's rows from the elements and the wrap FIFO by slot tag within a fixed bound. Recovery waits only for AXI responses and the flush.
     - array unit test cases of flush in mid-chain and during the modulus load, and top-level fault cases ``fault_lost_row_pe`` and ``fault_lost_row_wrap``
   * - Folded values below 2N can need s + 1 words, so a plain product of them needs 2s + 2 words, more than a 128-word buffer.
     - medium
     - A plain product is 2L words. The result buffer and the ALU working buffer hold 130 words.
     - top-level case ``fold_4096``; FOLD at len 65 in ``make test-alu``
   * - A low-class job in flight waits forever for a slot while high-class chains keep winning, and grant waits are not counted.
     - high
     - The priority class applies only when a ring is picked for a free context. Slots and the ALU are granted round robin over the contexts in flight.
     - top-level cases ``fault_grant_wait`` (MODEXP), ``priority_slots``, ``priority_alu`` and ``crt_rings_*``
   * - After a block reset nothing scrubs the store, so old keys stay in unused contexts and contexts are reused unscrubbed.
     - high
     - Every context is dirty after reset. All four are scrubbed before the first descriptor fetch, and STATUS.INIT_DONE and IDLE stay low until then.
     - top-level fault case ``fault_reset_scrub``, which reads every store word through the macro model before the first fetch; ``make formal`` proof ``fault_ctx_scrub``

Found during the build
======================

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With w = 5 a MODEXP table spanned both banks while window reads used one, so which bank a staging read touched depended on exponent bits.
     - high
     - Tables sit in one bank. A 64-word MODEXP runs a requested w = 5 on the w = 4 table (16 entries).
     - top-level cases ``fault_timing_*``, ``timing_beside_crt`` and ``timing_beside_2048`` (equal CYCLES for the measured and the background job across exponents), ``modexp_s64_short``
   * - For a one-word modulus with c near 2^(k−1), repeated folding does not settle below 2N in a fixed number of folds.
     - medium
     - Exactly three folds per product, and FOLD_FORM for k < 2 m + 2 (m the bit length of c).
     - top-level cases ``fold_*`` at the accepted edge and one bit past it; ``make test-alu``
   * - A stopped chain was never flushed when a command was pending, so a watchdog expiry left the job and its slot stuck.
     - high
     - The flush no longer waits for the command register, and a pending command is withdrawn in the flush cycle.
     - top-level fault cases ``fault_lost_row_*`` and ``fault_row_count``
   * - One lost row in one slot pushed beats onto the other slot for good.
     - high
     - Every wrap FIFO entry keeps its beat's slot and flags.
     - top-level fault case ``fault_lost_row_pe``
   * - A flip in a slot's result buffer after the result's residue was taken is written to the store with fresh ECC, and later residues are taken from the flipped word.
     - high
     - The check sums the words the store port writes and compares them with the product's kept T residue before the chain is done. A result copy read by the next product is covered through the carried T residue (listed in the README).
     - array unit case ``readback_flip``; top-level fault case ``fault_result_buffer``
   * - A spurious or dropped beat at element 0 is not checked beat by beat, since the length check counts rows.
     - high
     - Beat counts per row and slot at the wrap entry and at element 0, a LENGTH detection on a mismatch.
     - array unit cases ``element0_beat_drop`` and ``element0_beat_extra``; top-level fault cases ``fault_wrap_drop`` and ``fault_wrap_extra``
   * - A flip of the wrap FIFO's read pointer raised a watchdog expiry and the job then never completed, because the flush of one slot does not repair the FIFO that both slots share.
     - high
     - The wrap checks its slot counts against its pointers and the waits of queued rows. On a mismatch it empties the FIFO, its descriptor queue and the row in progress, and both slots detect, so both jobs retry.
     - array unit case ``wrap_pointer_flip``; top-level fault case ``fault_wrap_pointer``
   * - A folded value at or above 2N was reported as a residue failure.
     - low
     - The ALU reports its range detection apart, so it ends as FAULT_RANGE.
     - ``make test-alu`` (fold range cases)
   * - Two contexts failing in one cycle were counted once in the fault counters.
     - low
     - Counter events are counts of contexts.
     - reasoning only, no test
   * - The watchdog bound's ALU term did not cover a FOLD, the buffer wipe or bank waits.
     - medium
     - The term is 32 L + 256 cycles per operation.
     - top-level ``watchdog*`` cases (bound from the architecture note); ``make formal`` proof ``fault_ctx_wdog``
   * - A flip of a wrap FIFO entry's slot tag moves a row's beats to the other slot while the slot counts still add up, so it is seen later by a beat count or leaks into the next chain.
     - high
     - Even parity per entry over the slot tag and flags, written from the pushed values and checked at each read, and a check that a picked row starts at the head entry with its descriptor's slot. A failure empties the FIFO and raises LENGTH on both slots.
     - array unit cases ``wrap_tag_flip`` and ``wrap_desc_flip``, ``fault_wrap_tag``
   * - A result-row flag set in the middle of a product's second-to-last row leaves the product without its result, and only the watchdog sees it, about 395,000 cycles later against 16,000 for a clean job.
     - high
     - A result deadline per slot and product: the last result word must arrive within (L + 16)(L + 74) cycles of row 0's entry, or LENGTH. The bound covers the worst sharing with at least 19 % to spare.
     - array unit case ``result_row_flip``, ``fault_last_row``

Review of detection and recovery
================================

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - After a CRT verification passes, bit 7 of the result store's source address flips, so the DMA stages m_q (bank 1, 0x780) instead of m (0x700). Every word decodes cleanly and nothing compares the staged words with the verified value, so m_q is released with OK, and gcd(m_q^e − c, N) = q.
     - high
     - The residue that the ALU check formed for the job's final result goes with ``st_req`` with a valid bit that only the attempt's final write sets, and the DMA compares it with the residue of the corrected words it stages before the first AW. A mismatch or a missing valid bit is a RESIDUE detection of the context.
     - ``fault_release_src_addr``, ``fault_release_req_src``
   * - A flip in the DMA staging buffer after the store reads, while W is held off, is written out with OK, because the buffer holds plain 64-bit words.
     - high
     - Staged words keep their SECDED code and are decoded one load ahead of the beat. A double error before the first AW ends the store with ECC, and one after it zeroes the remaining strobes and ends the job with FAULT_ECC. The realignment registers after the decoders carry no code (listed in the README).
     - ``fault_staging_flip``, ``fault_staging_double``, ``fault_staging_late``
   * - A flip in a held window, in ``a_addr`` or in a slot's A-stage load address makes a MODEXP or MULTIEXP multiply by the wrong table entry. The A residue is summed from the store read, so every product checks and the wrong result is released with OK. A result word written to a wrong address passes the read-back the same way.
     - high
     - Open. The sequencer folds the windows it issues into a residue and compares it with the residue of X from CHECK before release. Each context keeps the residue of every value and table entry as written, and a stage load is compared with the residue of the entry that the window names.
     - none yet (open, listed in the README)
   * - A flip in the DMA's realignment registers during a load is stored with a fresh code. A flipped c passes the CRT verification, which reads the same c, and c'^d is released with OK. A flipped p or dp fails both attempts, because the retry reads the same words.
     - high
     - Open. The DMA sums the residue of the operand bytes as they arrive, the store side sums the words written, and the two are compared at ``ld_rsp``. A mismatch is a detection during the load, so the retry reloads.
     - none yet (open, listed in the README)
   * - A watchdog expiry in the middle of a load makes the DMA drop the load's store writes and still give ``ld_rsp``. By ``fm_retry`` every load has answered, so the retry starts from a partly written operand, and a MODEXP completes OK with a wrong result.
     - high
     - None needed. A load answers only after every store write of it is done, writes are blocked while ``ctx_drop`` is high, and the context marks its operands loaded only in the load wait, which a stop leaves one cycle later, so a load that lost a write is never counted as loaded and the retry reloads.
     - ``fault_retry_load``, ``fault_load_slverr``
   * - An ALU left busy by a flip, with no operation or with one that never answers, hangs every context. The watchdog count stops while a context waits for the ALU grant, and the drain waits for the ALU's answer.
     - high
     - An unused state, any state other than idle and wipe held for 4,096 cycles, or a stop of the owner's context ends the operation with a detection answer and a full wipe. The ALU sees ``fm_stop`` of every context and answers a stopped owner within a few cycles, so the drain no longer waits for the operation.
     - ALU unit cases ``stuck_state`` and ``wipe_length``; top-level fault cases ``fault_alu_stop`` (CMD.ABORT in the middle of R², answer one cycle after the stop against 6,377 before), ``fault_alu_stuck`` (write count past its length, dwell limit) and ``fault_alu_illegal`` (unused state code)
   * - CMD.ABORT or CMD.RESET during the drain of a first-attempt detection is followed by ``fm_retry``, because the retry rule matches first. ABORTED is lost, or the ring reset waits for a whole second attempt.
     - medium
     - None needed in the RTL, which already lets an abort during a drain set ABORTED and blocks the restart. The interface note now states the outcome.
     - ``abort_in_drain``, ``reset_in_drain``
   * - A watchdog expiry or abort in the cycle of ``st_released`` cannot stop the AW, which sampled ``ctx_drop`` of the cycle before, but a fault manager that tests a registered released flag still acts on it. The result is written and the job is retried, or ends with a fault status or ABORTED.
     - medium
     - None needed in the RTL, whose running state ends in the cycle of ``st_released``. The interface note states the release point, and two assertions check that after release only an uncorrectable staged word stops the context and nothing restarts it.
     - ``fault_release_same_cycle``, ``fault_release_cycle_before`` and their ``_retry`` forms
   * - A flip of a context's stop state with no detection drains the job and ends it with ``fm_end``, whose status is still OK. The completion says OK and the result was never written.
     - medium
     - A stop with no recorded cause counts as a watchdog expiry of the attempt (counted, FAULT set, retried), so a job ends OK only through the release.
     - ``fault_fm_stop_flip``
   * - A flip of ``ctx_clean`` in the middle of a scrub lets a new job load into the context. The order between its accesses and the scrub is free, so the scrub zeroes X after CHECK X has passed, and a MODEXP completes OK with its low windows read as zero.
     - high
     - A context is offered for allocation only while the store's scrub-busy flag is low, and an allocation always makes the pool state busy. A store access granted to a context while it is scrubbed is reported like a double-bit error (FAULT_ECC, counted in CNT_ECC_UNC). Each bank keeps its scrub state twice, and copies that disagree restart the pass and report it once.
     - top-level fault cases ``fault_scrub_pool`` (pool state flipped to CLEAN in the scrub, the waiting job got BAD_SIZE before), ``fault_scrub_alloc`` (``ctx_clean`` held for one cycle, FAULT_ECC after the retry, BAD_SIZE before) and ``fault_scrub_word`` (scrub address jumps over n', N and X); ``make formal`` proof ``fault_ctx_scrub``
   * - The descriptor held through the job has no protection. A flip of PTR_RESULT writes the result over another buffer with OK, and flips of X_BITS, WINDOW, TAG or INDEX give a wrong result or record. The retry uses the same held copy, and the ring entry may already be reused.
     - high
     - Open. The held descriptor carries SECDED per 64-bit field, decoded at each use, and a double error ends the job with FAULT_ECC. The DMA's command registers carry parity, checked before the first AR or AW.
     - none yet (open, listed in the README)
   * - A flip of a MODEXP's program step to the release step is granted, because ``rel_grant`` needs only the context not stopped, and the scrubbed TMP2 is released as 0 with OK. A flip of the squaring counter gives one squaring too many with every check passing.
     - high
     - The jump to release is caught by the release residue check, whose valid bit only the attempt's final write sets. The extra squaring is open (listed in the README).
     - ``fault_seq_pc``
   * - A watchdog expiry during the drain of a RESIDUE detection, a range failure and a double-bit error in one cycle, or an expiry in a load whose burst then returns SLVERR, have no stated count or status. The interface note, the test plan and the known issues give three different counter rules.
     - low
     - Each failed attempt counts once, in a fixed order of the sources that meet in one cycle, every counted detection sets FAULT, and detections while stopped or after release are not counted. The interface note states it once.
     - ``fault_drain_count``, ``fault_two_checks``, ``fault_wrap_pointer_slots``; no case puts two sources in one cycle
   * - One flip of a CHECK or CMP flag (LT of CMP A < N, for example) fails a valid job with BASE_RANGE, EVEN_MODULUS, ZERO_EXPONENT or BAD_SIZE. An argument status is not a detection, so there is no retry.
     - medium
     - Open. A failing argument check is run once more before its status is given, and a disagreement is a detection. Passing jobs keep their fixed time.
     - none yet (open, listed in the README)
   * - A flip moves the idle ALU to the write or drain state right after R² is written. The spurious write pass zeroes R² in the store and answers a context that expects nothing, so a MODEXP completes OK with a result of 0.
     - high
     - A busy state with no accepted operation, or an accepted operation in idle or wipe, is taken as stuck. The ALU answers the last owner with a detection before any store write and wipes its whole buffer, and it takes no request before that answer, so the owner retries.
     - top-level fault cases ``fault_alu_idle`` (idle to write) and ``fault_alu_idle_drain`` (idle to drain), OK with RETRIED; ALU unit case ``stuck_state`` (every idle flip answered once with a detection)
   * - A flip of the ALU's highest written word or of its wipe counter ends the wipe early or skips words, so parts of an operation's values stay in the working buffer.
     - medium
     - The written flag, the highest written word and the wipe counter are kept twice. Copies of the word that disagree wipe the whole buffer, and counters that disagree restart the wipe over the whole buffer.
     - top-level fault cases ``fault_alu_wipe_top`` and ``fault_alu_wipe_count``, which read every buffer word once the ALU is idle again (7 and 4 words left before)
   * - A DMA burst of a context in the cycle of its watchdog start got no WD_ALLOW, so that job's bound was one allowance short.
     - low
     - The bound loaded at the start includes the allowance of a burst in the same cycle.
     - top-level fault case ``fault_burst_at_start`` (bound checked against the architecture note's plus one WD_ALLOW); ``make formal`` proof ``fault_ctx_wdog``

Review of the chained-row shift and the wrap entry
==================================================

The plan shortened the shift of a chained first row from two cycles to one,
moved the wrap's entry occupancy out of the cut-through path and split the
wrap. The reviewer worked the cases below through it and showed no failing
case. The arm window was found while the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The element note said that only the T word enters a multiplier without an input register. A chained row's B word (and a_0 of a chained squaring) now does the same at the a_i·b_j multiplier.
     - low
     - The note states both direct inputs and that their selects are registered.
     - ``make synth-unit UNIT=ozp_mont_pe``
   * - A split at the wrap FIFO would rename registers that the fault campaign and the fault cases force (``rd_ptr_reg``, ``flag_reg``, ``line_*_reg``, ``out_*_reg``, ``run_left_reg``, the RAM macros), and their builds would fail.
     - medium
     - The split takes the entry occupancy, chain gaps and row index into ``ozp_mont_wrap_entry``. Every forced register stays in ``u_wrap``.
     - top-level array fault cases, ``make test-faults``
   * - Row 1 of a chained squaring now reaches its element in the cycle in which its A word arrives from the result tap, with no cycle to spare. A missed tap would start the row without parameters.
     - medium
     - None needed. The tap path pushes the word in the cycle after word 1 reaches the tap, and the queue shows it valid in the next cycle, which is the row's first beat.
     - every squaring chain of ``make test-array`` (``lengths``, ``modexp``, ``both_slots``), where a row without parameters fails its product with LENGTH
   * - With the link hit one cycle earlier, a slot could arm its chained row in the cycle after the hit and before its tap sees result word 0. The row would then never start, and the chain would stop.
     - high
     - The arm window closes at the stage-5 first beat of the result and stays closed through the word-time beat, so it meets the tap's own condition.
     - ``make test-array`` (every chained product), ``crt_target_2048``
   * - A flush of one slot while its chained row is on the link, with the other slot's rows queued at the wrap.
     - none
     - None needed. The row is marked a result row at stage 0 and leaves at the next element. The other slot's rows keep their place.
     - array unit cases ``flush_mid_chain`` and ``flush_edges``
   * - The other slot's row right behind a result row at element e + 1, with the hold cut to one cycle.
     - none
     - None needed. The hold and the shifted row end in the same cycle. The ring checker asserts that a chained row replaces only result beats.
     - ``a_chain_no_clash`` in every array run, ``busy_interleaved_17`` and ``busy_interleaved_33``

Control-state flips
===================

A control-state fault campaign flips single bits of the sequencer, DMA, ring
manager and fault manager registers. The rows below are the fault manager's
escapes from it. Each case fails on the fault manager without the copies and
passes with them.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``abort_pending_reg`` of a context flips to 1 while its job runs. The job ends ABORTED with no CMD.ABORT, and a valid job is lost.
     - high
     - The held abort is kept twice and acts only when both copies are set. A disagreement of the copies while the context holds a job fails the attempt as a watchdog detection, so the job is retried.
     - ``fault_fm_abort_flip``, ``fault_fm_abort_idle``
   * - Bit 2 of ``job_reg`` flips while the job runs, which moves RUN to RETRY. The context waits for a ``wd_start`` that never comes, and the job never completes.
     - high
     - The job state is kept twice, with a parity bit on the first copy. The parity picks the intact copy, so the state keeps its step, and the disagreement fails the attempt as a watchdog detection. Values 6 and 7 stop the job.
     - ``fault_fm_job_flip``
   * - ``scrub_req_reg`` of a context flips to 1 during the job's loads. The store wipes the job's operands, and the retry reads the wiped store and completes BAD_SIZE with RETRIED, so a valid job fails with an argument status. The same flip later in the job can release a wrong result with OK.
     - high
     - The scrub request is kept twice and reaches the store only when both copies are set. A disagreement while the context holds a job fails the attempt, whose retry finds its operands intact. A request lost to a flip is raised again.
     - ``fault_fm_scrub_flip``, ``fault_fm_scrub_run``

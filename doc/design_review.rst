==============
Design review
==============

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added five more cases.
Each row gives the failing case, how bad it was, what changed, and the test or
run that covers it. "Not yet written" means the covering test belongs to work
that has not landed. The table "Found during the build" holds faults that were
found while the design was built, by unit tests, fault injection or reading,
rather than in a review of the plan. Later reviews of changed parts of the
architecture follow it.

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
     - The check sums the words the store port writes and compares them with the product's kept T residue before the chain is done. Each word of the two result copies that the next product reads keeps a parity bit in flops, compared at every read, so a copy upset is caught whatever the residue of the other operand.
     - array unit case ``readback_flip``; top-level fault cases ``fault_result_buffer`` and ``fault_result_copy`` (R² mod N chosen with residue 0)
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
     - A result deadline per slot and product: the last result word must arrive within (L + 16)(L + 74) cycles of row 0's entry, or LENGTH. The bound covers the worst sharing with at least 19 % to spare. A product stopped before row 0 enters is caught by an entry timer, which runs while the slot holds work and gives LENGTH after twice that budget without a take, row 0 entry, last result word or written product.
     - array unit case ``result_row_flip``, ``fault_last_row``, ``fault_entry_stall`` (loader state upset with work queued)
   * - A flush (abort, ring reset or detection) in the cycle that a chain's last product counts as written was followed by a ``chain_done`` pulse from the flushed slot. The sequencer had already released the slot, so no engine saw it, but the rule that a flushed chain gives no ``chain_done`` was broken.
     - low
     - The load of ``chain_done`` is gated with the flush.
     - array unit case ``flush_last_written``
   * - A one-word MODMUL whose operand reads answer 8,000 cycles after AR expires in its first attempt, because the bound loaded at ``wd_start`` dropped the allowance of the bursts issued before it. With a result write of another ring held as well, both attempts expire and the result is lost.
     - high
     - The allowance of every burst from the allocation, or from the stop before a retry, is added to the bound at ``wd_start``.
     - ``wdog_slow_load``, ``wdog_four_slow``, ``wdog_retry_slow_load``, ``wdog_held_write``, ``wdog_behind_completion``, ``fault_burst_at_start``; ``make formal`` proof ``fault_ctx_wdog`` (no expiry before the bound)
   * - A job whose every AR waits 20,000 cycles for ARREADY expires at WD_ALLOW 100,000, because a burst's allowance came only with its handshake.
     - high
     - A burst is credited in the cycle its AR or AW is loaded for the bus.
     - ``wdog_slow_arready``, ``wdog_slow_awready``
   * - A one-word job whose loads queue in the DMA behind 64-word jobs on a memory that serves one burst at a time counts the whole wait without any allowance, and completes FAULT_WATCHDOG after both attempts.
     - high
     - The count stops while a load or store of the context waits behind another context's load or store in the DMA, for at most 15 answers to other contexts between two steps of its own.
     - ``wdog_dma_queue``, ``wdog_held_write``
   * - A context aborted or reset while its store request waits behind another context's withheld write response drains only after that response, which breaks the drain bound that ``fault_ctx_live`` assumes and fires ``a_drain_bound``.
     - medium
     - The DMA takes a stopped context's request from its port at once and answers it without a burst.
     - ``drain_held_write_abort``, ``drain_held_write_reset``, and ``a_drain_bound`` in every top-level case
   * - A running context's load at the DMA port is taken as dropped after a one-cycle upset of ``ctx_drop[c]`` and answered as loaded with nothing written. A MODMUL then runs on a zero operand and releases a wrong result, or its first load's check ends a valid job with BAD_SIZE and no detection.
     - high
     - A dropped load is answered with ``ld_rsp_err`` and a dropped store with DROP, and both raise a residue detection of the context, which the fault manager ignores while it is stopped. The dropped context carries a parity bit, and a mismatch raises the detection on every context. ``a_no_drop_live`` requires ``ctx_drop[c]`` low from the allocation or retry to the next stop.
     - ``fault_port_drop_load``
   * - A load or store stuck in the DMA by an upset, with its owner stopped, pauses every context queued behind it for good, so no watchdog expires and FAULT stays clear.
     - high
     - The pause ends once the side of the bus waited on has held a transfer for WD_ALLOW cycles with no new AR or AW and no handshake. A legal burst ends within WD_ALLOW of its AR or AW, so no legal wait is cut short.
     - ``wdog_dma_queue``, ``wdog_slow_arready``, ``wdog_slow_awready`` (legal waits still paused); ``fault_dma_stuck_load``, ``fault_dma_stuck_store`` (a stuck unpacker or store engine)
   * - A store that waits in the DMA behind other rings' completion writes counts the wait without an allowance. With more held completion AWs ahead of it than its loads' allowance covers, both attempts expire on a memory that finishes every burst within WD_ALLOW.
     - high
     - A descriptor read or completion write in the DMA pauses the context's loads or stores like another context's transfer, under the same limit.
     - ``wdog_behind_completion`` (one held completion AW ahead, which the loads' allowance also covers, so the case passes without the fix as well)
   * - A load that fails its check (or is dropped by an upset) and answers before the watchdog starts ends the job with BUS_ERROR in the cycle the watchdog arms, while the fault manager acts on the detection held in the DMA and retries the context. The retry reaches a context that has not drained, and a completion is written for a job that is being retried.
     - high
     - The context waits in its load wait for the fault manager's stop while the DMA holds a residue detection for it, so the detection wins over the bus error as the interface states.
     - ``fault_port_drop_load_fast``
   * - Answers to dropped requests of aborted jobs count among the 15 answers a paused context may see, so an abort stream ends the pause of a legal wait early.
     - medium
     - Only answers from the unpacker and the store engine count.
     - ``wdog_dma_queue``, ``fault_port_drop_load``
   * - A dropped request waiting for its answer was outside ``ctx_busy``, so a drain could end before the answer came, and the architecture's "answers them in order" did not hold for it.
     - medium
     - ``ctx_busy[c]`` covers a dropped request until its answer, and the architecture names the exception to the order.
     - ``drain_held_write_abort``, ``drain_held_write_reset``
   * - A one-word MODMUL whose result store waits behind another ring's completion write, the first write after more than WD_ALLOW cycles without one and held 19,700 cycles at WD_ALLOW 20,000, counts the whole wait, because the quiet count had reached WD_ALLOW in the idle cycles. Both attempts expire and the result is lost. A retry's store behind such a write expires the same way.
     - high
     - The quiet count is zero while its side holds no transfer in the DMA, and it restarts at every new AR or AW as well as at every handshake.
     - ``wdog_idle_held_record`` (both array sizes), ``wdog_retry_idle_record``; ``a_pause_kept_ld`` and ``a_pause_kept_st`` in every top-level case; ``wdog_read_behind_fetch`` and ``wdog_read_retry_behind_fetch`` keep the read side's pause behind held descriptor reads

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
     - Staged words keep their SECDED code and are decoded one load ahead of the beat. A double error before the first AW ends the store with ECC, and one after it zeroes the remaining strobes and ends the job with FAULT_ECC. The group and carry registers after the decoders keep byte parity and are checked every cycle, the W beat keeps the parity it was formed with, and a mismatch is handled as a double error. Corrected staged words count in CNT_ECC_COR.
     - ``fault_staging_flip``, ``fault_staging_double``, ``fault_staging_late``, ``fault_store_group``, ``fault_store_carry_late``, ``fault_store_beat_late``
   * - A flip in a held window, in ``a_addr`` or in a slot's A-stage load address makes a MODEXP or MULTIEXP multiply by the wrong table entry. The A residue is summed from the store read, so every product checks and the wrong result is released with OK. A result word written to a wrong address passes the read-back the same way.
     - high
     - Each register on the way carries a code checked at use, instead of the proposed window residue fold. The window reader keeps a parity of its held words and request and counts the words returned, and its answer carries the parity of the window bits. Held table addresses have a copy compared at use. Product commands carry even parity in bit 51, which the chain program inverts when it knows of an error, and the slot checks it when it takes the command. The slot's load, port and store addresses keep a parity bit to the store port. A mismatch is a RESIDUE detection of the chain.
     - ``fault_table_queue``, ``fault_table_load_addr``, ``fault_table_store_addr``, ``fault_window_bits``
   * - A flip in the DMA's realignment registers during a load is stored with a fresh code. A flipped c passes the CRT verification, which reads the same c, and c'^d is released with OK. A flipped p or dp fails both attempts, because the retry reads the same words.
     - high
     - The unpacker sums the residue of the string bytes as each beat leaves the read queue, and the DMA sums the words and addresses that the store accepts. The residues, the address sums and the end of both address counters are compared before ``ld_rsp``, which waits three cycles for them. A mismatch sets ``ld_rsp_err`` and a residue detection held until the stop, so the retry reloads. The read split keeps its address plus beats left equal to a parity-protected end beat, and the AR register carries parity. A flip of the split address in the cycle its AR is loaded still sends that one burst to the wrong address, and its data is refused by the load check (``fault_load_split_addr`` is a listed known failure for that read).
     - ``fault_load_beat_crt``, ``fault_load_prev``, ``fault_load_shift``, ``fault_load_split_addr``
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
     - The held descriptor keeps a parity bit per pointer, one for the size fields and one for the decoded job parameters, checked every cycle. A mismatch while the job runs is a residue detection, and the retry fails the same way, so the job ends FAULT_RESIDUE with nothing written. Parity replaces the proposed SECDED, because a retry that fails again already ends the job safely and a parity bit needs no decoder at each use. PTR_RESULT goes to the DMA with its parity bit, which is checked as the store request is taken. The DMA's store commands carry parity and an address sum, checked before the first AW and at every beat after it. TAG and INDEX are held by the ring manager and are not covered here.
     - ``fault_held_ptr_result``, ``fault_store_req_haddr``, ``fault_store_offset``, ``fault_store_aw_addr``
   * - A flip of a MODEXP's program step to the release step is granted, because ``rel_grant`` needs only the context not stopped, and the scrubbed TMP2 is released as 0 with OK. A flip of the squaring counter gives one squaring too many with every check passing.
     - high
     - The jump to release is caught by the release residue check, whose valid bit only the attempt's final write sets. Each squaring counter (exponent and R²) is paired with an up-counter whose sum must stay at w or at the R² count, and the window count is checked at the conversion. A mismatch marks the next command.
     - ``fault_seq_pc``, ``fault_square_count``
   * - A watchdog expiry during the drain of a RESIDUE detection, a range failure and a double-bit error in one cycle, or an expiry in a load whose burst then returns SLVERR, have no stated count or status. The interface note, the test plan and the known issues give three different counter rules.
     - low
     - Each failed attempt counts once, in a fixed order of the sources that meet in one cycle, every counted detection sets FAULT, and detections while stopped or after release are not counted. The interface note states it once.
     - ``fault_drain_count``, ``fault_two_checks``, ``fault_wrap_pointer_slots``; no case puts two sources in one cycle
   * - One flip of a CHECK or CMP flag (LT of CMP A < N, for example) fails a valid job with BASE_RANGE, EVEN_MODULUS, ZERO_EXPONENT or BAD_SIZE. An argument status is not a detection, so there is no retry.
     - medium
     - A job whose checks find a failure runs every check once more, and a second run that does not fail the same checks is a verification detection (CNT_VERIFY, retried). Passing jobs run the checks once and keep their time. A flip toward a pass is not covered (see the CRT schedule review).
     - ``fault_check_flip_crt``, ``fault_check_flip_modexp``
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

Review of the table and address checks
=======================================

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The window reader's state flips from WAIT to an unused code, which took the pick branch with both held words zero, or ``got_low_reg`` flips before the low word returns, which takes the low word as the high one. Either gives a wrong window whose parity matches.
     - high
     - The reader counts the words returned since the take and a pick needs exactly two. A pick from any state but PICK, or a wait past seven cycles, is a reader fault, and the answer carries odd parity.
     - ``fault_window_state`` (WAIT to 7), ``fault_window_low``
   * - With w = 1 and L up to 4 the A-stage load (L grants, the 3-cycle latency, the drain and the take) does not fit in the one-product slack by the plan's bound, so a product can wait for its table entry.
     - low
     - None. A wait changes only the cycle count, and it depends on the job's own traffic on the table bank, not on the exponent. Listed in the README.
     - reasoning only, no test
   * - The sticky error flags had no clear, so a detected first attempt would mark the retry too and end FAULT_RESIDUE. The squaring up-counter started at 0, so every healthy job broke the invariant at its first CP_EXP command.
     - medium
     - Both flags clear at chain start. The up-counter is loaded with 1 by CP_FIRST, which is itself a squaring.
     - ``fault_square_count`` (OK with RETRIED), ``modexp_*`` and ``timing_*``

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

Review of the CRT schedule
==========================

The argument checks were moved beside the loads, the verification's T0 and
c·R mod N beside Garner, and a failing check now runs again. The review of
that plan found the cases below. A later change, which moved NPRIME of p and q
from the CRT program into the check list, was reviewed the same way and no
fault was found.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A valid MODEXP passes CMP A < N, and ``base_bad_reg`` flips while the context waits for its last check. The status is BASE_RANGE with no detection, because only failing ALU answers were to be rerun.
     - medium
     - The rerun is decided at the status step, from the held failure bits. A job with any failure runs the whole check list again and compares the two sets of failures, so an upset answer and an upset held bit are both caught.
     - ``fault_check_flip_crt``, ``fault_check_flip_modexp`` (answer flags). No case flips a held bit.
   * - MODEXP with A = N + 5, and the LT flag of CMP A < N flips to 1. Only failing checks are rerun, so the job passes, computes A^X mod N with every product check passing, and completes OK where BASE_RANGE is due.
     - medium
     - None in the sequencer. The fix is a duplicated flag computation in the ALU compared at its answer, which is outside this change. Listed in the README.
     - none yet
   * - Four rings of RSA-2048 CRT jobs. A job reaches Garner while the other slot runs another context's chain, so the verification set-up gets a slot only when Garner frees its own and adds a chain start before the verification.
     - low
     - None needed for correctness. The saving holds only with a free slot, which the architecture note states. The busy-share figure is measured again.
     - ``crt_rings_2048_same``

Control-state flips
===================

A single-bit flip of a ring manager register could write a completion record
outside the completion ring, lose it, or stop the completion engine, and a flip
of a fault manager register could abort, fail or hang a valid job. We now
check the engine state, the completion tail and the pending reset, which decide
where the record goes and whether it is written, before its AW is issued. The
cases flip one register once, on a MODEXP of two words on ring 0.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``cpl_state_reg`` moved from LOAD to REQ issues a completion AW with the address of an earlier record, or an unset one, outside the completion slot.
     - high
     - An inverted copy of the state is compared every cycle. A mismatch gates the AW request and ends the waiting ring's record as a completion write error, so the ring halts with ERR and nothing is written.
     - ``fault_ring_cpl_load``
   * - ``cpl_state_reg`` moved from IDLE to WAIT while a job runs leaves the engine waiting for a response that never comes. The job's result is written and its completion never is.
     - high
     - The same copy. With no ring waiting for a record, the engine returns to idle and the job completes normally.
     - ``fault_ring_cpl_idle``
   * - A flipped bit of ``cq_tail_reg`` places the record outside the completion ring.
     - high
     - A parity bit per ring over CQ_TAIL is checked when the record is loaded. A mismatch halts the ring with ERR and writes nothing.
     - ``fault_ring_cq_tail``
   * - A set ``drop_reg`` while a job runs drops its record and clears the ring as for CMD.RESET, so the completion is lost without an error and the ring's pointers return to 0.
     - high
     - A ring reset always sets ``stop_reg`` with ``drop_reg``. A drop without a stop is checked when the record is loaded and halts the ring with ERR instead of clearing it.
     - ``fault_ring_drop``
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

Review of the watchdog pause
============================

The quiet limit of the DMA's watchdog pause was changed, and the change was
reviewed from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - WD_ALLOW 48 and a memory that answers every beat and B two cycles after the handshake, so every burst ends within 40 cycles. A store that waits behind another context's staging of a 64-word result counts the staging cycles past WD_ALLOW, about 21 for each store ahead, which no term of its bound covers.
     - low
     - The quiet limit is WD_ALLOW or 1,024 cycles, whichever is more. Staging a 64-word result takes about 770 cycles at most.
     - ``a_pause_limit_*`` and ``a_pause_kept_*`` check the limit in every top-level case; the staging figure is reasoned, not measured
   * - One upset loses a context's store request before the DMA takes it, while completion records of other rings follow each other, each held by a legal memory for 19,700 cycles at WD_ALLOW 20,000. Records are not answers to other contexts, and each restarts the quiet count, so the context counts only in the few cycles between records and its detection comes about 17,000 records late.
     - medium
     - None in this release. The architecture states the limit, and the README lists it as a known issue.
     - reasoning only, no test
   * - A store stuck in the DMA by an upset before its first AW keeps its owner in its drain, so the context is never freed. Every later job whose store queues behind it expires twice and ends FAULT_WATCHDOG without its result.
     - high
     - None in this release. The detection is made (CNT_WDOG, INT_STATUS.FAULT) and a block reset recovers, which the README lists as a known issue.
     - ``fault_dma_stuck_load``, ``fault_dma_stuck_store`` (the detection only)
   * - WD_ALLOW written from 20,000 to 256 while a record is held 19,700 cycles. A job behind the record had its pause ended at the new value, and the interface did not say which value applies.
     - low
     - The interface states that a write applies from the next cycle to the bursts offered after it and to the pause, so the memory must meet the smallest value in force.
     - documentation
   * - The plan said a stopped context's drain never waits behind another context's transfer, but a load the DMA has already taken waits for the loads taken ahead of it.
     - low
     - The architecture says the drain waits for the transfers of its own that the DMA has taken and for the loads ahead of them.
     - documentation
   * - The interface said a load pauses only "behind" another transfer, while the DMA also pauses a context whose own load is the oldest when a descriptor read is in the DMA beside it.
     - low
     - The interface states both conditions of the pause for loads and for stores.
     - documentation

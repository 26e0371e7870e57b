=========================
Ouzel-PKA architecture
=========================

Ouzel-PKA takes jobs from eight submission rings, loads their operands into one
of four on-chip contexts, computes on a shared Montgomery array and an auxiliary
ALU, and writes the result and a completion record back to memory. Everything
runs on ``clk`` at 575 MHz on ASAP7 with one synchronous reset. What software
and memory see is in the interface note. This note covers the units, the buses
between them, the store map, the schedules and the budgets.

The arithmetic follows two references. Word-level Montgomery multiplication,
the domain conversions and folding reduction for moduli 2^k − c come from
*Fast Modular Reduction for Large-Integer Multiplication* (section 3.2.1 for
Montgomery, chapter IV for the quasi-Mersenne folding). The fixed-window
exponentiation and the simultaneous two-base method come from *Computational
Complexity Analyses of Modular Arithmetic for RSA Cryptosystem* (sections 2.4
and 3.5).

Units
=====

.. code-block:: text

               s_axil                                   m_axi
                 |                                        |
            +----------+   job/done   +-----------+   +--------+
            | ozp_regs |--------------| ring_mgr  |---|  dma   |
            +----------+              +-----------+   +--------+
                                        |   |  ld/st     |   |
                               ctx pool |   +------+     |   | store port
                            +-----------+-+   +----------+-+ |
                            | fault_mgr   |---|  exp_seq   | |
                            +-------------+   +------------+ |
                              | scrub        |cmd     |op    |
                       +-----------+  +-------------+ +---------+
                       | opstore   |--| mont_array  | | aux_alu |
                       +-----------+  +-------------+ +---------+
                             ^  store ports (5)  |           |
                             +-------------------+-----------+

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Registers
     - ``ozp_regs``
     - AXI4-Lite slave, register file, counters, interrupt
   * - Rings
     - ``ozp_ring_mgr``
     - Ring selection, context allocation, descriptor fetch, completion write, abort and reset
   * - DMA
     - ``ozp_dma``
     - AXI4 master, operand loads with byte reversal and realignment, result stores through a staging buffer, descriptor and completion transfers
   * - Operand store
     - ``ozp_opstore``
     - Four contexts of two SECDED banks, five requester ports, per-bank arbitration, scrub
   * - Montgomery array
     - ``ozp_mont_array``
     - Ring of ``NUM_PE`` processing elements, two chain slots, residue and range checks
   * - Auxiliary ALU
     - ``ozp_aux_alu``
     - Checks, n', R mod N doublings, modular add and subtract, final subtraction, folding
   * - Exponent sequencer
     - ``ozp_exp_seq``
     - Per-context job programs, chain issue, slot and ALU arbitration, argument checks
   * - Fault manager
     - ``ozp_fault_mgr``
     - Context pool and scrub, watchdogs, detection collection, result release, retry

The exponent sequencer runs one ``ozp_exp_ctx`` per context, which holds the job
state, the loads, the argument checks, the result store and the drain. It
contains ``ozp_exp_job`` (descriptor fields, job parameters and request lists)
and ``ozp_exp_chains`` (watchdog bound, CRT and FOLD programs, ALU request
select and the two chain engines). The four contexts are copies of one module.
Each takes its context number, which places its operand-store region and tags
its array commands, on the ``ctx`` port, tied to a constant in
``ozp_exp_seq``. The layout therefore hardens ``ozp_exp_ctx`` once and places
it four times.

The auxiliary ALU keeps its request, control states and stuck rules in
``ozp_aux_alu``. It contains ``ozp_alu_port`` (read issue, write pass and the
store port register), ``ozp_alu_datapath`` (operand tuples, check flags, the
two adders and the FOLD arguments), ``ozp_alu_buffer`` (working buffer with its
write register, written range and wipe) and ``ozp_alu_residue`` (result and
RDBL residue checks), beside ``ozp_alu_fold``, ``ozp_alu_nprime``,
``ozp_alu_fprep`` and the shared multiplier ``ozp_alu_mul``.

All shared constants are in ``rtl/ozp_defs.vh``. The top level ``ozp_pka`` only
instantiates and connects the units. RAMs sit behind ``ozp_ram_sp`` and
``ozp_ram_2p`` (see Memories).

Numbers
=======

A word is 64 bits. Inside the block a number is a little-endian array of words
held at consecutive store addresses, word 0 first. The modulus length is s words
(1 to 64) and the Montgomery length is L = s + 1 words with R = 2^(64 L), so
R ≥ 4N. Every Montgomery product takes inputs below 2N and returns a value below
2N. Values in the store are kept at L words, the top word zero unless the value
is 2^(64 s) or more.

Buses between units
===================

Every request channel is valid/ready. A requester holds its payload stable from
the cycle it raises valid until the handshake. The one exception is a slot's
command channel, whose valid may drop without a handshake in the cycle the
sequencer pulses that slot's ``flush``, because the flush discards the command.
Pulses last one cycle.

Store port
----------

The operand store has five requester ports, indexed as in ``ozp_defs.vh``: DMA
(0), sequencer (1), ALU (2), array slot 0 (3) and array slot 1 (4).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (from requester)
     - Width
     - Meaning
   * - ``sreq_valid`` / ``sreq_ready``
     - out / in
     - 1
     - Request handshake
   * - ``sreq_write``
     - out
     - 1
     - 1 write, 0 read
   * - ``sreq_addr``
     - out
     - 14
     - {context[1:0], bank, word[10:0]}
   * - ``sreq_wdata``
     - out
     - 64
     - Write data
   * - ``srsp_valid``
     - in
     - 1
     - Read data valid, exactly ``OZP_STORE_LAT`` (3) cycles after the read's handshake
   * - ``srsp_data``
     - in
     - 64
     - Corrected read data
   * - ``srsp_ded``
     - in
     - 1
     - Double-bit error on this read (data not usable)

A requester can issue one request per cycle. ``sreq_ready`` may depend on
``sreq_valid`` of every port in the same cycle. Writes have no response and are
complete at their handshake, so a read accepted in a later cycle returns the new
data. Each bank grants one access per cycle, round robin over the five ports and
the scrubber, so an access waits at most five cycles.

Scrub of context *c* is started by a ``scrub_req[c]`` pulse and ends with a
``scrub_done[c]`` pulse once every word of both banks holds zero with a valid
code. Both banks are scrubbed in parallel (2,048 cycles at the least).
``ded_ctx[c]`` pulses in the cycle a double-bit error is returned for a read of
context *c* and ``ev_sec_cnt`` gives the number of corrected reads in the cycle.
``scrub_done[c]`` follows ``scrub_req[c]`` by at least 2,049 and at most 12,289
cycles. No port is granted while ``rst_n`` is low. A syndrome that matches no
column is reported as a double-bit error. No port should access a context while
it is scrubbed. An access granted during the scrub is reported through
``ded_ctx[c]`` like a double-bit error, so the job that made it fails its
attempt, and the order between the access and the scrub stays free (a read
returns the old word or zero). ``scrub_busy[c]`` is high from the cycle after
``scrub_req[c]`` to the cycle of ``scrub_done[c]`` and while either bank of
context *c* scrubs, and the fault manager offers a context for allocation only
while it is low.

Each bank keeps its scrub state (the busy flag and the word address) twice. If
the copies disagree, the pass restarts from word 0 and the disagreement is
reported through ``ded_ctx[c]`` once, because a restarted pass can zero words
of a running job between its accesses. A single flip therefore neither skips
a word nor ends a scrub early.

Descriptor and completion (rings to DMA)
----------------------------------------

* ``desc_req`` carries a 128-byte aligned address. ``desc_rsp_valid`` pulses
  once the 8-beat burst has ended, with ``desc_rsp_data`` (descriptor byte *k* at
  bits 8k+7:8k) and ``desc_rsp_err`` for an error response on any beat.
* ``cpl_req`` carries a 16-byte aligned address and the 128-bit record (byte *k*
  at bits 8k+7:8k). ``cpl_rsp_valid`` pulses with the write response,
  ``cpl_rsp_err`` for an error.
* One descriptor and one completion can be outstanding at a time.
* ``desc_issued`` pulses in the cycle of the descriptor read's AR handshake. The
  job's cycle count starts there.

Operand load and result store (sequencer to DMA)
------------------------------------------------

* ``ld_req`` {ctx, haddr, bytes, dst, words}: read the big-endian string of
  ``bytes`` bytes at ``haddr`` and write it as ``words`` store words from ``dst``
  upward, the words above the string zero. ``bytes`` ≤ 8 ``words``.
  ``ld_rsp_valid`` pulses once every AXI response of the load has arrived, every
  store write has been accepted and the load check below has passed, with
  ``ld_rsp_err`` for any SLVERR or DECERR or a failed check. The DMA accepts
  further loads while earlier ones are in flight and answers them in order.
  The one exception is a request dropped at the port (below), which may be
  answered ahead of its context's loads in flight.
* ``st_req`` {ctx, src, words, haddr, bytes, res}: read ``words`` store words
  from ``src`` into the staging buffer. ``res`` is a valid bit and the residue
  mod 2^16 − 1 of the value as its producer checked it. A request without the
  valid bit fails the residue check. If any read has ``srsp_ded`` the store
  ends with status ECC and nothing is written. If the residue of the words read
  differs from ``res``, the store ends with DROP, nothing is written and
  ``st_res_err[c]`` pulses. If a staged word cannot be corrected before the
  first AW, the store ends with ECC, nothing is written and
  ``st_stage_ded[c]`` pulses. Otherwise the low ``bytes`` bytes of the value
  are written big-endian at ``haddr``. ``st_rsp_valid`` pulses after the last
  write response with ``st_rsp_status`` (OK, BUS, ECC, DROP).
* A staged word that cannot be corrected after the first AW pulses
  ``st_stage_ded[c]`` once. That beat and every later beat of the store go out
  with WSTRB zero, and the store ends with ECC after its last write response.
* ``st_released[c]`` pulses when the first AW of a store of context *c* is
  issued. If ``ctx_drop[c]`` is high at the moment the first AW would be issued,
  nothing is written and the status is DROP. Once the first AW is out, every beat
  of the store is written.
* ``ctx_drop[c]`` also discards the store writes of any load of context *c*
  still in flight, from the cycle after it rises, so one more word can reach
  the store before the scrub. Its responses are still consumed and ``ld_rsp``
  still given.
* A request of context *c* that is still at the port while ``ctx_drop[c]`` is
  high is taken at once and answered without a burst, as a failure. A load is
  answered with ``ld_rsp_err`` and a store with DROP, and both raise
  ``st_res_err[c]`` as a failed load check does. The fault manager ignores the
  detection while *c* is stopped, so only a drop that an upset raised for a
  running context leads to a retry. The dropped context is held with a parity
  bit, and a mismatch raises ``st_res_err`` on every context.
* ``ctx_busy[c]`` is high while the DMA holds any load or store of context *c*
  that has not been answered, a dropped one included. ``ctx_burst[c]`` pulses
  for every AR or AW of context *c* as it is loaded for the bus, before its
  handshake.
* ``ld_other[c]`` is high while the DMA's oldest load belongs to another
  context or a descriptor read is in the DMA, and ``st_other[c]`` while its
  store in progress belongs to another context or a completion write is in the
  DMA. Each falls once its side of the bus (AR and R, or AW, W and B) has held
  a transfer for the quiet limit with no new AR (or AW) and no handshake, and
  rises again with the next one. Cycles in which the DMA holds no transfer on
  that side are not counted. The quiet limit is WD_ALLOW or 1,024 cycles,
  whichever is more.
* ``dma_idle`` is high when no command is held and no AXI transaction is
  outstanding.
* The staging buffer and its check bits are zeroed after every store.
* ``st_released[c]`` rises in the cycle the DMA samples ``ctx_drop[c]`` low and
  commits the first AW, so ``ctx_drop`` must come straight from a register.
* ``st_req_bytes`` is at most 512 and at most 8 ``st_req_words``, and
  ``ld_req_bytes`` is at most 8 ``ld_req_words``.
* A failed load check, or a failed parity or address check of a load's read
  commands, raises ``st_res_err[c]`` and holds it until ``ctx_drop[c]`` rises.
  The hold covers a load that ends before the context's watchdog has started.
* A failed parity or address check of a store's commands, of its group or
  carry register or of its W beat raises ``st_stage_ded[c]`` once and is then
  handled as an uncorrectable staged word.
* ``st_stage_sec`` (0 to 2) counts the staged words corrected in the cycle.
  It is added to the store's count for CNT_ECC_COR.

ALU operations (sequencer to ALU)
---------------------------------

``alu_req`` {op, ctx, len, arg, x, y, m, dst} is accepted when the ALU is idle.
The context bits of x, y, m and dst are replaced by ``ctx``.
``alu_rsp_valid`` pulses when the operation has ended and its store writes have
been accepted, with ``alu_rsp_flags`` and ``alu_rsp_det``. The detection bit is
set when the residue check of a written result fails, when a FOLD result is out
of range, and for an undefined ``op`` or a ``len`` outside the operation's range
in the cycle table below. The last two are answered two cycles after the
handshake without any store access. ``alu_rsp_det_range`` is set with it when
the detection is the FOLD range check and the residue check passed, so the fault
manager reports FAULT_RANGE for it and FAULT_RESIDUE for every other ALU
detection. A result with ``alu_rsp_det`` set must not be used. Every operation takes a time that depends only on ``op``, ``len`` and
``arg``, apart from store arbitration, never on the operand values. The ALU
also sees ``fm_stop`` of every context, and an operation whose context is
stopped is answered with ``alu_rsp_det`` within a few cycles (see Stuck state
below).

After every operation the operand registers are cleared and the working
buffer is wiped from word 0 up to the highest word the operation wrote, with
``alu_req_ready`` low. The wipe takes that word's index plus two cycles:

.. list-table::
   :header-rows: 1

   * - Op
     - Wipe cycles
   * - CHECK, CMP, and a refused request
     - 1
   * - NPRIME
     - 2
   * - FPREP
     - 3
   * - RDBL, COPY
     - len + 1
   * - FOLD
     - 2 len + 1
   * - FINSUB, MODADD, MODSUB, RADD
     - len + 66

After reset and after a stuck operation the whole buffer is wiped (131 cycles).
The working buffer is all zero whenever a request is accepted.

.. list-table::
   :header-rows: 1

   * - Op
     - Result
     - Flags
   * - CHECK
     - none. X is ``len`` words. Bits of word len−1 at and above ``arg`` are ignored (``arg`` = 0 ignores none).
     - ZERO (X = 0), ODD (bit 0), TOPNZ (word len−1 nonzero), SMALL (X < 3)
   * - CMP
     - none. X and M are ``len`` words.
     - LT (X < M), EQ (X = M)
   * - NPRIME
     - dst[0] = −M[0]^−1 mod 2^64 (M odd)
     - 
   * - RDBL
     - dst[0..len−1] = 2^(64(len−2) + arg) mod M. M has ``len`` words with word len−1 zero and word len−2 nonzero.
     - 
   * - FINSUB
     - dst = X − M if X ≥ M, else X. X < 2M. ``len`` words.
     - 
   * - MODADD, MODSUB
     - dst = X ± Y mod M, X and Y below M
     - 
   * - COPY
     - dst = X
     - 
   * - RADD
     - dst = X + Y − 2M if X + Y ≥ 2M, else X + Y. X and Y below 2M. ``len`` words.
     - 
   * - FPREP
     - dst[0] = c = 2^k − M mod 2^64 and dst[1] = k, where k is the bit length of M (``len`` words, M nonzero)
     - FOLDOK (c < 2^32 and k ≥ 2 m + 2, m the bit length of c)
   * - FOLD
     - dst (``len`` words) = X (2 ``len`` words) after exactly three folds V ← (V mod 2^k) + c·⌊V / 2^k⌋, with c = Y[0] and k = Y[1] as FPREP wrote them. X < 4M² gives dst < 2M.
     - 

Operands and results are little-endian runs of ``len`` words unless the table
says otherwise. FINSUB, MODADD, MODSUB, COPY, RADD, FOLD and RDBL results are
checked with residues mod 2^16 − 1 taken from the words as they are read from
and written to the store. RDBL also checks the value it carries from pass to
pass in the working buffer. A RADD result that does not fit in ``len`` words
(possible only when 2M does not) fails that check, and so does an RDBL whose M
breaks the rule on words len−1 and len−2 in a way that makes a doubling overflow.

FOLD takes M = 2^k − c, and k must be below 64 ``len`` for 2M to fit the
result. The range check of FOLD fails when the three-fold value is not below 2M
or has a bit at or above 64 ``len``, when the first fold leaves a bit at or above
64(``len`` + 1), and when Y[0] ≥ 2^32 or Y[1] ≥ 2^14. A range failure is reported
on ``alu_rsp_det`` with ``alu_rsp_det_range``, and the result must not be used.

Lengths and cycle counts
~~~~~~~~~~~~~~~~~~~~~~~~

The counts run from the cycle of the request handshake to the cycle of
``alu_rsp_valid`` when every store access is granted in the cycle it is
requested. Each read and write can wait up to five cycles for its grant, so the
worst case adds five cycles per access.

.. list-table::
   :header-rows: 1

   * - Op
     - ``len``
     - Store reads
     - Store writes
     - Cycles
   * - CHECK
     - 1 to 127
     - len
     - 0
     - len + 9
   * - CMP
     - 1 to 127
     - 2 len
     - 0
     - 2 len + 9
   * - NPRIME
     - any
     - 1
     - 1
     - 87
   * - RDBL
     - 2 to 65
     - (arg + 1) len
     - len
     - (arg + 1)(len + 8) + len + 10
   * - FINSUB
     - 1 to 65
     - 2 len
     - len
     - 3 len + 18
   * - MODADD, MODSUB, RADD
     - 1 to 65
     - 3 len
     - len
     - 4 len + 18
   * - COPY
     - 1 to 65
     - len
     - len
     - 2 len + 18
   * - FPREP
     - 1 to 127
     - len
     - 2
     - len + 20
   * - FOLD
     - 1 to 65
     - 2 len + 2
     - len
     - 11 len + 67

Array chain slots (sequencer to array)
--------------------------------------

The array has two slots. A slot runs one chain, a sequence of products of one
context on one modulus. Each slot has a command channel (``cmd_valid``,
``cmd_ready``, ``cmd_data``, ``OZP_ACMD_W`` bits per slot) with a queue of at
least two commands, so the next product's stage loads overlap the current
product.

* START {ctx, mod_addr, np_addr, len} is accepted only while ``slot_free`` is
  high. The slot loads the modulus (``len`` words) and n' and drops
  ``slot_free``.
* PRODUCT {a_src, a_addr, b_src, b_addr, dst_en, dst_addr, plain, last, fence, check}
  computes T = A·B·R^−1 (Montgomery, R = 2^(64 len)) or T = A·B (plain, 2 ``len``
  words, quotients forced to zero).

.. list-table::
   :header-rows: 1

   * - Source
     - A operand
     - B operand
   * - STORE / STAGE
     - ``len`` words loaded from ``a_addr`` into the A stage
     - ``len`` words loaded from ``b_addr`` into the B stage
   * - KEEP
     - the A operand of the previous product
     - 
   * - RESULT / PREV
     - the previous product's result
     - the previous product's result, streamed without a drain
   * - ONE
     - the value 1
     - the value 1

* With ``dst_en`` the result is also written to the store from ``dst_addr``.
* With ``fence`` the product's stage loads wait until every earlier product of
  the chain has written its result. The sequencer sets it wherever a stage reads
  what the chain wrote, at a point fixed by the schedule.
* A slot loads its stages in command order, so the loads of products after a
  fenced one see every result that it waited for.
* The sequencer raises ``flush`` only while it offers no command on that slot.
* ``chain_done`` pulses when the product marked ``last`` has written its
  result. The slot then zeroes its buffers and raises ``slot_free``.
* ``flush`` ends the slot's chain at once. Queued commands are dropped, the
  slot's rows are cleared from the processing elements and the wrap FIFO by slot
  tag within 4 L + 2 ``NUM_PE`` + 16 cycles, the buffers are zeroed, and
  ``slot_free`` rises within 4 L + 2 ``NUM_PE`` + 300 cycles of the flush. A
  flushed chain gives no ``chain_done``. From the flush cycle on the slot issues
  no new store request.
* ``det_valid`` and ``det_code`` report a detection of the slot's chain.
  ``slot_ctx`` names the owning context. The sources are listed below.
* ``busy_count`` counts column beats entering an element (L per row),
  including rows of a slot being flushed. It lags the elements by two cycles,
  because the flags and their sum are registered before the 64-bit add.
* ``cmd_ready`` depends on the command type. START is taken only while
  ``slot_free`` is high, PRODUCT only while a chain runs and the queue has room.
* ``check`` (bit 51) makes the parity of a PRODUCT command even. The sequencer
  inverts it when it knows that the chain has gone wrong (see Chain program
  checks), and the slot checks the parity when its loader takes the command.
  An odd command is a RESIDUE detection.
* KEEP repeats the previous product's A operand, also when that was RESULT or
  ONE. RESULT and PREV after a plain product take its high L words.
* A product written to the store counts as written, for ``chain_done``, fences
  and buffer reuse, only 3 cycles after its last store write was accepted,
  when its read-back compare has ended.

Detections of a slot:

.. list-table::
   :header-rows: 1

   * - Source
     - Code
     - Pulses
   * - Residue, range and length checks of a product
     - RESIDUE, RANGE, LENGTH
     - at most one per product, before its ``chain_done``
   * - Read-back of a written result
     - RESIDUE
     - at most one per written product, before its ``chain_done``
   * - Beat count of a row at the wrap entry or at element 0, wrap FIFO consistency, result deadline, entry timer
     - LENGTH
     - at most one per chain
   * - Command parity, parity of a load, port or store address, parity of a result copy word
     - RESIDUE
     - at most one per chain, shared with the row above

When two sources meet in one cycle the slot gives one pulse, with the code of
the first row of the table. Every detection of a running chain comes before
the ``chain_done`` of the product it concerns.

We check the rows themselves at two points, where the last element hands a row
to the wrap and where element 0 takes a row. Every row of a slot that is not
being flushed must carry exactly L beats, the first flagged first and the last
flagged last. A beat outside a row, a first beat inside one, or a last flag on
any beat but the L-th is a LENGTH detection of that slot. The counts of a slot
are held cleared while it is flushed, because its rows may then be cut short.
The row counter of the product check cannot see these faults, since a row with
a spurious or missing beat still counts as one row.

The wrap FIFO is shared by both slots, so a flush of one slot must never leave
it in a state that stops the other. The rule is:

* A flush of a slot needs nothing from the FIFO. That slot's queued rows keep
  their per-entry slot tag and last flag, are issued to element 0 as usual and
  leave the ring there as result rows, so its per-slot count returns to zero.
* The wrap checks its FIFO every cycle. The two per-slot counts must add up to
  the entries between the write and read pointers, a queued row being issued
  must not find the FIFO empty for 4 cycles, and held entries must not wait 4
  cycles without a row descriptor or a row in progress.
* Each entry carries an even parity bit over its slot tag and its first and
  last flags. The bit is formed from the values pushed, and when a cut-short
  row is closed later its new last flag is written with the inverse of the
  pushed parity. The parity is checked when the entry is read. When a queued
  row is picked, the head entry must be a first beat and carry the slot of the
  row descriptor.
* When any of these fails, the wrap empties the FIFO (pointers, counts, row
  descriptors and the row in progress) and raises a LENGTH detection on both
  slots. This takes one cycle after a count or stall failure and two after a
  parity or descriptor mismatch. The fault manager stops both contexts, the
  sequencer flushes both slots, and both jobs are retried. A slot without a
  chain reports nothing.
* The slot zeroes its buffers in 256 cycles after ``chain_done``, after a flush
  and after reset, before ``slot_free`` rises.

Jobs (rings to sequencer)
-------------------------

* ``job`` {ctx, desc} hands a fetched descriptor and its allocated context to
  the sequencer.
* ``done`` {ctx, status, retried} returns the job's end. The ring manager then
  writes the completion record and releases the context.

Fault manager
-------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``ctx_clean[c]``
     - fault manager
     - Context free and scrubbed
   * - ``ctx_alloc``, ``ctx_alloc_id``
     - rings
     - Take a clean context
   * - ``ctx_release``, ``ctx_release_id``
     - rings
     - Job over and completion handled, scrub the context
   * - ``ctx_abort[c]``
     - rings
     - End the context's job with ABORTED (abort and ring reset)
   * - ``wd_start``, ``wd_start_ctx``, ``wd_bound``
     - sequencer
     - Job start with its watchdog bound
   * - ``wd_count_en[c]``
     - sequencer
     - Context has work outstanding and is not waiting for a slot, an ALU grant or another context's DMA transfer
   * - ``fm_stop[c]``
     - fault manager
     - Stop issuing work and drain
   * - ``seq_drained[c]``
     - sequencer
     - Nothing of the context outstanding in the DMA, ALU or array
   * - ``fm_retry[c]``
     - fault manager
     - Restart the job after a first failed attempt (instead of ``fm_end``)
   * - ``fm_end[c]``, ``fm_end_status``
     - fault manager
     - End the job with this status (8 bits per context)
   * - ``rel_req[c]`` / ``rel_grant[c]``
     - sequencer / fault manager
     - Ask to release the result, granted when the context is not stopped
   * - ``ctx_drop[c]``
     - fault manager
     - Stopped before release, DMA drops the context's data
   * - ``det_verify[c]``
     - sequencer
     - CRT verification mismatch
   * - ``st_res_err[c]``
     - DMA
     - Staged result residue differs from the checked one, or a load or read command check failed (residue detection)
   * - ``det_desc[c]``
     - sequencer
     - Held descriptor fails its parity while the job runs (residue detection, held until the stop)
   * - ``st_stage_ded[c]``
     - DMA
     - Staged result word not correctable (double-bit detection, also after release)

On a detection, abort or ring reset the fault manager raises ``fm_stop``. The
sequencer issues nothing more for that context, flushes its slot, and raises
``seq_drained`` once its ALU operation has answered, its slot is free and
``ctx_busy`` is low. Its requests still waiting at the DMA's ports are answered
at once, so the drain waits only for the transfers of its own that the DMA has
taken, and for the loads taken ahead of them. After a
fault detection in the job's first attempt the fault manager then pulses
``fm_retry``. The sequencer restarts the job with a
new ``wd_start``, from the operands already in the store if the load had
finished and with a new load otherwise, and marks its ``done`` as retried. In
every other case (a detection in the second attempt, an abort or a ring reset)
the fault manager pulses ``fm_end`` with the status, and the sequencer returns
``done``. No program writes over a region that it loaded, so a restart finds
its operands intact.
Detections after ``st_released`` are not acted on, with one exception. An
``st_stage_ded`` after release stops the context with FAULT_ECC and no retry,
and the sequencer ends the job once the DMA has finished the store.
``ded_ctx`` counts as a detection only for a context in a job.

The per-context state holds the status of the attempt's first detection. If
the context is found stopped with no status recorded (an upset of the state
itself), the attempt is taken as a watchdog expiry, so ``fm_end`` never gives OK
and OK comes only from the release path. Counter events are taken at the first
detection of an attempt only, in the same order as the status (ECC, range,
residue, verification, watchdog), so one attempt moves one counter.

After a reset every context is dirty. The fault manager scrubs all four and
raises ``init_done`` when they are clean. The ring manager allocates only clean
contexts.

Arbitration
===========

The priority class of a ring applies only when a ring is picked for a free
context. Every shared resource after that is granted round robin over the
contexts in flight, whatever their class: the ALU request channel, the DMA load
and store channel, and the done channel. Each context has two chain engines,
and the two array slots and the window reader are granted round robin over the
eight engines. An engine holds one slot for its whole chain and never waits for
the ALU or the other slot while it holds one. Only the two halves of a CRT job
use the second engine. An engine therefore waits for a slot at most for the
chains of the other engines, which bounds its grant wait.

Within a context only one ALU operation is outstanding at a time.

Each bank of the operand store grants round robin over its five ports and the
scrubber. The DMA serves descriptor reads, loads, stores and completion writes
in an order of its own choosing, so the order between two contexts' transfers
is free.

Operand store
=============

Each context owns two banks of 2,048 words. A word is 72 bits (64 data and an
8-bit Hsiao SECDED code). A bank is two 2,048 × 39 single-port macros side by side
through ``ozp_ram_sp``. Reads are registered at the macro output and again after
decode, hence the three-cycle latency.

Grant timing
------------

A port's ``sreq_ready`` is formed in the cycle of the request from the requests
of every port, so it lies on paths that start in one requester and end in
another. We keep the store's share of those paths short and end them early in
the DMA:

* Each port's bank select is a compare of three address bits, gated with its
  valid. A requester should drive both from registers, because the select of
  one port feeds the ready of every other port on that bank.
* Each bank's round-robin arbiter keeps its priority in a register. The set of
  requesters that win over each one is formed from that register alone, so a
  request passes one AND-OR level to its grant. ``sreq_ready`` is the OR of the
  eight banks' grants for the port.
* The DMA drives its port from a request register backed by a skid register.
  The unpacker and the staging reads are offered the port while the skid is
  empty, so ``sreq_ready`` reaches only the enables of the two registers and
  the unpacker's end-of-load check. It does not reach the beat queue counts.
* A FIFO count selects between its incremented and decremented values, so the
  handshakes that arrive late only pick one.

No cycle was added. A read returns exactly ``OZP_STORE_LAT`` cycles after its
handshake, and the DMA's skid register changes neither its request rate nor the
order of its requests. A load's response still waits until its last store write
has been accepted, including one held in the skid register, and then three
cycles for the load check.

Region map
----------

Word offsets are the same in both banks. A region is 128 words, so every value
of up to 65 words fits in one, and the words above a value that a program
reads past its end are zero, because the context is scrubbed before the job and
every region below is written by one step only.

.. list-table::
   :header-rows: 1

   * - Offset
     - Region
     - MODEXP and MODMUL, bank 0
     - Bank 1
   * - 0x000
     - TABLE
     - 
     - MODEXP table, entry *i* at *i* L
   * - 0x420
     - NPRIME
     - n' of N
     - 
   * - 0x480
     - MOD
     - N
     - 
   * - 0x500
     - EXP
     - X
     - Y
   * - 0x580
     - RSQ
     - R² mod N
     - 
   * - 0x600
     - BASE
     - A
     - B
   * - 0x680
     - TMP0
     - R·2^t mod N for the R² chain
     - 
   * - 0x700
     - TMP1
     - Result before the final subtraction
     - 
   * - 0x780
     - TMP2
     - Result
     - 

CRT keeps the p half in bank 0 and the q half in bank 1, with the values of the
N domain spread over the regions that the halves do not use. L_p, L_q and L_N
are the Montgomery lengths of p, q and N, and L_b is the larger of L_p and L_q.
The loaded operands (p, q, dp, dq, qinv, N, e, c and any supplied R²) are never
overwritten, so a retry can start again from the store.

.. list-table::
   :header-rows: 1

   * - Offset
     - CRT, bank 0
     - CRT, bank 1
   * - 0x000
     - p table, entry *i* at *i* L_p (entry 1 is c·R mod p from the Horner steps), later the verification table, entry *i* at *i* L_N
     - q table, entry *i* at *i* L_q, later R·2^t mod N for the R² chain of N
   * - 0x100
     - 
     - h·q (2 L_b words)
   * - 0x180
     - 
     - verification result before the final subtraction
   * - 0x200
     - Horner X = M(acc, R²), later qinv·m_q mod p before the final subtraction
     - Horner X, later the verification result
   * - 0x280
     - Horner Y = M(chunk, R²)
     - Horner Y, later c·R mod N before the final subtraction
   * - 0x300
     - Horner accumulator
     - Horner accumulator, later c·R mod N
   * - 0x380
     - R·2^t mod p for the R² chain, later qinv·m_p mod p reduced
     - R·2^t mod q for the R² chain
   * - 0x3c0
     - R² mod p before the final subtraction, later qinv·m_q mod p reduced
     - R² mod q before the final subtraction
   * - 0x420
     - n' of p
     - n' of q
   * - 0x421
     - n' of N
     - 
   * - 0x440
     - qinv·m_p mod p from the p chain
     - m_q before the final subtraction
   * - 0x480
     - p (L_p words)
     - q (L_q words)
   * - 0x500
     - dp
     - dq
   * - 0x580
     - R² mod p, below p
     - R² mod q, below q
   * - 0x600
     - N (L_N words)
     - e
   * - 0x680
     - c (L_N words)
     - R² mod N
   * - 0x700
     - h = qinv·(m_p − m_q) mod p
     - m, the result
   * - 0x780
     - qinv (L_p words)
     - m_q

The table of a half spans up to 32 L_h ≤ 1,056 words and covers the Horner
scratch words, which are dead by then. The Horner chunks of c are read from
bank 0 at 0x680 + *j* L_h, and those of m_q from bank 1 at 0x780 + *j* L_p.
Both values have at most 64 words, so every chunk ends below 97 words into its
region.

MULTIEXP keeps its joint table of up to 16 entries of L words in bank 1 at
*i* L, below Y. FOLD adds c and k at 0x422 and 0x423 of bank 0, the
accumulator at 0x430 of bank 0 and a plain product of 2 L words at 0x680 of
bank 0.

Memories
========

Every RAM sits behind one of two wrappers. A memory of 4,096 bits or fewer
is built from flops. Anything larger is built from ASAP7 macros, because the
layout flow refuses a flop memory above 4,096 bits. A larger shape that has no
macro mapping stops elaboration in Verilator, slang and Yosys.

The rule covers memories that are read by address. The DMA's result staging
buffer is the one store of more than 4,096 bits that stays as flops (64 words
of 72 bits with their SECDED codes, 4,608 bits). It is a shift register that
is read only at its head, so it has no read multiplexer, and no macro can
shift its words.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Ports
     - Macro
     - Mapping above 4,096 bits
   * - ``ozp_ram_sp``
     - one port, read or write
     - ``fakeram7_2048x39``
     - 2,048 words deep and up to 78 bits wide, two macros side by side
   * - ``ozp_ram_2p``
     - one write port, one read port
     - ``fakeregfile_128x64``
     - 32 bits wide or more, macros in rows of 128 words and columns of 64 bits

``ozp_ram_2p`` behaves the same with macros and with flops:

* Read data is registered. It is valid in the cycle after ``rd_en`` and holds
  until the next read.
* A read of the word written in the same cycle returns the old word.
* Addresses at or above ``DEPTH`` are not allowed on an enabled port.

In the macro mapping the read data comes straight from the macro's output
register. With several rows, the row of the last read is kept in a register
that selects the output, so each row reads only when addressed. The write
mask is tied to all ones. The two macro clocks (``rclk`` and ``wclk``) are both
``clk``. The macro's Liberty and LEF views say nothing about a read of the
word being written, or about the output while no read is made. The old-word
rule and the hold are what the project's model of the macro does, and a
silicon macro would have to match both. No user relies on the hold (the array
unit test and the top-level test pass with garbage on the macro output between
reads). Only the slots' result copy for A words (``u_result_a``) reads the
word being written, about 116,000 times in the top-level test, and that test
passes with the old word and with the new word. The bound
checker ``ozp_ram_2p_chk`` compares every read with a shadow copy, which
covers the old-word rule, the hold, and the address range.

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Shape
     - Macros
   * - Operand store bank (8)
     - ``ozp_opstore_bank``
     - 2,048 × 72
     - 2 ``fakeram7_2048x39`` each
   * - Slot modulus and result copies (3 per slot)
     - ``ozp_mont_slot``
     - 128 × 64
     - 1 each
   * - Slot A stage (2 per slot)
     - ``ozp_mont_slot``
     - 128 × 64
     - 1 each
   * - Slot B stage and store-writer results (3 per slot)
     - ``ozp_mont_slot``
     - 256 × 64
     - 2 each
   * - Wrap FIFO B and N
     - ``ozp_mont_wrap``
     - 256 × 128
     - 4
   * - Wrap FIFO T
     - ``ozp_mont_wrap``
     - 256 × 64
     - 2
   * - ALU working buffer
     - ``ozp_alu_buffer``
     - 130 × 64
     - 2

This is 16 ``fakeram7_2048x39`` and 30 ``fakeregfile_128x64`` macros. The DMA
result staging buffer and every FIFO stay as flops. Every FIFO is 4,096 bits or
fewer.

Montgomery array
================

The array is a ring of ``NUM_PE`` processing elements. Each computes one row of
word-level CIOS multiplication, T = (T + a_i·B + q_i·N) / 2^64, one column per
cycle. Rows of a product go to successive elements, and row i+1 starts in the
next element as soon as row i has produced its lowest output word. The B and N
words of a column travel with it as a beat, and its T word follows the beat by
two cycles. The last element's output returns to element 0 through the wrap,
which holds a FIFO sized for two rows of the largest product.

Processing element
------------------

Every multiplier in an element is a 64 × 64 unit that reduces its 64
partial-product rows in one carry-save tree of ten 3:2 levels and registers the
sum and carry pair once, so a product costs one cycle and no carry-propagate
adder. There are no 16 × 16 tiles and no pipeline inside the unit. An element
has five units, three full ones (a_i·b_j, the quotient unit and q_i·n_j) and two
low-half ones. The quotient is formed in the element as

  q_i = t_0·n' + s·n' + c·n' mod 2^64,

where s + c is a_i·b_0 in carry-save form, so the slot only supplies the A
word of each row and the T word goes straight into a multiplier. The quotient
unit also forms q_i·n_0 two cycles later, because q_i·n_0 and q_i·n_1 are
needed in the same cycle.

The full units are ``ozp_mul64`` and the low-half units ``ozp_mul64_low``. Each
registers the output of one tree, ``ozp_mul64_tree``, whose ``PROD_W`` of 64
leaves out the high words for the low half. The two widths are separate
modules because the layout hardens each width as a block of its own, and the
flow binds a block to its instances by module name. Every row and carry of
the tree is held as a low and a high 64-bit word, with the shift across the
word boundary written out, because Verilator turns shifts of 128-bit vectors
into slow wide-word calls. The gates are the same as for a 128-bit row.

A minimal element has two 64 × 64 multipliers (a_i·b_j and
q_i·n_j). The quotient q_i = (t_0 + a_i·b_0)·n' mod 2^64 must be known before
q_i·n_0 is formed, and t_0 arrives from the element before two cycles behind
its beat. Formed in the two named units, it would hold each row until its
quotient is known, and the skew between rows, the first row of a chained
product included, would exceed D = 4. The quotient unit and the two low-half
units (s·n' and c·n' of the carry-save a_i·b_0) form q_i beside the column, and
the quotient unit also forms q_i·n_0, so D stays 4 at the cost of area. In the
whole-design synthesis of the RTL before this release's changes (`make synth`),
the eight elements hold 849,846 of the array's 897,034 cells (94.7 %) and 78 %
of the design's 1,090,433, about 106,200 cells each.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work for a beat
   * - 0
     - Row start, A word picked from the slot's parameter queue (or the B word
       of column 0 for a squaring), beat registered
   * - 1
     - a_i·b_j
   * - 2
     - T word arrives. t_0·n' and the two low-half units for column 0. Low and
       high halves of a_i·b_j resolved
   * - 3
     - q_i from six carry-save words. Column pre-sum t_j + a_i·b_j + high part
       of the column before. q_i·n_j
   * - 4
     - Column add, T word out two cycles after the beat

* The row-to-row skew D is 4 cycles. The loop runs from the T word through
  t_0·n', the quotient add, q_i·n_0 and q_i·n_1, and the column add of column 1,
  which is the next row's T word. The a_i·b_j products do not depend on q.
* Column 0 sums to zero modulo 2^64 in Montgomery mode, so only its carry is
  needed. It is t_0 + a_i·b_0 being nonzero, plus the carry between the low
  halves of the q_i·n_0 sum and carry words.
* The last word of a row is added in the cycle of the next row's column 0,
  which leaves no stage unused at the row boundary. An element takes the first
  beat of its next row in the cycle after the last beat of its current one.
* Each element keeps a two-entry parameter queue per slot (A word, plain,
  result and parity flags, row index). A row that starts without parameters,
  or one of a flushed slot, is marked as a result row and leaves the ring at
  the next element.
* Every beat input is registered before it meets a multiplier, except the T
  word, which enters the quotient multiplier directly, and the B word of a
  chained first row (and a_0 of a chained squaring), which enters the
  a_i·b_j multiplier directly from the word register of the element before.
  Both selects are registered.

Row order and the wrap
----------------------

A row from the last element goes on to element 0 as soon as element 0 is free.
The wrap keeps a count of the cycles that element 0 is already committed for
(beats plus one idle cycle after a row of two words, because the quotient unit
is used twice per row two cycles apart).

* A row that finds element 0 free, or free within two cycles, passes through
  a two-stage delay line with its T words. A longer wait goes through the FIFO,
  whose read takes three cycles, and the pick is timed so that the row enters
  as soon as element 0 is free.
* Queued rows and the slots' first rows are picked in round robin.
* A pick settles in one cycle, from the slots' row 0 requests through the
  round robin and the occupancy test to the FIFO read, the B-stage read and
  the entry registers. A slot therefore forms its request from its own state
  and the ready of element 0's parameter queue, not from the arm test of a
  chained row, and the occupancy test is formed for either kind of grant
  before the grant selects one.
* Rows wait only at the entry to element 0. Between elements a row never
  waits.
* Each FIFO entry keeps its beat's slot, first and last flags and their
  parity, and a queued row is issued beat by beat with them. A row that a
  fault has cut short gets its last flag when the next row starts or the
  beats stop. A fault in one
  slot's row therefore never moves beats of the other slot, and the per-slot
  beat counts that hold a flushed slot always return to zero.

One chain alone advances one row every max(D, L/8) cycles for eight elements,
and a product boundary adds at most four cycles. Two chains interleave row by
row and fill the elements when 8 D ≤ L_0 + L_1.

Chained products
----------------

A product whose B operand is the previous result starts without a drain.

* When the chain has L ≥ ``NUM_PE`` and the previous product's last row runs on
  an element other than the last one, row 0 starts on the next element and
  takes the result words of that element as its B stream, with T = 0. It
  starts one cycle after where a further row of the previous product would
  have started. The result word leaves the element two cycles after its
  beat, and the element takes a chained row's B word one cycle after the
  beat, at the a_i·b_j multiplier. This shift is the only cost of a product
  boundary.
* The slot arms such a row by pushing its parameters to that element before
  the previous result begins, and the array starts it with result word 0. A
  row that cannot be armed in time enters at element 0 instead, fed by the
  slot from its result buffer once the previous result has begun.
* The rows after row 0 in that round run one cycle late as well. The next row
  to enter element 0 after such a round therefore waits one more cycle,
  unless its own round shifts at the same element or an earlier one, so that
  it never meets the shifted row.
* A squaring takes a_0 from the B stream, and the following A words from the
  result tap as they arrive, or from the slot's result buffer when the row
  parameters are behind.

Slot buffers and checks
-----------------------

* Each slot has a modulus buffer, a result buffer of 130 words, double-buffered
  A and B stages, and n'.
* Residue check: described below.
* Range check: each Montgomery result is compared with 2N as it streams out.
* Length check: a second row counter per slot is compared with L when a product
  ends, so a product that ends a row early is a detection.
* Result deadline: a product must deliver its last result word within
  (L + 16)(L + 74) cycles of its row 0 entering the array, or the slot raises
  a LENGTH detection. An entry timer covers the time before row 0 (below).
* Address codes: the A and B load addresses, each table entry's store address,
  the writer's address and every word of the write queue keep a parity bit,
  taken from the command after its own parity check. The port register's
  parity is formed from the adder output for reads and carried for writes, and
  it is compared while the request waits.
* Result copies: every word of the two result copies keeps a parity bit in a
  128-bit flop vector beside its RAM, written with the word and cleared with
  the buffer. The bit is read in the same edge as the word, so a read of the
  word being written gets the old word and the old bit together. A mismatch
  one cycle after a read is a RESIDUE detection.

Result deadline
---------------

A row that loses its place in the ring, for example through a result-row
flag set in the middle of a row, can leave a product that never ends. The length check then never runs, and
only the context watchdog would see it, after hundreds of thousands of cycles.
Each slot therefore keeps one timer per product parity. It starts when the
product's row 0 enters the array (picked at element 0, or taken as a chained
row) and stops at the product's last result word. It counts periods of
L + 74 cycles, and after L + 16 periods it raises LENGTH, which is reported
once per chain like the other array faults. The period and the limit are
registered from ``len``, so the timer adds two small counters and an 8-bit
compare.

The bound is the watchdog's array term for one product, about L (L + 73), in
which every row shares an element with a 65-word row of the other slot, plus
sixteen more periods:

* The timer starts only once row 0 has entered, so waits for a slot grant, for
  the store grants of the stage loads and for earlier products to be written
  all come before it. After row 0 has entered, a product reads only the slot's
  own buffers and the previous result, which is already streaming.
* Rows wait only at the entry to element 0, at most floor((L − 1) / ``NUM_PE``)
  times per product. Entry is round robin over the wrap FIFO and the two
  slots' first rows, and a slot has at most one row queued, so a waiting row
  lets at most three rows of the other slot go first (the row in progress, its
  first row and its queued row). Each takes at most 65 beats plus 5 idle,
  chain-gap and read cycles. The length of the other slot's chain does not
  enter.
* A round then takes at most max(L, 4 ``NUM_PE``) + 215 cycles. Summed over the
  rounds, with the fill and the L result words, the worst case is 81 % of the
  bound (``NUM_PE`` = 2, L = 57). With two rows of the other slot per round,
  which is what the round robin gives outside a product boundary of that slot,
  it is at most 61 %.

A product of one parity starts only after the product two before it has been
written, so a timer is never restarted while it runs. A flushed slot clears
its timers.

A product that stops before its row 0 enters (an upset of the loader, issue
or queue state) never starts its timer. The entry timer runs while the slot
holds a queued command or a taken product not yet written, and restarts at
every take, row 0 entry, last result word and written product. It counts the
same periods and raises LENGTH after 2 (L + 16) of them. The longest healthy
gap between two of these steps is one product from row 0 to its last result
word, which the result deadline bounds, plus its write and the next product's
stage loads, so twice the budget leaves room for both.

Residue check
-------------

Per product the slot accumulates residues mod 2^16 − 1 of A, B, N, Q = Σ q_i
and T. Because R ≡ 1 there, A·B + Q·N ≡ T must hold. For a plain product the
quotients are zero and T includes the low half, so A·B ≡ T. The three checks of
a product end 6 cycles after its last result word, when the check raises
``done``, and a detection raises ``det_valid`` in that cycle.

Operand residues are taken where the values are loaded or produced, never from
the buffers that feed the multipliers:

* STORE and STAGE operands are summed from the store read data as the stage is
  loaded.
* RESULT and PREV operands carry the previous product's T residue, summed from
  the result words as they leave the array. This holds whether the words reach
  the next product straight from an element's result tap (a chained first row,
  or squaring A words taken from the tap) or from the slot's result copies. A
  copy upset after the residue was taken makes the next product's identity
  fail, unless the other operand's residue is 0, and the copy's word parity
  catches it in every case.
* KEEP carries the A residue of the product before it, also when that was
  RESULT or ONE.
* ONE has residue 1.

A result is also checked on its way to the store. The folded T residue of each
product is kept per parity until the product is written. The check sums every
word that the store port accepts for a written product and compares the sum
with the kept residue 3 cycles after the last write was accepted. A mismatch is
a RESIDUE detection, and the product counts as written only after the compare.
This covers the result buffers, the write queue and the port register, which
the product identity cannot see once its residue is taken. From the store on,
the word is covered by its SECDED code.

Auxiliary ALU
=============

The ALU is word-serial on a 64-bit datapath and owns the ALU port of the
operand store. An operation reads its operands in one or more passes, forms
results in a 130 × 64 working buffer (``ozp_ram_2p``), and then copies the chosen
result from the buffer to the store in a write pass.

* Read pass. Reads go out back to back, up to three per word (X, Y, M in the
  order the operation needs). Tags that follow the fixed store latency of three
  cycles turn the returning words into a tuple per word index.
* Store port register. The store's bank arbiters, and through them the ready
  of the other ports, see the ALU's valid, write, address and write data in the
  same cycle, so all four come straight from one register. At each read
  handshake the register takes the next read, formed one cycle ahead from the
  word and slot counters. The first read of an operation is decoded from the
  request itself, so reads still go out back to back and no cycle count
  changes. The read pass ends at the handshake of a read already marked as the
  last one, and no word count is compared in front of the state register.
* Write pass. The port register is the head of a four-word output queue. A
  buffer word goes straight into it when it is free and the queue is empty,
  so the first write still leaves two cycles after the first buffer read.
* Two adders in two stages. The first forms X + Y, X − Y or X − M, the second
  S − M, S − 2M (RADD, with M shifted left by one bit across words), D + M, or
  the doubling and trial subtraction of RDBL. Operations with two candidate
  results write the first to buffer region A (words 0 to 64) and the second to
  region B (words 65 to 129), and the final carries choose which region the write
  pass copies, so the choice costs no time.
* RDBL runs ``arg`` + 1 passes over M, each one doubling of the value held in
  the buffer. NPRIME runs five Newton steps x ← x(2 − M[0]·x) on the multiplier.
* FPREP (``ozp_alu_fprep``) keeps, per word of M, its bit length and whether its low bits are all
  ones, and over the pass the top nonzero word and the run of all-ones words
  below it. c, k and FOLDOK follow in three register stages during the drain,
  and c and k are written to buffer words 0 and 1.
* FOLD loads X into buffer words 0 to 2 len − 1, with c and k read last, and
  then runs ``ozp_alu_fold``. Each fold streams over S words in place, S = 2 len
  for the first fold and len + 1 for the other two (X < 4M² leaves less than
  2^(k+35) after one fold). Word i needs V[i] for the low part and V[q + i] and
  V[q + i + 1] for the high part, where k = 64 q + r, so it takes two buffer
  reads and two cycles. The high word is the funnel shift of the two by r bits,
  multiplied by c on the ALU's 64 × 32 multiplier (four stages of 16 × 16 tiles)
  and added to the low word and to the upper 33 bits of the previous word's sum.
  Every word written lies below every word still to be read, so the fold can run
  in place. A fold takes 2S + 12 cycles, because its last write reaches the
  buffer 10 cycles after its last read.
* The buffer write port is registered. Every read of a word comes at least two
  cycles after its write, and the wipe runs one cycle past its last word so
  that its last write has landed before the next request.
* The wipe ends at the highest buffer address written since the request,
  taken from the write register that drives the RAM, so a word written at a
  wrong address is wiped as well. Reset and a stuck operation set that address
  to the last word, because the RAM keeps its words through a reset.
* The written flag, the highest address and the wipe counter are kept twice.
  Copies of the address that disagree wipe the whole buffer, and counters that
  disagree restart the wipe over the whole buffer.

Stuck state
-----------

We end an operation whose control state is stuck, so that a single upset in
the ALU cannot hold every context at its ALU grant. The ALU counts the cycles
spent in its current state, and it keeps a flag for an accepted operation that
is not yet answered. The operation is ended when:

* the state code is outside the defined set,
* any state other than idle and wipe is held for 4,096 cycles,
* the owner's context is stopped (``fm_stop``), because its drain waits for
  the answer,
* a busy state is reached with no accepted operation, or an accepted operation
  finds the ALU in idle or wipe. Both come only from a flip.

No healthy operation comes near the 4,096-cycle limit, because the longest
state is the read pass of a 127-word CMP, at most 1,524 cycles when every
access waits five cycles.

A store request already presented is let through its handshake first, and no
further store request is made. The ALU then answers ``ctx_reg`` with
``alu_rsp_det`` set and ``alu_rsp_det_range`` clear, runs the full 131-cycle
wipe and returns to idle. No request is accepted until the answer is given.
The fault manager counts the answer as a residue detection when the context
is running, so a flip that moved an idle ALU into a busy state retries the
last owner's job, whatever the spurious state could have touched. An answer to
a stopped or idle context is not counted.

Checks
------

The residue check keeps digit sums of the input words (X and Y, with Y negated
for MODSUB), of M, and of the result words as they are written to the store.
After the write pass they are folded to 16 bits and the expected residue is
compared with the written one, 0 and 2^16 − 1 being the same value.

.. list-table::
   :header-rows: 1

   * - Op
     - Expected residue of the result
   * - FINSUB
     - X, or X − M when M was subtracted
   * - MODADD, MODSUB
     - X ± Y, minus or plus M when the correction was taken
   * - RADD
     - X + Y, or X + Y − 2M (2M is the residue of M rotated left by one bit)
   * - COPY
     - X
   * - FOLD
     - X − Q·(2^k − c), with Q the sum of the high parts of the three folds
   * - RDBL
     - V − qM, with V the input of the last pass and q its trial-subtraction bit

RDBL is checked pass by pass as well. Pass p reads its input V_p from the
buffer (the seed 2^(64(len−2)) in pass 0), subtracts q·M, where q is the borrow
decision of pass p − 1, and writes the doubled difference back. So
res(V_p+1) = 2·(res(V_p) − q·res(M)), and doubling a residue is a rotation left
by one bit. The residue of V_p is summed from a copy of the word in the X tuple
register, apart from the adder operand, so a flip in either register shows.

* At the end of each pass's drain, the input and M sums are folded in the
  registers that CHECK uses, and the input residue is compared with the one
  predicted by the previous pass (1 for the seed). The prediction for the next
  pass, or for the result after the last pass, is formed in the two cycles after.
* This runs while the next pass reads, and a write pass of at least two words
  lies between the last pass and CHECK, so RDBL keeps its cycle count.
* A mismatch in any pass is held and reported with the CHECK result.

Note that the residue does not see where a power of 2^64 sits, so a seed placed
at the wrong word index passes this check. The borrow decision q is not checked
either. A wrong q that skips a subtraction leaves a result congruent to R² mod M
but not below M, while one that subtracts M from a smaller value wraps and fails
the residue check.
For FOLD, each fold subtracts ⌊V / 2^k⌋·M from V, so X = Q·M + V holds for the
result. The residue of M is 2^(k mod 16) − res(c). res(Q) is summed from the
multiplier's own operand register, so a wrong high word there reaches both the
product and Q and shows as 2^k times the error. Summed any earlier, the error
would be c times the error, which vanishes for c a multiple of 2^16 − 1 (for
example c = 2^32 − 1). A wrong low word, product, sum or buffer word between
folds changes the residue of the result and breaks the identity unless the
change is itself a multiple of 2^16 − 1. The range check is separate: the last fold adds 2c to its output
stream and requires V + 2c to have no bit at or above k + 1, and every word at
or above ``len`` to be zero. The first fold must leave every word from
``len`` + 1 up zero, because the other two do not read them. A carry left over
after the last word of any fold, which valid c and k never give, is flagged the
same way.

Schedules
=========

Let L = s + 1, w the window, n_X = X_BITS and W_X = ceil(n_X / w). Every
schedule below is fixed by the sizes, w and the flags. A product that reads what
an earlier chain of the same job wrote needs no fence, because the earlier chain
has ended before the next one starts.

MODEXP
------

1. Load N (L words), A (L words), X (ceil(n_X / 64) words) and, with R2N, R²
   (L words).
2. Checks: CHECK N (len s), CHECK X (len ceil(n_X / 64), arg n_X mod 64),
   CMP A < N (len L), NPRIME, each as soon as the loads it reads have
   answered.
3. Without R2N: RDBL into TMP0 with arg 128 + t, where t is the odd part of L
   and L = t·2^v. The chain then starts with m = 6 + v squarings,
   M(TMP0, TMP0) first and the last written to RSQ. Each squaring doubles the
   exponent of 2 above R, and t·2^m = 64 L.
4. Table: T1 = M(R², A), T0 = M(R², 1) (A kept), T2 = M(T1, T1) (both from
   stages, fenced), Ti = M(T1, Ti−1) (A kept, B chained) up to T[2^w − 1].
   All are written to the table.
5. Exponent, top window first: the first product takes T[x_top] from both
   stages (fenced). Then per window w squarings (A = RESULT, B = PREV) and one
   multiply M(T[x_j], acc) (A from the store). With W_X = 1 the conversion takes
   T[x_top] from the B stage.
6. Conversion M(1, acc) into TMP1, FINSUB into TMP2, result store.

Window bits at or above n_X read as zero. Every step depends only on the sizes,
so the products are P = 2^w + (W_X − 1)(w + 1) + 1, plus m without R2N.

Table reads
-----------

The bank that a table read touches must never depend on the window value.
Otherwise the read meets the job's own window reads and result writes on one
bank for some values and not for others, and through the shared window reader
and store ports the cycle counts of this job and of the jobs beside it would
depend on the exponent. We keep every table in one bank:

* MODEXP keeps its table in bank 1, away from X in bank 0. A table of 32
  entries of 65 words does not fit one bank, so MODEXP with s = 64 runs a
  requested w = 5 as w = 4 (16 entries). For a 4,096-bit exponent that is
  5,132 products instead of 4,947.
* Each CRT half keeps its table in its own bank, the same bank as its exponent,
  and the verification table is in bank 0. Its exponent e is public.
* The MULTIEXP table is in bank 1, with Y, and X is in bank 0.

Every multiply by a table entry loads its A stage from the store while the
squarings before it run. The slot takes the command as soon as its queue has
room, so the load starts at least one product ahead of its use. A product lasts
at least 4 L cycles, and an L-word stage load waits at most five cycles per word
for the bank, so with w = 1 the slack is not enough to rule out a stall. A
table bank is private to its context, and in the exponent phase only the
chain's own window reads (MULTIEXP Y and the CRT halves keep their exponent
in the table's bank) meet the load there, so the load takes at most L + 2
grants. From L = 5 up that fits the slack. Below it a product may wait a few
cycles for its entry. The wait depends on the sizes only, never on the
exponent.

Chain program checks
--------------------

The chain program and the shared window reader check the state that chooses
a table entry. A failed check sets a flag of the chain, and every product
command from then on goes out with odd parity, which the slot reports.

* The window reader keeps a parity bit of each held word, taken from the store
  data as it arrives, and one of its request (engine, base and position). It
  counts the words returned since the take and needs exactly two at the pick.
  A pick from any other state, or a wait past seven cycles, is a fault. The
  answer carries the parity of the window bits (``win_rsp_check``), inverted
  on a fault.
* The program checks that parity at every answer, and the held X part of a
  joint window keeps a parity bit of its own.
* Each held table address has a copy, written with it and compared when a
  command uses it.
* The exponent squaring counter and the R² squaring counter each have an
  up-counter beside them. In CP_EXP the counter and its partner add up to w
  (CP_FIRST, itself a squaring, loads the partner with 1), and in CP_RSQ to the
  R² squaring count.
* At the conversion the window queue must hold exactly the windows it uses and
  no window may be left to fetch. A window command that finds the queue empty
  with nothing left to fetch is sent at once, marked, instead of waiting.
* The flags clear when a chain starts, so a retry starts clean.

FOLD's own program (``ozp_exp_fold``), the program's window position and its
table-build counters have no check.

MODMUL
------

M(A, B) with B from the stage, then M(R², PREV) into TMP1, FINSUB, result
store. P = 2, plus m without R2N.

CRT
---

The job runs as a fixed list of chains and ALU operations. The Horner
reductions of the two halves run at the same time, and so do the two
exponentiations, with the p chains on the context's first chain engine and the
q chains on its second, each on its own slot. The verification set-up (T0 and
c·R mod N, which do not depend on the signature) runs on the second engine
while Garner runs on the first. Everything else runs one step at a time, except
for three ALU operations whose results only a later step reads. NPRIME of N
runs beside the first chains, FINSUB of m_p·R mod p beside the first Garner
chain and FINSUB of c·R mod N beside the verification chain. A step that reads one of them waits in its issue phase
until it is back, and the operation may then run in that wait. Each of these
operations starts at a fixed point of the schedule, so the job's cycle count
still depends on the sizes alone. The set-up needs the second array slot, so
with every slot taken by other contexts it runs when Garner frees its own, and
the job gains nothing from it.

For a half h (p or q) let s_h be its word count, L_h = s_h + 1,
W_h = ceil(64 s_h / w) and K_h = ceil(s / L_h), the number of L_h-word chunks
of c. Let K_g = ceil(s_q / L_p), the number of chunks of m_q,
W_e = ceil(E_BITS / 2) and L_b = max(L_p, L_q).

1. Load p, q and qinv (L_p or L_q words), dp and dq (s_p and s_q words), N
   and c (L_N words), e (ceil(E_BITS / 64) words) and each R² whose flag is
   set.
2. Checks, all of them every time and in load order, each as soon as its
   operands have answered: CHECK p and q (len s_p, s_q), NPRIME of p and of
   q, CHECK dp and dq (len s_p, s_q), CHECK N (len s), CMP c < N (len L_N),
   CHECK e (arg E_BITS mod 64). NPRIME of N follows beside the chains.
3. For p and then for q, with the half's R² flag clear: RDBL into 0x380 with
   arg 128 + t_h, a chain of m_h = 6 + v_h squarings into 0x3c0, and FINSUB
   into RSQ. R² mod h must be below h for the Horner products.
4. Horner steps for both halves at once, giving c·R mod h in table entry 1 of
   each. The first chain of a half is M(c_top, R²), and with more than one
   chunk it goes on with M(R², PREV) into X and M(c_j, R²) into Y for the next
   chunk down. Each later chunk j is a chain of M(R², acc) into X and
   M(c_j, R²) into Y. Each round of chains is followed by RADD X + Y of p and
   then of q, for each half that has a chunk left, and the last RADD of a half
   writes its entry 1. A half with fewer chunks sits out the later rounds.
   Every chunk is below R and R² below h, so each product stays below 2h, and
   RADD keeps the sum below 2h.
5. The two exponent chains at once. Each is step 4 and 5 of MODEXP on its own
   bank, except that T1 is already in the table, so the table starts with
   T0 = M(R², 1). The p chain ends with M(qinv, acc) into 0x440, which gives
   qinv·m_p mod p. The q chain ends with M(1, acc) into 0x440, which gives m_q.
6. Garner: FINSUB of m_q, then without R2N the RDBL of N into bank 1 0x000.
   Horner steps of m_q over p give m_q·R mod p, and
   M(qinv, m_q·R mod p) gives qinv·m_q mod p. With K_g = 1 that product goes on
   the Horner chain, otherwise it is a chain of its own. FINSUB of it and of
   qinv·m_p mod p (beside the first Garner chain), then MODSUB, give
   h = qinv·(m_p − m_q) mod p below p. A plain product h·q on a chain of length
   L_b, and MODADD m_q + h·q mod N, give m. MODADD is exact because h·q < N and
   m < N.

   The verification set-up starts on the second engine with FINSUB of m_q
   (with R2N) or after the RDBL (without). Without R2N a chain of m_N
   squarings writes R² mod N to bank 1 0x680. Then one chain gives
   T0 = M(R², 1) into entry 0 of the verification table (bank 0) and
   M(c, R²) into bank 1 0x280, whose FINSUB into 0x300 runs beside the
   verification chain.
7. Verification, after MODADD and the set-up: steps 4 and 5 of MODEXP with
   w = 2, base m and exponent e, all in the N domain, the table in bank 0,
   except that T0 is already in the table and the last multiply writes
   m^e·R mod N (below 2N) to bank 1 0x180 in place of the conversion. FINSUB,
   and CMP with c·R mod N. With one window of e (E_BITS up to 2) the chain
   keeps its conversion and CMP takes c. EQ releases m. A mismatch raises
   ``det_verify`` and nothing is released.

Per half, the products are P_h = (2 K_h − 1) + 2^w − 1 + (W_h − 1)(w + 1) + 1,
plus m_h with that R² flag clear. Garner adds 2 K_g on p and one plain product
of length L_b. Verification and its set-up are P_v = 4 + 3(W_e − 1) + 1, plus
m_N without R2N (T0 and c·R in the set-up, no conversion in the chain).
The chains are at most C = K_p + K_q + K_g + 6 (fewer, because the halves share
rounds and the first chain covers two chunks), plus one per R² of p, q or N
that is computed. The watchdog bound counts A_n = 19 + (K_p − 1) + (K_q − 1) +
(K_g − 1) ALU operations other than RDBL, one more than the schedule runs, plus
one FINSUB per R² of p or q that is computed, and takes C as given here.

MULTIEXP
--------

Let v = min(w, 2) and W = ceil(max(n_X, n_Y) / v). The shorter exponent is
padded with zero bits. The joint table holds A^i·B^j at entry i + 2^v j for i
and j below 2^v, all 4^v entries in bank 1.

1. Load N, A, B, X and Y (X in bank 0 EXP, Y in bank 1 EXP) and R² with R2N.
2. Checks: CHECK N, CHECK X, CHECK Y, CMP A < N, CMP B < N, NPRIME.
3. R² as in MODEXP.
4. Table: T1 = M(R², A), T0 = M(R², 1) and T[2^v] = M(R², B), with R² kept
   in the A stage. With v = 2, T2 = M(T1, T1), T3 = M(T1, T2), T8 and T12 the
   same way from T4. Then each row j ≥ 1 starts with M(T1, T[2^v j]) from the
   stages (fenced) and continues with M(T1, PREV) up to i = 2^v − 1.
5. Exponent: per window one X window and one Y window, both read at the same
   bit position, v squarings and one multiply by T[x_j + 2^v y_j]. Window bits
   at or above an exponent's own length read as zero, including whole windows
   of the shorter exponent.
6. Conversion, FINSUB and result store as in MODEXP.

P = 4^v + (W − 1)(v + 1) + 1, plus m without R2N.

FOLD
----

With the FOLD flag there is no Montgomery domain and no R². Every product is a
one-product chain of length L that writes its plain result (2 L words) to bank
0 at 0x680, across TMP0 and into TMP1, and is followed by a FOLD of that
result into the value's place. The accumulator is at 0x430 of bank 0.

1. Loads and checks as without FOLD, then FPREP, which writes c and k to 0x422
   and 0x423 of bank 0. Its FOLDOK flag clear gives FOLD_FORM (check 8).
2. Table, in the bank and layout of the same job without FOLD: T0 = 1·1,
   T1 = A·1, for MULTIEXP T[2^v] = B·1, the first entry of every later row
   T[2^v]·T[t − 2^v], and every other entry T1·T[t − 1].
3. Exponent: the accumulator starts as T[x_top]·1. Each later window is w (or
   v) squarings of the accumulator and one product T[x_j]·acc, whose chain
   reads its own window.
4. FINSUB of the accumulator, result store.

MODMUL is the one product A·B. The products are those of the job without FOLD,
less the R² squarings, with the first product of the exponent in place of the
conversion (P = 1 for MODMUL). Every product adds one chain and one FOLD. CRT
with FOLD is rejected by check 1.

Watchdog bound
--------------

The sequencer works this bound out by shift and add while the job's first
loads are in flight, and arms the watchdog with it as soon as it is ready. The
shift and add takes about 146 + K_p + K_q + K_g cycles from the decode (151 for
RSA-2048 CRT). Jobs other than CRT take the chunk counts with L_p = L_q = 2, up
to 211 cycles at s = 64. The checks do not start before the watchdog is armed,
so every ALU operation and product of the job runs under it. A job that fails
the descriptor checks loads nothing and arms the watchdog before it completes. A
retry arms it again with the same bound before anything else. The bound counts
every product as if each of its rows shared the array with a 65-word row of the
other slot, serialised on one element:

  bound = Σ P_L·L·(L + 73) + (A_n + D_n)·(32 L_N + 256) + 512 C + 4 W_io + 4096

The sum runs over the product lengths of the job, P_L being the products of
length L (for CRT, L_p, L_q, L_N and one plain product of length L_b). A_n is
the number of ALU operations other than RDBL: five for MODEXP and MODMUL (the
two CHECK or CMP of the operands, CMP A, NPRIME and FINSUB), seven for
MULTIEXP, and with FOLD one more for FPREP and three for every FOLD, because a
FOLD takes about 15 L + 200 cycles. D_n is the sum of arg + 1 over the job's
RDBL operations, C the number of chains (one for MODEXP, MODMUL and MULTIEXP,
one per product with FOLD) and W_io the words loaded plus the s words of the
result. The two halves of a CRT job are counted as if they ran one after the
other. The fault manager adds WD_ALLOW for every AXI burst of the attempt as
soon as the DMA offers it, including bursts offered before the watchdog is
armed. The count runs only while the context has work outstanding and none of
its chains waits for a slot, and it stops while the context waits for an ALU
grant or while one of its loads or stores waits in the DMA behind another
context's transfer, a descriptor read or a completion write. The ALU term covers
the longest operation (FOLD, 11 L + 67 cycles), the 131-cycle wipe after it and
a five-cycle bank wait on each of its store accesses.

The DMA serves loads in the order it takes them and stores one at a time, so the
context that owns the oldest load, or the store in progress, keeps counting, and
every burst waited for is credited on its owner. A descriptor read or
completion write has no owner to count it, so the loads (or stores) of every
context pause while one is in the DMA, whether ahead of them or beside them.
Two limits keep a pause from hiding a fault:

* A wait stops the count for at most 15 answers from the unpacker or the store
  engine to other contexts between two steps of its own. That is more than the
  sequencer's channel and the DMA can hold ahead of it, so a request lost to an
  upset still runs into the bound. Answers to dropped requests do not count.
* The pause ends once the side of the bus waited on has held a transfer for
  the quiet limit (WD_ALLOW or 1,024 cycles, whichever is more) with no new AR
  or AW and no handshake. The count restarts with every new AR or AW and every
  handshake of that side, and it is zero while the side holds no descriptor
  read or load (read side) or no completion write or store (write side), so an
  idle spell before a transfer is never counted. A burst that the memory serves
  legally ends within WD_ALLOW cycles of its AR or AW. The DMA's longest step
  of its own is staging a 64-word result before its first AW: 64 reads, each
  behind at most one unpacker write and five bank grants to other ports, about
  770 cycles. So no legal wait reaches the limit. A transfer stuck in the DMA
  or on the bus does, and its followers then count into their bounds.

Descriptor reads and completion writes are not answers to other contexts, and
each of them restarts the quiet count. A request lost to an upset while they
follow each other, each held by the memory close to WD_ALLOW, is therefore
counted only in the few cycles between them, and its detection can come many
bounds late.

The proven bound therefore holds for the cycles in which the count runs.

Budgets
=======

At 575 MHz a stage holds one 16 × 16 tile (1.5 ns) or one 64-bit add (1.1 ns).
SRAM outputs and ECC decode are registered.

A product of L words is 2 L² word multiplies, or L²/8 array cycles with sixteen
multipliers busy.

.. list-table::
   :header-rows: 1

   * - Case
     - Products
     - Array time
     - Other
     - Target
   * - RSA-2048 CRT, w = 5, R² supplied
     - 2 × 1,258 at L = 17
     - 1,258 pairs × 72.25 = 90,900
     - verification 3,800, Garner, loads and stores 1,700
     - 100,000
   * - RSA-4096 CRT, w = 5, R² supplied
     - 2 × 2,488 at L = 33
     - 2,488 pairs × 272.25 = 677,400
     - verification 14,800, rest 3,000
     - 700,000

Both CRT targets hold only with D ≤ 4 and no bubble between rows, products or
chains. Jobs with R² absent are expected to miss by about 2.5 % (2,048) and
1.5 % (4,096).

Recovery
========

* On any detection, abort or ring reset the fault manager stops the context and
  waits until its AXI transactions have answered and its rows have left the
  array. Late read data is dropped.
* Failures are counted per attempt. A first failed attempt restarts the job
  from the operands in the store (or with a new load if the load had not
  finished) and marks the completion RETRIED. A second ends the job with the
  status of that attempt's first detection, writes no result, and scrubs the
  context.
* Once the result is released and its first burst issued, detections are not
  acted on and every issued burst finishes. An uncorrectable staged word is
  the one exception (see Result release).

Result release
--------------

The job's result is written by the auxiliary ALU (FINSUB for MODEXP, MULTIEXP,
MODMUL and FOLD jobs, the final MODADD for CRT). The sequencer keeps the
residue that the ALU's own check computed for that result, with a valid bit,
and sends both with ``st_req``. The valid bit is cleared at the start of every
attempt and set only by that final write, so a release that was reached
without it (a program step upset into the release step, for example) fails the
check even when the words it reads are scrubbed zeros. Between the ALU's check
and the memory the value is covered as follows:

* The DMA sums the residue of every word that it reads from the store, after
  SECDED correction, and compares it with the sequencer's copy before the first
  AW. The expected value is never taken from the words that the DMA reads, so
  a wrong source address (another region, another context, a shifted word) is
  caught unless the two values agree mod 2^16 − 1.
* The digit sums are pipelined: one stage adds the four 16-bit digits of a word,
  one accumulates them in 25 bits without end-around carry, and one folds the
  sum once to 17 bits after the last word. The comparison accepts the folded sum
  or the folded sum less 2^16 − 1.
* Each staged word is encoded again as it enters the buffer, from the same
  corrected word that the residue is summed from, and keeps its 8-bit code while
  it moves down the buffer. The two head words are decoded into a group register
  one load ahead of the beat that uses them, so the decoders add no logic to the
  beat path.
* Every byte of the group and carry registers keeps a parity bit from the
  decoder output, and both registers are checked in every cycle. The W
  register keeps the byte parity of the beat as it was formed, and the beat is
  checked in the cycle it is offered. A mismatch clears that beat's strobes.
* The fields that stay fixed through a store (context, head and tail lanes,
  window offset, prime, beat count and end beat) share one parity bit. The
  next beat address plus the beats left must equal the end beat, the W beat
  count has a copy, and the AW register has a parity bit of its own.
* Any of these checks poisons the store. Before the release point the store
  ends with ECC, nothing is written and ``st_stage_ded`` pulses, so the
  attempt fails as on an uncorrectable staged word. From the release point on
  every later beat goes out with WSTRB zero and the job ends FAULT_ECC. A
  result beat formed in the cycle of a flip is already held back by the
  poison when it is offered.
* A completion record whose address or AW fails its parity is sent with WSTRB
  zero and answered as a write error, which halts its ring.

Operand loads are checked in the same way. The unpacker sums the string
bytes of every beat mod 2^16 − 1 as the beat leaves the read queue, before the
realignment registers, with head and tail masks held in registers of their
own. The DMA sums the words and the addresses that the store accepts, after
its skid and request registers. Before the load answers, the two residues
must agree, the address sums of the unpacker and of the port must agree, and
both of the unpacker's address counters must end where the load set them to
end. The response then waits three cycles for the last accepted word. A
failure sets ``ld_rsp_err``, so the context never counts the load as done and
the retry loads again. On the read side the next beat address plus the beats
left must equal the load's end beat, held with a parity bit, and the AR
register and the held descriptor address carry parity. A bad descriptor AR
fails that descriptor read. The read checks are registered, so a flip in the
cycle in which an AR is loaded sends that one burst to the wrong address, and
only its data is refused.

The descriptor held by each context keeps a parity bit per pointer, one for
the size and opcode fields and one for the job parameters decoded from them,
each set from the values being written. They are checked in every cycle, and
a mismatch while the job runs is a residue detection of the context. The
retry reads the same copy, so the job ends with FAULT_RESIDUE and writes
nothing. PTR_RESULT travels to the DMA with its parity bit (``st_req_haddr_par``),
and the DMA checks it as it takes the request, so a flip in the sequencer's
store request register is handled like a failed store command.

The check and the first group load take the two cycles after the last store
read, and the prime load of an unaligned result shares them. This adds one
cycle to the release of a result that needs a prime and two cycles to one that
does not.

==========================
Ouzel-PKA interface
==========================

Ouzel-PKA (``ozp_pka``) takes public-key jobs from eight submission rings in host
memory, computes them, writes each result and a completion record back to memory,
and raises an interrupt. Software sees the block through an AXI4-Lite register
slave, the memory it shares with the block through an AXI4 master, and one
interrupt line. This note gives everything seen at those ports. The shared
definitions in ``rtl/ozp_defs.vh`` and the register header
``sw/ozp_pka_regs.h`` carry the same numbers.

Ports
=====

There is one clock, ``clk``, and one synchronous active-low reset, ``rst_n``.
The block has one parameter, ``NUM_PE`` (processing elements of the Montgomery
array, 8 in the product and 2 in the layout build). It changes speed only.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - 
     - 
     - AXI4-Lite write channels, 12-bit address, 32-bit data, ``wstrb`` 4 bits, ``awprot`` ignored
   * - ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite read channels, ``arprot`` ignored
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels, 64-bit address, 128-bit data, 4-bit ID
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high

Reset
=====

One rising edge of ``clk`` with ``rst_n`` low resets the block. While ``rst_n``
is low, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low,
``s_axil_bvalid`` and ``s_axil_rvalid`` are low, ``m_axi_awvalid``,
``m_axi_wvalid`` and ``m_axi_arvalid`` are low, and ``irq`` is low. No transfer
is accepted on any port while the block is in reset. ``rst_n`` is also the reset
of both AXI interfaces, so the interconnect ports attached to them must be reset
with the block.

There is one clock domain, so a reset always resets the whole block. Every
register returns to its reset value, every ring pointer returns to zero, and
every job in flight is lost without a completion record.

The operand store keeps its contents through a reset. After ``rst_n`` rises the
block therefore scrubs all four contexts before it fetches any descriptor
(``STATUS.INIT_DONE`` is 0 until then, about 2,100 cycles). Registers can be
read and written from the first cycle after reset.

Software that resets the block while the rest of the system runs first clears
``CTRL.ENABLE`` and waits until ``STATUS.IDLE`` is 1.

Registers
=========

Registers are 32 bits wide at 4-byte aligned offsets. Writes honour
``wstrb`` byte by byte. Reads of an unmapped offset return 0, writes to an
unmapped offset or to a read-only field are ignored, and every response is OKAY.
Bits not listed read 0 and ignore writes. The AW and W channels are accepted
independently and in any order, and the B response follows once both have
arrived. A read and a write in flight together
are independent, and a read of a register in the cycle it is written returns
the old value.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4F5A5031
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - see fields
     - [7:0] rings (8), [15:8] contexts (4), [23:16] processing elements (``NUM_PE``)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE. While 0 no ring is picked. A descriptor already picked is still fetched. Jobs in flight run to completion.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] IDLE (no job in flight, no AXI transaction outstanding and INIT_DONE set), [1] INIT_DONE
   * - 0x010
     - INT_STATUS
     - W1C
     - 0
     - [7:0] COMP per ring, [15:8] ERR per ring (set when the ring halts), [16] FAULT
   * - 0x014
     - INT_ENABLE
     - RW
     - 0
     - [16] FAULT_IE
   * - 0x018
     - WD_ALLOW
     - RW
     - 256
     - [31:0] Watchdog allowance in cycles per AXI burst of a job
   * - 0x01C
     - VERSION
     - RO
     - see fields
     - Release and build parameters, in the table below
   * - 0x020
     - CYCLE_LO
     - RO
     - 0
     - Free-running cycle counter, bits 31:0. Reading it latches bits 63:32 for CYCLE_HI.
   * - 0x024
     - CYCLE_HI
     - RO
     - 0
     - Bits 63:32 latched by the last CYCLE_LO read
   * - 0x028
     - BUSY_LO
     - RO
     - 0
     - Array busy count (processing-element cycles that process a column), bits 31:0. Reading it latches BUSY_HI.
   * - 0x02C
     - BUSY_HI
     - RO
     - 0
     - Bits 63:32 latched by the last BUSY_LO read
   * - 0x030
     - CNT_ECC_COR
     - RO
     - 0
     - Store reads and staged result words corrected for a single-bit error (a word read several times counts each time)
   * - 0x034
     - CNT_ECC_UNC
     - RO
     - 0
     - Store reads and staged result words with a double-bit error, store accesses to a context while it is scrubbed, and failed parity or address checks of a result store's commands and realignment registers
   * - 0x038
     - CNT_RESIDUE
     - RO
     - 0
     - Failed attempts ended by a residue, row or beat check of the array, the auxiliary ALU's results, the released result, an operand load, a load's read commands or the held descriptor
   * - 0x03C
     - CNT_RANGE
     - RO
     - 0
     - Failed attempts ended by a range check (Montgomery results and folded values at or above 2N)
   * - 0x040
     - CNT_VERIFY
     - RO
     - 0
     - CRT verification mismatches and argument checks that disagree with their rerun, one per failed attempt
   * - 0x044
     - CNT_WDOG
     - RO
     - 0
     - Failed attempts ended by a watchdog expiry
   * - 0x048
     - CNT_RETRY
     - RO
     - 0
     - Jobs restarted after a first failed attempt

VERSION gives the release of the block and the sizes that software needs to
drive it. It reads 0x01008408 in the product build and 0x01008402 in the layout
build.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - [7:0]
     - PE
     - ``NUM_PE`` (8, or 2 in the layout build)
   * - [11:8]
     - CONTEXTS
     - 4
   * - [15:12]
     - RINGS
     - 8
   * - [23:16]
     - MINOR
     - 0
   * - [31:24]
     - MAJOR
     - 1

The fault counters saturate at 0xFFFFFFFF. The two 64-bit counters count every
cycle out of reset.

INT_STATUS.FAULT is set by every counted fault detection of a job (residue, row
count, range, verification, double-bit store or staging error and watchdog
expiry, as Detection and recovery defines them) and by no corrected single-bit
error.

``irq`` is high when any INT_STATUS bit is set whose enable is set. The COMP and
ERR bits of ring *r* are enabled by that ring's ``CTRL.IE``, and FAULT by
``INT_ENABLE.FAULT_IE``. A W1C write and a new event on the same bit in the same
cycle leave the bit set.

Ring registers
--------------

Ring *r* (0 to 7) has its registers at 0x100 + 0x40 *r*.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - SQ_BASE_LO
     - RW
     - 0
     - Submission ring base, bits 31:7
   * - +0x04
     - SQ_BASE_HI
     - RW
     - 0
     - Submission ring base, bits 63:32
   * - +0x08
     - CQ_BASE_LO
     - RW
     - 0
     - Completion ring base, bits 31:4
   * - +0x0C
     - CQ_BASE_HI
     - RW
     - 0
     - Completion ring base, bits 63:32
   * - +0x10
     - SIZE
     - RW
     - 0x0101
     - [3:0] SQ_LOG2, [11:8] CQ_LOG2. Entries are 2^LOG2, LOG2 from 1 to 12. A written value outside 1..12 is replaced by the nearest limit.
   * - +0x14
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] HIGH (priority class), [2] IE (interrupt enable)
   * - +0x18
     - CMD
     - WO
     - 
     - [0] ABORT, [1] RESET. Both bits set act as RESET. Reads 0.
   * - +0x1C
     - STATUS
     - RO
     - 0
     - [0] BUSY (from the pick of a job until its completion record's write response, and after CMD.RESET until RESET_DONE is set), [1] HALTED, [2] RESET_DONE
   * - +0x20
     - SQ_TAIL
     - RW
     - 0
     - [11:0] next entry software will write
   * - +0x24
     - SQ_HEAD
     - RO
     - 0
     - [11:0] next entry the engine will fetch
   * - +0x28
     - CQ_HEAD
     - RW
     - 0
     - [11:0] next entry software will read
   * - +0x2C
     - CQ_TAIL
     - RO
     - 0
     - [11:0] next entry the engine will write

SQ_BASE, CQ_BASE and SIZE can be written only while the ring's ``CTRL.ENABLE``
is 0 and ``STATUS.BUSY`` is 0. Writes at other times are ignored. Pointer
registers hold indices modulo the ring size, and bits above SQ_LOG2 (or CQ_LOG2)
are written as 0.

Rings
=====

Each ring has a submission ring of 128-byte descriptors and a completion ring of
16-byte records in host memory. Entry *i* of the submission ring is at
SQ_BASE + 128 *i* and entry *i* of the completion ring at CQ_BASE + 16 *i*.

* The submission ring is empty when SQ_HEAD equals SQ_TAIL. Software keeps at
  most 2^SQ_LOG2 − 1 entries pending.
* The completion ring has room when (CQ_TAIL + 1) mod 2^CQ_LOG2 differs from
  CQ_HEAD.
* A ring is eligible when the global ENABLE, the ring's ENABLE and
  ``STATUS.INIT_DONE`` are set, it is not halted, it is not empty, it has no job in
  flight, and its completion ring has room. A full completion ring holds only
  its own ring.
* When a context is free and scrubbed, the engine picks an eligible ring, high
  class before low class, with round robin inside each class, and fetches the
  descriptor at SQ_HEAD. SQ_HEAD advances by one when the descriptor's read has
  completed.
* The priority class applies only to this choice. Once a job holds a context it
  competes with the other jobs in flight by round robin, whatever their classes,
  for the array's two chain slots and for the auxiliary ALU. A job that waits
  for a slot is therefore granted one before any other context holds a slot a
  second time, so its wait is at most three other chains, each within its own
  job's watchdog bound (see the architecture note), and a low-class job in
  flight completes beside high-class rings that are always full.
* At most one job per ring is in flight, so completions within a ring are in
  submission order. Across rings the order is free.
* The result is written before the completion record. The completion record is
  written after the result's last write response. CQ_TAIL advances after the
  completion's write response, and the ring's COMP bit is set in the same cycle.

Software writes SQ_TAIL and CQ_HEAD and the engine writes SQ_HEAD and CQ_TAIL,
so a doorbell and the engine's own update never meet on one register. A SQ_TAIL
write is seen by the ring selection from the next cycle.

Abort and reset of one ring
---------------------------

A job is in flight from its ring's pick. ``CMD.ABORT`` clears the ring's
``CTRL.ENABLE`` and ends the ring's job in flight at the next safe point with
status ABORTED. The completion record is written and the context is scrubbed.
An abort that arrives after the job's result write has begun takes effect after
the job has completed with its own status, and only disables the ring.

``CMD.RESET`` does the same, except that the job in flight gets no completion
record. A job whose completion record has already been handed to the memory
master when the reset arrives keeps that record, and the reset completes after
its write. Once that job has ended and its context is released, the ring's pointers
and STATUS.HALTED return to 0 and STATUS.RESET_DONE is set. RESET_DONE clears on
the next CMD write to the ring.

A bus error on a descriptor read completes that slot with BUS_ERROR. A bus
error on a completion write halts the ring (STATUS.HALTED) and does not
advance CQ_TAIL. A halted ring fetches nothing until CMD.RESET.
A descriptor read whose address fails its parity check in the DMA is handled
as a bus error on that read, and a completion record whose address fails its
parity check is written with WSTRB zero and handled as a completion write
error.

The completion engine keeps an inverted copy of its state, and every ring keeps
a parity bit over CQ_TAIL. Both are checked before a completion AW is issued,
and so is the ring's pending reset, which must never be set without its pending
stop. When a check fails, the record is not written, and the ring that waits for
it halts and does not advance CQ_TAIL, as after a bus error on a completion
write. The job's context is released, so software sees the job as lost and
recovers with CMD.RESET. When the state check fails while no ring waits for a
record, the engine returns to idle and nothing is halted.

Descriptor
==========

A descriptor is 128 bytes. Multi-byte fields are little-endian. Unused pointers
and size fields are ignored, and reserved fields must be zero.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0
     - OPCODE
     - 1 MODEXP, 2 CRT, 3 MULTIEXP, 4 MODMUL
   * - 1
     - FLAGS
     - [0] FOLD, [1] R2N, [2] R2P, [3] R2Q (R² supplied), [7:4] reserved
   * - 2
     - WINDOW
     - Window width w, 1 to 5
   * - 3
     - reserved
     - 
   * - 4
     - TAG
     - 32 bits, returned in the completion record
   * - 8
     - N_WORDS
     - 16 bits, s = modulus length in 64-bit words
   * - 10
     - P_WORDS
     - 16 bits, CRT prime p in words
   * - 12
     - Q_WORDS
     - 16 bits, CRT prime q in words
   * - 14
     - reserved
     - 16 bits
   * - 16
     - X_BITS
     - 16 bits, length of X in bits
   * - 18
     - Y_BITS
     - 16 bits, length of Y in bits (MULTIEXP)
   * - 20
     - E_BITS
     - 16 bits, length of e in bits (CRT)
   * - 22
     - reserved
     - 16 bits
   * - 24
     - PTR_RESULT
     - 64-bit address of the result
   * - 32
     - PTR_N
     - Modulus N
   * - 40
     - PTR_A
     - Base A (c for CRT)
   * - 48
     - PTR_B
     - Base B (MULTIEXP, MODMUL)
   * - 56
     - PTR_X
     - Exponent X (dp for CRT)
   * - 64
     - PTR_Y
     - Exponent Y (dq for CRT)
   * - 72
     - PTR_P
     - Prime p
   * - 80
     - PTR_Q
     - Prime q
   * - 88
     - PTR_QINV
     - q^−1 mod p
   * - 96
     - PTR_E
     - Public exponent e
   * - 104
     - PTR_R2N
     - R² mod N with R = 2^(64(s+1)), used when FLAGS.R2N is set
   * - 112
     - PTR_R2P
     - R² mod p with R = 2^(64(P_WORDS+1)), used when FLAGS.R2P is set
   * - 120
     - PTR_R2Q
     - R² mod q with R = 2^(64(Q_WORDS+1)), used when FLAGS.R2Q is set

Operands and results
--------------------

Every operand and the result are big-endian byte strings at any byte address.
The byte at the lowest address is the most significant. Their lengths follow
from the size fields.

.. list-table::
   :header-rows: 1

   * - Value
     - Bytes
   * - N, A, B, c, R² mod N, result
     - 8 s
   * - X, Y, e
     - ceil(X_BITS / 8), ceil(Y_BITS / 8), ceil(E_BITS / 8)
   * - p, dp, qinv, R² mod p
     - 8 P_WORDS
   * - q, dq, R² mod q
     - 8 Q_WORDS

An exponent string may hold bits above its stated length. They are ignored.
The result is written only when the job completes with OK, and then exactly its
8 s bytes are written. The two exceptions begin after the first result AW (a
write error, and an uncorrectable staged word, under Detection and recovery).
Nothing else in memory is written except the completion record.

Jobs
====

.. list-table::
   :header-rows: 1

   * - Opcode
     - Result
     - Operands read
   * - MODEXP
     - A^X mod N
     - N, A, X, R² mod N if R2N
   * - CRT
     - c^d mod N, computed from p, q, dp, dq, qinv and verified as s^e mod N = c
     - p, q, dp, dq, qinv, N, e, c, and each R² whose flag is set
   * - MULTIEXP
     - A^X · B^Y mod N
     - N, A, B, X, Y, R² mod N if R2N
   * - MODMUL
     - A · B mod N
     - N, A, B, R² mod N if R2N

A result is fully reduced (below N). Jobs of equal opcode, sizes, window and
flags take the same number of cycles whatever the values of their operands,
unless they complete with an error. MULTIEXP accepts w = 3 to 5 and runs them on
the w = 2 joint table, because a joint table for larger w does not fit the
32-entry table of a context. MODEXP with N_WORDS = 64 runs w = 5 on the w = 4
table, because 32 entries of 65 words do not fit the bank that holds the table.
The result is the same.

The FOLD flag computes with folding reduction for N = 2^k − c, where k is the
bit length of N and c is below 2^32. It is accepted with MODEXP, MULTIEXP and
MODMUL. The result is the same as without FOLD.

Every reduction in folding mode is exactly three folds, so the schedule depends
on the sizes only. Three folds bring any product of two values below 2N back
below 2N when k ≥ 2 m + 2, where m is the bit length of c. A modulus with a
longer c would need a number of folds that grows without bound as m approaches
k, so it is rejected with FOLD_FORM (argument check 8). Every modulus of 66 bits
or more with c below 2^32 is accepted. For a one-word modulus of k bits the
accepted c are those below 2^((k − 2)/2), rounded down to a whole bit length
(for k = 64, c below 2^31).

Folding mode uses no R². A job with FOLD and FLAGS.R2N set still reads R² mod N
at PTR_R2N, and its value does not change the result.

When an R² flag is clear the engine computes that value itself. The supplied
value must be correct. A wrong supplied R² gives a wrong result or, for CRT,
FAULT_VERIFY or FAULT_RANGE after the retry. A value of R² mod p or R² mod q
that is congruent to the right one and below twice the prime gives the right
result.

Argument checks
---------------

The checks are listed below in the order of their status, and the first that
fails gives the status. Checks 1 and 2 use the descriptor alone, before any
operand is read. Checks 4 to 8 run on the loaded operands, all of them every
time. Each starts as soon as the loads of the operands it reads have answered,
so they overlap the later loads, and the status is given after every load has
answered and every check has run.

A job in which any of checks 4 to 8 fails runs all of them once more. If the
second run fails the same checks, the status is given. If it does not, the
attempt fails with a verification detection (CNT_VERIFY) and is retried, so a
single upset cannot end a valid job with an argument status. A passing job runs
the checks once, so its time depends only on its sizes, and a failing job's
time depends on its sizes and on the checks being run twice.

.. list-table::
   :header-rows: 1

   * - #
     - Status
     - Condition
   * - 1
     - BAD_OPCODE
     - OPCODE not 1 to 4, a reserved FLAGS bit set, FOLD with CRT, or a reserved byte or field nonzero
   * - 2
     - BAD_SIZE
     - WINDOW not 1 to 5, or a size field used by the opcode out of range (below)
   * - 3
     - BUS_ERROR
     - SLVERR or DECERR on any operand read
   * - 4
     - BAD_SIZE
     - The top word of N (or p, q) is zero, or N (or p, q) is below 3
   * - 5
     - EVEN_MODULUS
     - N, p or q even
   * - 6
     - ZERO_EXPONENT
     - X, Y, dp, dq or e equal to zero
   * - 7
     - BASE_RANGE
     - A, B or c not below N
   * - 8
     - FOLD_FORM
     - FOLD set, and c = 2^k − N ≥ 2^32 or k < 2 m + 2 (k the bit length of N, m that of c)

Size ranges used by check 2:

.. list-table::
   :header-rows: 1

   * - Opcode
     - Fields and ranges
   * - MODEXP
     - N_WORDS 1 to 64, X_BITS 1 to 4096
   * - MULTIEXP
     - N_WORDS 1 to 64, X_BITS and Y_BITS 1 to 4096
   * - MODMUL
     - N_WORDS 1 to 64
   * - CRT
     - P_WORDS and Q_WORDS 1 to 32, N_WORDS equal to P_WORDS + Q_WORDS or one less, E_BITS 1 to 4096

Status codes
------------

.. list-table::
   :header-rows: 1

   * - Value
     - Name
     - Meaning
   * - 0
     - OK
     - Result written
   * - 1
     - BAD_OPCODE
     - Argument check 1
   * - 2
     - BAD_SIZE
     - Argument check 2 or 4
   * - 3
     - EVEN_MODULUS
     - Argument check 5
   * - 4
     - ZERO_EXPONENT
     - Argument check 6
   * - 5
     - BASE_RANGE
     - Argument check 7
   * - 6
     - FOLD_FORM
     - Argument check 8
   * - 7
     - BUS_ERROR
     - SLVERR or DECERR on a descriptor, operand or result access of the job
   * - 8
     - FAULT_RESIDUE
     - Residue check, the row-count check of a product, a load check or the held descriptor's parity failed in both attempts
   * - 9
     - FAULT_RANGE
     - Range check failed in both attempts
   * - 10
     - FAULT_VERIFY
     - CRT verification, or the rerun of a failed argument check, failed in both attempts
   * - 11
     - FAULT_ECC
     - Uncorrectable store or staging error or a failed store command check in both attempts, or either of them after release
   * - 12
     - FAULT_WATCHDOG
     - Watchdog expired, or the fault manager's control copies disagreed, in both attempts
   * - 13
     - ABORTED
     - Ended by CMD.ABORT

A fault status names the first detection of the failing attempt. A bus error on
an operand read is reported only after every outstanding response of the job
has arrived.

Detection and recovery
----------------------

An attempt of a job fails on a residue or row-count mismatch, a range
violation, a CRT verification mismatch, an argument check whose rerun
disagrees, a double-bit error in the operand store
or the result staging buffer, or a watchdog expiry. The first failed attempt is
restarted once, and the completion then carries RETRIED. The restart uses the
operands in the store only when every load of the attempt had answered before
the context was stopped, and otherwise loads every operand again. A second
failed attempt completes with the status of its first detection and writes no
result.

The release point is the cycle in which the DMA commits the first result AW,
which is the cycle before that AW's AWVALID rises. Before it, the result is
checked on its way out of the store:

* Every word read into the DMA's staging buffer is summed mod 2^16 − 1 after
  SECDED correction and compared with the residue that the auxiliary ALU
  checked when it wrote the job's result (the final subtraction, or the last
  modular addition of a CRT job). A mismatch, or a release in an attempt that
  has not written its final result, is a residue detection.
* Every staged word keeps its own SECDED code, which is decoded as the beats are
  formed. A single-bit error is corrected and counted in CNT_ECC_COR. A
  double-bit error is a double-bit detection.

* The group and carry registers after the staging decoders keep a parity bit
  per byte, the W beat keeps the byte parity it was formed with, and the
  store's address, length, lane and offset registers carry parity or an
  address sum. A failure is handled as a double-bit error in a staged word.

Either detection before the release point fails the attempt with no result
byte written. From the release point on, the burst always finishes:

* A double-bit error in a staged word, or a failed store command or beat check,
  found after the release point gives WSTRB zero on that beat and on every
  later beat of the result. The job completes with FAULT_ECC and is not
  retried. The bytes written before it are bytes of the correct result.
* Any other detection or abort from the release point on is not acted on and
  not counted, and the job completes with its own status. A ring reset from the
  release point on lets the result write finish and drops the completion
  record, unless the record has already been handed to the memory master.

A detection one cycle before the release point still stops the context in
time, and no byte of the result is written.

When a context is stopped after a detection and an abort or ring reset for its
ring arrives before the job has ended, the job ends with ABORTED (or with no
completion record for a ring reset) and no further attempt starts. RETRIED is
set only if a restart had already happened. A stop of a context with no
detection behind it is treated as a watchdog expiry of that attempt.

Every operand load is checked before it answers. The residue mod 2^16 − 1 of
the string bytes as they leave the read queue must equal the residue of the
words that the store accepted, the addresses written must be the load's own,
and the read commands must pass their parity and address checks. A failure
is a residue detection of the attempt, and the retry loads every operand
again. It is held until the context stops, so a load that ends before the
watchdog has started is still counted.

Each context keeps the descriptor it runs with, with parity on every pointer,
on the size and opcode fields and on the parameters decoded from them. A
mismatch while the job runs is a residue detection. The retry runs with the
same copy and fails again, so the job completes with FAULT_RESIDUE and
RETRIED and writes no result. PTR_RESULT reaches the DMA with its parity
bit, and a mismatch there is handled as a failed store command check.

A bus error on an operand read and a detection in the same attempt are
resolved in favour of the detection. The retry then loads every operand again,
and BUS_ERROR is reported if the read fails again.

Each failed attempt adds one count, to the counter of the detection that gives
its status, and sets INT_STATUS.FAULT. When several detections of one context
arrive in the same cycle, the status and the count follow this order:
double-bit error, range, residue, verification, watchdog. A detection that
arrives in the same cycle as an abort or ring reset is counted and sets FAULT,
and the job still ends as aborted. Detections while the context is stopped
(after an earlier detection, an abort or a ring reset), and detections after
release other than a staged double-bit error, are not counted and do not set
FAULT. The watchdog does not count while the context is stopped. It also
pauses while a load of the job waits in the memory master and another job's
load is ahead of it or a descriptor read is in the memory master, and while a
store of the job waits and another job's store is in progress or a completion
write is in the memory master. The pause ends once that read or write side of
the memory master has held a transfer for WD_ALLOW or 1,024 cycles, whichever
is more, with no new AR or AW and no handshake, and it resumes with the next
one. A valid job gets no watchdog detection from a memory that finishes every
burst, from the cycle its AR or AW is valid to its last response, in fewer than
WD_ALLOW cycles, whatever the backpressure within that time. A write to
WD_ALLOW applies from the next cycle, to the bursts offered after it and to the
pause, so while jobs run with WD_ALLOW being changed, the memory must meet the
smallest value in force.
CNT_ECC_UNC is the exception to all of this, since it counts every
store read and staged word with a double-bit error and every store access to a
context while it is scrubbed.

The fault manager keeps two copies of each context's job state, held abort and
scrub request, with a parity bit on the first copy of the job state. A single
flip in them never aborts a job, never scrubs a context that holds a job and
never stops the job state from advancing. When the copies of a context that
holds a job disagree, the attempt fails as a watchdog detection. It counts in
CNT_WDOG, sets FAULT and is retried, and a second failure ends the job with
FAULT_WATCHDOG. Note that a flip that clears one copy of a held abort drops
that abort, so the job is retried and completes with its own result and
RETRIED instead of ABORTED.

The residue class includes every row and beat check of the array: the row count
of a product, the beat counts at the wrap FIFO's entry and at element 0, and the
wrap FIFO's consistency check. They count in CNT_RESIDUE and end a second
attempt with FAULT_RESIDUE.

Completion record
=================

A completion record is 16 bytes, little-endian.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0
     - TAG
     - 32 bits, copied from the descriptor (0 when the descriptor read failed)
   * - 4
     - INDEX
     - 16 bits, the submission ring index of the descriptor
   * - 6
     - STATUS
     - 8 bits, status code
   * - 7
     - FLAGS
     - [0] RETRIED, other bits 0
   * - 8
     - CYCLES
     - 32 bits, saturating
   * - 12
     - reserved
     - 0

CYCLES counts from the descriptor's AR handshake to the cycle in which the
block forms the completion record. It is never more than the number of cycles
from the descriptor's AR handshake to the completion's AW handshake, and at most
32 less as long as the memory holds off no channel for more than 16 cycles at a
time.

Memory master
=============

* Every burst is INCR with AxSIZE = 4 (16 bytes), AxLEN at most 15, and never
  crosses a 4 KB boundary. AxID is 0, AxLOCK 0, AxCACHE 0b0010, AxPROT 0b000 and
  AxQOS 0.
* Read and write responses are therefore returned in order. The block accepts
  any number of cycles of backpressure on every channel and holds every
  VALID-qualified payload stable until its handshake.
* Descriptor reads are one 8-beat burst at a 128-byte aligned address.
  Completion writes are one beat with all 16 strobes set.
* An operand read covers the 16-byte beats that hold its bytes. Several read
  bursts can be in flight.
* A result write covers the beats that hold its bytes, with WSTRB set for
  exactly those bytes. WVALID of a burst rises only after its AW handshake.
* SLVERR and DECERR are handled alike. A read error on a descriptor completes
  that slot with BUS_ERROR. A read error on an operand ends the job with
  BUS_ERROR once every outstanding response of the job has arrived. A write
  error on a result ends the job with BUS_ERROR after every issued beat.

The error registers sit behind an APB3 slave on the core clock, with a 12-bit
byte address and 32-bit data. Every access completes in its first access
cycle (``apb_pready`` high), except while ``rst_n`` is low and in the first
cycle after its release. An access to an address that is not in the map below,
unaligned ones included, completes with ``apb_pslverr`` and has no effect.
Reserved bits read as zero and ignore writes, and a write to a read-only
register is ignored without an error.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x524E0101``
     - Block identifier
   * - ``0x004``
     - ``CTRL``
     - RW
     - ``0x0``
     - Interrupt enable per error kind and the dispatch reserve
   * - ``0x008``
     - ``STATUS``
     - W1C
     - ``0x0``
     - Sticky error kinds and the log valid bit
   * - ``0x00C``
     - ``CNT_CORR``
     - RW
     - ``0x0``
     - Corrected errors of the integer register file
   * - ``0x010``
     - ``CNT_UNCORR``
     - RW
     - ``0x0``
     - Uncorrected errors of the integer register file, scrub results
       included
   * - ``0x014``
     - ``CNT_PARITY``
     - RW
     - ``0x0``
     - Payload parity errors
   * - ``0x018``
     - ``LOG_CLEAR``
     - WO
     - ``0x0``
     - Clears the first-error log
   * - ``0x01C``
     - ``LOG_INFO``
     - RO
     - ``0x0``
     - First error: kind, port, entry, ROB index and thread
   * - ``0x020``
     - ``LOG_DATA``
     - RO
     - ``0x0``
     - First error: register, its file and syndrome
   * - ``0x024``
     - ``CNT_FP_CORR``
     - RW
     - ``0x0``
     - Corrected errors of the FP register file
   * - ``0x028``
     - ``CNT_FP_UNCORR``
     - RW
     - ``0x0``
     - Uncorrected errors of the FP register file, scrub results included

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - ``ID``
     - 31:16
     - ``BLOCK``
     - RO
     - ``0x524E``
   * - ``ID``
     - 15:8
     - ``MAJOR``
     - RO
     - Major release, 1
   * - ``ID``
     - 7:0
     - ``MINOR``
     - RO
     - Minor release, 1
   * - ``CTRL``
     - 0
     - ``IE_ECC_SINGLE``
     - RW
     - Interrupt on ``STATUS.ECC_SINGLE``
   * - ``CTRL``
     - 1
     - ``IE_ECC_DOUBLE``
     - RW
     - Interrupt on ``STATUS.ECC_DOUBLE``
   * - ``CTRL``
     - 2
     - ``IE_PARITY``
     - RW
     - Interrupt on ``STATUS.PARITY``
   * - ``CTRL``
     - 3
     - ``IE_SCRUB_DOUBLE``
     - RW
     - Interrupt on ``STATUS.SCRUB_DOUBLE``
   * - ``CTRL``
     - 12:8
     - ``RESERVE``
     - RW
     - Entries per partition kept for each thread at dispatch, 0 turns the
       reserve off (see below)
   * - ``STATUS``
     - 0
     - ``ECC_SINGLE``
     - W1C
     - An operand read found a correctable register-file error
   * - ``STATUS``
     - 1
     - ``ECC_DOUBLE``
     - W1C
     - An operand read found an uncorrectable register-file error
   * - ``STATUS``
     - 2
     - ``PARITY``
     - W1C
     - A payload read failed its parity check
   * - ``STATUS``
     - 3
     - ``SCRUB_DOUBLE``
     - W1C
     - The scrub read of a register found an uncorrectable error
   * - ``STATUS``
     - 8
     - ``LOGGED``
     - W1C
     - The log holds an error. Writing 1 clears the log.
   * - ``CNT_*``
     - 15:0
     - ``COUNT``
     - RW
     - Saturating count at ``0xFFFF``. Any write clears it.
   * - ``LOG_CLEAR``
     - 0
     - ``CLEAR``
     - WO
     - Writing 1 clears the log. Reads as zero.
   * - ``LOG_INFO``
     - 2:0
     - ``KIND``
     - RO
     - 1 correctable, 2 uncorrectable, 3 parity, 4 scrub uncorrectable
   * - ``LOG_INFO``
     - 7:4
     - ``PORT``
     - RO
     - Issue port, in partition order (ALU0 up, then MDU at ``NUM_ALU``,
       AGU0, AGU1, STD and FPU), 0 for a scrub. With four ALU ports the MDU
       is 4 and the FPU is 8, with two ALU ports the MDU is 2 and the FPU is
       6.
   * - ``LOG_INFO``
     - 12:8
     - ``ENTRY``
     - RO
     - Scheduler entry of the micro-op, 0 for a scrub
   * - ``LOG_INFO``
     - 23:16
     - ``ROB_IDX``
     - RO
     - ROB index of the micro-op, 0 for a scrub
   * - ``LOG_INFO``
     - 24
     - ``THREAD``
     - RO
     - Thread of the micro-op, 0 for a scrub
   * - ``LOG_INFO``
     - 31
     - ``VALID``
     - RO
     - Same as ``STATUS.LOGGED``
   * - ``LOG_DATA``
     - 7:0
     - ``REG``
     - RO
     - Physical register of an ECC error, its index in its file, 0 for
       parity
   * - ``LOG_DATA``
     - 15:8
     - ``SYNDROME``
     - RO
     - Syndrome of an ECC error, 0 for parity
   * - ``LOG_DATA``
     - 16
     - ``FP``
     - RO
     - 1 when ``REG`` is in the FP register file, 0 for the integer file
       and for parity

``LOG_INFO`` and ``LOG_DATA`` read as zero while the log is empty. For an
ECC error of an FP op the log names the source register that the event
logs, which may be its integer source. A scrub log names the scrubbed
register and its file. In a one-thread build (``PARAMS=min``)
``CTRL.RESERVE`` and ``LOG_INFO.THREAD`` read as zero and ignore writes.

Dispatch reserve
~~~~~~~~~~~~~~~~

The two threads share every scheduler partition, and ``CTRL.RESERVE`` keeps
some entries of each partition for each thread, so that a thread stalled on a
long miss cannot fill a partition and lock the other thread out of it. The
effective reserve of partition ``p`` is

``R_p = min(CTRL.RESERVE, entries_p / 2, entries_p - 6)``

where ``entries_p`` is the size of the partition and 6 is the dispatch width,
so two reserves fit in a partition and a thread alone can always place a whole
group. With the default sizes the limit is 12 for an ALU partition, 10 for an
AGU partition and 8 for the MDU and store-data partitions, and it is 2 in a
partition of 8 entries. A value of zero turns the reserve off, and dispatch
then behaves as the shared scheduler. The reserve applies also while the other
thread holds nothing, so it is meant to be set while both threads run. The
performance figures are measured with the reset value.

Dispatch does not give a thread an entry of partition ``p`` that would leave
fewer free entries than ``R_p`` minus the entries the other thread already
holds or has in the second dispatch stage there. The reserve leaves ``CTRL``
on a flop, so dispatch uses a new value from the cycle after the access cycle
of the write.

Counting and logging
~~~~~~~~~~~~~~~~~~~~

Error events are registered once on their way to the counters, ``STATUS``
and the log. An operand error or a payload parity error of a micro-op whose
execute cycle is ``E`` updates them at the end of ``E + 2``, so an APB read
whose access cycle is ``E + 3`` is the first to see it, and ``cls_irq`` rises
in ``E + 3``. A scrub result updates them at the end of the cycle after the
scrub's write.

A micro-op reports the errors of its operand reads when it is still in the
cluster at the end of its execute cycle, that is, not killed, flushed or
cancelled by then. A kill or flush in ``E + 1`` does not take the report back.
An ALU or MDU micro-op that a cancel removed in register read or in execute
still reports the single-bit errors of its reads, in the same cycle as if it
had not been removed, with the replay bit clear. It reports nothing when it
was selected again in the cycle after the cancel, because the reissue then
reports them, and nothing for a double-bit or parity finding. A micro-op
removed by a kill or flush reports nothing, and its registers are scrubbed
only if another micro-op finds them.

An event has one kind and names every source register in which it found a
single-bit error, whatever its kind. A register tag carries its file, and
each file has its own pair of register-file counters. The counters add:

* ``CNT_CORR`` and ``CNT_FP_CORR``, one for every register of their file so
  named, so a micro-op with single-bit errors in two registers adds two, and
  so does one with a payload parity error and single-bit errors on both
  sources. An FP op with single-bit errors on an integer and an FP source
  adds one to each.
* ``CNT_UNCORR`` and ``CNT_FP_UNCORR``, one for every event of kind
  uncorrectable or scrub uncorrectable whose logged register is in their
  file.
* ``CNT_PARITY``, one for every event of kind parity.

A micro-op with a double-bit error on one source and a single-bit error on
the other therefore adds one to the uncorrected counter of the first
register's file and one to the corrected counter of the second's. Any
named register sets ``STATUS.ECC_SINGLE`` beside the bit of the event's own
kind. The log takes the event's kind, register and syndrome, so a register
named only for the count is never logged.

Each file has its own scrub engine, and each adds an event only when its own
read finds an uncorrectable word. A corrected scrub is not counted again,
because the operand read that queued it was already counted. A register with one flipped bit is counted
once for every micro-op that finds it on the normal path before its scrub
lands. A micro-op that reissues on the corrected path does not count again
the registers it was reissued for, so one flip read by one consumer counts
once. A single-bit error that it finds on its other source is new, and is
counted and scrubbed. A micro-op whose read a cancel removed and which
reported a register is reissued on the corrected path in the same way and
does not count it again. The count is one for every micro-op that names the
register, so two micro-ops that read one flipped register count two.

``cls_irq`` is high while any ``STATUS`` kind bit is set together with its
``CTRL`` enable. It follows the registers without delay, so it rises in the
cycle after the ``STATUS`` update or the ``CTRL`` write that sets it.

The syndrome is the XOR of the stored check bits with the check bits computed
from the stored data. Check bit ``i`` covers the data bits whose column in the
Hsiao table (``rn_secded_pkg``) has bit ``i`` set, so a flipped check bit ``i``
gives syndrome ``1 << i`` and a flipped data bit gives that bit's odd-weight
column.

The log takes the first error after it was last cleared, and holds it until it
is cleared again.

Where requests meet
~~~~~~~~~~~~~~~~~~~

An APB write and the events that update the registers at the end of its
access cycle (those of micro-ops that executed two cycles before it, or of
a scrub that wrote in the cycle before it) meet as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Several errors update the registers in one cycle
     - Every one is counted. The one on the lowest port is logged, and the
       scrub engines come after every port, the integer file's first.
   * - Write 1 to a ``STATUS`` bit in the cycle an error of that kind updates
       the registers
     - The bit stays set.
   * - Write to a counter in the cycle errors it counts update the registers
     - The counter holds the number of those errors.
   * - Log clear in the cycle an error updates the registers
     - The new error is logged.
   * - Errors that would take a counter past ``0xFFFF``
     - The counter stays at ``0xFFFF`` until it is written.

Design review
=============

The architecture was reviewed before design work by reading it against ordinary
operation, limits, errors and mode changes, and budgets (rows 1 to 17). A
second reading of the architecture and the requirements added three cases
(S1 to S3). The change from scrub-wait replay to in-line correction, together
with the registered flush and the write-slot give-back, was reviewed again
before its RTL (rows 18 to 22). The registered flush and the give-back held up
in every case that review worked through. The change that takes the kill off
the select path, keeps the scrub queue across a flush, counts new errors seen
on the corrected path and registers error events before the counters was
reviewed together with the plan for two hardware threads (rows 23 to 27). The
kill change held up in every case worked through, because a launch of a killed
op reaches the CAMs and the register status by the next cycle, and a reused tag
cannot reach the second dispatch stage before the cycle after that. The
cases that review worked through for the kill are run by ``kill_select``,
``kill_reuse`` and ``kill_cancel``. Each row gives the failing case, its
severity, the fix now in the microarchitecture, and the test or run that
covers it. Test names are runs of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An ALU op with a flipped operand and a clean sibling selected in the
       same cycle share a read epoch. The epoch cancel reverts the sibling's
       dependents, but the sibling completes and never broadcasts again, so
       they hang.
     - Serious
     - Only errors on ALU ops cancel an epoch. A cancelled epoch squashes and
       reverts every ALU op selected in that cycle, so each broadcasts again.
       Only the erring op gets fix bits. A sibling branch's resolution is
       dropped.
     - ``ecc_single`` (epoch sibling rounds), unit ``alu``
   * - 2
     - A group taken from rename in the kill or clear cycle keeps the killed
       or cleared bit.
     - Serious
     - Masks are applied at capture and in every cycle in DS1 and DS2.
       Rename's output in cycle ``c`` reflects kills and clears through
       ``c - 1``.
     - ``dispatch_races``, unit ``dispatch``
   * - 3
     - A multiply and the divider book the same MDU slot in one cycle, and a
       multiply stream starves the divider.
     - Serious
     - The divider claims ``t + 3`` to ``t + 5`` or ``t + 8`` on, never
       ``t + 6`` or ``t + 7``, and holds its result until its slot.
     - ``mdu_mix``, unit ``mdu``
   * - 4
     - With fewer than eight tracker slots, two AGU ports over-subscribe the
       tracker and a load broadcasts without a slot.
     - Serious
     - Registered budget. One port needs one free slot and the other two.
     - ``tracker_budget``, unit ``agu``, ``make model``
   * - 5
     - Store data with a flipped operand is sent before its syndrome can stop
       it, and again after the replay.
     - Minor
     - The EX syndrome gates the store-data send.
     - ``ecc_single`` (store data)
   * - 6
     - The issue bound fails if ready ignores port conditions (a lone ready
       load behind a pending fill).
     - Minor
     - Eligible is defined once, with port conditions. The bound counts only
       cycles with the port open.
     - ``make formal``, bound checker of ``rn_sched_part``
   * - 7
     - Serial steering of six ops does not fit DS1.
     - Serious
     - Parallel steering from the start-of-cycle snapshot.
     - ``make synth``
   * - 8
     - The layout build is near 200,000 cells.
     - Serious
     - The layout runs whole first and falls back to unit by unit from one
       configuration and SDC.
     - ``make pnr`` (whole, no fallback)
   * - 9
     - 3.9 issues per cycle needs four ALU ports.
     - Minor
     - Measured in the default and max builds. The others report a figure.
     - ``alu_throughput``
   * - 10
     - Kill to credit has no slack for reuse in the second cycle.
     - Minor
     - The one-hot kill mask is registered in EX and the killed count is part
       of the free count.
     - ``branch_mispredict``
   * - 11
     - The scrub engine turns a double-bit error into clean wrong data.
     - Serious
     - The engine acts on its own read. It writes only a single-bit
       correction and logs a double-bit word without writing it.
     - ``ecc_double``, unit ``prf``
   * - 12
     - A load not sent because of an uncorrectable base or a parity error
       never completes and leaks its tracker slot.
     - Serious
     - The AGU answers it as a hit with the machine-check flag and the slot
       is confirmed.
     - ``ecc_double`` (min build), unit ``agu``
   * - 13
     - A fill notice in the cycle of its own load's cancel loses the only
       wakeup.
     - Serious
     - A cancel acts on start-of-cycle state and a same-cycle wakeup that
       misses it wins. The bus is a register, so a notice taken in the cancel
       cycle is compared a cycle later. The rule still decides a wakeup of one
       source in the cancel cycle of the other.
     - ``load_cases``, ``load_miss_chain``, ``make model``
   * - 14
     - An early-out divide broadcasts before its operands are checked.
     - Serious
     - The divider launches no earlier than ``S + 3``.
     - ``ecc_single`` (divide operands), unit ``mdu``
   * - 15
     - A scrub writes an old value over a reused register.
     - Serious
     - One queue entry per register, writes only on a single-bit syndrome,
       dropped on a normal write in any cycle from its read to its write. The
       queue was first cleared on a flush, and is now kept across it.
     - ``ecc_single`` (wrong-path readers), unit ``prf``
   * - 16
     - One hold bit per entry breaks the delay bound when both sources have
       errors.
     - Minor
     - A hold bit per source, released by the scrub of that register. Since
       replaced by in-line correction with a fix bit per source, so no op
       waits for a scrub.
     - ``ecc_single`` (both sources)
   * - 17
     - Reset leaves every register not ready and every credit empty.
     - Minor
     - Reset gives the post-flush state.
     - ``reset_traffic``, ``apb_regs``
   * - S1
     - A consumer held for an error whose scrub finds the word already
       corrected (a second reader of the register) is never released.
     - Serious
     - Every end of a scrub released all holds on its register. Superseded by
       in-line correction, under which nothing waits for a scrub.
     - ``ecc_single`` (two readers), ``make model``
   * - S2
     - With four tracker slots, replaying loads on AGU0 hold the budget at one
       and starve the oldest ready load on AGU1 forever.
     - Serious
     - The two budget thresholds swap between the AGU ports every cycle by a
       registered bit.
     - ``tracker_budget``, unit ``agu``, ``make model``
   * - S3
     - Three register errors found in one cycle delay the last consumer by six
       cycles, over the five-cycle target, because the scrub engine has one
       port.
     - Serious
     - In-line correction: every read port corrects its own words on the
       corrected path, so every consumer is five cycles late whatever the
       number of errors.
     - ``ecc_three_regs``, ``ecc_all_ports``
   * - 18
     - The late tag launch of a corrected ALU op escapes the cancel of its own
       cycle, so a dependent completes with a stale operand when the load's
       slot is reused.
     - Serious
     - The late launch applies the cancel and confirm of ``S' + 1`` and is
       dropped when the op is squashed.
     - Unit ``sched_part``, ``make formal``, ``ecc_corr_shadow`` (case not
       reachable at the ports, listed)
   * - 19
     - A corrected load on AGU1 oversubscribes the tracker with four slots.
     - Serious
     - The budget charges a corrected load as selected in both ``S'`` and
       ``S' + 1``.
     - ``ecc_corr_review`` (min build), unit ``agu``, ``make model``
   * - 20
     - Closed select cycles stack, so two readers of one flipped register in
       one partition are six cycles late, and a corrected multiply loses its
       slot to a far divider claim.
     - Serious
     - In ``S' + 1`` the port may still grant another entry with fix bits,
       and a corrected multiply takes back a divider slot claimed as
       ``t + 8`` or later.
     - ``ecc_readers``, unit ``mdu``, ``make model``
   * - 21
     - The single-bit syndrome still gates sends and resolutions on the
       corrected path, so a store never gets its data when its register's
       scrub is delayed.
     - Serious
     - On the corrected path only a double-bit or parity error suppresses
       the LSU request, the store data and the resolution.
     - ``ecc_corr_review``, ``ecc_scrub``
   * - 22
     - The RC record holds no shadow, so a bit cancelled in RC is missed.
     - Minor
     - RC is a full stage record with shadow and branch mask.
     - Units ``alu``, ``mdu`` and ``agu`` (cancel in RC), ``ecc_corr_shadow``
       (case not reachable at the ports, listed)
   * - 23
     - With two threads, a thread priority in select holds back a corrected
       op of one thread behind younger eligible ops of the other, so it
       executes six cycles late, and breaks the issue bound.
     - Serious
     - Select stays oldest-first over both threads from the shared age
       matrix. Fairness against one thread filling a partition is a
       per-thread reserve of entries at dispatch.
     - Not built yet. Two hardware threads come with the next feature, whose
       tests cover this row.
   * - 24
     - With two threads, a thread priority starves a divide of one thread
       behind the other thread's divides and multiplies.
     - Serious
     - The same oldest-first select.
     - Not built yet, as row 23.
   * - 25
     - A flush of one thread swallows the other thread's kill, clear and
       cancel of the same cycles, so a consumer completes with undefined data
       and branch tags leak.
     - Serious
     - Every precedence of a flush holds for the flushed thread only.
       Resolutions carry their thread.
     - Not built yet, as row 23.
   * - 26
     - A scrub that takes a third cycle writes an old value into a register
       that a new producer wrote in the middle cycle.
     - Serious
     - The drop guard covers every cycle from the scrub's read to its write.
     - ``scrub_rewrite`` (writes at each offset of the scrub), unit ``prf``
   * - 27
     - The corrected reissue finds the flip that sent it there again and
       counts it a second time.
     - Minor
     - On the corrected path only sources without a fix bit are counted and
       queued.
     - ``ecc_corr_new_flip``, units ``alu``, ``mdu`` and ``agu``

The failing cases of rows 18 and 22 cannot be built at the ports of the
cluster as it stands. An entry gets its fix bits in R1 of an op that
executed, and every bit that op inherited has resolved by its first EX cycle,
so the sources of a corrected op are final and its shadow is empty when it is
granted again. We kept both fixes, because they cost little and keep the
corrected path safe against a later change of that rule. The partition's unit
testbench and proof drive the late launch into a cancel, kill and flush
directly, and the port testbenches cancel records in RC.

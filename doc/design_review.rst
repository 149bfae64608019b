Design review
=============

The architecture was reviewed before design work by reading it against ordinary
operation, limits, errors and mode changes, and budgets. A second reading of
the architecture and the requirements added three cases. Each row gives the failing
case, its severity, the fix now in the microarchitecture, and the test or run
that covers it. Test names are runs of ``make test``.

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
       Only the erring op is held. A sibling branch's resolution is dropped.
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
     - The divider claims ``t + 3`` to ``t + 5`` or ``t + 7`` on, never
       ``t + 6``, and holds its result until its slot.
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
       dropped on a normal write in its read or write cycle, queue cleared on
       flush.
     - ``ecc_single`` (wrong-path readers), unit ``prf``
   * - 16
     - One hold bit per entry breaks the delay bound when both sources have
       errors.
     - Minor
     - A hold bit per source, released by the scrub of that register.
     - ``ecc_single`` (both sources)
   * - 17
     - Reset leaves every register not ready and every credit empty.
     - Minor
     - Reset gives the post-flush state.
     - ``reset_traffic``, ``apb_regs``
   * - 18
     - A consumer held for an error whose scrub finds the word already
       corrected (a second reader of the register) is never released.
     - Serious
     - Every end of a scrub releases all holds on its register, whatever the
       result. An error reported while a scrub ends queues a new one.
     - ``ecc_single`` (two readers), ``make model``
   * - 19
     - With four tracker slots, replaying loads on AGU0 hold the budget at one
       and starve the oldest ready load on AGU1 forever.
     - Serious
     - The two budget thresholds swap between the AGU ports every cycle by a
       registered bit.
     - ``tracker_budget``, unit ``agu``, ``make model``
   * - 20
     - Three register errors found in one cycle delay the last consumer by six
       cycles, over the five-cycle target.
     - Minor
     - None yet. Known issue, see the README.
     - ``ecc_three_regs`` (fails, known issue)

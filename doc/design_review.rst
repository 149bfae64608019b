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
reviewed together with the plan for two hardware threads (rows 23 to 27).
The detailed two-thread rules of the specification, and then the dispatch
front that one of its findings called for, were reviewed before their RTL
(rows 28 to 37). The change that forwards the scrub's write to the
read ports and clears fix bits when the scrub has written was reviewed before
its RTL (rows 38 to 41). The rule that checks the reads of an op removed by a
cancel, with its entry hold, was reviewed before its RTL (rows 42 to 47). The
floating-point partition was reviewed before its RTL, together with the fix
bits of an op that a cancel removes while its own check finds an error (rows
48 to 52). The rule that lets corrected reissues and the ops of their epoch
cancel go first in select, with the load-port passes that go with it, was
reviewed before its RTL against the requirements alone (rows 53 to 59). The
notice age and the kept charge, which let the loads of an epoch cancel pass a
pending fill notice and the load budget, were reviewed the same way (rows 60
to 66), and the five-cycle window that bounds the kept charge and gives the
port the budget first was reviewed twice more (rows 67 to 71). The plan at first shared one register file between integer and
FP registers and had a two-cycle class of short FP ops with a read epoch. The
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
     - Unit ``sched_part``, ``make formal``, ``ecc_corr_shadow`` (the late
       launch in the miss cycle with the slot reused by a hitting load)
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
       (a miss cancelling a corrected issue in RR and in RC)
   * - 23
     - With two threads, a thread priority in select holds back a corrected
       op of one thread behind younger eligible ops of the other, so it
       executes six cycles late, and breaks the issue bound.
     - Serious
     - Select stays oldest-first over both threads from the shared age
       matrix. Fairness against one thread filling a partition is a
       per-thread reserve of entries at dispatch.
     - ``smt_corr_bound`` (a corrected op among younger eligible ops of the
       other thread, five cycles late), ``smt_fair_select``, unit
       ``sched_part`` and its thread checker (every grant the oldest eligible
       entry, issue bound with entries of both threads)
   * - 24
     - With two threads, a thread priority starves a divide of one thread
       behind the other thread's divides and multiplies.
     - Serious
     - The same oldest-first select.
     - ``smt_div_bound`` (both threads streaming divides and multiplies,
       and a short divide whose slot a multiply of the other thread holds),
       unit ``mdu``
   * - 25
     - A flush of one thread swallows the other thread's kill, clear and
       cancel of the same cycles, so a consumer completes with undefined data
       and branch tags leak.
     - Serious
     - Every precedence of a flush holds for the flushed thread only.
       Resolutions carry their thread.
     - ``smt_flush_beside`` (a one-thread flush in the cycle of, and after, a
       kill, clear, cancel, confirm, fill notice, corrected-path op, divide
       completion and error event of the other thread, all 16 tags used
       again at the end), units ``recover``, ``agu``, ``alu``, ``sched_part``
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
   * - 28
     - One thread's group waits in the first dispatch stage for credit while
       its thread waits on a long miss, and the other thread's groups queue
       behind it for the whole miss, so the reserve keeps entries that the
       other thread cannot reach.
     - Serious
     - A ready bit and a holding register per thread, and a park register. A
       group that fails its check steps aside when the other thread has a
       group waiting, and the threads take the first stage in turn.
     - ``smt_reserve_stall``, unit ``dispatch`` (a partition frozen full
       while the other thread streams)
   * - 29
     - A parked group of six multiplies never fits while the other thread
       streams groups of one or two multiplies into the freed entries, so it
       starves even with the reserve off.
     - Serious
     - A parked group's needs are stored, and while it would fit beside its
       own thread's entries the other thread must leave them free. A parked
       group returns to the first stage when it would pass.
     - Unit ``dispatch`` (the starvation streams, a wait bound of 100 cycles)
   * - 30
     - A flush of the parked thread in the cycle after the request, while
       the first stage chooses its next group, loads the flushed group, which
       is written into the scheduler two cycles later.
     - Serious
     - Every group of a flushed thread counts as absent for the choice and
       the promise in that cycle.
     - Unit ``dispatch`` (flushes of either thread beside a park), checker
       of dispatch (no group of a flushed thread at ``F + 2``)
   * - 31
     - In a partition of eight entries the reserve is two, but a group of six
       ALU ops puts three in each ALU partition, so the reserve does not keep
       a whole group of the other thread moving there.
     - Serious
     - Not fixed. Stated as a limit of the reserve in the interface and the
       register map, and listed in the README.
     - None
   * - 32
     - The reserve had no cap at half a partition, so two reserves could
       exceed it, and the microarchitecture note gave the rule without any
       cap, which would stall dispatch for good at the largest field value.
     - Minor
     - ``R_p`` is the smallest of the field, half the partition and the
       partition less six, in every document.
     - ``smt_reserve_apb`` (field changed while both threads run), unit
       ``dispatch`` (field values up to 31)
   * - 33
     - The reserve left out the other thread's group in the second dispatch
       stage, which the credit already subtracts, so legal groups waited.
     - Minor
     - The other thread's count includes its DS2 group.
     - Unit ``dispatch``, checker of dispatch
   * - 34
     - The occupancy counts were said to lag by a cycle, which would let a
       thread take entries that the other thread freed in the same cycle.
     - Minor
     - They are exact at the start of the cycle, formed like the free count,
       and the documents say so.
     - Unit ``sched_part`` and its thread checker (counts equal the valid
       entries of each thread)
   * - 35
     - The rule for an error seen by a flushed op was given without its
       cycle.
     - Minor
     - No epoch cancel in ``F + 1``. In ``F`` the cancel stands. The
       interface states both with the effect on the other thread.
     - Unit ``agu`` (epoch cancel of a flushed op), ``smt_flush_beside``
   * - 36
     - No deadline for the LSU to drop a flushed thread's loads, so a late
       notice could wake a consumer of a reused register with stale data. No
       rule for when a flushed thread's branch tags may be reused.
     - Minor
     - The LSU offers no notice of the flushed thread from ``F + 1``. No kill
       or clear of a flushed thread's branch acts from ``F + 2``, when its
       tags may be reused. The interface states both.
     - Checker of the cluster (fill refused in the flush cycles), checkers
       of ``rn_recover`` and the ALU ports, ``smt_flush_beside``
   * - 37
     - The valid/ready rules had no stated exception for a flush, and the
       encoding of the logged port in builds with two ALU ports was open.
     - Minor
     - Rename may withdraw an offer whose thread's ready bit is low. The
       register map gives the port numbering for two ALU ports.
     - Documents only

   * - 38
     - The direct scrub path for a lone register is taken only when the
       pending vector is empty, and a lone register sent in the cycle before
       is still in it, so a second lone error goes through the queue and is
       written in ``S + 7``. The scrub port also refused requests during a
       one-thread flush. Either way the dependent of a clean epoch sibling
       that reads the flipped register reads it before the scrub writes and
       executes nine cycles late.
     - Serious
     - The direct-path test leaves out the register sent last, and the scrub
       port refuses a request only on a flush of both threads. A real
       backlog in the queue still delays the scrub and is listed.
     - ``ecc_bound_sibling`` (4 cycles), checker of ``rn_prf`` (a lone
       register after a lone register goes direct)
   * - 39
     - An op that reads the flipped word in the cycle before the scrub write,
       or the one before that, reverts with its fix bit after the clear
       notice has passed, so its entry keeps the corrected path and a
       corrected load with a forwarding replay is six cycles late again.
     - Minor
     - A revert sets no fix bit for a source whose register the scrub wrote
       in the revert cycle or the cycle before.
     - ``ecc_corr_ports`` and ``ecc_bound_replay`` (5 cycles for a
       corrected load replayed by forwarding), ``scrub_revert`` (readers
       on the store-data, ALU, load and multiply ports in each cycle around
       the scrub write, 4 cycles late in the two cycles before it), checkers
       of every port
   * - 40
     - The scrub drop term for a normal write in the scrub's own write cycle
       comes from a late valid, and would reach the forward select of every
       read port and the fix bits of every entry.
     - Minor
     - That term stays on the array's write enable only. The forward and
       the clear notice use the flop terms, which is safe because a normal
       write in that cycle means the register was given to a new producer.
     - Checker of ``rn_prf`` (a forwarded read equals the scrub's word),
       unit ``prf``
   * - 41
     - Registers found together in one cycle are written by the one scrub
       port one a cycle from ``S + 7``, so a held-back reader of a register
       served later reads the flipped word and pays the corrected path on
       top of its hold.
     - Serious
     - Fixed by the check of row 42, which gives the reader its fix bit
       before it reissues, so it no longer waits for the scrub.
     - ``ecc_bound_queued``
   * - 42
     - The dependent of a clean epoch sibling reads one of several registers
       found in one cycle and is squashed by the epoch cancel in register
       read or execute. It reverts without any check, reads the flipped word
       again before the scrub reaches it, and is nine cycles late.
     - Serious
     - An ALU or MDU micro-op that a cancel removes in register read or
       execute still has the words of its final sources checked. A
       correctable error sends a revert with fix bits and an error event
       (counted and queued, no epoch cancel), and the port holds the entry out
       of the pick in that cycle, so it is not selected before the bits are
       written. A check whose entry was granted again in the cycle after the
       cancel is dropped, and the reissue finds the error itself.
     - ``ecc_bound_queued``, ``ecc_held_back``, checkers of the ALU and MDU
       ports and the partition, partition proofs with the hold
   * - 43
     - The erring ALU op's own dependent reads the same flipped register and
       is squashed in execute by the epoch cancel. With a fix bit it is woken
       by the late launch in ``S + 6`` and takes the corrected path, six
       cycles late, where without the rule the scrub's write in ``S + 6``
       gave five.
     - Serious
     - A source whose register the scrub writes in the cycle of the pick
       counts as plain in that pick, so the dependent reissues on the plain
       path and reads the written word. When its register is one of two or
       three found in one cycle and its scrub comes in ``S + 7`` or later,
       it is still six cycles late. Writing the corrected word back through
       the idle write port of the squashed op would meet that case. It
       needs a correction in front of every ALU write port and was not built.
       The miss is a known issue.
     - ``ecc_held_back`` (its dependent cases, the later scrub listed),
       ``scrub_revert`` (a write two cycles after execute, now four cycles)
   * - 44
     - One flip read by the erring op and by its squashed dependent is
       counted by both, and the plan left the unit of the counter open.
     - Minor
     - The specification states the unit: one count for every micro-op that
       names the register, as for several readers before.
     - ``ecc_held_back``, ``ecc_count_timing``
   * - 45
     - A load, store address or store data removed by a cancel after its
       read takes its one source speculatively, from the bypass or as a word
       its producer has not written yet, so a check record there could only
       find a flip in a dead word. The same holds for the speculative source
       of a two-source op.
     - Minor
     - The check covers only sources that were final when the op was
       selected (the grant's ``src_spec`` bits), and the one-source ports
       build no check. Their checkers cover the register-file read of such a
       record.
     - Checkers of the AGU and store-data ports, ``stress``
   * - 46
     - The floating-point port was not in the rule's port list.
     - Minor
     - The FP port takes the same rule with a fix bit per source for each
       of its three sources.
     - ``fp_ecc``, checkers of the FP port
   * - 47
     - The check record carried no ROB index for the first-error log.
     - Minor
     - The record carries it.
     - ``ecc_held_back`` (log fields checked)
   * - 48
     - A long FP op and a corrected short op book one write slot. A long op
       selected in ``t - 1`` writes R1 in ``t + 5``. A short op that reverted
       with a fix bit is selected on the corrected path in ``t``, counts as
       ``t + 1`` and also writes in ``t + 5``, because the slot flops of
       ``t`` were formed before the grant of ``t - 1``. Both tags go out on
       the FP bus in one cycle and one result is lost.
     - Serious
     - Every pipelined FP op has the FMA's latency (short ops and
       conversions hold their result to that stage), so the FP port has one
       write-slot offset and the MDU's slot rules carry over whole.
     - ``fp_slots`` (corrected FMAs among an FMA stream), slot checkers of
       ``rn_wbsched`` and the FP port, unit ``fpu``
   * - 49
     - Short FP ops starve behind a stream of FMAs. A short op selected in
       ``t`` needs the slot of ``t + 4``, which the FMA selected in ``t - 2``
       already holds, so while the other thread streams independent FMAs the
       oldest ready short op is never eligible, younger FMAs pass it, and
       the issue bound and the five-cycle corrected bound break.
     - Serious
     - The single latency of row 48.
     - ``fp_slots`` (a compare and a move of one thread among FMAs streamed
       by the other, within the issue bound), partition proofs of the
       three-source instance
   * - 50
     - The layout build cannot hold two threads' registers in a shared file.
       Integer and FP state of two threads need 128 registers and the layout
       build has 96, and the default build would keep only 64 of its 192 for
       renaming beside 184 entries.
     - Serious
     - FP registers live in a file of their own (a second ``rn_prf``,
       128 registers in the default build and 96 in the layout build), every
       tag carries a class bit, and each file must hold 32 registers per
       thread plus 32, which the top checks at elaboration.
     - Elaboration of every build (``make elab``). ``make pnr`` of the
       layout build with the FP partition has not been run yet.
   * - 51
     - The fix-bit rule missed ops squashed in register read. An ALU op
       reads a flipped register beside a clean sibling, and a consumer of the
       sibling that reads another flipped register is in register read when
       the epoch cancel comes. It reverts without any check, reads the
       flipped word again before the scrub reaches it and executes nine
       cycles late.
     - Serious
     - An op removed by a cancel in register read or execute takes the words
       it read through the check, sets fix bits for the flipped ones and is
       not selected again before they are set. This is the rule of rows 42
       to 47, which was built before the FP partition.
     - ``ecc_held_back``, ``ecc_bound_dependent``
   * - 52
     - The FP divider's slot rules were not carried over. With several slot
       offsets its forbidden claims differed from the integer divider's, and
       a five-stage FMA would have moved them again.
     - Minor
     - One offset as in row 48, the integer divider's rules stated for the
       FP port with the FP constants, and the FMA's latency a package
       parameter fixed by a synthesis of the FMA alone before the slot logic
       was written (four stages held).
     - ``fp_slots`` (an FP divide completing into a slot already reserved
       beside an FMA stream and corrected FMAs), unit ``fdiv``, checker of
       ``rn_fdiv``, ``make synth-unit UNIT=rn_fma``
   * - 53
     - A corrected reissue takes part in oldest-first select like any op, so
       an older op of its partition that becomes eligible in ``S + 4`` takes
       that cycle, and the reader and its dependent are six cycles late with
       one flipped register. Found by a directed test before this review.
     - Serious
     - Entries with fix bits are urgent and go ahead of every plain entry,
       oldest first among themselves. The blocker rows are masked from flops
       beside the CAM, so the pick stays two gates deep.
     - ``ecc_contend_alu``, unit ``sched_part``, ``make formal``
       (``a_urgent_first``, ``a_grant_oldest``)
   * - 54
     - With only the reader urgent, the older op it displaced is held by the
       closed cycle ``S + 5`` and then takes ``S + 6`` from the reader's
       dependent, woken by the late launch. The same happens to a dependent
       in another partition, where an older op becomes eligible in ``S + 6``.
     - Serious
     - An entry that a read-epoch cancel hits is urgent until its next
       grant, which covers epoch siblings and the three levels of dependents
       the cancel returns to waiting. Later dependents are woken five cycles
       late and are selected oldest first, and the interface says so.
     - ``ecc_contend_alu``, ``ecc_contend_chain``, ``ecc_contend_other``
   * - 55
     - A corrected load is held off its port in ``S + 4`` by a fill notice
       refused in that cycle, and the load budget can close in ``S + 4`` too.
     - Serious
     - A load with fix bits passes a pending notice when its port's
       ``A + 1`` is free in one of the next three cycles, and an urgent
       plain-path load when it is free in one of the next two, from the
       registered chain of selected loads. The squashed load is charged once
       more in ``A + 1``, and in ``S + 4`` it goes without the budget.
     - ``ecc_contend_load``, ``ecc_contend_budget``,
       ``ecc_contend_notice_chain``, unit ``agu``, ``make model``
   * - 56
     - The review asked whether the passes can break the four-cycle notice
       promise. It took the pending notice as a flop, and found five
       corrected loads in a row refusing a notice for five cycles. The
       notice is pending in the cycle it is refused, so the first pending
       cycle already blocks a corrected load whose chain is full, and the
       case does not arise.
     - None
     - None. The chain argument is in the microarchitecture notes.
     - ``ecc_contend_notice_chain``, unit ``agu`` (notice bound check),
       ``make model`` (four-cycle assertion)
   * - 57
     - The reservation lets the budget count go below zero. An unsigned
       count would wrap and open both ports.
     - Serious if unsigned
     - The count is a signed integer, and below zero only closes select.
     - Unit ``agu`` (a run with the count below zero)
   * - 58
     - Two error reissues of one partition that become eligible two cycles
       apart (a second reader selected two cycles after the first, with the
       first reader's dependent in between) cannot both be on time, because a
       corrected grant uses two select cycles. One of them is six or seven
       cycles late when the second reader reads another register found in the
       same cycle, whose scrub comes after its read. With one flipped register
       the second reader reissues on the plain path and all three are five
       cycles late. The same holds when an older corrected op, delayed by a
       cancel, is eligible in ``S + 4``.
     - Minor
     - None. Listed as a known issue of the five-cycle bound.
     - None, from the review's reasoning
   * - 59
     - The issue bound now excuses every cycle with an urgent grant, so the
       proof no longer shows that a plain entry cannot wait without end
       while errors keep arriving. The blocker rows also take the scrub
       compare, which sits beside the CAM.
     - Minor
     - Urgent entries arise only from errors, and the epoch flag lasts one
       grant. Liveness under repeated errors is not proved and is listed.
       The scrub compare is no deeper than the CAM compare that feeds the
       request vector, and the pick after the request keeps its depth.
     - ``make formal``, ``make pnr``
   * - 60
     - Two loads that epoch cancels of one register returned to waiting, on
       one port and eligible in consecutive cycles, after three plain loads
       and with a fill notice first offered in the first one's wake cycle.
       The first passes the notice at age 0, and the second is held at age 1
       with ``A + 1`` taken in the next two cycles, six cycles late.
     - Minor
     - None. Once the plain loads are selected, the notice's last free cycle
       is the second load's ``A + 1``. Holding plain loads off the port would
       meet the case and was not built (rows 68 and 71). Listed as a known
       issue.
     - ``ecc_contend_epoch_pair`` (listed)
   * - 61
     - A load whose wakeup the epoch cancel stopped before its first grant
       has no charge to keep. In the min build the budget can go to the other
       port in its wake cycle and close in the next, and it is six cycles
       late.
     - Minor
     - The port of a partition with a fresh load gets the lower budget
       threshold for five cycles, and the other port needs two. Where other
       reissues also charge the budget, the load can still miss, which is
       listed.
     - ``ecc_contend_epoch_late``, unit ``agu``
   * - 62
     - With kept charges the budget counts a charge twice for a cycle or two
       and can go below zero, which an unsigned count would wrap.
     - Serious if unsigned
     - The budget stays a signed count, and below zero only closes select.
       The notes say that a charge may count twice.
     - ``ecc_contend_epoch_budget`` (min build), unit ``agu``
   * - 63
     - A kill or flush in the cycle that sets a kept flag could leave the flag
       on a freed entry, which would hold a budget slot until the entry is
       written again.
     - Serious if the set wins
     - The flags are cleared whenever the entry does not stay valid, so a
       kill or flush wins over the set.
     - Unit ``sched_part``, checker of ``rn_sched_part``, ``make formal``
   * - 64
     - A registered count would reach the budget of ``S + 6``, one cycle after
       the first grant's charge lapses, and younger loads could then fill the
       tracker beside the kept load.
     - Serious if registered
     - The count comes from the flags without a register, and the notes say
       why.
     - ``ecc_contend_epoch_budget`` (min build)
   * - 65
     - A corrected load due in ``S + 6`` and a load returned to waiting that
       wakes in ``S + 6`` in the same partition cannot both be selected, and
       the closed cycle after a corrected grant adds one more.
     - Minor
     - None. One select serves one of them, the older, and the case is
       listed with the reissues of one partition. With one flipped register
       it needs a second reader whose read comes before the scrub's write.
     - None, from the review's reasoning
   * - 66
     - The age is right only if a refused notice stays offered and unchanged.
       A notice dropped and offered again would restart its four cycles, and
       a notice withdrawn after a kill of its load would leave its age to the
       next one.
     - Serious
     - The interface requires the LSU to keep a refused notice unchanged
       unless its thread is flushed or its load killed, and the age restarts
       on both of those.
     - Unit ``agu``, checker of ``rn_agu_load``
   * - 67
     - A kept charge that lasted until its load's grant can close the budget
       for good. In the min build four kept loads whose base chains also wait
       for loads that a forwarding replay sent back leave a budget of zero,
       and the replayed loads are never selected. Found by reasoning on the
       partition checker before the second review.
     - Serious
     - A returned load is fresh for a bounded window after the cancel, and
       its kept charge and its port's budget priority end with the window.
     - Unit ``agu`` (four kept loads whose bases wait on a replayed load),
       unit ``sched_part`` (a window that ends before the grant)
   * - 68
     - A hold of plain loads while a load of the partition waits for its
       epoch reissue, which would meet row 60, deadlocks through a
       forwarding replay (the held load produces store data that the replayed
       load in the waiting load's chain needs) and lasts a whole fill latency
       when the chain waits for a miss.
     - Serious
     - Not built.
     - None, from the review's reasoning
   * - 69
     - A four-cycle window ends in ``S + 7``, and a third-level load, which
       wakes in ``S + 8``, then meets the budget without its charge or the
       priority and is six cycles late in the min build.
     - Serious
     - The window is five cycles, ``S + 4`` to ``S + 8``.
     - Unit ``sched_part`` (a kept grant in the fifth cycle), ``make formal``
   * - 70
     - Four reissues of errors on one port in consecutive ``A + 1`` cycles
       with a notice first offered in the first of them. A fifth returned
       load then cannot take its ``A + 1`` without delaying the notice past
       four cycles.
     - Minor
     - None. The notice keeps its bound, and the load is listed with the
       other returned loads that meet a notice at age 1.
     - None, from the review's reasoning
   * - 71
     - Even with a bounded window, a hold of plain loads idles the port while
       the returned load waits for its producer, so a plain load woken by a
       fill misses its one-cycle target and an oldest ready load waits with
       no older ready entry.
     - Serious
     - The hold is not built, and row 60 stays listed.
     - None, from the review's reasoning

The failing cases of rows 18 and 22 could not be built at the ports until
the check of row 42. Before it an entry got its fix bits only in R1 of an op
that executed, and every bit that op inherited had resolved by its first EX
cycle, so the sources of a corrected op were final. An op removed by an epoch
cancel now keeps its fix bit while it waits for a producer that reissues in a
load's shadow, and ``ecc_corr_shadow`` reaches both cases at the ports. The
partition's unit testbench and proof also drive the late launch into a
cancel, kill and flush directly, and the port testbenches cancel records in
RC.

A test of this round, not the review, found one more fault. With a bit that
flips back after each scrub (a stuck bit), the scrub notice of the pick sent
an op with two flipped sources back to the plain path in every round, and it
never completed (``ecc_scrub``). A scrub now sends a source back to the plain
path at most once for each op, in the partition and at the ports
(``scrub_reflip``, ``ecc_scrub``).

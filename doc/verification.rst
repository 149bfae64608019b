Verification notes
==================

These notes cover the FP reference model, the FP unit benches, the
corrected-path cases added beside the FP partition and after it, and the FP
tests at the top level. The other unit benches and top-level tests are listed in the
README. Every expected FP result and flag comes from the reference model
below, which never looks at the design.

FP reference model
------------------

Every FP result and flag of the testbenches comes from one reference model,
``dv/tb/rn_fp_ref.c``, reached through DPI-C. It computes each op on the host
through the C library under the requested rounding mode and writes the RISC-V
rules itself. It never looks at the design.

.. list-table::
   :header-rows: 1

   * - Argument
     - Direction
     - Meaning
   * - ``uop``
     - input ``int``
     - ``uop_e`` code of the op, ``UOP_FMADD`` to ``UOP_FCVT_F_F``
   * - ``fmt``
     - input ``int``
     - 0 for S, 1 for D. The source format of ``FCVT_x_F``, the destination
       format of ``FCVT_F_x`` and ``FCVT_F_F``
   * - ``rm``
     - input ``int``
     - ``fp_rm_e`` code, RNE 0 to RMM 4
   * - ``a``, ``b``, ``c``
     - input ``longint unsigned``
     - register words of rs1, rs2 and rs3. An integer source is in ``a``
   * - ``result``
     - output ``longint unsigned``
     - destination word as RV64 writes it: singles NaN-boxed, W forms and
       FMV.X.W sign-extended from bit 31, compares 0 or 1, FCLASS the ten-bit
       mask
   * - ``flags``
     - output ``int``
     - NV, DZ, OF, UF, NX in bits 4 to 0. An unknown ``uop`` or ``rm`` gives
       -1, which no check accepts

Arithmetic (FMADD to FSQRT, FCVT between formats and from integers) runs on
the host between ``fesetround`` and ``fetestexcept``, with ``fma``,
``fmaf``, ``sqrt``, ``sqrtf``, the four operators and C conversions. Every
operand and result passes through a volatile variable, and the file sets
``-frounding-math``, ``-fsignaling-nans`` and ``-ffp-contract=off`` by pragma,
because the simulator compiles it with options of its own. The model starts
each call from the default floating-point environment, so a simulator that
flushes subnormals or traps cannot change a result, and it restores the
caller's environment afterwards. The file compiles as C and as C++.

The model applies these rules itself rather than taking them from the host:

* A NaN input gives the canonical NaN, with NV only for a signaling NaN. An
  FMA whose multiplicands are zero and infinity raises NV even with a quiet
  NaN addend.
* A single operand that is not properly boxed reads as the canonical NaN.
  FMV.X.W and FMV.W.X move raw bits and ignore the box.
* FSGNJ, FSGNJN and FSGNJX copy bits and never canonicalize.
* FMIN and FMAX order -0 below +0, return the other operand for one NaN and
  the canonical NaN for two, and raise NV only for a signaling NaN. FEQ raises
  NV only for a signaling NaN, FLT and FLE for any NaN.
* Conversions to integer round with ``nearbyint`` under the mode (``round``
  for RMM) and saturate: NaN and positive overflow give the largest value,
  negative overflow the smallest, each with NV and no NX.

The host has no ties-away mode, so we derive RMM. It differs from RNE only
where the exact result lies exactly halfway and RNE rounded toward zero, and
its flags equal those of RNE in every case. The model takes the RNE and RTZ
results, and where they agree on an inexact result it decides whether the
exact result equals the midpoint above the RTZ result. That test sums the
exact terms of the op (operands, their product, or the midpoint times the
divisor or itself) in a 4,608-bit two's complement integer, so it is exact
over the whole exponent range.

The host detects tininess after rounding, as RISC-V does. The self-test
checks this with results just below the smallest normal that round up to it
in RNE (no UF) and stay below it in RTZ (UF).

Model self-test
~~~~~~~~~~~~~~~

``dv/tb/rn_fp_ref_selftest.c`` runs at the start of every ``fp_exec`` testbench
run and fails the run on any mismatch. It holds 120 results typed in from the
rules of the ratified F and D extensions: boxing, canonical NaN, the sign
forms of the FMA, FMIN and FMAX with zeros and NaNs, compares, FCLASS,
saturating conversions, RMM ties, tininess after rounding and overflow in
each mode. It then draws 4,000 random operand sets for each rounded op and
format and checks result and flags in all five modes against a second method:
the exact value in a wider format (double for singles, binary128 for
doubles) rounded by integer code. Quotients and roots in the wider format are
not exact but lie far closer to the exact value than any number or midpoint
of the narrow format, so they round the same way. The draw favours
significands that end in zeros, so ties occur, and the test fails if fewer
than one case in 200 rounds differently under RMM and RNE where ties can
occur. FSQRT.D has no second method, because binary128 has no square root in
the C library, and its results are never ties. FCVT.D.S is exact and is
checked by the known results only.

Execute-unit testbenches
------------------------

We test the execute units of the FP port through their own ports, with no
port logic around them, in two unit testbenches. ``fp_exec`` holds the pipelined
units and ``fdiv`` the divider.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ops
     - Driven
   * - ``rn_fma``
     - FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL
     - an op in 95% of cycles, result checked ``FP_EX_STAGES - 1`` cycles later
   * - ``rn_fp_short``
     - FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX, FEQ, FLT, FLE, FCLASS, FMV.X, FMV.F
     - as above
   * - ``rn_fp_cvt``
     - every FCVT
     - as above
   * - ``rn_fdiv``
     - FDIV, FSQRT
     - a start in most cycles in which the unit is idle, against the
       testbench's own slot table

Each op draws its format and rounding mode at random and its operands by
class: zeros of both signs, subnormals, normals near both exponent limits,
ones, values near one and moderate values, infinities, quiet and signaling
NaNs, values near 2^31, 2^32, 2^63 and 2^64, small values with a half, and
singles that are badly boxed (one in 40). Significands often end in a run of
zeros, so results land on midpoints. A second operand is often related to
the first (equal, negated, one unit apart, half a unit in the last place of
it) or within reach of its alignment shift. FMA addends cancel the rounded
product, sit half a unit below it or lie within the alignment range.
Integer sources cluster at the conversion limits, at negative values and
one bit past the precision of the result. Divides add exact quotients,
perfect squares and quotients below the normal range, where ties occur.
Every result and flag is compared bit for bit, X included. A mismatch
prints the designer's name, op, format, mode, operands, expected and seen.

The divider checks follow the integer divider's rules with the FP port's
slots:

* a claim only by a live divide that holds no slot, at offset 3 or more but
  never ``FP_SLOT_OFS`` or ``FP_FIX_SLOT_OFS`` (6 and 7 with four EX stages),
  on a slot free in that cycle's table
* the held slot shown by offset in every cycle after the claim
* the launch exactly three cycles before R1, never before EX2, and the last
  cycle exactly one before R1, each once
* the result, flags and record fields in the last cycle, with mcheck giving
  zero data and flags, and the branch mask carrying every clear up to and
  including that cycle
* a corrected op may take a claim made beyond ``FP_FIX_SLOT_OFS`` back when
  it reaches that offset, after which the divider claims again
* a divide killed or flushed in flight gives its slot back in its kill cycle
  or the next, and never launches or ends with ``fdiv_fpu_dead`` low
* R1 at least 6 cycles after select, at most 18 (S) or 32 (D) when no other
  reservation was made during the divide, and at most 24 more per
  take-back otherwise, with select two cycles before EX1

The divides run in four quarters: an empty table, random pipelined and
corrected reservations, a pipelined reservation every cycle with
take-backs, and kills and flushes. Both testbenches reset the units in
mid-traffic halfway and send ops again in the first cycle after the
release. Pipelined ops in flight at that reset are dropped unchecked and
drawn again, and a run fails if a drawn pipelined op goes unchecked. The
divider's control outputs must be idle during reset. A run
fails if an op is not drawn in both formats and all five modes, or if a
listed case was never reached: each flag that the unit can raise, a tie away
from zero for the FMA and the conversions, and for the divider a kill in EX1
and in flight, a give-back, near and far claims, a take-back and the cycle
bound of each op and format.

A unit testbench that tests modules other than ``rn_<unit>`` lists them in
the file ``dut`` of its folder. The build check elaborates each of them and
the random start state reaches each.

.. list-table::
   :header-rows: 1

   * - Run
     - Rows
     - Ops of each unit
   * - ``make test``
     - ``fp_exec`` and ``fdiv``, seeds 1 and 2 in default, seed 1 in min and
       max
     - 10,000 of each pipelined unit and 1,500 divides a row, so 40,000 and
       6,000 in all. The eight rows took 25 s of CPU time with their builds,
       each run alone by ``make test``
   * - ``make regress``
     - the rows above and seed 11 of each from its ``tb_default.f``
     - 100,000 more of each pipelined unit, every one checked, and 110,000
       divides, of which at least 100,000 must complete and be checked

A regress row whose test names a unit of the unit list runs that unit from
the ``tb_<build>.f`` of its build.

Stuck bit in a removed reader
-----------------------------

The check of a micro-op that a cancel removed does not spend the once bit
of its source, because its entry is no longer issued. ``ecc_stuck_removed``
runs a reader of a register that flips again after every scrub, removed by
one to three forwarding replays and then a miss of its load (fill gap 0 to
2), so the reader is removed after its read on every replay and on the miss.
The reader must complete with its right value at most nine cycles after the
run with the same load outcomes and no flip, and the bit must flip again at
least twice a round. The figure ``ecc_stuck_removed_delay_cycles`` is 1 in
the default, min and max builds.

Corrected reissue against a busy port
-------------------------------------

``ecc_contend_alu`` and ``ecc_contend_load`` run one flipped register
against a port that is busy in the corrected reissue's select cycle
``S + 4``, each stream once clean and once with the flip. In the ALU test an
older op of the reader's partition becomes eligible in ``S + 4``, as a plain
op, a branch or another corrected reissue, four rounds of each. The load
test sweeps the first offer of an earlier miss's fill notice on the load's
port from ``S + 2`` to ``S + 8``, with and without a hit on that port whose
``A + 1`` falls in ``S + 4``. Both tests read the cycles of the case from the
clean run's port events, fail when a case is not reached, and require the
reader, its dependent and the load's request at most five cycles after the
clean run. An op the reissues displace must be late by exactly the cycles
its partition spends on urgent grants and the closed cycles after corrected
grants, counted from its clean select, which the test works out from its own
stimulus, and a displaced branch must resolve exactly as late as it
completes. Before urgent entries went first, both tests failed in every
build with 6 cycles.

Four more tests run the same way against the dependents and the load port:

* ``ecc_contend_chain`` gives the reader three dependents in its partition,
  selected in ``S + 1`` to ``S + 3`` in the clean run, and an older op that
  becomes eligible in ``S + 4``. The reader and each dependent must be at
  most five cycles late.
* ``ecc_contend_other`` steers the reader's dependent into another ALU
  partition, where an older op waits on the third of three multiplies and
  becomes eligible in ``S + 6``. The dependent must be at most five cycles
  late.
* ``ecc_contend_budget`` puts six hits behind a load with a flipped base,
  three for each AGU port, so that the loads of ``S + 1`` to ``S + 3`` take
  the budget of ``S + 4``, and sweeps an earlier miss's fill notice on the
  load's port. With four tracker slots the test requires a round in which
  those loads leave at most one slot. With eight, six plain loads leave two,
  so that case is not reached there. The load, its request and its dependent
  must be at most five cycles late, and every notice must be taken within
  four cycles of its first offer.
* ``ecc_contend_notice_chain`` selects four loads with flipped bases in four
  consecutive cycles on one AGU port and sweeps a fill notice on that port.
  It requires a round in which the notice is refused from ``S + 4`` to
  ``S + 6``, reports the delay of each load as its own figure, and requires
  each at most five cycles late and the notice taken within four cycles.

Before urgent entries went first, all four failed in every build (6 cycles
for the ALU tests, 7 for the load tests, 8 in the min build of the notice
test).

Returned loads against the load port
------------------------------------

Four tests run a load L that R's read-epoch cancel returns to waiting, L
being R's dependent on an AGU port, against a busy port, clean and flipped as
above and on both cycle parities. L wakes again in ``W = S + 6``. The stream
cases are read from the clean run, because the flipped run moves the younger
loads, and each test fails when a case is not reached.

* ``ecc_contend_epoch_notice`` misses two loads before R's group and takes
  six hits after it, three for each AGU port, so that in the clean run
  ``A + 1`` of L's port is taken in ``W`` to ``W + 2``. The two fill notices
  are first offered from ``S + 4`` to ``S + 8``, which puts the notice of
  L's port at age 0, 1 and 2 in ``W``. L, its request and its dependent must
  be exactly as late as R, five cycles, and every notice must be taken
  within four cycles of its first offer.
* ``ecc_contend_epoch_budget`` runs the same streams without the misses and
  takes the six hits from ``d + 2`` to ``d + 5``, so that in the min build
  the loads of ``W - 3`` to ``W - 1`` and L fill every tracker slot. It judges
  as above.
* ``ecc_contend_epoch_pair`` has two readers of the register, R0 and R, one
  cycle apart, with dependent loads L0 and L on one port, three plain hits
  on that port that the clean run selects in the three cycles before L0's
  wake cycle, and a notice first offered around that cycle. The loads and
  their dependents must be at most five cycles late and every notice taken
  within four cycles. In the min build the budget cannot give one port all
  five loads, so a weaker case is required there.
* ``ecc_contend_epoch_late`` has older loads of L's partition hold its select
  in ``S + 1`` and ``S + 2``, so the cancel stops L's wakeup before its first
  grant, while the other port streams loads. L must be at most five cycles
  late.

Before the notice age and the kept charge, ``ecc_contend_epoch_notice``
failed in every build (6 cycles), ``ecc_contend_epoch_budget`` in the min
build (6 and 7), and ``ecc_contend_epoch_pair`` in every build (6 and 7).
``ecc_contend_epoch_pair`` still fails with 6 in the default and max builds
and is listed, because the port takes the three plain hits before the notice
arrives. ``ecc_contend_epoch_late`` passes on the tree before the change as
well, so it does not show the fault it was written for, and that is listed.

``ecc_corr_shadow`` and ``ecc_corr_slot_reuse`` need a corrected ALU op
selected in the cycle before its load's miss. A plain older op can no longer
push the corrected op there, so each blocker round runs clean first, and
where the clean run selects the blocker two cycles before the load's last
request, the flipped run also flips the blocker's source. The blocker's own
corrected reissue, older and urgent, then pushes the op into that cycle. Both
runs start on a fixed cycle parity, swept over both values.

Reused tracker slot beside a corrected launch
---------------------------------------------

``ecc_corr_slot_reuse`` runs the shadow test's round in which a corrected
ALU op is selected in the cycle before its load's miss, with six hits per
tracker slot on both AGU ports behind it. The hit stream then spans the
miss, every tracker slot is held in the cycle after it, and a hit takes the
slot that the miss freed and broadcasts with its bit within the cancel
window. The test requires that case in each build and checks the corrected
op's result, its completion at most five cycles after the clean run and the
error counters. We did not trace why the shadow test misses the case. Its
hit stream is shorter, 16 loads behind the consumer, and may drain before
the load's second request.

FP port bench
-------------

The unit ``fpu`` drives ``rn_fpu`` with the real ``rn_wbsched`` as a black
box, from the port list and the specification. It sends grants with payload
words, operands and error flags for each source, the scrub notices of both
files, kills, clears, one-thread flushes, cancels and confirms, and checks
every completion against the reference model (result and flags), its cycle
(``S + 6`` for a pipelined op, ``S' + 7`` on the corrected path, the
divider's bound of 32 and 18 cycles), the bus launch in ``S + 3`` and its
copies, the write records in EX, R1 and R2, exactly one completion per op and
none for a killed, flushed or cancelled op, ``mcheck`` with zero data and
flags, the fix bits of every revert by the scrub-notice rule, the checks of
removed ops with their hold, error events over three sources, the slot table
and port conditions, and the divider's claim offsets. About 35 cases must be
reached in every row. The divider bound is checked only for a divide whose
first claim took the nearest slot (``t + 3``) and that has no payload parity
error. The log gives the checked completions, pipelined and divides, and the
regress row from ``tb_default.f`` repeats every phase eight times and fails
below 100,000 of them.

FP at the top level
-------------------

The top-level testbench runs FP micro-ops through the same models as the
integer ones. Rename keeps one map per thread over 64 architectural
registers (x0 to x31, then f0 to f31) and draws destinations from two free
lists, integer tags with the class bit clear from registers 1 to
``NUM_PREGS - 1`` and FP tags with it set from all of ``NUM_FP_PREGS``, so
FP register 0 is used like any other. Each thread maps its 31 integer and 32
FP registers at reset. The end-of-test leak check covers both files. A
group never carries more than two micro-ops with a third source.

The reference model computes FP results and flags through the C reference
(``rn_fp_ref``, compiled into the testbench from ``dv/tb.f``) from the
values of the producers. A single FP load returns its word NaN-boxed, and
the LSU model boxes the data of every request with ``fp_single`` set, for
hits and fills alike. FP store data is the whole 64-bit word of its FP
source. The ROB model checks the flags of every completion (zero for every
op but an FP op, and zero with ``mcheck``) and accrues them per thread at
retirement.

Random traffic
~~~~~~~~~~~~~~

``random`` and ``smt_random`` draw an FP share of 5 to 40% of their random
instructions, and ``stress`` and ``smt_stress`` one of 5 to 20%, so that
integer loads still place every error case of the stress test. The share has
its own op mix (FMA family,
FADD, FSUB and FMUL, FDIV and FSQRT, short ops, conversions both ways, FP
loads and FP stores), a share of singles and a random resolved rounding mode
for every op. Part of the share loads chosen values: a value of any class
(zeros, subnormals, normals near either end of the exponent range,
infinities, quiet and signaling NaNs, and singles that are not properly
boxed), the three operands of an FMA whose addend cancels the rounded
product, or two addends whose exact sum lies halfway between two
neighbours. The plusarg ``+FP_PCT=0`` turns the share off. Each thread
that draws a share must retire FP ops of the FP port, or the run fails. The
other tests draw no FP traffic, so their seeds run as before.

Tests
~~~~~

Every test runs in the default, min and max builds, and the tests with two
threads run the one-thread form in the min build. Select cycles are read
from the FP partition's grant (``prt_port_sel[PART_FP]``). Everything else
is taken at the ports. A pipelined FP op selected in ``S`` executes from
``S + 2`` and completes in ``S + 6``, so its first execute cycle is its
completion less ``FP_EX_STAGES``.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Figure and check
   * - ``fp_fma_chain``
     - 1,000 dependent FMAs with the result as addend, then 1,000 with it
       as multiplicand, random FMA ops and rounding modes
     - ``fp_fma_chain_addend_cycles_per_op`` and
       ``fp_fma_chain_multiplicand_cycles_per_op``. Each FMA must complete
       ``FP_EX_STAGES`` cycles after its producer.
   * - ``fp_throughput``
     - Independent FMAs of both formats
     - ``fp_fma_issue_rate``, FP completions per cycle over 10,000 cycles
       after 300 cycles of warm-up, at least 0.95.
   * - ``fp_three_wake``
     - An FMA whose sources come from an FP op (FPU bus) and FP loads on
       LD0 and LD1, offered 0 to 6 cycles after them, with the three
       broadcasts in one cycle or the last one later
     - The FMA must be selected in the cycle after its last broadcast, or
       three cycles after it is taken if that is later.
       ``fp_three_wake_select_cycles`` is the worst distance from the last
       broadcast. The rounds must include the three broadcasts woken in the
       entry, the three met in the second dispatch stage, and the last
       source alone closed there. The bus is a register, so a tag launched
       in ``B`` is compared in ``B + 1``. The entry compares it when the
       second dispatch stage wrote the FMA in ``B`` or earlier, and that
       stage compares it when it writes the FMA in ``B + 1``.
   * - ``fp_load_hit_use``
     - An FP load hit feeding each source of an FMA in turn
     - ``fp_load_hit_use_cycles``. The FMA must execute four cycles after
       the load's address cycle.
   * - ``fp_load_miss_chain``
     - An FP load miss (fill latency 4, 5 to 8, 9 to 40) as addend, as
       multiplicand, or two misses as both multiplicands, with a dependent
       FMA, the FMA riding with the load, following it or coming after the
       fill
     - ``fp_load_miss_use_cycles``, first execute cycle less the cycle the
       fill data is at the port, at most 1. The dependent FMA must follow
       by ``FP_EX_STAGES``. An FMA selected on the load's broadcast and
       reverted by the miss must be reached with a missed addend and with a
       missed multiplicand, and no FMA is granted more than twice.
   * - ``fp_ecc``
     - A single-bit error on each FMA source, on all three at once and on
       the integer source of FMV.F.X or FCVT from integer, a double-bit
       error on each FMA source, and a payload parity error in the FP
       partition, each against a clean run of the same op
     - ``fp_ecc_delay_cycles``. A corrected op completes exactly five cycles
       later, granted twice, the second time on the corrected path. Double
       and parity errors complete with ``mcheck`` and no flags.
       ``CNT_CORR``, ``CNT_FP_CORR``, ``CNT_UNCORR``, ``CNT_FP_UNCORR`` and
       ``CNT_PARITY`` are read after every case, and the log must name the
       FP port, the op and the register with its file. Flipped words must
       be scrubbed back.
   * - ``fp_slots``
     - FDIV and FSQRT of both formats beside a stream of FMAs, some of them
       corrected, then FEQ, FMV.X.D and FSGNJX of thread 0 among FMAs
       streamed by thread 1
     - ``fp_divide_under_fma_stream_cycles``. A divide must complete before
       its stream ends and within 32 cycles of its select (18 for S). A
       corrected FMA must be selected in the cycle after another FMA at
       least once. ``fp_short_op_select_wait_cycles``. A short op must be
       granted within as many cycles as there were older ready FP entries
       when it became ready, and complete six cycles after its grant.
   * - ``fp_kill_flush``
     - Wrong-path FMAs and FLT behind a mispredicted branch at distances
       that put their grant into the kill cycle, and six one-thread flushes
       of thread 0 with its FP ops granted in each of the seven cycles from
       R1 to select and its FDIV in the divider, while thread 1's FMAs wait
       in their entries on a miss
     - ``fp_flushes_with_full_port``. A killed or flushed op never
       completes, the next FMA completes six cycles after its grant, and
       each of thread 1's FMAs completes six cycles after its last grant,
       granted once (twice for the reader of the miss). The FMA in R1 in
       the flush request cycle is muted with zero flags, which every test
       checks on every channel whose valid is low.

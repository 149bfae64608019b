Renown-IQ cluster interface
===========================

Renown-IQ takes renamed micro-ops from rename, holds them in nine scheduler
partitions (eight integer and one floating-point) until their sources are ready, issues the oldest ready micro-op of
each partition on its port, reads its operands from the register file or the
bypass, and executes it. Rename, the ROB, the front end and the load-store unit
(LSU) sit outside the block. This note defines every port of ``rn_cluster``,
the timing seen at those ports, and the outcome wherever two requests meet on
one resource. All types are packed structs of ``rn_pkg``.

Configuration
-------------

The configuration is chosen at compile time by one define.

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``RN_CFG_DEFAULT``
     - ``RN_CFG_MIN``
     - ``RN_CFG_MAX``
     - ``RN_CFG_PNR``
   * - ALU partitions and ports (``NUM_ALU``)
     - 4
     - 2
     - 4
     - 2
   * - Entries per ALU partition
     - 24
     - 8
     - 32
     - 8
   * - MDU, AGU (each), STD entries
     - 16, 20, 16
     - 8, 8, 8
     - 32, 32, 32
     - 8, 8, 8
   * - Physical registers (``NUM_PREGS``)
     - 192
     - 128
     - 256
     - 96
   * - Tracked loads (``NUM_LD_TRACK``)
     - 8
     - 4
     - 8
     - 8
   * - Hardware threads (``NUM_THREADS``)
     - 2
     - 1
     - 2
     - 2
   * - FP partition entries (``FP_ENTRIES``)
     - 16
     - 8
     - 32
     - 8
   * - FP physical registers (``NUM_FP_PREGS``)
     - 128
     - 64
     - 192
     - 96

Fixed in every configuration: dispatch width 6, branch mask 16 bits, ROB index
8 bits, four read epochs, one MDU port, two AGU ports with their load write
ports (LD0, LD1), one store-data (STD) port, and one FP port (FPU) with
``FP_EX_STAGES`` (4) execute stages. Each register file holds at least 32
registers per thread plus 32, and a build that does not is refused at
elaboration.

Clock and reset
---------------

There is one clock (``clk``) and one active-low asynchronous reset
(``rst_n``), which the integrator must release synchronously to ``clk``.
While ``rst_n`` is low every control flop takes its post-flush state: every
partition entry is free, every register is ready with an empty shadow, and no
port accepts a transfer. After release both register files are written with
zero and valid check bits, one register per write port per cycle, which takes
``PRF_INIT_CYCLES`` (``ceil(NUM_PREGS / NUM_WR)``, 24 in the default build)
cycles for the integer file and ``FP_PRF_INIT_CYCLES``
(``ceil(NUM_FP_PREGS / 3)``, 43 in the default build) for the FP file. Until
both are done ``dsp_ren_ready`` and
``cls_lsu_fill_ready`` stay low. The first cycle in which ``dsp_ren_ready`` is
high accepts a group like any later cycle, and a consumer of any register
(every register reads zero and is ready) can be dispatched in it.

APB accesses are held off (``apb_pready`` low) while ``rst_n`` is low and in
the first cycle after its release. Register-file initialization does not hold
APB back.

Every valid output (completions, requests, resolutions, kill and clear masks,
``cls_irq``) is low during reset.

The ports are timed against the ideal ``clk`` edge at the block's pin. Data
inputs and the release of ``rst_n`` arrive 50 ps to 500 ps after that edge.
Outputs are valid 500 ps before the next edge and held at least 25 ps after
it. The
integrator must bring ``clk`` to the pin aligned with the neighbouring flops,
so the block's own clock-tree latency (470 ps at the slow corner in the layout
build) stays inside its timing.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and asynchronous active-low reset
   * - ``ren_dsp_valid``
     - in
     - logic
     - Rename offers a group
   * - ``ren_dsp_group``
     - in
     - ``dsp_group_t``
     - Six micro-op slots, slot 0 oldest
   * - ``dsp_ren_ready``
     - out
     - ``thread_vec_t``
     - A group of thread ``t`` is taken at the end of this cycle when valid
       and bit ``t`` is high
   * - ``rob_cls_flush``
     - in
     - ``thread_vec_t``
     - Flush of one thread per bit, one cycle
   * - ``cls_rob_cmp[NUM_CMP]``
     - out
     - ``cmp_t``
     - Completion channels (below), ``NUM_CMP`` = ``NUM_ALU + 7``
   * - ``cls_all_kill_mask``
     - out
     - ``br_mask_t``
     - Branch tags killed this cycle
   * - ``cls_all_clear_mask``
     - out
     - ``br_mask_t``
     - Branch tags cleared this cycle
   * - ``cls_fe_resolve[2]``
     - out
     - ``br_resolve_t``
     - Branch and jump resolutions of ALU0 and ALU1
   * - ``cls_fe_pc_req[2]``
     - out
     - ``pc_req_t``
     - PC read request of ALU0 and ALU1
   * - ``fe_cls_pc_rsp[2]``
     - in
     - ``pc_rsp_t``
     - PC and predicted next PC, one cycle after the request
   * - ``cls_lsu_req[2]``
     - out
     - ``lsu_req_t``
     - Load or store-address request of AGU0 and AGU1
   * - ``lsu_cls_rsp[2]``
     - in
     - ``lsu_rsp_t``
     - Load outcome, three cycles after the request
   * - ``lsu_cls_fill_notice[2]``
     - in
     - ``fill_notice_t``
     - Fill notice of a missed load on LD0 and LD1
   * - ``cls_lsu_fill_ready[2]``
     - out
     - logic
     - The notice is taken at the end of this cycle when valid
   * - ``lsu_cls_fill_data[2]``
     - in
     - ``fill_data_t``
     - Fill data, two cycles after the notice is taken
   * - ``cls_lsu_std``
     - out
     - ``std_data_t``
     - Store data
   * - ``apb_*``
     - in/out
     - logic
     - APB3 slave, 12-bit address, 32-bit data
   * - ``cls_irq``
     - out
     - logic
     - Error interrupt, level

Apart from ``fflags``, the fields of a record whose valid is low carry no
meaning.

Threads
-------

The cluster runs ``NUM_THREADS`` hardware threads. Each thread has its own
ROB, so its micro-ops are named by thread and ROB index. Every record that
crosses the ports carries the thread in a field named ``thread``: the
micro-op slots, completions, resolutions, PC requests, LSU requests and
outcomes, fill notices and store data. The threads share every partition,
port, physical register, write slot, tracked load and read epoch. In the
one-thread build the field is ignored on inputs and driven zero in every valid
output record.

* Every valid slot of one group must carry the same thread. Rename chooses
  which thread to offer in each cycle.
* Rename must keep the 16 branch tags unique across both threads, and
  physical registers come from one free list. A register or branch tag
  released by one thread may be handed to the other under the usual rules.
* ROB indices of the two threads are independent.
* Select is oldest first over both threads in each partition, so no
  micro-op is passed by a younger micro-op of either thread, other than by
  the reissues of a register-file error (see Register-file errors), and every
  issue bound of the one-thread cluster holds with two.

Micro-ops
---------

A micro-op (``dsp_uop_t``) carries its operation (``uop_e``), up to three source
tags, one destination tag, an immediate, the format and rounding mode of an
FP op, its ROB index, and its branch mask.

* A register tag (``preg_t``) is a class bit above the register's index in
  its file. Class 0 names the integer file and class 1 the FP file, so
  integer register 5 and FP register 5 are different tags everywhere in the
  cluster. Every source and destination tag carries the class of the
  register the operation reads or writes, as listed below.
* Integer physical register 0 (tag 0) reads as zero and is always ready. An
  unused source is given as tag 0, and a micro-op with no destination has
  destination tag 0. Integer register 0 is never a destination. FP register
  0 (the tag with only the class bit set) is an ordinary register.
* Only FP ops with three operands (``UOP_FMADD`` to ``UOP_FNMADD``) use
  ``src3_tag``. Every other micro-op gives it as tag 0. ``fmt`` and ``rm``
  are zero on every integer micro-op.
* ``use_imm`` replaces the second operand with ``imm``, sign-extended from 32
  bits. LUI is ``UOP_ADD`` with source 1 at tag 0 and the shifted immediate.
  AUIPC adds the shifted immediate to its PC.
* The ALU ops follow RV64I. The W forms operate on the low 32 bits and
  sign-extend the result. Shifts take the low six bits of the shift amount
  (five for the W forms).
* Branches (``UOP_BEQ`` to ``UOP_BGEU``) compare source 1 with source 2 and
  target ``PC + imm``. JAL targets ``PC + imm`` and JALR targets
  ``(source 1 + imm) & ~1``. JAL and JALR write ``PC + 4`` to their
  destination. A branch writes nothing.
* The MDU ops follow RV64M, including the results for division by zero
  (quotient all ones, remainder the dividend) and overflow (quotient the
  dividend, remainder zero).
* Loads (``UOP_LB`` to ``UOP_LWU``) and store addresses (``UOP_SB`` to
  ``UOP_SD``) compute ``source 1 + imm``. A store is two micro-ops with one ROB
  index: the store address (``part`` 0, base in source 1) and the store data
  (``UOP_STD``, ``part`` 1, data in source 1).
* A micro-op that resolves a branch (any branch, JAL or JALR) has ``br_owner``
  set and its own tag in ``br_tag``. ``br_mask`` holds the tags of every older
  unresolved branch, never its own.
* FP loads (``UOP_FLW``, ``UOP_FLD``) are loads with an FP destination. An FP
  store is a store address (``UOP_SW`` or ``UOP_SD``) and a store-data
  micro-op whose source is an FP register.

Floating-point micro-ops
------------------------

FP ops follow the ratified F and D extensions of the RISC-V unprivileged
specification, which apply IEEE 754-2008. ``fmt`` selects single (``FMT_S``)
or double (``FMT_D``). ``rm`` is the rounding mode, already resolved by
rename, so the cluster never sees the dynamic mode or a reserved encoding.

.. list-table::
   :header-rows: 1

   * - ``uop_e``
     - Operation
     - Sources
     - Destination
   * - ``UOP_FMADD``, ``UOP_FMSUB``, ``UOP_FNMSUB``, ``UOP_FNMADD``
     - ``a*b+c``, ``a*b-c``, ``-(a*b)+c``, ``-(a*b)-c``, one rounding
     - FP, FP, FP
     - FP
   * - ``UOP_FADD``, ``UOP_FSUB``, ``UOP_FMUL``
     - ``a+b``, ``a-b``, ``a*b``
     - FP, FP
     - FP
   * - ``UOP_FDIV``, ``UOP_FSQRT``
     - ``a/b``, square root of ``a``
     - FP (, FP)
     - FP
   * - ``UOP_FSGNJ``, ``UOP_FSGNJN``, ``UOP_FSGNJX``, ``UOP_FMIN``, ``UOP_FMAX``
     - sign injection, minimum and maximum
     - FP, FP
     - FP
   * - ``UOP_FEQ``, ``UOP_FLT``, ``UOP_FLE``
     - compare, result 0 or 1
     - FP, FP
     - integer
   * - ``UOP_FCLASS``
     - class mask of ten bits
     - FP
     - integer
   * - ``UOP_FMV_X_F``
     - FMV.X.W (sign-extended from bit 31) or FMV.X.D, raw bits
     - FP
     - integer
   * - ``UOP_FMV_F_X``
     - FMV.W.X or FMV.D.X, raw bits
     - integer
     - FP
   * - ``UOP_FCVT_W_F``, ``_WU_F``, ``_L_F``, ``_LU_F``
     - FP to integer, ``fmt`` the source format
     - FP
     - integer
   * - ``UOP_FCVT_F_W``, ``_F_WU``, ``_F_L``, ``_F_LU``
     - integer to FP, ``fmt`` the destination format
     - integer
     - FP
   * - ``UOP_FCVT_F_F``
     - S to D or D to S, ``fmt`` the destination format
     - FP
     - FP

* A single value is NaN-boxed in its 64-bit register: bits 63 to 32 are all
  ones. A single operand that is not properly boxed reads as the canonical
  NaN, and every single result is written boxed.
* Every NaN result of an arithmetic op or conversion is the canonical NaN
  (``0x7fc00000`` boxed for S, ``0x7ff8000000000000`` for D). Sign
  injection copies the sign and magnitude bits of its operands as read, so
  an improperly boxed single reads as the canonical NaN there too. The moves
  copy raw bits.
* Subnormal operands and results are handled in full, with no flush to zero.
  Tininess is detected after rounding.
* FMIN and FMAX order ``-0`` below ``+0``. With one NaN operand they return
  the other operand, with two the canonical NaN. FEQ raises NV only for a
  signaling NaN, FLT and FLE for any NaN.
* A conversion to integer saturates. NaN and positive overflow give the
  largest value of the destination type, negative overflow the smallest, and
  each raises NV and not NX. The W forms write the 32-bit result
  sign-extended.
* FMUL has no addend, so an exact zero product keeps its sign in every
  rounding mode.

Each FP completion carries the five exception flags in ``cmp_t.fflags``
(bit 4 to 0: NV, DZ, OF, UF, NX). The flags of every other completion are
zero, and so are the flags of a channel whose valid is low, a completion
muted by a flush included. A micro-op that is killed, flushed or squashed
reports nothing, and a micro-op that completes with ``mcheck`` reports no
flags. The ROB accrues the flags at retirement.

Dispatch
--------

Rename offers one group a cycle with ``ren_dsp_valid``. Valid slots are in
program order by slot index and need not be contiguous, and every valid slot
carries the same thread. ``dsp_ren_ready`` has one bit per thread, and a group
is taken at the end of a cycle in which ``ren_dsp_valid`` and the ready bit of
its thread are high. The ready bits come from flops, so rename can choose a
thread whose bit is high before it offers. It may withdraw or change an offer
whose thread's bit is low. Bit ``t`` is low during reset, during register-file
initialization, in the cycle after a flush request of either thread, and while
a group of thread ``t`` waits in that thread's holding register in front of a
stalled first dispatch stage. The cluster can therefore take one more group of
each thread while the first dispatch stage is stalled. In the one-thread build
this is the single ready bit of the one-thread cluster.

ALU ops are steered by occupancy, from the free entries of each ALU partition
not yet promised at the start of the cycle. An op goes to the ALU partition of
its first source's producer while that partition has at most two free entries
fewer than the lightest, and otherwise by the same test to that of its second
source's producer. It does so also when that partition is full, so a group can
wait while another ALU partition still has one or two free entries. An op
whose producer is an older op of its own group goes to that op's partition.
The other ALU ops take the partitions in order of free entries, and PC ops
(branches, JAL, JALR, AUIPC) go only to ALU0 and ALU1.

A group that needs a partition without enough free entries waits whole in the
first dispatch stage. When a group of the other thread is waiting, the
stalled group steps aside into a park register, and the first stage takes the
other thread's group in the next cycle, so a thread stalled on a long miss
does not stop the other thread. With groups of both threads waiting, the first
stage serves the threads in turn. A parked group returns to the first stage as
soon as its needs fit the free entries, or when the other thread has nothing
waiting. While a parked group would fit beside its own thread's entries, the
other thread must leave the entries it needs free, so the parked thread is not
starved by small groups of the other. Groups of one thread keep their order.

Each thread has a reserve of entries in every partition, set by the
``RESERVE`` field of the control register (see the register map). A group of
thread ``t`` that needs ``n`` entries of partition ``p`` waits while the
free entries of ``p`` not yet promised, less ``n``, would fall below the other
thread's reserve less the entries that thread holds in ``p`` or has in the
second dispatch stage. The reserve of a partition is the smallest of the
field, half its size and its size less six, so two reserves fit and one thread
alone can always take a whole group into an empty partition. Reserve zero
turns the rule off. The occupancy counts behind the rule are those at the
start of the cycle. In a partition of eight entries the reserve is two, so a
group of six ALU ops, which puts three in each ALU partition, is not
protected there.

A group carries at most two micro-ops with a non-zero ``src3_tag``. Rename
keeps this rule, and the cluster asserts it. FP ops go to the FP partition,
which has its credit and reserve like every other partition. FP loads go to
the AGU partitions and FP store data to the STD partition.

Rename must apply the kill and clear masks it sees in cycle ``c`` to every group
it offers from cycle ``c + 1``. The cluster applies the masks of the cycle in
which a group is taken to that group, so a group offered in the kill cycle
itself is handled correctly.

A micro-op taken in cycle ``d`` can be selected in cycle ``d + 3`` at the
earliest (one cycle each in the two dispatch stages) when it does not wait in
the holding register. Its destination is
marked not ready from the cycle it is written.

Rename must keep the usual renaming rules: a destination is not handed out
again until the micro-op that overwrote its architectural register has
retired, or the micro-op that held it was killed or flushed and that kill or
flush has been seen. The ROB must not reuse a ROB index until that micro-op has
retired or was killed or flushed.

Execution timing
----------------

Times are given relative to the select cycle ``S`` of a micro-op. Select is
not visible at the ports, but every micro-op class has a visible event at a
fixed distance from it.

.. list-table::
   :header-rows: 1

   * - Micro-op
     - Visible events
     - Completion
     - Earliest dependent completion
   * - ALU op
     - PC request in ``S`` (ALU0 and ALU1 PC ops)
     - ``S + 3``
     - ``S + 4``
   * - Branch, JAL, JALR
     - PC request in ``S``, resolution, kill and clear in ``S + 3``
     - ``S + 3``
     - ``S + 4``
   * - Multiply
     -
     - ``S + 6``
     - ``S + 7``
   * - Divide
     -
     - ``F + 1``, ``F >= S + 5``; at most ``S + 38`` (``S + 22`` for the W
       forms) when the write slot is free
     - ``F + 2``
   * - Load hit
     - request in ``A = S + 2``, outcome in ``A + 3``
     - ``A + 4``
     - ``A + 5``
   * - Load miss
     - request in ``A``, outcome in ``A + 3``, fill notice taken in ``Y``
     - ``Y + 3``
     - ``Y + 4``
   * - Store address
     - request in ``A = S + 2``
     - ``A + 1``
     -
   * - Store data
     - store data in ``S + 2``
     - ``S + 3``
     -
   * - Pipelined FP op (every FP op but FDIV and FSQRT)
     -
     - ``S + 6``
     - ``S + 7``
   * - FDIV, FSQRT
     -
     - ``F + 1``, ``F >= S + 5``; at most ``S + 32`` for D and ``S + 18``
       for S when the write slot is free
     - ``F + 2``

A dependent completes one cycle after its producer at the earliest, so a chain
of dependent ALU ops completes one per cycle and the dependent of a load hit
executes in ``A + 4``. A divide takes at least four divider cycles and ends
when its write slot is free. Every pipelined FP op takes the FMA's latency,
``FP_EX_STAGES`` execute cycles, so a chain of dependent FMAs executes one
every four cycles. The FP divider follows the rules of the integer divider
with the FP port's write slots.

Completion
----------

Every micro-op taken from rename that is not killed or flushed completes
exactly once, on the channel of its port.

.. list-table::
   :header-rows: 1

   * - Channel
     - Index
     - Micro-ops
     - ``data``
   * - ALU0 to ALU3
     - ``0`` to ``NUM_ALU - 1``
     - ALU ops, branches, JAL, JALR, AUIPC
     - Result, or 0 for a branch
   * - MDU
     - ``CMP_MDU`` (``NUM_ALU``)
     - Multiply and divide
     - Result
   * - LD0, LD1
     - ``CMP_LD0``, ``CMP_LD1`` (``NUM_ALU + 1``, ``+ 2``)
     - Loads, by hit or by fill on that load port
     - Loaded value, extended
   * - STA0, STA1
     - ``CMP_STA0``, ``CMP_STA1`` (``NUM_ALU + 3``, ``+ 4``)
     - Store addresses
     - Address
   * - STD
     - ``CMP_STD`` (``NUM_ALU + 5``)
     - Store data
     - Store data
   * - FPU
     - ``CMP_FPU`` (``NUM_ALU + 6``)
     - FP ops
     - Result, integer or FP by the destination's class

``thread`` and ``rob_idx`` name the micro-op in its thread's ROB.
``dest_tag`` is the destination of the micro-op, and ``data`` is exactly what
was written to it. A micro-op with destination tag 0 writes no register and
reports its result in ``data``. ``mcheck`` marks a micro-op that saw an
uncorrectable register-file error or a payload parity error. Such a micro-op
writes 0, sends nothing to the LSU, resolves no branch, and must cause a precise
machine-check flush when it reaches the head of the ROB. Completions arrive out
of program order. Several channels can complete in one cycle.

Branches, kill and clear
------------------------

ALU0 and ALU1 resolve branches and jumps. In ``S + 3`` a resolution is
reported on ``cls_fe_resolve`` with the ROB index, branch tag, ``taken``, the
resolved next PC, and ``mispredict`` (the resolved next PC differs from the
predicted next PC). JAL and JALR always report ``taken``. In the same cycle ``cls_all_kill_mask`` carries the tag of
a mispredicted branch and ``cls_all_clear_mask`` the tag of a correctly
predicted one.

* Every micro-op in the cluster whose branch mask meets the kill mask is
  removed in that cycle. It never completes, sends to the LSU, sends store
  data or resolves a branch from that cycle on.
* A micro-op killed in cycle ``K`` may still be selected in ``K``, because
  select does not wait for the kill of its own cycle. Such a micro-op may
  drive a PC request in ``K`` and may write its destination register in
  ``K``. Nothing else of it is seen, and from ``K + 1`` on it neither writes
  a register nor wakes a consumer. Rename cannot hand its destination out
  again before ``K + 1``, so the write is never seen by a later micro-op.
* The clear mask removes its bits from every branch mask in the cluster. A
  tag names one branch, so it is never in both masks in one cycle.
* The entries of killed micro-ops are free to the group in the first dispatch
  stage in the next cycle. A group taken in the kill cycle can already use
  them, so the first correct-path group, taken in the cycle after the kill
  (the second cycle after the branch executes), never waits for them.
* When both branch ALUs resolve in one cycle, each reported resolution kills
  or clears its own tag. A resolution whose branch mask holds the tag of the
  other, mispredicted, branch is on the wrong path. It is not reported and its
  tag is in neither mask, and its micro-ops are removed by the other kill.
  Branches of different threads never order each other, so both are reported.
* A resolution carries the thread of its branch. The kill and clear masks
  need no thread, because the tags are unique across both threads.
* A resolution is not reported when the branch is to be reissued (its read
  epoch was cancelled by a register-file error on another ALU op selected in
  the same cycle). The branch then resolves again later.

The LSU must drop every load whose branch mask meets the kill mask of cycle
``K`` from cycle ``K + 1`` on, and rename and the front end recover as usual.

Front-end PC read
-----------------

A PC op selected on ALU0 or ALU1 in ``S`` drives ``cls_fe_pc_req`` (valid,
thread and ROB index) in ``S``. In ``S + 1`` the front end must drive ``fe_cls_pc_rsp``
with the PC of that micro-op and the next PC it predicted. The response is
not checked for validity. A request is made again when the micro-op reissues.
A request can also come from a micro-op killed in the cycle of its request,
or removed by a flush in either flush cycle. The front end answers it as
usual and the cluster ignores the answer.

Load-store unit
---------------

Requests
  In the address cycle ``A`` an AGU port drives ``cls_lsu_req`` with the
  thread, ROB index, destination, branch mask, size, signedness, the FP-single
  flag and address. The LSU takes every request. ``is_unsigned`` is set for
  LBU, LHU and LWU only. ``fp_single`` is set for ``UOP_FLW``, whose data the
  LSU must return NaN-boxed (bits 63 to 32 all ones) in its hit outcome and its
  fill. ``UOP_FLD`` returns the whole doubleword. The destination's class bit
  says which register file the data is written to. A request is not made when the micro-op was cancelled or
  killed, when its base showed an uncorrectable error or its payload a parity
  error, or when its base showed a correctable error that was not yet
  corrected. In the last case the request is made again five cycles later
  with the corrected address.

Outcomes
  For every load request the LSU must drive ``lsu_cls_rsp`` exactly three
  cycles later (``A + 3``), with the request's thread, ``LD_HIT`` and the extended data,
  ``LD_MISS``, or ``LD_REPLAY`` (store-forwarding replay). It does so even
  for a load killed in between, and the cluster ignores it then. No outcome is
  given for a store-address request.

Miss and fill
  After a miss the LSU owns the load. It later offers a fill notice
  (thread, destination, ROB index, branch mask) with valid/ready on either load port,
  no earlier than ``A + 4``. Exactly two cycles after a notice is taken the
  LSU must drive ``lsu_cls_fill_data`` on the same port with valid set. The
  cluster applies the kill of the cycle in which a notice is taken, so a
  notice for a load killed in that cycle is taken and dropped. The LSU must
  also remove the tags of the clear mask of cycle ``c`` from the branch masks
  of its loads from ``c + 1`` on. A request carries its mask with the clear of
  its own cycle already applied.

Replay
  After ``LD_REPLAY`` the load returns to waiting in its entry and sends a new
  request when it is selected again.

Store data
  ``cls_lsu_std`` carries the thread, ROB index and data of a store-data micro-op in
  ``S + 2``. The data is the 64-bit word of its source register in either
  file, so a single FP store (SW with an FP source) sends the boxed word and
  the LSU stores its low 32 bits. Every store-data micro-op that is not killed or flushed sends its
  data exactly once, and never sends data read with an uncorrected
  register-file error.

Fill ready
  A notice is refused while a load hit owns the load port's broadcast slot
  (a load in ``A + 1`` on that port), and a pending notice holds new loads off
  that port, except the reissues of a register-file error that cannot delay
  it past its bound, so a notice of a thread not being flushed is taken at
  most four cycles after it is first offered. The LSU must keep a refused
  notice offered and unchanged until it is taken, unless its thread is
  flushed or its load is killed in that cycle. The slot is reserved at the load's grant,
  so a load squashed, killed or flushed before its request still refuses a notice in the cycle that would have been its ``A + 1``.

Flush
-----

A flush is requested by holding bit ``t`` of ``rob_cls_flush`` high for one
cycle ``F``. It removes every micro-op of thread ``t``. Both bits together
are the full flush. The request is registered at the boundary, and the
cluster removes the thread's micro-ops at the end of ``F + 1``. A full flush
also makes every register ready with an empty shadow. The two cycles look as
follows at the ports.

.. list-table::
   :header-rows: 1

   * - Port
     - ``F``
     - ``F + 1``
   * - ``cls_rob_cmp``, ``cls_fe_resolve``, ``cls_lsu_req``, ``cls_lsu_std``
     - Suppressed (valid low) for the flushed thread
     - Suppressed for the flushed thread
   * - ``cls_all_kill_mask``, ``cls_all_clear_mask``
     - Bits of the flushed thread's branches zero
     - Bits of the flushed thread's branches zero
   * - ``cls_lsu_fill_ready``
     - Low for a notice of the flushed thread
     - Low for a notice of the flushed thread
   * - ``dsp_ren_ready``
     - As usual. A group of the flushed thread taken in ``F`` is discarded.
     - Low, both bits
   * - ``cls_fe_pc_req``
     - Not suppressed
     - Not suppressed

Records of the other thread pass in both cycles as usual, and its micro-ops
are not reverted, squashed or delayed, except that ``dsp_ren_ready`` is low
in ``F + 1``. Its kills, clears, cancels and fills in ``F`` and ``F + 1`` act
in full.

From ``F + 2`` nothing of the flushed thread that was in the cluster, or was
taken in ``F``, appears on any port, and ``dsp_ren_ready`` follows its usual
rules. Rename must offer only groups of the flushed thread renamed after the
flush from ``F + 1`` on. The front end must answer every PC request as usual,
and the cluster ignores the answers that belong to removed micro-ops.

No kill or clear made by a branch of the flushed thread acts anywhere from
``F + 2`` on, so rename may hand the flushed thread's branch tags to either
thread from the groups taken in ``F + 2`` on.

A removed micro-op may still write its destination register in ``F`` and
``F + 1``. Rename hands that register out again, to either thread, only to
groups taken from ``F + 2`` on, whose producers write it later, so no later
micro-op reads the stale value. A one-thread flush leaves the ready state of
the registers as it is. A register the flushed thread's micro-ops would have
written is marked not ready again when it is handed out.

The LSU must drop every outstanding load of the flushed thread and offer no
fill notice for it from ``F + 1`` on. A notice refused in ``F`` is withdrawn.
Fill data for a notice taken before ``F`` arrives as usual and has no visible
effect. Outcomes of that thread's loads requested before the flush are
ignored, but the LSU must still give every outcome by pipeline position.

The epoch cancel of a register-file error falls in the cycle after the
execute cycle that found it. When that cycle is ``F + 1`` and the erring
micro-op belongs to the flushed thread, no read epoch is cancelled, because
only that thread could have used the result. A cancel that falls in ``F``
still acts, so an ALU micro-op of the other thread selected in the same cycle
as the erring one reissues, as a sibling of any erring op does. The error is counted and logged under the
rules of the register map.

For the flushed thread a flush wins over a kill or a cancel in ``F`` and in
``F + 1``. A second request in ``F + 1`` starts two cycles of its own, so its
``F + 2`` again has that thread's outputs suppressed and dispatch ready low.

Register-file errors
--------------------

Each register file holds 64 data bits and 8 Hsiao check bits per register.
The FP file is a second instance with its own scrub port and scrub queue. A
testbench may flip bits through the hierarchical paths given in the
microarchitecture notes (bits 63 to 0 data, 71 to 64 check). Operands
taken from the bypass are not checked. Errors of both files follow the rules
below, and the FP port follows the rules of the MDU port: a correctable
error on any of its three sources or on its integer source squashes and
reissues only that micro-op, which then corrects up to three words.

* A single-bit error is corrected in line. The micro-op that saw it is
  reissued from its own entry and reads its operands through the correction,
  so it completes with the correct result exactly five cycles later than it
  would have without the error. Every visible event of the micro-op (PC
  request aside) moves by the same five cycles: its completion, its branch
  resolution and kill or clear, its LSU request and its store data. A PC op
  whose issue in ``S`` found the error makes its PC request again in
  ``S + 4``, as its corrected reissue is selected, four cycles before its
  resolution in ``S + 8``. The bound holds however many registers with errors
  are found in one cycle and however many micro-ops of one partition read a
  flipped register, because every read port corrects its own words. The
  delay of a micro-op is the number of cycles between its completion and its
  completion in the same run with every flipped word clean. The bound covers
  every micro-op that reads a flipped register and every micro-op that the
  error's read-epoch cancel returns to waiting (an epoch sibling, a dependent
  of either, three levels deep at most), however many registers are found in
  one cycle. These micro-ops go ahead of every other micro-op of their
  partition in select until their reissue is granted, so an older micro-op
  that becomes eligible at the same time does not delay them. A load among
  them may pass a pending fill notice when that cannot delay the notice past
  its four cycles. The load budget keeps a slot for a corrected load in
  ``S + 4``. For five cycles after the epoch cancel (``S + 4`` to ``S + 8``)
  a load that the cancel returned to waiting keeps the budget slot of its
  earlier grant, and its port gets the budget ahead of the other load port.
  A micro-op whose two sources are flipped pays once.
* Every other micro-op that depends on an erring one (a dependent of a
  multiply, load, store-data or FP micro-op, which broadcast only after their
  check, or a fourth level of dependents) is woken exactly five cycles late
  and is then selected oldest first like any micro-op, so the bound is not
  stated for it. A micro-op that loses select cycles to these reissues is
  delayed by them and is not a consumer of the error. Where two flipped
  registers lie on one chain of dependent micro-ops, the later micro-op is
  delayed by both, and the bound is not stated for it. The same holds for a
  micro-op that reads a second flipped register, found after the first, and
  loses its select cycle to a reissue of the first error. A second reader of
  another register, selected two cycles after the first reader with that
  reader's dependent between them, is six cycles late in this way.
* These cases are delayed past the bound and are known issues:

  * A micro-op that first reads its flipped register after the revert that
    another error caused (held back by port contention or by a second
    source), with two or three registers found in one cycle, so that the
    scrub of its register comes after its read. It is delayed by that revert
    and then by its own error, six cycles in all.
  * The dependent of an erring ALU micro-op that reads the same flipped
    register, with two or three registers found in one cycle (described
    below).
  * Two reissues of one partition that become eligible two cycles apart, with
    two or three registers found in one cycle. A second reader of another of
    those registers, selected two cycles after the first reader with that
    reader's dependent between them, reads its register before the scrub
    writes it. A corrected grant closes the next cycle to other micro-ops, so
    one of the two reissues is six or seven cycles late. With one flipped
    register both readers and the dependent are five cycles late.
  * A corrected load whose port has a load in ``A + 1`` in this cycle and
    each of the next three while a fill notice is first offered in this
    cycle. The four selects before it on that port must then all be
    corrected loads, which needs one that a cancel had already delayed past
    its own ``S + 4``. It waits for the notice.
  * A load returned to waiting by an epoch cancel, on the plain path, in the
    cycle after a fill notice's first offer on its port, when that port has a
    load in ``A + 1`` in each of the next two cycles. Its own ``A + 1`` would
    take the notice's last cycle, so it waits one cycle and is six cycles
    late. One of those loads must be another reissue of an error, a load
    that passed the notice in its first offer cycle (the dependent of a
    reader of the same register selected one cycle earlier, say) or a
    corrected load selected two cycles before it.
  * Two reissues of one partition that become eligible in the same cycle,
    such as a corrected load due in the cycle that a load returned to waiting
    by the epoch cancel wakes. One select serves the older, and a corrected
    grant closes the next cycle.
  * A load that the epoch cancel returned to waiting before its first grant
    (its wakeup was stopped while older micro-ops held its select) holds no
    slot of the load budget. Its port gets the budget first for five cycles,
    but where other reissues of errors also charge the budget (corrected
    loads, kept slots) it can wait past its bound in the build with four
    tracked loads.
* A micro-op is four cycles late instead of five when its execute cycle
  ``E`` found the error and the scrub writes the corrected word of that register into the array
  at the end of ``E``, ``E + 1`` or ``E + 2``. It reissues without the
  correction and its events move by four cycles, or by five where an older
  reissue of the same error takes its select cycle, unless a
  scrub of the same register has already sent that source back once while
  the micro-op was in flight. A scrub
  sends a source of a micro-op back to the plain path in this way at most
  once. When the register is found flipped again after its scrub (a bit that
  flips back, as a stuck bit does), the micro-op keeps the correction for
  that source and completes on the corrected path.
* A micro-op that reissues after a correctable error may be delayed further
  for other reasons like any micro-op (a load miss in its shadow, a forwarding
  replay, a kill, a flush), but never again by a correctable error. Once the
  scrub has written the register, such a reissue takes no more time than the
  same reissue without the error, unless the register is found flipped again
  after the scrub, in which case it keeps the corrected path.
* An ALU or MDU micro-op that a cancel removes after its register read, in
  register read or in execute, still has the words of its final sources
  checked. A source is final when it was not woken speculatively, that is,
  its shadow was empty when the micro-op was selected. A speculative source
  is either taken from the bypass or not yet written by its producer, so its
  word is not checked, and the one source of a load, store address or store
  data removed so is always speculative. The cancel may be
  a load miss or forwarding replay in its shadow, or the epoch cancel of an
  error that an older ALU micro-op found. A correctable error found by such a
  check is counted and its register scrubbed like any other, and the
  micro-op reissues through the correction when its sources are ready again.
  The correction adds one cycle to that reissue, and the micro-op may wait one
  more cycle for it, so it completes at most two cycles later than its
  reissue would have without the error. If it is selected again in the very
  cycle after the cancel (a fill notice for its load taken in the cancel
  cycle), its reissue reads the register again and finds the error itself,
  which costs five cycles as above. A double-bit or parity finding of such a
  check has no effect, because the reissue finds it again.
* A dependent of an ALU micro-op that found the error can read the same
  flipped register. It is removed by that micro-op's epoch cancel and
  reissues after its producer. It is five
  cycles late when the scrub writes the register by the cycle of its
  reissue's select, and six when the scrub comes later, which happens when
  two or three registers are found in one cycle. The six-cycle case misses
  the bound and is a known issue.
* A double-bit error completes the micro-op with ``mcheck``, also on the
  reissue.
* A payload parity error (flip through ``g_part[p].u_payload.u_ram.mem[entry]``)
  completes the micro-op with ``mcheck``.
* The flipped register is scrubbed later by a separate port of the register
  file, which writes the corrected word back unless a micro-op writes the
  register at any time between the scrub's read and its write. Nothing waits
  for the scrub. A word that the scrub finds uncorrectable stays as it is
  and is logged. Every register found with a correctable error is scrubbed,
  whatever else happens meanwhile (other errors, kills, flushes).

Every error is counted and the first is logged in the APB registers, by the
rules of the register map, with the register file named. A micro-op that reissues on the corrected path
after a correctable error does not count again the registers it was reissued
for. A new correctable error that it finds on another register is counted,
and that register is scrubbed, but it causes no further reissue, because the
corrected path corrects every operand it reads.

The check of a micro-op that a cancel removes counts each register it finds
with a correctable error once, in the cycle a live micro-op's check of the
same read would have counted it. Every micro-op that names a register counts
it once, so two readers of one flipped register count two. When that micro-op is selected again in the
cycle after the cancel, its check counts nothing, and the reissue counts the
error when it finds it. A micro-op on the corrected path that a cancel
removes counts nothing, and its reissue counts a new error as above. A check
removed by a kill or a flush of its thread counts nothing.

A read of a register in the cycle its scrub writes the array, or later, finds
the corrected word. Such a read counts nothing, also when another micro-op
(the other half of the same store, for example) found that flip before it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A micro-op is in the second dispatch stage in the cycle its producer
       broadcasts
     - It is written ready and can be selected in the next cycle.
   * - Producer and consumer in one group
     - The consumer waits for the producer's broadcast.
   * - A group is taken in the cycle a kill or clear is output
     - The masks of that cycle are applied to the group as it is taken.
   * - Fill notice and a load hit on one load port
     - The notice waits while a load is in ``A + 1``. A pending notice stops
       new loads on that port, except reissues of a register-file error that
       cannot delay it past four cycles.
   * - A load returned to waiting by a read-epoch cancel and loads on the
       other AGU port
     - For five cycles after the cancel its port gets the load budget ahead
       of the other port.
   * - Multiply and divide on the MDU write port
     - A multiply reserves its slot at select. The divider takes the next free
       slot and holds its result, never starving. A killed or cancelled
       multiply and a killed divide give their slot back.
   * - Kill, cancel and flush in one cycle
     - Flush wins for the flushed thread. Kill and cancel both apply to
       the other thread.
   * - Kill or cancel in the cycle after a flush request
     - Flush wins for the flushed thread. Nothing of that thread is seen at
       the ports. The other thread is served as usual.
   * - Eligible micro-ops of both threads in one partition
     - The oldest is selected, whichever its thread, with the reissues of a
       register-file error of either thread ahead of the others.
   * - Groups of both threads waiting for dispatch
     - The first dispatch stage serves the threads in turn. A group that
       does not fit steps aside for the other thread's group. A thread
       that holds all it may still drains, because its waiting micro-ops
       depend only on its own older micro-ops.
   * - A one-thread flush while the other thread's load misses, resolves a
       branch or reports an error
     - The other thread's cancel, kill, clear and error act in full. Only
       the flushed thread's kill and clear bits are suppressed.
   * - Correctable errors in several registers, or several readers of one
       flipped register, in one cycle
     - Each micro-op completes five cycles late, independently of the others.
   * - Correctable error on one source and uncorrectable on the other
     - The micro-op completes with ``mcheck``. Both errors are counted and
       the correctable register is scrubbed.
   * - Payload parity error and correctable errors on both sources
     - The micro-op completes with ``mcheck``. The parity error and both
       registers are counted, and both registers are scrubbed.
   * - Flush while registers wait for the scrub port
     - Every waiting register is still scrubbed after the flush.
   * - Kill in the cycle a micro-op of that branch is selected
     - The micro-op is removed. Only its PC request and its register write
       in that cycle can happen, as described under kill and clear.
   * - Two branches resolve in one cycle
     - Each reported resolution kills or clears its tag. A wrong-path
       resolution is not reported, and its tag is in neither mask.
   * - Scrub of a register and a normal write to it in any cycle from the
       scrub's read to its write
     - The scrub is dropped and the normal write stands.
   * - Fill notice in the cycle its load's miss is cancelled
     - The fill's wakeup stands.
   * - Several completions in one cycle
     - Each on its own channel, order free.
   * - An FP divide and a pipelined FP op on one write slot
     - The pipelined op reserved its slot at select. The divider claims only
       a slot that no op selected in the same cycle can take, holds its
       result until then, and is never starved.
   * - A corrected FP op selected after an FMA
     - It takes the slot one cycle later than a plain op. The port selects
       no plain pipelined op in the next cycle, whose slot it holds, and
       may take back a slot the divider claimed beyond that window. Its
       completion moves by five cycles.
   * - FP and integer results of the FP port
     - One result a cycle, on the write port of the destination's file.
       The FP port's bus wakes consumers in every partition.
   * - More than two micro-ops with a third source in one group
     - Not allowed. Rename must split the group.

Performance
-----------

These are the stated targets. The figures measured against them are in the
README.

* A chain of 1,000 dependent single-cycle ALU ops executes one per cycle.
* The dependent of a load hit executes four cycles after the load's address
  cycle.
* Independent ALU micro-ops sustain at least 3.9 issues per cycle over 10,000
  cycles after warm-up, in the builds with four ALU ports.
* After a miss, the first dependent executes no more than one cycle after the
  fill data reaches the bypass.
* A corrected register-file error delays its consumer by at most five cycles,
  whatever the number of errors.
* Entries killed by a mispredict are free to dispatch in the second cycle
  after the branch resolves.
* A chain of 1,000 dependent FMAs executes one per FMA latency, with the
  result as addend and as multiplicand.
* Independent FMAs sustain at least 0.95 issues per cycle on the FP port
  over 10,000 cycles.
* An FMA whose three sources are woken by three different buses in one
  cycle is selected in the next cycle.
* An FMA that depends on an FP load hit executes four cycles after the
  load's address cycle, and after a miss no more than one cycle after the
  fill data reaches the bypass.
* A corrected register-file error on any of the three sources delays the FMA
  by at most five cycles.
* Every FP result and flag matches the reference model bit for bit in every
  rounding mode.

APB registers
-------------

.. include:: registers.rst

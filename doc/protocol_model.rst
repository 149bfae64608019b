Cancel and correction protocol models
=====================================

The speculative load wakeup, the cancel and reissue that follow a miss or a
forwarding replay, and the in-line correction of single-bit register-file
errors are checked with four Murphi models run by rumur. The first two use
two loads and three levels of dependents, the smallest size at which a cancel,
a fill, a kill, a corrected reissue and a second load meet on the same
entries, registers and tracker slots. The message model checks the protocol
between the scheduler, the replay unit, the register file, the LSU and the
branch and flush logic with arbitrary message delays. The pipeline model runs
the scheduler, register status, tracker and stage records cycle by cycle, with
the stalls and bypasses of the design and nothing else. The two-thread model
runs the same pipeline with a second hardware thread and a flush per thread.
The FP model runs it with the FP partition's three-source entries and the FP
port.
The rules decided while writing them are stated below and belong to the
specification.

The models live in ``model/``. ``make model`` runs ``model/run.sh``, which
generates each verifier with rumur for one thread (``MODEL_THREADS`` sets
another count), compiles it with ``-O2 -mcx16`` and prints its state count and
run time. It fails on any error, any cover point that is never reached, a
missing result line, or a verifier that runs past 300 s, the five-minute
limit of the specification. rumur comes from the Debian package ``rumur``.

Three options of ``model/run.sh`` run checks that are not part of ``make
model``, each into its own output folder given after the option:

* ``--liveness`` runs the liveness copies of the pipeline, two-thread and FP
  models.
* ``--two-slot`` runs the two-slot copy of the pipeline model.
* ``--faults`` applies each deliberate test bug of ``model/faults.tsv`` to a
  copy and checks that it is caught.

Each copy is generated in the output folder from its model by the text
changes listed in ``model/copies.tsv``, and a change whose old text is not
found exactly once fails the run. The copies take the checks of ``make
model`` without its time limit. A model or copy name after the output folder
runs that one only.

Micro-ops
---------

The message and pipeline models run the same five micro-ops in program order:
loads ``L0`` and ``L1``, and ALU ops ``C``, ``G`` and ``K``. Registers written
outside the model (``X``, and ``Z`` in the pipeline model) are always ready.
Each run starts from one of five dataflow shapes, and the pipeline model has
two more. In the pipeline model ``L1`` runs on either AGU in shape 0, on AGU0
in shapes 2, 5 and 6 and on AGU1 in the others.

.. list-table::
   :header-rows: 1

   * - Shape
     - ``L1`` base
     - ``C``
     - ``G``
     - ``K``
     - What meets
   * - 0
     - ``X``
     - ``L0``, ``L1``
     - ``C``, ``X``
     - ``G``, ``X``
     - Two load bits in one entry, three levels below both loads
   * - 1
     - ``L0``
     - ``L1``, ``X``
     - ``C``, ``L0``
     - ``G``, ``X``
     - A load whose base comes from a load, four levels deep
   * - 2
     - ``Z`` (``X`` in the message model)
     - ``L0``, ``X``
     - ``C``, ``L1``
     - ``G``, ``C``
     - The second load joins at the second level, and its base can be clean
       while ``L0`` takes the corrected path
   * - 3
     - ``X``
     - ``L0``, ``X``
     - ``L1``, ``X``
     - ``C``, ``G``
     - ``C`` and ``G`` are siblings on ALU0 and ALU1
   * - 4
     - ``X``
     - ``L0``, ``X``
     - ``L1``, ``X``
     - ``C``, ``G``
     - As shape 3 with ``G`` on ALU0, so two readers of ``X`` share a
       partition (pipeline model only)
   * - 5
     - ``C``
     - ``X``, ``Z``
     - ``L1``, ``X``
     - ``G``, ``C``
     - A load reads an ALU result, so the read-epoch cancel of ``C`` can
       return ``L1`` to waiting while it is issued (pipeline model only)
   * - 6
     - ``G``
     - ``X``, ``Z``
     - ``C``, ``L0``
     - ``L1``, ``X``
     - A load returned by the epoch cancel of ``C`` also waits for ``L0``,
       which a forwarding replay sends back as a plain load on the same
       partition (pipeline model only)

The indices of the micro-ops give their program order, so in shapes 5 and 6
``L1`` is dispatched before its base producer (``C`` or ``G``) and waits for
its tag like that of a producer in flight. A kill at ``L1`` then also kills
that producer. In shape 6 a kill at ``G`` would leave ``L1`` without its
base, so only the kill at ``L1`` is taken there.

Message model
-------------

``model/cancel_msg.m`` treats each message as a one-deep channel per load.
Broadcasts, confirms and cancels reach every holder in one cycle, so each is
one atomic step. Everything else is delivered after an arbitrary delay, in
any interleaving with the other agents. Every receiver names the states in
which it expects a message and raises an explicit error in any other.

.. list-table::
   :header-rows: 1

   * - Message
     - From, to
     - Expected in
   * - Load broadcast with its slot bit
     - AGU, every holder
     - Sent with the request once the load's inherited shadow is empty and
       its base read was clean
   * - Request
     - AGU, LSU
     - LSU idle for that load
   * - Outcome (hit, miss, forwarding replay)
     - LSU, replay unit
     - Load sent, or noticed after a miss, or killed (then ignored)
   * - Confirm or cancel of a slot bit
     - Replay unit, every holder
     - Taken with the outcome, slot freed in the same step
   * - Single-bit error report, with the read-epoch cancel of an ALU op
     - Register file, scheduler and every holder
     - Op issued with a flipped read and its inherited shadow empty
   * - Late launch of a corrected ALU op
     - Scheduler, every holder
     - Op issued on the corrected path and not yet launched
   * - Fill notice
     - LSU, scheduler
     - Load owned by the LSU, or sent with its miss outcome not yet taken
   * - Fill data
     - LSU, register file
     - Load noticed and its outcome taken
   * - Branch kill (from any of four program points), full flush
     - Branch unit or ROB, every agent
     - Any time, once each

Each load may miss or replay once, and two tracker slots serve the two loads.
One plain issue per run may read a flipped word. An ALU op that does so
broadcasts with a read-epoch bit, which the error report cancels. The clean
ops carry no epoch here, because a consumer completes only after its
producer, whose epoch is confirmed by then. An op that reported an error
keeps its fix bit, reissues on the corrected path, sees no error and, as an
ALU op, launches its tag in a separate step with the shadow it holds then. A
consumer records the version of the broadcast that woke each source, so a
completion is checked against the version its producer completed with. The
model assumes the pipeline's timing contract that a woken consumer never
executes before its producer's value reaches the bypass. The pipeline model
checks that contract.

The message model has no cycles, so issue and kill are separate steps taken
in either order. An issue taken just before the kill stands for a grant in
the kill cycle, with its launch reaching every holder before the kill frees
them, and nothing done by a killed op after the kill step. Rule 17 therefore
needed no change to this model.

Pipeline model
--------------

``model/cancel_pipe.m`` advances the whole cluster slice by one clock per
step. Every update in a cycle reads the state at the start of the cycle.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - Partitions
     - ALU0 (``C``, ``K``, and ``G`` in shape 4), ALU1 (``G``), AGU0
       (``L0``), AGU0 or AGU1 (``L1``), select with urgent entries ahead of
       the others and oldest first within each, one per partition per cycle,
       and the registered bit that closes the cycle after a corrected grant
       to entries without fix bits
   * - Entry
     - Valid, issued, per source ready, shadow and fix bit, and for a load
       the epoch flag, the fresh bit with its three-bit age and the kept
       charge
   * - Register status
     - Speculative ready and shadow per register
   * - Buses
     - ALU0, ALU1, LD0, LD1, each tag and shadow, compared in ``B + 1``
   * - Stage records
     - ALU ``RR``, ``RC``, ``EX``, ``R1``, ``R2``; load ``RR``, ``RC``,
       ``A`` to ``A + 5``; fill ``Y + 1`` to ``Y + 4``, each with its shadow,
       value and corrected-path flag, and in ``RR`` the port's registered
       kill of the select cycle
   * - Replay unit
     - One tracker slot, the loads charged in the last three cycles, the
       corrected loads selected in the last cycle, the loads squashed in
       ``A + 1`` in the last cycle and their due bit, the kept charges of the
       last cycle, the threshold swap bit (overridden while one AGU partition
       alone holds a fresh load), cycle mod 4, the registered epoch error
       flag
   * - Load ports
     - Per port the chain of selected loads by the step of their ``A + 1``
       and the notice age, and per offered notice the cycles it has been
       refused
   * - Register file
     - Final value present, one bit flip (in ``X``, ``Z`` or a result) that
       stays for the rest of the run
   * - DS2
     - Zero to three micro-ops per cycle in program order

Runs start from the eight shape and port pairs above. The environment chooses,
before each cycle, the LSU outcome of a load reaching ``A + 4``, when and on
which load port a fill notice is offered, in shape 5 one notice of a load
that missed before the run (offered while a load of the model is still to be
granted, its broadcast left out), one bit flip in ``X``, ``Z`` or a
load result that a waiting micro-op reads, the number of micro-ops (zero to
two) rename hands over, and one branch kill at ``L1`` or ``G`` (only at
``L1`` in shape 6) or one full flush. A kill at a program point kills that
op and every younger one, and
select does not see it in its own cycle (rule 17). Each load may miss or
replay once. A shadow is eight bits, one tracker slot bit and four
read-epoch bits, and every holder applies the cycle's confirm and cancel.

Operand values are abstract. A value is good when the op computed it from
good operands. An operand in ``EX`` (in ``RC`` on the corrected path) comes
from ``R1``, then ``R2``, then what ``RR`` read from the array, so a squashed
producer leaves a stale value behind and a miss leaves garbage on the load
port. A plain op that takes a flipped word from the array sees the error in
``EX``. ``RC`` turns a flipped word into the good one and drops the
single-bit syndrome.

Cut to the time limit
~~~~~~~~~~~~~~~~~~~~~

The pipeline model as first written had 1,677,320 states and ran past the
five-minute limit (328 s with every core in its last run, and 336 s of CPU
time on one thread in this session). We first folded state that carries no behaviour:

* Read epochs are named by their age (0 for this cycle's select, 3 for the
  select resolved in this cycle) instead of by the cycle count mod 4. Every
  held epoch bit moves up one age per cycle, and the resolved bit wraps to age
  0, where the shadow invariant finds any holder that kept it, as it did with
  the count. States that differed only in the count are stored once.
* Once no load waits in its partition or is still to be dispatched, the
  budget history, the corrected-load charge and the threshold swap bit are
  set to zero. Once no waiting or undispatched op reads a flipped register,
  its flip is cleared.

That gave 670,017 states with every cover point reached, still 158 s of CPU
time on one thread. We then cut behaviour:

* Rename hands over at most two micro-ops per cycle, not three, so ``C``,
  ``G`` and ``K`` never enter DS2 in one cycle. A producer and its consumer
  in one group are still reached.
* A branch kill is taken at ``L1`` (killing ``L1``, ``C``, ``G`` and ``K``) or
  at ``G`` (``G`` and ``K``), no longer at ``C`` or at ``K`` alone.
* A bit flips in ``X``, ``Z`` or a load result, no longer in the result of
  ``C`` or ``G``. A corrected op whose flipped source is an ALU result is
  therefore not run.
* ``L1`` shares AGU0 with ``L0`` in shapes 0 and 2 only, and runs on AGU1 in
  shapes 0, 1, 3 and 4, so six start states are left of nine.

The model keeps both loads, the three levels of dependents, cancel and
reissue, the corrected path and grants in their kill cycle, and still reaches
all 28 cover points, in 241,084 states. With urgent select for entries with
fix bits, the load-port chain and the budget reservation it reaches all 30
of its cover points in 243,264 states (30 s with two threads,
``MODEL_THREADS=2 model/run.sh build/model cancel_pipe``), and its two-slot
copy passes with 459,495 states.

With the notice age, the kept charge, the five-cycle window of a returned
load, its choice of threshold and shapes 5 and 6, the pipeline model passes
with 355,895 states and all 36 cover points reached, 42.8 s wall and 85.4 s
of CPU time with two threads (``MODEL_THREADS=2 model/run.sh build_model
cancel_pipe``, load average near 3). With two threads the two-slot copy
passes with 668,319 states in 77.1 s wall and 153.8 s of CPU time
(``model/run.sh --two-slot build_model cancel_pipe``), and the liveness copy
passes its search and its liveness pass with 711,782 states and 2,980,682
rules fired in 244.2 s wall and 306.1 s of CPU time
(``model/run.sh --liveness build_live cancel_pipe``, load average 3 to 5
with a fault run alongside). The liveness copy has no time limit.

Two-thread model
----------------

``model/cancel_smt.m`` runs the pipeline model's cycle with two hardware
threads. Thread 0 runs ``LA`` (base ``X0``, AGU0) and ``CA`` (``LA``,
``X0``) on ALU0. Thread 1 runs ``LB`` (base ``X1``, AGU1), ``CB`` (``LB``,
``X1``) on ALU1 and ``GB`` (``CB``, ``X1``) on ALU0. Rename hands them over
in the order ``LA``, ``LB``, ``CA``, ``CB``, ``GB``, which is also their age
in select. The threads share the partitions, buses, the one tracker slot, its
budget and the read epochs, so ``CA`` and ``CB`` can be epoch siblings and
``CA`` and ``GB`` compete in ALU0.

The environment makes the pipeline model's choices, with a kill at ``CA``
(thread 0) or at ``CB`` (``CB`` and ``GB``), and a bit flip in ``X0`` or
``X1``. It can also request one flush of either thread in any cycle ``F``,
also together with the kill. The flush is registered as in the design:

* In ``F`` the flushed thread runs as usual, except that its fill notice is
  refused. At the end of ``F`` the LSU drops its outstanding loads and
  withdraws the notice.
* In ``F + 1`` its entries are kept out of select and its DS2 writes are
  dropped. Its records are dropped, except that a load in ``A + 1`` still
  takes its tracker slot and launches its tag, and a load in ``A + 4`` frees
  its slot with neither confirm nor cancel. No record of the thread completes,
  reverts, launches late or reports an error, and an epoch error it
  registered in ``F`` cancels nothing (rule 18).
* At the end of ``F + 1`` every entry, record, tracker slot, budget charge and
  error flag of the thread is cleared.

The other thread runs as usual in both cycles, with its own cancels, kill and
fill. The model checks the pipeline model's properties and these:

* A flush removes only the ops of its own thread, and a kill only the younger
  ops of its own thread (invariants).
* A flush of one thread never reverts or squashes the other. In ``F + 1`` no
  entry or record of the other thread may meet a cancel bit raised by the
  flushed thread alone (assertion). A record of the other thread dropped by
  mistake leaves its entry issued with nothing in flight, which should fire
  the watchdog or, for a load holding the slot, the tracker slot invariant.
  The deliberate bug for that case was caught by the tracker slot invariant.
* A slot bit held by an op, a register or a bus of a thread names a slot held
  by a load of that same thread (shadow invariant). Read epoch bits are
  shared.

The model has 31 cover points, among them a kill and a cancel of the other
thread in ``F`` or ``F + 1``, its fill notice taken there, an epoch cancelled
by the flushed thread in ``F`` and not in ``F + 1``, a flushed load taking and
freeing the slot in ``F + 1``, and a grant of the other thread past an older
entry held out by the flush.

FP model
--------

``model/cancel_fp.m`` runs the pipeline model's cycle with the FP partition
and port in place of the ALU ports. Its four micro-ops are, in program order,
the loads ``L0`` and ``L1`` and two FP ops in the FP partition, an FMA ``F``
and a three-source consumer ``T`` that reads ``L0``, ``L1`` and ``F``. Each
start state sets the order of ``T``'s sources and what ``F`` reads, so each
source position is taken by a load in one shape and by the FMA in another.

.. list-table::
   :header-rows: 1

   * - Shape
     - ``L1`` base, port
     - ``F``
     - ``T``
     - What meets
   * - 0
     - ``X``, AGU0
     - ``X``, ``L0``, ``Z``
     - ``F``, ``L0``, ``L1``
     - ``F`` and ``T`` both hold ``L0``'s bit, and ``T``'s third source is a
       load. The loads share one port.
   * - 1
     - ``L0``, AGU1
     - ``Z``, ``X``, ``L1``
     - ``L0``, ``L1``, ``F``
     - ``L1`` chases ``L0`` and wakes ``F`` through its third source, so
       ``T`` is three levels below ``L0``. ``T``'s third source is the FMA.
   * - 2
     - ``X``, AGU1
     - ``X``, ``Z``, ``X``
     - ``L1``, ``F``, ``L0``
     - ``F`` is never speculative and reads ``X`` twice. ``T``'s third source
       is ``L0``.

Each source of an FP entry keeps its ready bit, shadow and fix bit. The
entry is eligible when all three are ready, and its shadow, which the grant
carries, is the OR of the three. A cancel that meets any source clears that
source and reverts the entry if it is issued. DS2 reads the third source like
the other two. The FP port follows the MDU port's rules with
``FP_EX_STAGES`` of four:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - In the model
   * - RR
     - ``S + 1``
     - register read, takes cancel and confirm
   * - RC
     - ``S' + 2``
     - corrected path only, as in the pipeline model
   * - EX1
     - ``S + 2``
     - operand check, takes cancel and confirm
   * - EX2
     - ``S + 3``
     - broadcast without a read epoch, or the revert of an op whose check
       found a single-bit error, with the fix bit of each flipped source
   * - R1
     - ``S + 6``
     - write, completion and release
   * - R2
     - ``S + 7``
     - bypass

The bus carries the shadow the record holds in EX2, so an FMA woken by a
speculative load inherits the load's bit at its grant and can be squashed in
RR or EX1. That the bit has resolved by EX2 is checked, not assumed. Two
tracker slots serve the two loads, so ``T`` can hold both load bits at once.
A shadow is two slot bits, and no op holds a read epoch, because the model
has no ALU op.

The environment makes the pipeline model's choices, with a branch kill at
``L1`` (killing ``L1``, ``F`` and ``T``) and a bit flip in ``X``, ``Z`` or
a load result. The model checks the pipeline model's properties for every
source of every entry, and these:

* A grant is checked against its producers' pipelines, apart from the CAM.
  Every producer must have completed or broadcast without a cancel since (a
  load in ``A + 2`` to a hit in ``A + 4``, a fill from ``Y + 1``, an FP op
  from ``EX3``), or the check "issue before all sources are valid" fails.
* No entry is granted while a record of its last issue is still in flight.
* An FP record past EX1 holds no shadow, and the FP bus carries none
  (invariant).
* EX1 and the FP write port take one op each per cycle (assertions).
* A corrected FP op executes its EX1 five cycles after the EX1 that found the
  error, with the exceptions of rule 15.

The model has 28 cover points, among them ``T`` holding and granted under
both load bits, ``T`` reverted by a cancel that meets only its third source,
its three sources woken by three buses in one cycle and ``T`` granted in
that cycle, ``F`` granted under a load bit and squashed in RR and in EX1, a
corrected grant on a third source, and ``T`` completing on the corrected
path.

The model as first written also ran ``L1`` on either AGU in shapes 0 and 2
and killed at ``T`` as well as at ``L1``. It had 621,935 states, 110 s with
two threads and 84 s of CPU time, and 289 s with two threads when run again
under a load average near 40. Killing only at ``L1`` gave 330,357 states,
and fixing ``L1``'s port per shape gave 334,419. Both cuts together give
177,730 states with every cover point reached.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Message model
     - Pipeline model
   * - No micro-op completes with an operand other than its producer's final
       value
     - Completion assertion on versions
     - Completion assertion on values, and no completion with an unresolved
       shadow bit
   * - Every unflushed micro-op completes exactly once
     - Completion assertion, liveness
     - Completion assertion, watchdog
   * - No lost wakeup
     - Invariant: a completed producer leaves every waiting source and its
       register ready with an empty shadow and its final version, every slot
       bit held names a held slot, and the epoch bit is held only while its
       erring op is issued
     - The same invariants, where a shadow bit may also name an unresolved
       read epoch
   * - No deadlock, everything completes
     - Liveness (from every state all can complete once kills and flushes
       stop), no state without a successor
     - No state without a successor, a 16-cycle watchdog on every path
       once rename and the LSU stop holding back, and the same liveness in
       the liveness copy
   * - Order of a port's slots
     - Not applicable
     - Assertion: one launch on each bus and one op in the EX (or ``A``)
       cycle of each port per cycle
   * - Tracker slots never over-subscribed, with the double charge of a
       corrected load and the kept charge
     - Assertion at allocation
     - Assertion at allocation in ``A + 1``
   * - Tracker slots always resolved
     - Invariant: a slot is held exactly while its load waits for its
       outcome
     - Invariant: a slot is held exactly from its load's ``A + 1`` to its
       ``A + 4``
   * - A corrected op executes five cycles after its first ``EX``
     - Not applicable
     - Assertion in the corrected ``EX`` (or ``A``), and an error when the
       op is not selected in ``S + 4`` unless an older entry with fix bits
       took that cycle or it was cancelled or killed (rule 15)
   * - A fill notice is taken at most four cycles after its first offer
     - Not applicable
     - Assertion in every cycle the notice is refused, also for the notice of
       a load outside the model, and the chain covers every load in
       ``A + 1`` (assertion)
   * - No corrected op raises a single-bit replay
     - By the issue rule
     - Assertion where a replay is raised (``R1``, ``A + 1``)
   * - A killed grant never reaches ``EX``, the LSU or a completion
     - Completion assertion, no step of a killed op after the kill
     - Invariant: a killed op holds no record except a killed grant in
       ``RR``, which is dropped there
   * - No op that is not killed takes the tag launched by a killed grant
     - Not applicable (consumers are killed in the same step)
     - Assertion on every CAM compare and DS2 copy of a live op
   * - Unexpected message
     - Explicit error in every receiver
     - Not applicable

The watchdog counts cycles with no stage record in flight, no completion
and nothing from rename or the LSU. Every revert in the model comes from an
event that is bounded per run (a miss, a forwarding replay, one bit flip, one
kill), so every run drains into such a quiet state and a hang there fires
the watchdog. A livelock that keeps records in flight without end is caught
only by the liveness pass of the liveness copy, which ``make model`` leaves
out. In shape 6 a kept charge that lasts until the grant closes the
one-slot budget to ``L0`` for good while ``L1`` waits for it through ``G``,
and the run stops in such a quiet state (see Deliberate test bugs). An
invariant also checks that a fresh load is waiting and carries the epoch
flag.

The liveness pass of rumur checks that a state in which the property holds
can be reached from every state. A flush ends the run in one step and can be requested in any
state before the first, so the property held everywhere whatever the rest of
the model did. Every liveness check therefore lets the environment stop
killing and flushing at any point, after which the run must finish on its
own. In the message model this also gives the deadlock check its meaning,
because a state that can still flush always has a successor.

The pipeline model has 36 cover points, the FP model 28 and the message model
seven, on the collision corners that the test cases list. A cover point that
is never reached fails the run. Three of the pipeline model's cover points
came with the returned-load window:

* the port of the only fresh partition grants a load on the threshold of one
  in a cycle in which the swap would have given it two,
* a kept charge ends with the window before its load is granted (shape 6
  only),
* a kill withdraws a notice that had been refused, so the age restarts.

Results
-------

The tables below are of the models before urgent select. Of the models
changed with it, only the pipeline model and its two-slot copy were run
again, also after the notice age and the kept charge, and after the
returned-load window together with the pipeline model's liveness copy (see
Cut to the time limit).

``make model`` with its default of every verifier on every core passed on
the revision before the FP model in 2 minutes 10 seconds, on an 8-core
machine at a load average of 5 to 10 from other jobs. The FP model has not
been run with that default.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Wall
     - CPU
     - Result
   * - ``cancel_msg``
     - 1,348,708
     - 56.2 s
     - 138.7 s
     - pass
   * - ``cancel_pipe``
     - 241,084
     - 18.8 s
     - 53.9 s
     - pass
   * - ``cancel_smt``
     - 274,715
     - 27.5 s
     - 100.0 s
     - pass

Before the message model let kills and flushes stop (see Findings), the same
target passed on a quiet machine in 1 minute 16 seconds, with the message
model at 714,458 states in 19.6 s.

On the current revision ``MODEL_THREADS=2 make model`` ran the four models in
5 minutes 47 seconds, on the same machine while it was shared with other jobs
(load average 24 to 26). An earlier run of the same models at a load average
of 15 to 21 took 4 minutes 42 seconds, 136 s of it for the message model. The
copies were run one at a time with two threads each, the liveness copy of the
FP model on the current revision (load average near 25) and the others on the
revision before the FP model (load average 5 to 23), whose models are
unchanged. Wall times depend on the load and are given for scale. The liveness
pass runs on one thread after the search.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Wall
     - CPU
     - Result
   * - ``cancel_msg`` (``MODEL_THREADS=2 make model``)
     - 1,348,708
     - 6,006,915
     - 154 s
     - 120 s
     - pass
   * - ``cancel_pipe`` (``MODEL_THREADS=2 make model``)
     - 241,084
     - 1,273,694
     - 52 s
     - 44 s
     - pass
   * - ``cancel_smt`` (``MODEL_THREADS=2 make model``)
     - 274,715
     - 1,552,661
     - 84 s
     - 86 s
     - pass
   * - ``cancel_fp`` (``MODEL_THREADS=2 make model``)
     - 177,730
     - 846,624
     - 25 s
     - 25 s
     - pass
   * - Liveness copy of ``cancel_pipe`` (``model/run.sh --liveness``)
     - 482,162
     - 2,010,039
     - 242 s
     - 209 s
     - pass
   * - Liveness copy of ``cancel_smt`` (``model/run.sh --liveness``)
     - 549,420
     - 2,457,190
     - 431 s
     - 391 s
     - pass
   * - Liveness copy of ``cancel_fp`` (``model/run.sh --liveness``)
     - 355,457
     - 1,404,214
     - 176 s
     - 105 s
     - pass
   * - Two-slot copy of ``cancel_pipe`` (``model/run.sh --two-slot``)
     - 443,122
     - 2,299,695
     - 84 s
     - 104 s
     - pass, all 28 cover points reached

The liveness copies have about twice the states of their models, because
every state can also be reached with kills and flushes stopped. Before that
choice was added, the liveness copy of the pipeline model passed with exactly
the model's 241,084 states in 64 s, and it still passed with a livelock
planted (see Deliberate test bugs). The liveness copy of the two-thread model
ran past five minutes on the shared machine, so the liveness copies stay
outside ``make model``. On the revision before the FP model
``MODEL_THREADS=2 make model`` took 4 minutes 10 seconds in all, and no
verifier went past 120 MB resident (sampled every two seconds). Memory was
not sampled on the current revision.

We have not run a liveness pass with two tracker slots or a two-slot copy of
the two-thread model.

Rules
-----

These are the decisions the models needed where the design description was
silent or open. Each is a rule of the specification.

#. The CAMs, ``rn_regstat`` and DS2 all take a wakeup from the registered bus
   in ``B + 1``. A fill notice taken in ``Y`` drives the load bus register, so
   its wakeup is compared in ``Y + 1``.
#. A cancel acts on the state at the start of its cycle. A wakeup whose bus
   shadow misses the cancel sets its source or register in that cycle. With
   rule 1 no source or register is woken in the cycle in which a cancel
   clears it, so the wakeup that wins is always of another source or
   register. A notice taken in ``A + 4`` is compared in ``A + 5``, after its
   own load's cancel.
#. DS2 copies for each source the value ``rn_regstat`` will hold at the end of
   the cycle, including this cycle's bus compares, cancel and confirm, and
   takes a source produced by an older op of its own group as not ready.
#. A tracker slot is allocated in ``A + 1`` from the slots free at the start of
   the cycle, and a slot freed in ``A + 4`` or by a kill is free from the
   next cycle. The
   registered budget (slots less the loads charged in ``S - 1`` to ``S - 3``)
   with thresholds one and two, swapped every cycle, always leaves a free slot,
   so no same-cycle reuse is needed. While exactly one AGU partition holds a
   fresh load (rule 14), its port takes the threshold of one and the other
   port that of two, and the swap applies again when both or neither do.
#. The budget charges selected loads whether or not they later take a slot. A
   load squashed before ``A + 1`` takes no slot and does not broadcast.
#. A notice is pending while the LSU offers it and it is not taken in that
   cycle. Each port counts the cycles its current notice has been refused
   (the notice age, 0 at the first offer, 1 in the next cycle and 2 from then
   on), and clears the count when no notice is offered, when the notice is
   taken, when it is refused for a flush of its thread and when its load is
   killed, because the notice is then withdrawn. A pending notice
   on a port blocks AGU select of plain loads on that port in that cycle. Two
   kinds of urgent load may pass it, where ``busy`` is the port's ``A + 1``
   chain (loads selected earlier, by the step of their ``A + 1``):

   * A load with fix bits passes at age 1 or more, or when the chain has a
     free step in the next three cycles.
   * A load urgent by the epoch flag alone passes unless the age is exactly 1
     and the next two steps of the chain are both taken.

   A notice is taken at most four cycles after its first offer. The LSU keeps
   a notice offered until it is taken and offers at most one notice per port.
   The notice may use either load port, and its data follows on the same
   port.
#. A kill frees the slot of a killed load in the kill cycle with neither
   confirm nor cancel. The load's later outcome is ignored by position. A kill
   and a cancel on the same entry in one cycle free the entry without a
   revert.
#. A record squashed by a cancel of its own bit reverts its entry in the same
   cycle: an ALU op in ``R1`` whose epoch is cancelled, and a load in
   ``A + 4`` after a forwarding replay. A load in ``A + 4`` after a miss
   releases its entry.
#. A register-file error seen by a record that is squashed in the same cycle
   is not reported. It sets no fix bit and cancels no epoch, and the next
   plain read of the register finds the error again.
#. A plain op with a single-bit error is squashed in ``S + 3`` and its entry
   reverted with the fix bit of each flipped source, so it is eligible in
   ``S + 4``. For a load that is ``A + 1``. It sends no request in ``A`` and
   takes no slot and makes no broadcast in ``A + 1``.
#. An entry is granted on the corrected path when any of its fix bits is set.
   The grant sets a registered bit of the partition, and in the next cycle
   only entries with fix bits are eligible there. An entry is urgent while it
   has a fix bit or its epoch flag, which a read-epoch cancel that meets its
   shadow or stops the wakeup of one of its sources sets, and its next grant,
   dispatch write, kill or flush clears. Eligible urgent entries go ahead of
   older entries that are not urgent, and are oldest first among themselves.
   The pipeline model keeps the epoch flag on loads only.
#. A corrected ALU op launches its tag from its ``RR`` record in ``S' + 1``,
   with that record's shadow after the cycle's confirm and without a read
   epoch. The launch is dropped when the cycle's cancel meets the record or
   the op is killed.
#. ``RC`` picks each operand as ``EX`` would for an op selected a cycle later
   (``R1``, ``R2``, or the word read in ``RR``) and corrects the word. The
   value is carried to ``EX`` unchanged, and ``RC`` and ``EX`` both take
   cancel, confirm and kill.
#. The budget charges a corrected load in ``S'`` and again in ``S' + 1``,
   whether or not it is squashed. It takes its slot in ``S' + 4``, and a fill
   notice on its port is refused in that cycle. A load squashed in ``A + 1``
   for a single-bit base error is charged once more in that cycle, and in the
   next cycle (its ``S + 4``) its entry is selected without the budget.

   A load entry that a read-epoch cancel hits (its shadow holds the epoch, or
   the cancel stops a wakeup of its base) is fresh for the five cycles after
   the cancel when it was waiting or the cancel returns it to waiting. For a
   cancel in ``S + 3`` that is ``S + 4`` to ``S + 8``, up to the wake cycle
   of a third-level dependent. A load that the cancel leaves issued is not
   made fresh. A new hit starts the five cycles again, and the next grant,
   dispatch write, kill or flush ends them early. A load that was issued when
   the cancel hit its shadow (before its ``A + 1``) also keeps its charge for
   those cycles. The kept charges are counted by the budget of the cycle
   after they are set, so they enter the budget of ``S + 5``, and a load with
   a kept charge is granted without the budget. It still obeys rule 6 and
   urgent select. While its AGU partition holds a fresh load, the port gets
   the lower threshold of rule 4. The window holds no plain load off the
   port, because a hold idles the port and delays the first dependent of a fill
   past its one-cycle target. The kept charge ends with the window, because
   the returned load may wait for a load that a miss or a forwarding replay
   sent back as a plain load, which needs the budget. A charge kept until the
   grant would then never end (shape 6 reaches this).
#. An op that found a single-bit error is selected in ``S + 4``, unless it is
   cancelled or killed, or an older entry with fix bits of its partition is
   eligible in that cycle. An older plain entry, a pending fill (with the
   port's chain as the models have it, two loads never fill it) and the load
   budget do not hold it off.
#. Fix bits stay until the entry is freed. A corrected load reverted by a
   forwarding replay reissues on the corrected path.
#. Select does not see the kill of its own cycle ``K``, so a killed entry may
   be granted in ``K``. The entry is freed at the end of ``K``. An ALU grant
   launches its tag in ``K`` as usual, and only killed consumers compare it
   in ``K + 1``. The port drops the record in ``RR`` in ``K + 1`` from its
   registered copy of the kill, before it reads, launches late, takes a slot
   or sends anything. The budget charges a killed load as it charges a
   squashed one, twice for a corrected load. A killed corrected grant closes
   the next cycle of its partition like any corrected grant.
#. An error found by an op of a thread flushed alone cancels its read epoch
   only when the cancel falls in ``F`` (the op was in ``EX`` in ``F - 1``).
   The error flag an op registers in ``EX`` in ``F`` is ignored in ``F + 1``,
   and an op in ``EX`` in ``F + 1`` registers none, because its record is
   dropped as it enters ``R1``. We read "found in ``F + 1``" in the interface
   as the cycle of the cancel, as the microarchitecture gives it.
#. In ``F + 1`` a load of the flushed thread in ``A + 1`` takes a free
   tracker slot and launches its tag as usual, and a load in ``A + 4`` frees
   its slot with neither confirm nor cancel. At the end of ``F + 1`` the
   tracker frees every slot of the thread and drops its loads' budget charges,
   so they count from ``F + 2`` no more.
#. A kill from a branch of the flushed thread in ``F`` or ``F + 1`` acts
   inside the cluster as usual. Whatever it leaves is removed by the flush.
#. In ``F + 1`` a load of the flushed thread in ``A + 1`` still refuses the
   other thread's fill notice on its port, because fill ready does not look at
   the flush. In ``F`` a pending notice of the flushed thread still holds off
   the other thread's loads on its port, because select does not see the raw
   request.

Findings
--------

The models found no counterexample in the design as described, and no case
where a corrected op executes other than five cycles after its first ``EX``
except for the reasons of rule 15. Two properties of the corrected path were
found and are now checked.

* A corrected op never holds an inherited shadow bit from select to its
  ``EX`` (or ``A``), and ``RC`` never takes ``R1`` or ``R2``. An op reports
  an error only from a record that survived its ``EX``, by which every bit it
  inherited has resolved, so its sources are final when the fix bits are
  set. A final source stays ready until the entry is freed, and its producer
  was written to the array by ``S + 2``, three cycles before the corrected
  ``RR``. The invariant "a corrected op carries no inherited bit" holds in
  both models, and the ``RC`` assertion in the pipeline model. The failing cases of design review
  findings 18 and 22 (a corrected op in the shadow of a load that misses in
  ``S' + 1`` or in ``RC``) therefore cannot occur, and the two deliberate
  bugs that remove the cancel from the late launch and from ``RC`` reach
  exactly the states of the model. Only a corrected load's own slot bit is
  ever cancelled on the corrected path, by its forwarding replay.
* The closed cycle after a corrected grant holds off plain entries that are
  ready in it (cover point reached). Two readers of one flipped register in
  one partition, selected in consecutive cycles, both execute five cycles
  late, and the bug that closes that cycle to entries with fix bits too
  (the design as first written) is caught by the five-cycle assertion.

Letting select grant a killed entry (rule 17) broke no property. The shadow
of a killed grant can name the slot of an older load killed in the same
cycle, which the kill frees, so the shadow invariant exempts the ``RR``
record and bus entry of a killed op. Neither is used: the record is dropped
before ``RR`` reads its shadow, and the bus is compared in ``K + 1`` only by
entries that the kill freed, even when that slot is taken again in
``K + 1``. The cover points show killed grants of ALU ops, loads and
corrected entries.

The two-thread model found no counterexample either. A flush of one thread
never reverted, squashed or lost an op of the other, also with the other
thread's miss, forwarding replay, kill and fill notice in ``F`` and
``F + 1``, and the slot freed by the flush was never named by a bit the
other thread held. An error of the flushed thread in ``F`` cancels the
other thread's epoch sibling (cover point reached), which costs that op one
reissue, as the interface states. Rule 18 records how we read the cycle of
that error.

The FP model found no counterexample either. No three-source entry issued
before its three sources were valid, lost a wakeup on any source, or
completed twice or with a wrong operand. The model also showed the
following.

* The consumer of an FMA is never issued under a bit that the FMA inherited.
  The FMA broadcasts in EX2, and every bit it inherited has resolved by its
  EX1, so neither the bus nor the consumer's source holds one (invariant). A
  cancel that reverts the FMA can only clear a source of the consumer that
  holds the load's bit itself, and the consumer then waits for the FMA's
  next broadcast. The cover point first written for one cancel that reverts
  both the FMA and its issued consumer was never reached for this reason,
  and it now names the case that is reached.
* The FP partition never has two eligible entries in this model, because
  ``T`` reads ``F``. Select contention on the FP port, its closed cycle and
  its write slots are therefore not exercised here.

The liveness property and the deadlock check of the message model could not
fail as first written, because the full flush was enabled in every state
before the first and ended the run in one step. A copy of that revision in
which ``K`` never executes passed with 711,288 states (``MODEL_THREADS=2``).
Once the environment may stop killing and flushing, the same copy fails with
a deadlock, and so does the deliberate bug that never sends the late launch
of a corrected ALU op. The message model grew from 714,458 to 1,348,708
states with that choice. The pipeline and two-thread models rely on the
watchdog for a hang, which is an assertion on every path and was not
affected, and their liveness copies take the same choice.

The model of the previous revision found that a scrub whose read found the
word clean left its holds set. Nothing waits for the scrub any more, so that
case is gone, and its test cases now describe the corrected path.

While the models were written, the message model overflowed its version
counter, because a corrected ALU op broadcasts once more than a replayed
one. That was a bound of the model and was raised to four. In a first
version of the pipeline model both loads read ``X``, so a flip in ``X`` sent
both of them down the corrected path and no plain load could be selected on
the same port in ``S' + 4``. The single-charge bug could not be reached
there (its copy was stopped at 830,000 states with no error), so ``L1`` in
shape 2 got a base of its own (``Z``). A full run of the copy then still
found no over-subscription, because the model let a load in ``A + 1`` take a
slot freed in the same cycle by a load of lower index in ``A + 4``, which
rule 4 and the replay unit forbid.
Allocation now looks only at the slots free at the start of the cycle, with
no change to the states of the model.

Deliberate test bugs
--------------------

These are deliberate test bugs, applied one at a time to a copy of a model or
of a liveness copy by ``model/run.sh --faults``. Each must make the copy fail
with the listed message, or, where the table says equivalent, pass with
exactly the states of the model, which shows that the changed line is never
reached.

The last three rows were added with urgent select and run one at a time on
copies. The first two were caught, and the third was not, which
``model/run.sh --faults`` reports as a failure and the README lists. The
rest of this paragraph is of the revision before them. On the models of that
revision every row was run in one pass (``MODEL_THREADS=2
model/run.sh --faults``, 26 minutes under a load average of 20 to 33). The 35
rows with a message were caught with it, and both equivalent rows passed with
exactly the pipeline model's 241,084 states. Each livelock row ran to the end
of the liveness pass, at 491,878, 560,534 and 355,393 states. The rows of the
FP model and its liveness copy were run again after the cover point change
described below, with the same results. On the revision before the FP model
the pipeline livelock row passed, 245,942 states and no error, in a copy of
the pipeline model with the liveness property but without the choice to stop
kills and flushes.

We ran every row of the pipeline model and of its two copies on this
revision (``MODEL_THREADS=2 model/run.sh --faults build_faults cancel_pipe``,
13 minutes 55 seconds at a load average of 3 to 5, then ``--faults
build_faults2 pipe_two_slot`` and ``--faults build_faults2 pipe_liveness``):

* The equivalent rows on the late launch, ``RC``, the notice age's one-cycle
  test and the corrected pass at age 0 reach exactly the model's 355,895
  states, because with two loads the changed lines never decide a select
  (see What the models leave out).
* The row that clears the notice age on every refusal also reaches 355,895
  states and breaks no property. It is caught only by the cover point of a
  kill that withdraws a refused notice, and the notice bound is not stressed
  by it.
* The row that drops the kept charge breaks no property (354,540 states),
  because no property checks the delay of a returned load, and is caught only
  by the cover point of a grant on a kept charge.
* The row that grants the kept load without counting its charge in the
  budget over-subscribes the tracker.
* The row that opens the cycle after a corrected grant to entries without
  fix bits fails on "corrected op not selected in ``S + 4``" (159,452 states
  when run alone).
* The livelock row of the liveness copy is caught by the liveness pass, at
  771,846 states in 407 s.
* The two-slot row that drops the reservation of a squashed load is not
  caught. Its copy passes with 670,173 states.

The rows of the window gave these results:

* A fresh window and kept charge that last until the grant fire the
  watchdog in shape 6, in a trace of 36 cycles (315,842 states). A
  forwarding replay sends ``L0`` back as a plain load in the cycle in which
  the epoch cancel of ``C`` returns ``L1`` with a kept charge. The charge
  closes the one-slot budget to ``L0``, and ``L1`` waits for ``L0`` through
  ``G``.
* A kept charge that outlives the window (the fresh bit still ends) fires
  the watchdog in shape 6 in the same way (322,489 states).
* With the threshold choice reversed (the fresh port needs two) the model
  reaches 358,209 states and breaks no property. Only the cover point of a
  grant on the lower threshold fails.
* A load made fresh while the cancel leaves it issued reaches exactly the
  model's 355,895 states, because no run has an epoch hit on a load that
  stays issued.

With no hold left, it is the kept charge that deadlocks in the first row. We
also ran a copy in which only the fresh bit never ends and the kept charge
still ends after five cycles. It passes with 355,409 states and every cover
point reached, so nothing in the model catches a fresh bit that outlives its
window. Such a bit only sets the thresholds, and in shapes 5 and 6 both
loads run on AGU0, where it never holds a load off. That copy is not a row of
the table.

The row of the two-thread model that ignores every outcome in ``F + 1`` was
first listed with the shadow invariant as its message, and the search
stopped at "no lost wakeup" (4,298 states), because the other thread's hit
in ``F + 1`` left its bit unconfirmed on a completed register. The table now
names that message.

In the FP model every row but the livelock was first caught on ``F`` in
shape 1, where ``L1`` wakes it through its third source. In the row that
leaves an entry issued when a cancel meets only its third source, ``L1``
missed, the cancel squashed ``F``'s record in RR and cleared that source,
``F`` stayed issued after the fill woke the source again, and ``T`` waited
for ``F`` until the watchdog fired. Both shadow rows were caught when the
entry, reverted through a source that the shadow left out, was granted again
while the record of its first issue was still in flight, because the cancel
had not squashed that record.

In start states 0 and 2 ``F``'s third source is an external register, so
the four rows that change only the third source can reach only ``T`` there.
We ran each of them with start state 0 alone and with start state 2 alone,
and all eight runs failed with the message of the row, at 3,092 to 125,872
states. The run of the cancel row in start state 2 first stopped on a cover
point that read the shadow of a source the cancel had cleared, a read of an
undefined value that only the bug can reach. That cover point now tests the
ready bits first, and the run fails on the watchdog.

.. list-table::
   :header-rows: 1

   * - Fault
     - Class
     - Caught by
   * - A miss confirms its slot bit instead of cancelling it
     - Data
     - Completion with a wrong operand
   * - An ALU broadcast leaves out its read epoch
     - Data
     - Completion with a wrong operand
   * - A hit also hands the load to the LSU for a fill
     - Exactly once
     - Fill completes a load it does not own
   * - DS2 copies the register status of the start of the cycle
     - Lost wakeup
     - No lost wakeup
   * - The CAM ignores the cancel when it compares a bus
     - Stale shadow
     - Every shadow bit names an unresolved load or epoch
   * - The budget counts two cycles of selected loads
     - Over-subscription
     - Tracker over-subscribed
   * - AGU1 always needs a budget of two
     - Deadlock
     - Watchdog
   * - A kill leaves the slot of a killed load held
     - Slot resolution
     - Tracker slot invariant
   * - The late launch ignores the cancel of ``S' + 1``
     - Stale shadow
     - Equivalent (never reached)
   * - ``RC`` ignores the cancel
     - Stale shadow
     - Equivalent (never reached)
   * - The budget charges a corrected load once
     - Over-subscription
     - Tracker over-subscribed
   * - The cycle after a corrected grant is closed to every entry
     - Delay bound
     - Five-cycle assertion
   * - The cycle after a corrected grant is not closed
     - Port order
     - Port used twice in one cycle
   * - ``RC`` keeps the single-bit syndrome
     - Replay
     - Corrected op raised a single-bit replay
   * - ``RC`` uses the word read in ``RR`` uncorrected
     - Data
     - Completion or load with a wrong operand or address
   * - ``RR`` keeps a grant killed in its select cycle
     - Kill
     - A killed op holds no record past ``RR``
   * - A kill at ``C`` or ``G`` spares ``K``, the youngest op
     - Kill
     - Live op takes the tag of a killed grant
   * - The registered epoch error flag is never cleared (liveness copy of
       the pipeline model)
     - Livelock
     - Liveness
   * - The LSU keeps offering the fill of a killed load (message model)
     - Unexpected message
     - Fill notice for a killed load
   * - A cancel leaves issued consumers issued (message model)
     - Data
     - Completion with a wrong operand
   * - The replay unit keeps the slot after the outcome (message model)
     - Slot resolution
     - Tracker slot invariant
   * - The error report cancels no read epoch (message model)
     - Stale shadow
     - Read-epoch invariant
   * - A corrected ALU op completes without its late launch (message model)
     - Lost wakeup
     - No lost wakeup
   * - The late launch of a corrected ALU op is never sent (message model)
     - Deadlock
     - Deadlock
   * - The flush clears the other thread (two-thread model)
     - Flush isolation
     - A flush removes only its own thread
   * - The flush leaves a flushed load's tracker slot held (two-thread model)
     - Slot resolution
     - Tracker slot invariant
   * - An error of the flushed thread cancels its epoch in ``F + 1``
       (two-thread model)
     - Flush isolation
     - Flush of one thread reverts the other thread
   * - In ``F + 1`` the outcome of every load is ignored, not only the
       flushed thread's (two-thread model)
     - Flush isolation
     - No lost wakeup
   * - In ``F + 1`` the ports drop the records of both threads (two-thread
       model)
     - Flush isolation
     - Tracker slot invariant
   * - The registered epoch error flag of a thread is never cleared
       (liveness copy of the two-thread model)
     - Livelock
     - Liveness
   * - A three-source entry is ready when its first two sources are (FP
       model)
     - Early issue
     - Issue before all sources are valid
   * - The shadow of an FP entry and its grant leaves out the third source
       (FP model)
     - Stale shadow
     - Grant of an op with a record in flight
   * - A cancel that meets only the third source leaves the entry issued (FP
       model)
     - Lost reissue
     - Watchdog
   * - DS2 copies the third source's register status of the start of the
       cycle (FP model)
     - Lost wakeup
     - No lost wakeup
   * - An FP grant takes no shadow from its entry, so the FMA does not inherit
       a load's bit (FP model)
     - Stale shadow
     - Grant of an op with a record in flight
   * - EX1 takes no operand from the FP port's R1 (FP model)
     - Data
     - Completion with a wrong operand
   * - An error on ``T``'s third source sets no fix bit, so ``T`` reissues on
       the plain path and finds the flip again (liveness copy of the FP
       model)
     - Livelock
     - Liveness
   * - A corrected load in its due cycle still waits for the budget
     - Delay
     - Corrected op not selected in ``S + 4``
   * - Entries with fix bits do not go ahead of older entries
     - Delay
     - Corrected op not selected in ``S + 4``
   * - A load squashed in ``A + 1`` is not charged again (two-slot copy)
     - Over-subscribed tracker
     - Not caught (243,064 states in the pipeline model, and the two-slot
       copy passes too), because two loads cannot fill the tracker
   * - An epoch-urgent load passes a notice at age 1 without the test of the
       next two cycles
     - Notice bound
     - Not caught (equivalent), the case needs more loads than the model has
   * - The notice age is cleared on every refusal
     - Notice bound
     - Only by the cover point of a kill that withdraws a refused notice, at
       the model's states
   * - A corrected load passes a notice at age 0 whatever the chain holds
     - Notice bound
     - Not caught (equivalent), as above
   * - A load returned by the epoch cancel keeps no charge
     - Delay
     - Not caught by a property, only by the cover points of a grant on a
       kept charge and of a kept charge ending with the window
   * - The budget does not count the kept charges
     - Over-subscription
     - Tracker over-subscribed
   * - The fresh window and the kept charge last until the grant
     - Deadlock
     - Watchdog (shape 6), through the kept charge
   * - The kept charge outlives the fresh window
     - Deadlock
     - Watchdog (shape 6)
   * - The port of the only fresh partition gets the threshold of two
     - Delay
     - Not caught by a property, only by the cover point of a grant on the
       lower threshold
   * - A load that the epoch cancel leaves issued is made fresh
     - Delay
     - Not caught (equivalent), no run reaches the case

What the models leave out
-------------------------

* The multiplier, divider, write-slot tables and store data, and with them
  the corrected multiply's slot ``S' + 7``, the divider's claim rules and the
  slot give-back. Their broadcasts come after the operand check and carry no
  shadow.
* The scrub engine and its queue. A flipped word stays in the array for the
  rest of the run, as when its scrub is delayed or dropped, so every plain
  read of it finds the error. Error counts and the error log are not
  modelled.
* The registered full flush. The pipeline model takes the flush as
  instantaneous, because the two cycles before the clear run the pipeline
  with every port output suppressed and nothing of them survives. The
  two-thread model registers the flush of one thread, but has no flush of
  both threads and no second request in ``F + 1``.
* Double-bit and payload parity errors. To the protocol they are a hit
  answered by the AGU for a load and a plain completion for any other op.
* More than one bit flip per run, errors on two registers in one cycle, and
  more than two readers of one flipped register in one partition.
* Register and branch-tag reuse after a kill or flush, and the scrub dropped
  by a normal write to its register, which needs reuse. The model checks
  that no live op takes the tag launched by a killed grant, but not that
  rename holds the tag back until ``K + 1``.
* The register-file write of an op killed in its ``R1`` cycle, which the
  design lets go ahead. The model squashes the record instead, and without
  register reuse the write would have no reader.
* The PC request of a branch granted in its kill cycle, whose answer is
  ignored.
* DS1 steering and credits, partition sizes, and select contention beyond
  the entries of the five ops.
* The message model has no cycle timing. It takes the timing contract of
  fills and bypasses from the pipeline model.
* The pipeline model runs one tracker slot, in which the port with threshold
  two never selects. The two-slot copy below covers that port.
* The epoch flag of ALU entries. In the pipeline model only loads carry it,
  and only ``L1`` in shapes 5 and 6 can be hit, so among ALU entries only
  those with fix bits go first. The two-thread and FP models keep plain
  oldest-first select, a pending notice that holds off every load, no charge
  for a squashed load and no kept charge, as the design had them before
  urgent entries.
* A load port chain with more than two loads in it. With two loads the chain
  never fills three steps, so a corrected load is never held by a notice in
  the model, and the four-cycle notice bound is not stressed by it. The
  reservation of a squashed load's charge is not needed with two loads
  either, and its deliberate test bug is not caught (see Deliberate test
  bugs).
* Most of the notice-age rule. An epoch-urgent load passes a notice at age 0
  only in the two-slot copy, because with one slot the budget keeps ``L0``
  out of ``A + 1`` in the cycles in which ``L1`` is eligible again. No run
  reaches an epoch-urgent load at age 1 or 2 against a notice, or a
  corrected load at age 1 or more with the next three steps of the chain
  taken. These need three to five consecutive cycles with a load in
  ``A + 1`` on one port around a second urgent load, which two loads and one
  outside notice cannot give. The deliberate test bugs on those lines are
  therefore equivalent, and the case of the change with six younger loads is
  left to the testbench.
* The delay bound of a load returned by the epoch cancel. No property checks
  it, so the model shows the kept charge and the threshold of the fresh port
  only by cover points, and the kept charge also by the over-subscription it
  prevents when the budget leaves it out. The two failing cases that the
  window was made for (three younger plain loads on one port ahead of two
  returned loads, and younger loads of both ports taking the budget of four)
  need more loads and slots than the model has. The model therefore does not
  show whether the five-cycle window without a hold keeps the first case
  within its bound, and the deliberate test bug that reverses the threshold
  choice is caught only by its cover point.
* Only ``L1`` in shapes 5 and 6 can be returned by an epoch cancel, and it
  runs on AGU0 there, so AGU1 is never the fresh port and both partitions
  are never fresh at once. A fresh bit that never ends is therefore not
  caught, and only the kept charge that ends with it is checked (see
  Deliberate test bugs). No run has an epoch hit on a load that stays
  issued, so the rule that such a load is not made fresh is not exercised.
* What the cut of the pipeline model removed (see Cut to the time limit):
  three micro-ops in one DS2 cycle, a kill at ``C`` or at ``K`` alone, a flip
  in an ALU result, and ``L1`` on AGU0 in shapes 1 and 3 and on AGU1 in
  shape 2.
* In the two-thread model no op of the flushed thread is dispatched after
  its flush, so the register status that a one-thread flush leaves as it is
  (which can name a freed slot) is never read. The model sets it ready when
  the thread is cleared.
* The two-thread model has one start state, kills only at ``CA`` and ``CB``
  (never a killed load), flips only in ``X0`` and ``X1``, and no chain
  through two loads. Its dispatch may take ops of both threads in one cycle
  and keeps taking the other thread's ops in ``F + 1``, which the dispatch
  stage never does. The thread turn, the reserves and the park register of
  dispatch are not modelled.
* A delay of the other thread by a flush is not checked, only its reverts,
  squashes and losses.
* ``make model`` leaves the liveness pass out of the pipeline, two-thread
  and FP models. It runs in their liveness copies.
* The two-thread model runs one tracker slot and has no two-slot copy.
* The FP model has no ALU or MDU op, so no read epoch and no integer reader
  of the FP bus, and it does not model the class bit of a tag. ``T``'s own
  broadcast has no reader and is checked only for its shadow.
* In the FP model ``T`` reads ``F``, so the FP partition never has two
  eligible entries. Select contention on the FP port, the closed cycle after
  a corrected FP grant, the FP write-slot table and the FP divider are not
  run. The closed cycle is reached only by the two loads on AGU0 in shape 0.
* The FP model kills only at ``L1`` and runs ``L1`` on one port per shape
  (see FP model for the cut). It flips no bit in ``F``'s result.
* No model runs the check of an op that a cancel removes after its register
  read, with its fix bits, its hold and ``src_spec``. A removed op reissues
  on the plain path and finds the flip again, as rule 9 states. Rule 9 was
  written before the interface specified that check, and the two now
  disagree.

Two-slot copy
-------------

The two-slot copy sets ``TRACK`` to two, adds cover points for two loads
selected in one cycle and for an epoch-urgent load that passes a notice at
age 0, and drops the cover point of a load held off in a
corrected load's ``A + 1``, because with two slots and two loads the budget
never holds one load off for the other's second charge. On the revision
before urgent select a copy that kept that cover point failed on it alone,
with the same 443,122 states, and it has not been tried since. The copy now
has 37 cover points, and its result is given under Results and under Cut to
the time limit.

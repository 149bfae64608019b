Load cancel protocol models
===========================

The speculative load wakeup, cancel and reissue protocol is checked with two
Murphi models run by rumur. Both use two loads and three levels of dependents,
the smallest size at which a cancel, a fill, a kill and a second load meet on
the same entries, registers and tracker slots. The message model checks the
protocol between the scheduler, the replay unit, the LSU and the branch and
flush logic with arbitrary message delays. The pipeline model runs the
scheduler, register status, tracker and stage records cycle by cycle, with the
stalls and bypasses of the design and nothing else. The rules decided while
writing them are stated below and belong to the specification.

Both models live in ``model/``. ``make model`` runs ``model/run.sh``, which
generates each verifier with rumur, compiles it with ``-O2 -mcx16`` and fails
on any error, any cover point that is never reached, or a missing result line.
``model/run.sh --faults`` (not part of ``make model``, 4 minutes 27 seconds)
applies each deliberate test bug of
``model/faults.tsv`` to a copy in the output folder and checks that it is
caught. rumur comes from the Debian package ``rumur``.

Micro-ops
---------

Both models run the same five micro-ops in program order: loads ``L0`` and
``L1``, and ALU ops ``C``, ``G`` and ``K``. A register written outside the
model (``X``) is always ready, and in the pipeline model it can take a bit
flip. Each run starts from one of four dataflow shapes.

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
     - ``X``
     - ``L0``, ``X``
     - ``C``, ``L1``
     - ``G``, ``C``
     - The second load joins at the second level
   * - 3
     - ``X``
     - ``L0``, ``X``
     - ``L1``, ``X``
     - ``C``, ``G``
     - ``C`` and ``G`` are siblings on ALU0 and ALU1

Message model
-------------

``model/cancel_msg.m`` treats each message as a one-deep channel per load.
Broadcasts, confirms and cancels reach every holder in one cycle, so each is
one atomic step. Everything else is delivered after an arbitrary delay, in any
interleaving with the other agents. Every receiver names the states in which
it expects a message and raises an explicit error in any other.

.. list-table::
   :header-rows: 1

   * - Message
     - From, to
     - Expected in
   * - Load broadcast with its slot bit
     - AGU, every holder
     - Sent with the request once the load's inherited shadow is empty
   * - Request
     - AGU, LSU
     - LSU idle for that load
   * - Outcome (hit, miss, forwarding replay)
     - LSU, replay unit
     - Load sent, or noticed after a miss, or killed (then ignored)
   * - Confirm or cancel of a slot bit
     - Replay unit, every holder
     - Taken with the outcome, slot freed in the same step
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
A consumer records the version of the broadcast that woke each source, so a
completion is checked against the version its producer completed with. The
model assumes the pipeline's timing contract that a woken consumer never
executes before its producer's value reaches the bypass. The pipeline model
checks that contract.

Pipeline model
--------------

``model/cancel_pipe.m`` advances the whole cluster slice by one clock per
step. Every update in a cycle reads the state at the start of the cycle.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - Partitions
     - ALU0 (``C``, ``K``), ALU1 (``G``), AGU0 (``L0``), AGU0 or AGU1 (``L1``),
       oldest-first select, one per partition per cycle
   * - Entry
     - Valid, issued, per source ready, shadow and hold
   * - Register status
     - Speculative ready and shadow per register
   * - Buses
     - ALU0, ALU1, LD0, LD1, each tag and shadow, compared in ``B + 1``
   * - Stage records
     - ALU ``RR``, ``EX``, ``R1``, ``R2``; load ``RR``, ``A`` to ``A + 5``;
       fill ``Y + 1`` to ``Y + 4``, each with its shadow and value
   * - Replay unit
     - One tracker slot, loads selected in the last three cycles, the
       threshold swap bit, cycle mod 4, the registered epoch error flag
   * - Register file
     - Final value present, bit flip, one scrub queue entry, scrub write stage
   * - DS2
     - Zero to three micro-ops per cycle in program order

Runs start from each shape with ``L1`` on AGU0 and on AGU1. The environment
chooses, before each cycle, the LSU outcome of a load reaching
``A + 4``, when and on which load port a fill notice is offered, one bit flip
in a register that a waiting micro-op reads, the number of micro-ops rename
hands over, and one branch kill or one full flush. Each load may miss or
replay once. A shadow is eight bits, one tracker slot bit and four read-epoch
bits, and every holder applies the cycle's confirm and cancel.

Operand values are abstract. A value is good when the op computed it from
good operands. An operand in ``EX`` comes from ``R1``, then ``R2``, then what
``RR`` read from the array, so a squashed producer leaves a stale value behind
and a miss leaves garbage on the load port.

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
     - Completion assertion, liveness
   * - No lost wakeup
     - Invariant: a completed producer leaves every waiting source and its
       register ready with an empty shadow and its final version, and every
       shadow bit held names a held slot
     - The same invariants, where a shadow bit may also name an unresolved
       read epoch
   * - No deadlock, everything completes
     - Liveness (from every state all can complete), no state without a
       successor
     - Liveness, no state without a successor, and a 16-cycle watchdog on
       every path once rename and the LSU stop holding back
   * - Tracker slots never over-subscribed
     - Assertion at allocation
     - Assertion at allocation in ``A + 1``
   * - Tracker slots always resolved
     - Invariant: a slot is held exactly while its load waits for its
       outcome
     - Invariant: a slot is held exactly from its load's ``A + 1`` to its
       ``A + 4``
   * - Unexpected message
     - Explicit error in every receiver
     - Not applicable

The pipeline model has 20 cover points and the message model five, on the
collision corners that the test cases list. A cover point that is never
reached fails the run.

Results
-------

Measured by ``make model`` on an 8-core machine shared with other jobs (load
average 13 to 19), with the verifiers using every core. The whole target took
4 minutes 31 seconds including generation and compilation. An earlier run of
the same models on a lighter load took 4 s and 199 s. The liveness pass after
the search runs on one thread and takes most of the pipeline model's time.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``cancel_msg``
     - 151,200
     - 685,962
     - 14 s
     - pass
   * - ``cancel_pipe``
     - 1,842,344
     - 8,446,000
     - 239 s
     - pass

The pipeline verifier generated for two threads (``rumur --threads 2``, run by
hand) took 237 s for the same states, so the target stays within five minutes
on a 2-core machine.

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
   the cycle, and a slot freed in ``A + 4`` is free from ``A + 5``. The
   registered budget (slots less the loads selected in ``S - 1`` to ``S - 3``)
   with thresholds one and two, swapped every cycle, always leaves a free slot,
   so no same-cycle reuse is needed.
#. The budget counts selected loads whether or not they later take a slot. A
   load squashed before ``A + 1`` takes no slot and does not broadcast.
#. A notice is pending while the LSU offers it and it is not taken in that
   cycle. A pending notice on a port blocks AGU select of loads on that port in
   that cycle. The LSU keeps a notice offered until it is taken and offers at
   most one notice per port. The notice may use either load port, and its data
   follows on the same port.
#. A kill frees the slot of a killed load in the kill cycle with neither
   confirm nor cancel. The load's later outcome is ignored by position. A kill
   and a cancel on the same entry in one cycle free the entry without a
   revert.
#. A record squashed by a cancel of its own bit reverts its entry in the same
   cycle: an ALU op in ``R1`` whose epoch is cancelled, and a load in
   ``A + 4`` after a forwarding replay. A load in ``A + 4`` after a miss
   releases its entry.
#. A register-file error seen by a record that is squashed in the same cycle
   is not reported. It sets no hold and queues no scrub, and the next read of
   the register finds the error again.
#. A load whose base shows a single-bit error sends no request in ``A``, is
   squashed in ``A + 1`` without broadcast or slot, and is reverted with the
   hold of its base set in ``A + 1``, when the scrub reads the register.
#. A detected error queues its register unless that register is already
   waiting for its scrub read. A scrub already past its read does not count.
#. A scrub releases every hold on its register in its write cycle whatever its
   read found, also when the word was clean and nothing is written. The
   release makes the consumer eligible in that same cycle.
#. A hold set in the write cycle of its register's scrub is released by that
   scrub. Setting it instead and leaving the release to the scrub that the new
   error queues also passed, in a copy run by hand on an earlier revision of
   the model in which the notice always used its load's own port.

Counterexamples
---------------

One counterexample was found in the design as written. The scrub engine there
wrote only a corrected word and released holds only on that write or on a
double-bit error, so a clean scrub left its holds set.

The first trace found runs shape 2 with both loads on AGU0. After ``L0``
misses, a bit of ``X`` flips before ``L1`` (selected in ``S``) reads it.
``L1`` sees the error in ``S + 2``, is squashed with its hold set in
``S + 3``, and the scrub reads ``X`` in ``S + 3``. ``C`` is
selected in ``S + 3`` and reads ``X`` in ``RR`` in ``S + 4``, the scrub's write
cycle, so it still reads the flipped word. The scrub writes the correction and
releases ``L1`` in ``S + 4``. ``C`` sees the error in ``EX`` in ``S + 5`` and
is squashed in ``R1`` in ``S + 6`` with its hold set, and ``X`` is queued
again. The second scrub reads a clean word in ``S + 6`` and writes nothing, so
``C`` is never released and the watchdog fires. A kill of ``G`` and ``K`` in
the same trace plays no part. Later traces show the same hang with the roles
of ``L1`` and ``C`` swapped. Rule 12 closes it, and the model with rule 12
passes. The design review lists the same case as a serious finding.

The message model found two places where its first version did not hold the
pipeline timing (a load's address used before its base producer's fill data
was written, and the address of a missed load discarded before its fill
completed). Both were errors of the model, fixed by the timing contract above.

The pipeline model found nothing else. Notes on the design description:

* The design review case of a fill notice losing its wakeup to its own load's
  cancel in ``rn_regstat`` needs the register status to be written in the
  notice cycle. With rule 1 the two never meet. A copy in which the cancel wins
  over a same-cycle wakeup of the same source or register reached exactly the
  same 1,612,474 states as the model (an earlier revision in which the notice
  always used its load's own port, run by hand), so the priority of rule 2 is
  never exercised on one source. It still decides the case of a wakeup in an entry whose other
  source is cancelled, which is reached.
* The notice port, the meaning of a pending notice, the outcome of a killed
  load and the slot reuse cycle were open and are fixed by rules 4, 6 and 7.

Deliberate test bugs
--------------------

These are deliberate test bugs, applied one at a time to a copy of a model by
``model/run.sh --faults``. Each must make the copy fail with the listed
message. All 12 were caught.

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
   * - A clean scrub releases no hold (the design as first written)
     - Deadlock
     - Watchdog
   * - The LSU keeps offering the fill of a killed load (message model)
     - Unexpected message
     - Fill notice for a killed load
   * - A cancel leaves issued consumers issued (message model)
     - Data
     - Completion with a wrong operand
   * - The replay unit keeps the slot after the outcome (message model)
     - Slot resolution
     - Tracker slot invariant

What the models leave out
-------------------------

* The multiplier, divider, write-slot tables and store data. Their broadcasts
  come after the operand check and carry no shadow.
* Double-bit and payload parity errors. To the protocol they are a hit
  answered by the AGU for a load and a plain completion for any other op.
* More than one bit flip per run, errors on two registers in one cycle and
  the five-cycle bound for them.
* Register and branch-tag reuse after a kill or flush, and the scrub dropped
  by a normal write to its register, which needs reuse.
* DS1 steering and credits, partition sizes, and select contention beyond one
  entry per op. The ALU ops form a chain or a sibling pair, so two ALU ops of
  one partition are never ready together.
* The message model has no cycle timing. It takes the timing contract of
  fills and bypasses from the pipeline model.
* The pipeline model runs one tracker slot. The two-slot copy below leaves
  out the liveness pass to stay within five minutes.

Two-slot run
------------

A copy of the pipeline model with ``TRACK`` set to two, the liveness property
removed (the watchdog and every other check kept) and one more cover point
(two loads selected in one cycle) was run by hand with the same options. It is
not part of ``make model``.

.. list-table::
   :header-rows: 1

   * - Copy
     - States
     - Rules fired
     - Time
     - Result
   * - ``cancel_pipe``, two slots
     - 3,282,670
     - 14,772,860
     - 218 s
     - pass, all 21 cover points reached

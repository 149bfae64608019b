Renown-IQ microarchitecture
===========================

Renown-IQ is a non-data-capture scheduler with its execution ports. Renamed
micro-ops wait in CAM entries that hold only tags, ready bits and control
state. The payload sits in a separate RAM read after select, and operands come
from the register file or the bypass in the register-read stage. We follow the
pipeline of "The Issue Pipeline" (section on the pipelined issue process) and
the wakeup-select loop of "Issue-Queue Wakeup and Select" (section one, the
one-cycle loop). Their frequency and product figures do not apply here.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``rn_dispatch``
     - 1
     - Steering, credits, free-entry pick, source readiness, entry write
   * - ``rn_regstat``
     - 1
     - Per register: speculative ready, shadow, producer partition
   * - ``rn_sched_part``
     - ``NUM_ALU + 5``
     - CAM wakeup on every bus, age-matrix select, issued bit, release, two
       sources (three in the FP partition)
   * - ``rn_payload``
     - ``NUM_ALU + 5``
     - Payload RAM with parity, six write ports, one read port
   * - ``rn_alu``
     - ``NUM_ALU``
     - RV64I port, branch resolution on ALU0 and ALU1
   * - ``rn_mdu``
     - 1
     - Pipelined multiplier and radix-4 divider
   * - ``rn_wbsched``
     - 1
     - Write-slot tables for the MDU, FP and load ports
   * - ``rn_agu``
     - 2
     - Address, LSU request, load return pipeline, fills
   * - ``rn_std``
     - 1
     - Store data to the LSU
   * - ``rn_fpu``
     - 1
     - FP port: FMA pipeline, short ops, conversions, divide and square root
   * - ``rn_replay``
     - 1
     - Load tracker and budget, read epochs, cancel and confirm, one scrub
       queue per register file
   * - ``rn_prf``
     - 2
     - Register file with SECDED, scrub engine, initialization (integer and
       FP)
   * - ``rn_bypass``
     - 1
     - Operand select from R1, R2 or either register file
   * - ``rn_recover``
     - 1
     - Kill and clear, error log and APB registers

Small shared modules have their own files: the parallel-prefix picker
(``rn_prefix_pick``), the age matrix (``rn_age_matrix``), the SECDED codec
(``rn_secded_enc``, ``rn_secded_dec``), the flop RAM wrapper (``rn_ram_flop``)
the port stage register (``rn_port_stage``), which applies flush, kill,
clear, cancel and confirm to a record as it moves down a port's pipeline, and
the flush register (``rn_flush``).

Partitions are numbered ALU0 up to ``NUM_ALU - 1``, then MDU, AGU0, AGU1, STD
and FP. Buses and integer write ports share one order (ALU0 and up, MDU,
LD0, LD1, FPU), which is also the order of the completion channels before the
two store-address channels, STD and FPU. ``rn_cluster`` holds only instances and wiring.

Pipeline
--------

A micro-op spends one cycle in each of DS1 and DS2, waits in its partition,
and is selected in SC. It reads its payload, its registers and its bypass
choice in RR, executes in EX, writes the register file and completes in R1,
and stays one more cycle in R2 for the bypass. Nothing stalls after select.
A micro-op reissued after a correctable register-file error takes one more
stage, RC, between RR and EX (see ECC and parity).

A producer launches its tag in its broadcast cycle ``B``. The bus is a
register, so the CAMs compare the tag in ``B + 1``, where the consumer can be
selected at once. The consumer then reads in ``B + 2`` and executes in
``B + 3``, so the producer's result must be in R1 by ``B + 3``. That puts
``B`` two cycles before the producer's last execute cycle, which is the
latency-advance rule of "The Issue Pipeline" (section on multi-cycle
instruction timing) for a wakeup-to-execute distance of two.

Every bus register is duplicated: one copy per partition, one for dispatch
and one for ``rn_regstat``, so that a tag bit drives the CAM of one partition
only. The copies carry the keep attribute, which stops synthesis from merging
them.

.. list-table::
   :header-rows: 1

   * - Producer
     - Select
     - Broadcast ``B``
     - Last execute cycle
     - R1
   * - ALU op
     - ``S``
     - ``S``
     - ``S + 2``
     - ``S + 3``
   * - Multiply
     - ``S``
     - ``S + 3`` (EX2)
     - ``S + 5`` (EX4)
     - ``S + 6``
   * - Load hit, ``A = S + 2``
     - ``S``
     - ``A + 1``
     - ``A + 3``, data at the port
     - ``A + 4``
   * - Fill, notice taken in ``Y``
     - none
     - ``Y``
     - ``Y + 2``, data at the port
     - ``Y + 3``
   * - Divide
     - ``S``
     - ``F - 2``, not before ``S + 3``
     - ``F``
     - ``F + 1``

The bypass has two result stages. An operand executing in ``E`` takes R1 when
its producer's last execute cycle was ``E - 1``, R2 when it was ``E - 2``, and
the register file otherwise. R1 writes land at the end of R1, so a read in
``E - 1`` sees every value written by the end of ``E - 2``. The choice is made
in RR by comparing each source tag with every write port's EX and R1 tags, and
registered. EX then muxes 17 sources in the default build (R1 and R2 of the
eight write records and the file), and an ALU port one more, the operand that RC corrected (see ECC and parity). Each 16-bit slice
of an operand has its own copy of the registered choice, so that no choice
flop drives a whole word.

The loop from an ALU's R1 result through its own operand mux and adder back
into R1 is the longest path of EX after placement, so we keep its wires short
and its load light:

* Each ALU port registers its R1 result, tag and write valid once more for
  every group of readers: one copy for each ALU port, the port's own
  included, one for the MDU operands and one for the AGU and store-data
  operands. The copy for the port's own operands drives those two operands
  and nothing else. The write record itself feeds the register-file write
  port, R2, the completion and the port's own RC mux. The copies carry the
  keep attribute, and the cancel of the R1 cycle is applied to each valid
  behind its flop, as for the write.
* In every slice of an ALU operand the own R1 term is ANDed with its select
  and ORed with the rest of the mux at the last level. The rest is kept as
  one net through synthesis, so that the own term is never folded into its
  tree. Sources added to the mux later, such as the results of a
  floating-point port, join the rest and stay off the loop.
* The selects stay registered at the end of RR as before, and only the
  source of each R1 term changes, so the operand is the same as if every
  reader took the write record.

After the operand mux, an ALU's EX holds one 64-bit prefix adder for add,
subtract and the set-less-than compares, one right shifter and an AND-OR
result select. We decode every select from the payload on the way into EX and
keep one copy per 8-bit slice. The immediate is sign-extended on the way in as
well, so its sign bit is a flop per bit and does not load both adders of a
branch ALU. A left shift enters the shifter and leaves it
bit-reversed, and a word shift enters with its word extended. The shift amount
is decoded per slice, or taken decoded from the select flops when it is an
immediate, so the low bits of the second operand, which also feed the adder,
carry a light load. PC plus 4, used by jumps and by the fall-through compare
of a branch, is formed as the PC enters EX. The branch unit of ALU0 and ALU1
has its own compare adder and target adder beside the result path.

Dispatch
--------

DS1 steers the whole group in parallel from the credits at the start of the
cycle, that is the free entries of each partition less those promised to the
group in DS2. A serial chain of six count updates would not fit the cycle. The
ALU partitions are ranked once by credit, and ops without affinity take them in
turn. An op whose source's producer sits in a partition within two entries of
the lightest goes to that partition instead. The producer partition comes from
``rn_regstat``, from the group in DS2, or from an older op in the group. PC ops
(branches, JAL, JALR, AUIPC) go only to ALU0 and ALU1, because only those two
ports read the PC. Loads and store addresses alternate between the AGU
partitions.

DS1 moves the group to DS2 only when every partition it needs has enough
credit. Otherwise all six wait.

The steering, the credit check and the move decision fill the DS1 cycle, so we
keep everything else off that path:

* The near test compares each partition with every other beside the ranking,
  instead of comparing with the lightest after it.
* An op that follows an older writer in its group takes the partition of the
  first op up its chain that does not follow. The chains are resolved by
  doubling, in three steps for six ops.
* The entries promised to each partition are counted as the group leaves DS1,
  over the ops that survive the kill and flush of that cycle, so the credits
  and the entries kept from the next pick start from flops. The count is a
  thermometer code built like the need below, and it is registered as it is
  for the next pick and as a binary count two gate levels later for the
  credits. The rank of each op among its partition's ops comes from the same
  tree of partial counts.
* The need of each partition is counted as a thermometer code and tested
  against credit thresholds that are ready before the steering is.
* The reserve, claim and park tests compare sums of flops and never a
  floored difference, so each is one add and one compare deep. They are
  worked out for either thread in DS1 and chosen at the end by a copy of the
  turn flop, and the credits read a copy of the recirculation bit of their
  own.
* The move decision enables no data flop. The DS2 slot takes the DS1 group in
  every cycle. A group that does not move stays there with the recirculation
  bit set and is the DS1 group again in the next cycle, while the DS1 slot
  serves as the holding register. The DS1 slot loads in every cycle in which
  it does not hold a waiting group, which depends on flops only. Copies of the
  recirculation bit (per op for the steering fields and for the rest, per
  partition for the picks and credits) keep each fan-out small. Steering
  reads a recirculating group from a copy of the slot fields it needs (valid,
  op, source and destination tags), because the slot itself drives the writes
  into every partition and payload.
* The check result reaches only valid bits and control flops (the DS1 slot,
  holding and park valid bits, the recirculation and idle bits and the turn
  flops). It is formed in one copy per group of about eight of these flops.
  Synthesis merges identical copies, so each copy reads the flush through a
  turn flop of its own, which that copy also loads.
* ``rn_regstat`` is read for the group that enters DS1 next (the holding
  register when it is full, else the group offered by rename) and the
  partitions are registered. That read misses the allocations made at the end
  of its cycle by the group then in DS2, so those allocations are kept one more
  cycle (DS3) and compared in DS1. A stalled group keeps its partitions with
  them folded in. The result is the same as a read in DS1.

The free entries are picked in DS1 by a parallel-prefix picker per
partition, from the valid vector at the start of the cycle less the entries
that the group in DS2 writes in that cycle, and the picks are registered. An
entry freed at the end of the DS1 cycle is left for the next group, which the
credit check already assumes. A recirculating group writes nothing, so each
partition has a second picker on the valid vector alone, and the
recirculation bit chooses between the two after the pick. The prefix counts
are thermometer codes that saturate above six, which makes each prefix level
two gates deep. The picks are registered one-hot as well as encoded, and the
count promised to each partition as a thermometer code, so the entries kept
from the next pick are one AND-OR level after flops. Picking in DS2 put the
prefix count, the index encode and the entry decode of every partition in series with the entry write,
which missed the clock by a fifth. DS2 reads ``rn_regstat`` for all twelve
sources and writes CAM entries, age-matrix rows and payload words at the end of
the cycle. It also closes the same-cycle races:
each source is compared with the eight buses of this cycle and with the
destinations of older ops in the group, and this cycle's cancel and confirm
are applied to the shadows it copies.

Each partition's write valid, entry index and entry thread come from flops of
its own. As
the group leaves DS1, the rank of each op among the group's ops in its
partition is found and registered one-hot per partition, beside a copy of the
recirculation bit per partition. In DS2 the index is then a six-way AND-OR of
that partition's picks. Decoding the shared partition field in DS2 instead
fanned out to every write decoder and source-state mux and set the worst
netlist slack of ``make synth`` at -437 ps.

The kill of the current cycle reaches none of the DS2 write enables. An op
killed in its DS2 cycle writes its CAM entry, age-matrix row and payload word
and marks its destination in ``rn_regstat``, and the partition leaves the
valid bit of its entry clear, so occupancy and credits stay exact. The stale
register status is never read, because every consumer of that destination is
younger and killed with it, and rename cannot hand the destination out again
before the next cycle. The flush copy from ``rn_flush`` is a flop and still
gates the writes.

``dsp_ren_ready`` has one bit per thread, each from flops. A group taken
from rename while DS1 is stalled waits in its thread's holding register, and
that thread's ready bit falls only while the register is full, so the credit
check and the steering stay off the path to the rename port. A group that does
not wait there still reaches DS1 in the cycle after it is taken. The park
register and the turn rule between the threads are described under Two
threads.

Kill and clear are applied to a group as it is taken from rename and in every
cycle it spends in a holding register, the park register or DS1. In DS2 they reach only the
valid bits and branch masks that the partitions store.

``rn_dispatch`` keeps the DS1 capture, the holding registers, the choice of
the next group, the credits, the source readiness and the entry and payload
writes. Two modules sit inside it:

* ``rn_dispatch_steer`` steers the DS1 group, checks its credit and ranks its
  ops per partition.
* ``rn_dispatch_pick`` holds the free-entry pickers, the promise counts, the
  DS2 write selects, the reserve and claim thresholds and the park register.

The records that pass between them (promise, write select, check copies and
the chosen group) are packed structs of ``rn_dispatch_pkg``. The split adds
no logic and no flop. The flops of the picks, promises, write selects and
park register are named under ``u_dispatch.u_pick``.

Scheduler partition
-------------------

An entry holds valid, issued, per source a tag, ready bit, shadow and fix
bit, the branch mask, the destination tag, the ROB index, the op kind bits that
select needs, and the read epoch of its last ALU issue. The destination tag and
ROB index stay on the CAM side because the broadcast needs the tag in SC and
because a payload parity error must not redirect a write or a completion.

An entry is eligible when both sources are ready, it is not issued, its
shadow is not hit by this cycle's cancel, it is not flushed, it is not held,
and its port condition is open. The port conditions are a free write slot for
a multiply, an idle divider for a divide, and tracker budget with no pending
fill for a load (see Loads and the LSU for the loads that may pass them).
Select sets issued, and the entry is freed only at completion, on a kill or on
a flush. An entry with a fix bit is granted on the corrected path, and in the
cycle after such a grant the partition grants only entries with fix bits. That
restriction is a registered bit in the eligibility term, so the wakeup-select
loop keeps its length. The grant carries the fix bit of each source
(``src_fix``) to the port.

The age matrix grants the oldest eligible urgent entry, and the oldest eligible
entry when no urgent entry is eligible. An entry is urgent while it has a fix
bit, or when a read-epoch cancel has hit it (its own epoch or a source's
shadow) since its last grant or dispatch write. The second condition is a flop
per entry, cleared by the grant, so it covers one reissue. Without it the
corrected reissue would lose ``S + 4`` to an older op that becomes eligible in
that cycle, and an older op displaced by the reissue would then take the
select of the reader's dependent, woken by the late launch in ``S + 6``. Each
row of the matrix is masked into a blocker row before the request arrives (an
urgent entry yields only to older urgent entries, a plain entry to every
urgent entry and to older plain ones). The urgent vector comes from flops and
the scrub compare beside the CAM, so the pick stays two gates deep after the
request vector. A plain entry therefore also loses the cycles in which an
urgent entry is granted, and the issue bound counts those cycles like the
closed cycle after a corrected grant. Urgent entries arise only from errors,
and the epoch flag lasts for one grant.

A port holds an entry (``port_prt_hold``) in the cycle it writes the fix bits
found by the check of an op that a cancel removed after its register read.
The cancel has already sent the entry back to waiting, so without the hold it
could be granted on the plain path before its fix bits land. The hold is a
decode of the port's flops and adds one AND term per entry beside the CAM
compare. It names a valid entry that is not issued, which the partition
checker asserts, and a held entry counts as not eligible in the issue bound.

The scrub write notice of cycle ``W`` acts on the pick of ``W`` as well. A
source whose register the scrub writes in ``W`` counts as plain in that pick,
for eligibility, the port condition, the grant's ``fix`` and ``src_fix``, the
read epoch and the launch kind, and its fix bit is cleared at the end of
``W``. An entry granted in ``W`` reads in ``W + 1`` and finds the written
word. This keeps a dependent of the erring op that reads the same flipped
register off the corrected path. The erring op's late launch wakes that
dependent in the cycle the scrub writes a lone register, and the dependent
then stays within five cycles. The notice comes from flops, so its tag
compare sits beside the CAM compare and the loop gets no deeper.

A notice acts on a source at most once per dispatch write. A bit per source
(``src_scrubbed_once``) is set when a notice names the source and either
clears its fix bit, in the pick or at the end of the cycle, or finds the
entry issued. Later notices leave that source alone, so a flip found again
keeps its fix bit and the op completes on the corrected path. We need this
for progress. A bit that flips again after every scrub (a stuck bit) would
otherwise find the op on the plain path each time, and the op would never
complete. Two rules can take the fix bit away:

* the notice of the select cycle, when the revert with the fix bit meets the
  next scrub of the register there
* the port, which sets no fix bit for a source whose scrub wrote in the
  revert cycle or the one before (see ECC and parity)

The port acts while the entry is issued, before the partition sees the fix
bit, which is why a notice that meets an issued entry is spent as well. The
grant carries the bits (``src_scrubbed_once``) to the port, which leaves the
fix bit of a spent source in place. The bits are flops in the partition and
in the port records. The partition bit masks the notice compare, and the
grant mux reads it like the other flop fields, so the loop gets no deeper.

The check of an op that a cancel removes after its read does not spend the
bit, because the entry is no longer issued when the check's fix bits reach
it. This cannot loop on a stuck bit either. Each removal needs a new cancel
after the read, and a load gives at most its forwarding replays and one
miss. When the load resolves, the reader issues once more and either keeps
the fix bit of the last removed check or finds the flip, reverts and keeps
the fix bit by the rule above. ``ecc_stuck_removed`` runs a reader removed
by one to three replays and a miss of its load, and it completes at most one
cycle after the run with the same load outcomes and no flip.

The kill of the current cycle is not part of eligibility, because the branch
result, the mask compare on every entry and the pick do not fit in one cycle
together. The flush copy from ``rn_flush`` is a flop and still gates
eligibility. Each group of eight entries has its own copy, so the flush term of
an entry is a thread select of flops ahead of the pick and no copy drives more
than 16 entry terms. No kill or flush formed in a cycle reaches the pick or a
RAM write enable in that cycle.

* A killed entry can be granted in its kill cycle. The grant is seen at the
  port with its branch mask, the port drops the record in RR with a
  registered copy of the kill, and the entry is freed at the end of the kill
  cycle like every killed entry. The killed count is part of the free count,
  so the entries are free to the group in DS1 in the next cycle.
* An ALU op granted so still launches its tag. Every consumer of the tag is
  younger and killed in the same cycle, and the tag cannot be reused before
  rename's output of the next cycle.
* The late launch of a corrected ALU op is dropped by the kill of its launch
  cycle and, from a registered copy, by the kill of its grant cycle.
* A dispatch write killed in its own cycle writes its data and leaves the
  entry free.
* A kill and a cancel that meet on one entry free it. The kill wins over the
  revert to waiting.

A grant never belongs to a thread flushed in its select cycle, and its select
shadow never meets that cycle's cancel, so no port tests either after the pick:

* Eligibility leaves out an entry whose thread is flushed and an entry whose
  shadow at the start of the cycle meets the cancel.
* A bus whose shadow meets the cancel wakes nobody, and a source that the
  cancel hits loses its shadow, so the shadow a source brings to the grant
  misses the cancel.
* A plain ALU grant adds the current read epoch. ``rn_replay`` cancels the
  epoch of ``S`` in ``S + 3``, and with four epochs that is never the
  current one.

The grant stage of a port (``LATE_KILL`` of ``rn_port_stage``) therefore
tests neither. The partition checker asserts these facts in simulation, and
``make formal`` proves them on the partition for every proved class. The ALU
proof leaves the current epoch out, because its cancel is a free input.

Besides the record, the grant carries ``mul_fix_kept`` for a corrected
multiply, which may take the divider's far claim, and ``src_spec``, one bit
per source whose shadow after this cycle's confirm is not zero. The check of
an op that a cancel removes after its register read leaves such a source
alone. It came from the bypass, or its producer dropped its write and the
register still holds a dead word.

No two dispatch slots name one entry, so the write slots are merged by AND-OR
and not by a mux chain in slot order. Dispatch writes free entries only, so
the free count is formed from the entries that stay valid and the live
writes, counted apart, which keeps the count off the write decode.

Speculation, cancel and confirm
-------------------------------

A result that may still turn out wrong when it is broadcast carries a shadow of
``NUM_LD_TRACK`` load bits and four read-epoch bits. Each source keeps the
shadow of the bus that woke it, an entry's shadow is the OR of its sources, and
the same vector is kept per register in ``rn_regstat`` and in every stage
record. Every holder applies the cycle's confirm (clear the bits) and cancel.

A cancel acts on the state at the start of its cycle. It clears the ready bit
of every source whose shadow meets it, clears issued on every entry whose
shadow meets it, suppresses every wakeup whose bus shadow meets it, squashes
every stage record that meets it, and clears ready in ``rn_regstat``. This is
the whole transitive revert, done in one cycle. A wakeup in the same cycle
whose bus shadow misses the cancel still wins, in the CAMs, in ``rn_regstat``
and in DS2, so a fill notice that arrives with its own load's cancel is kept.

Loads
  A load takes a tracker slot in ``A + 1`` and adds its bit to its
  broadcast. The LSU answers in ``A + 3``. In ``A + 4`` the bit is confirmed
  on a hit and cancelled on a miss or a forwarding replay, and the slot is
  freed. A slot is held four cycles, so eight slots cover two ports. With fewer
  slots a registered budget (slots less the loads selected in the last three
  cycles) gates AGU select. One AGU port needs a budget of one and the other a
  budget of two, and a registered bit swaps the two every cycle. A load on the
  corrected path takes its slot one cycle later than a plain load, so the
  budget charges it in its select cycle and in the next. With a fixed
  assignment, a stream of replaying loads on one port could hold the budget at
  one forever and starve the oldest ready load on the other.

Read epochs
  An ALU op broadcasts in its select cycle, before its operands are checked,
  so it adds read epoch ``S mod 4`` to its broadcast, its stage record and its
  entry. An op on the corrected path adds no epoch, because its words are
  corrected before use. The check runs in EX. In ``S + 3`` the epoch is confirmed, or
  cancelled when an ALU op selected in ``S`` saw a correctable error. A
  cancelled epoch squashes every ALU op selected in ``S`` in R1 and reverts it
  through its entry's epoch bit, so each of them broadcasts again when it
  reissues. Broadcasts after the check (multiply, load, divide, fill) carry no
  epoch.

Every bit a micro-op inherits is launched by the cycle before its select and
resolves three cycles after launch, so it is resolved by the op's first EX
cycle. The multiplier past EX1 and the divider never hold a shadow.

Loads and the LSU
-----------------

The AGU sends a load or store address to the LSU in ``A`` unless the record is
squashed, killed, or its base showed a register-file error. A hit writes and
completes in ``A + 4``. A miss releases the entry, because the LSU now owns the
load, and the fill later wakes its dependents. A forwarding replay reverts the
load in its entry. A load not sent because of an uncorrectable base or a
payload parity error is answered by its own AGU as a hit in ``A + 3`` that
writes zero and completes with the machine-check flag, so its slot is resolved.

A fill notice is taken only when no load is in ``A + 1`` on that port, because
a fill and a hit use the same bus and write-port spacing. A pending notice
keeps new loads off the port, so it is taken at most four cycles after its
first offer (``f``), by ``f + 4``. The loads selected before ``f`` reach
``A + 1`` by ``f + 3``, so ``f + 4`` is free at the first offer. Each port
keeps the notice's age, the cycles it has been refused (0, 1, or 2 and more),
in a two-bit flop that restarts when the notice is taken, withdrawn for a
flush of its thread, or killed. Urgent loads may pass the notice when another
cycle with ``A + 1`` free by ``f + 4`` stays beside their own ``A + 1``:

* A load with a fix bit, whose ``A + 1`` is four cycles on, passes from age 1
  on, and at age 0 when ``A + 1`` is free in one of the next three cycles.
* A load urgent by the epoch flag alone, on the plain path with its
  ``A + 1`` three cycles on, passes at age 0 and from age 2 on. At age 1 it
  passes when ``A + 1`` is free in one of the next two cycles.

Every pass leaves a free cycle by ``f + 4`` that only a later select could
take, and that select is checked in turn, so the notice still meets its
bound. The look-ahead is the write-slot scheduler's registered chain of loads
already selected (``wbs_agu_a1_busy``), and the age is a flop, so the pass
adds no depth to select.

A load squashed in ``A + 1`` for a single-bit base error is charged by the load
budget once more in that cycle (``agu_rpl_reserve``), so the budget of the
next cycle, its ``S + 4``, holds a slot for its corrected reissue. In that
cycle the partition grants the reverted entry without the budget. The entry
knows it from a one-cycle flop set by the revert with fix bits, which only this
squash sends on a load port.

A load that a read-epoch cancel returns to waiting is fresh for five cycles.
The cancel of an error found in ``S + 2`` falls in ``S + 3``, so the window
runs from ``S + 4`` to ``S + 8`` and holds the wake cycles of the first three
levels of dependents (``S + 6`` to ``S + 8``). A load that the cancel took back
after its grant is at most in ``A`` and has taken no slot. While any load of
an AGU partition is fresh:

* its port gets the lower budget threshold, and the other port needs two
  (when both partitions or neither hold a fresh load, the thresholds
  alternate as before);
* a fresh load that the cancel took back after its grant keeps that grant's
  charge (``ent_kept_q``) and is granted without the budget. Each AGU
  partition sends the count of its kept flags (``prt_rpl_kept_count``) to the
  tracker, which subtracts it from the budget. The first grant's charge lasts
  through the budget of ``S + 4`` and the kept flag enters that of ``S + 5``,
  so the count is not registered.

The fresh, age and kept flops of an entry clear on its grant, its dispatch
write, a kill and a flush, and the window ends after five cycles whatever the
load waits for. The end matters, because a returned load can also wait for a
load that a forwarding replay or a miss sent back to the plain path, which
needs the budget. Four kept charges that lasted until their loads' grants
could close the budget of the build with four tracked loads for good. The
threshold choice and the kept count come from flops (``prt_rpl_fresh`` is an
OR over the partition's fresh bits), so they add no depth after the request
vector. A charge may be counted twice for a cycle or two (the first grant's
with the kept flag, the kept flag with the next grant's), which only closes
select early, and the budget is a signed count that may go below zero.

Plain loads are not held off the port while a load is fresh. Such a hold
would keep the ``A + 1`` cycles before the fresh load's own free for a
notice, but it would also idle the port while the fresh load waits for its
producer and delay the first dependent of a fill past its one-cycle target.

Select does not wait for the kill of its own cycle, so a partition may grant
an AGU entry that is killed in that cycle. The AGU's RR stage registers the
kill of the select cycle and drops such a grant before it reads the register
file. The op then sends nothing and takes no tracker slot, although the load
budget has already charged it, as it charges a squashed load. RC and EX take
the kill of the cycle in which they load, like every other port stage.

The AGU's RR stage tests neither the flush nor the cancel of the select
cycle. The partition grants no entry of a flushed thread and no entry whose
shadow at the start of the cycle meets that cancel, and wakes no source from a
bus whose shadow meets it, so neither can remove an AGU grant. The AGU checker
asserts both. The store-data RR stage loads its record every cycle and uses it
only while valid, which keeps the grant off the record's enables.

Inside its own cycle a kill only clears valid bits and suppresses the
completions, releases and LSU requests of the AGU. We keep it off everything
else to shorten the paths from the kill mask:

* A load killed in ``A + 1`` still takes its tracker slot and launches its
  tag. Rename cannot give the tag out again before the next cycle, and the
  slot is confirmed in ``A + 4`` like that of any removed load.
* The outcome of a load killed in ``A + 3`` goes to the tracker as the LSU
  gave it. A miss then cancels a slot bit that only killed work carries.
* A hit or fill writes the register file in R1 even when it is killed or
  flushed in that cycle, because the register cannot have been reused yet.
  Its completion is dropped and R2 does not keep it.
* A fill notice takes the kill of the cycle in which it is taken.

The port is built as two modules. ``rn_agu`` holds the address stages (RR, RC,
EX with the address adder and the LSU request, and the store completion and
error event in ``A + 1``). Its submodule ``rn_agu_load`` holds the load
pipeline from the tracker slot in ``A + 1`` to R2, with the fill notice and
the answer to a load that was not sent. The two pass one record, the load in
``A + 1``, whether it was sent or not.

The LSU request is an output in ``A`` and has only the output delay left
after the address add, so nothing follows the adder on its way out. A
corrected op takes its base from the bypass, which corrects the word in RC,
registers it and folds it into its EX mux as one more term, as for the ALU
ports. No base mux sits ahead of the adder. The request valid meets the
register-file flags of a plain op at its last gate, after every term formed
from flops.

The error event of an AGU op is raised in ``A + 1``, also when the op is
killed or flushed in that cycle, so that every register found with a
correctable error is counted and scrubbed. The event names the base as source
0 whenever it shows a single-bit error, also beside a payload parity error.
On the corrected path the base is not named when its fix bit is set, because
that flip was counted when it was first found. A single-bit base error found
there without the fix bit is named, and the op is neither reverted nor held
back, so the request leaves with the corrected address.

A load or store address that a cancel squashes in RR or EX gets no check
record and never holds its entry. Its one base carries the shadow that the
cancel meets, so the producer of that base is a missed or replayed load or an
op squashed by the same cancel. The base is then taken from the bypass or, when
that producer never reached the bypass, from a register-file word that the
producer has not written yet. The reissue waits for the producer's new result
and takes it from the bypass or after its write, so a flip in the word that
the squashed record read never matters. The AGU checker covers a squashed
record that chose the register file (``c_squashed_rr_reads_rf``,
``c_squashed_ex_reads_rf``).

Store-data port
---------------

The store-data port reads its one source in RR and sends the word to the LSU
at the end of EX, unless the record is squashed or killed or the read shows a
register-file or payload parity error. The syndrome flags of EX gate the send
directly, and the op completes in R1. A single-bit error on the plain path
reverts the entry with the fix bit of its source, and the corrected reissue
sends the word registered in RC.

The port keeps no check of a record that a cancel removes after its register
read, and its hold output is tied low. The one source of such a record is the
speculative one. It comes from the bypass, which is not checked, or it takes
the register-file choice because its producer dropped its write (a load that
missed or replayed, or an ALU op squashed by its own epoch cancel). The
register then holds a word that the producer has not written yet, and the
reissue reads after that write, so a check could only find a flip in a dead
word. The store-data checker covers such a register-file read of a squashed
record, which the stress tests reach.

Multiplier, divider and write slots
-----------------------------------

A multiply reserves its R1 slot (``S + 6``) when it is selected and is not
selected while that slot is taken. The divider is one radix-4 unit with early
out. In cycle ``t`` it may claim a free R1 slot from ``t + 3`` to ``t + 5`` or
from ``t + 8`` on. It never claims ``t + 6`` or ``t + 7``, which a multiply or
a corrected multiply selected in ``t`` may be taking in the same cycle. It
holds its result until its slot, so a multiply stream delays it by a few
cycles at most and can never starve it. It launches its tag two cycles before
its last cycle and never before ``S + 3``, after its operands have been
checked, so every divide takes at least four divider cycles.

A multiply on the corrected path reserves ``S' + 7``. When the divider holds
that slot from a claim made as ``t + 8`` or later, the multiply takes it and
the divider claims again. The divider has not launched its tag for that slot
yet and holds its result, so nothing is lost.

A multiply that is killed, flushed or squashed, and a divide that is killed,
give their slot back in the same cycle, so no slot is held by work that will
not write. The load ports keep a table of the same kind for hits and fills,
but a load squashed before its request keeps its slot, so a fill notice in
that cycle waits one cycle.

The MDU partition may grant an entry that is killed in the same cycle, because
the kill mask does not gate its pick. RR registers that kill and drops the
grant one cycle later, before it reads anything. A multiply dropped so gives
its slot back from RR. A divide dropped so never reaches the divider, and the
divider is free again in the next cycle. RC and EX apply the kill of their own
cycle as before. The kill is the only squash that a grant can meet in its
select cycle, because the partition grants no entry of a flushed thread and
none whose shadow meets the cancel of that cycle. RR therefore takes every
grant, and no slot is given back in the select cycle.

Within its own cycle a kill only clears valid bits and suppresses the
completion. The write enable of the MDU write port and the enables of every
stage's data flops ignore it, so an R1 record killed in its R1 cycle still
writes its register. Rename cannot hand that register out again before the
next cycle, so the write is never seen. From the next cycle on a killed op
neither broadcasts, writes nor feeds R2, and a killed multiply or divide still
gives back its slot.

We keep the divider's radix-4 step in one cycle. Its three trial subtractions
(one, two and three times the divisor) and the three-times divisor are
prefix adders whose carry out chooses the digit, because synthesis built them
as ripple chains. The word and sign variants of a divide and a multiply are
decoded from the payload in RR, so the operand negation in EX starts from
flops.

The divider's fix-up cycle holds only the quotient or remainder select, the
final negate and the forced values. Which of the two is taken, whether it is
negated, a divide by zero and a machine check are registered in the
preparation cycle. A word result has a magnitude below 2^32, so a negated one
is already sign-extended and an unnegated one copies its bit 31. A launch
in the same cycle as its claim needs the earliest slot three cycles ahead and
that slot free, so the launch tests exactly that and does not wait for the
claim's choice of slot.

The port is split in two under ``rn_mdu``, at the op leaving its operand
check in EX:

* ``rn_mdu_issue`` holds RR, RC and the EX record with its operand check, the
  check of a removed op, the revert, the hold, the error event and the
  give-back of slots held in those stages.
* ``rn_mdu_exec`` holds the multiplier stages, the divider, the broadcast, R1,
  R2, the completion and the give-back of slots held behind EX.

The record between them (``mdu_ex_t`` in ``rn_mdu_pkg``) carries the op's
control fields, its decoded variant, both operands, the machine-check flag,
the kill of its EX cycle and the multiply and divide starts. ``rn_mdu`` itself
merges the two give-back vectors and forms the port conditions, including the
take of a far divider claim by a corrected multiply.

MDU error events
~~~~~~~~~~~~~~~~

The MDU registers one error event per op in the cycle after EX. It names
every source register with a single-bit error, and a register read on both
sources once. The logged kind is a payload parity error, else a double-bit
error, else a single-bit error. The logged register is the double-bit source,
or else the first single-bit source, and a parity error logs none.

* On the normal path a single-bit error alone marks the event as a replay,
  and the op reverts with a fix bit on each flipped source.
* A parity or double-bit error completes the op with the machine-check flag,
  and any single-bit sources beside it are still named, so a parity error
  with two flipped registers names both.
* On the corrected path a single-bit error is named only on a source whose
  fix bit is clear. It is counted and scrubbed, and the op completes with
  the corrected value without a replay. A source with its fix bit set was
  counted when its flip was first found and is not named again.

Check of a removed MDU op
~~~~~~~~~~~~~~~~~~~~~~~~~

A plain multiply or divide that a cancel removes after its register read
still has its words checked, so that its entry gets its fix bits before it
can be granted again. A kill or a flush of its thread drops the check at every
stage, like any record. A corrected-path op gets no check.

* An op removed in RR moves into EX as a check-only record. It loads the EX
  fields like a live op but leaves the EX valid low, so it reserves nothing,
  enters neither the multiplier nor the divider, and broadcasts and completes
  nothing. Its multiply slot is given back from RR as before.
* An op removed in EX keeps the check of that cycle.
* The check looks only at register-file sources with a real tag whose
  ``src_spec`` bit is clear. A speculative source is bypassed or holds a word
  that its producer has not written yet. A removed op always has a
  speculative source, and two sources that name one register were woken
  together, so the check finds at most one register. Double-bit and parity
  findings are left to the reissue.
* In the cycle after the check, where a live op's revert would leave, a
  single-bit finding sends a revert with the fix bit of that source (gated by
  kill, flush and the scrub notice like any revert), holds the entry on
  ``mdu_prt_hold`` and sends an ``ERR_ECC_SINGLE`` event with ``replay`` low
  that names the register. All three leave straight from flops.
* When the partition grants the same entry again in the EX cycle of a
  check-only record (a fill notice of its load taken with the cancel), the
  check is dropped before its flops, and the reissue finds the flip itself.
  The compare takes the grant index ahead of the flops rather than the RR
  record behind them, because the hold feeds the partition's pick and the
  event feeds the scrub queue, and neither should wait for a compare.

ECC and parity
--------------

Every word holds 64 data bits and 8 Hsiao check bits, made at every write
port.

A write in R1 lands at the end of R1, so its valid, which arrives late from
the port's cancel and kill logic, cannot be registered first. We decode each
port's tag into groups of sixteen words from the early tag, AND the valid with
the group decode once per group and per 24-bit slice of the word, and keep
those gates from being merged. A valid then drives a few dozen gates, each
copy drives sixteen word selects, and each word select drives one slice of the
data mux. The array ORs the selected data, because no two ports write one word
in the same cycle. The syndrome of every register-file operand is checked in EX beside the
execution, from the operand flops, while the unchecked data is used. Bypassed
operands are not checked.

A single-bit error is corrected in line. Waiting for the scrub engine would
delay the last of three consumers that find errors in one cycle by six
cycles, because the engine has one port.

* A single-bit error squashes the op in R1 (``S + 3``) and reverts it with the
  fix bit of each flipped source set. On an ALU op it also cancels read epoch
  ``S``, and the epoch's other ops revert without fix bits. The entry is
  eligible again in ``S + 4``.
* An entry with a fix bit issues on the corrected path: select ``S'``, RR
  ``S' + 1``, RC ``S' + 2``, EX ``S' + 3``. In RC every register-file word
  passes through the full SECDED correction at its own read port, and the
  operand mux chooses between bypass and corrected word as it would in EX. The
  operand is registered, and EX takes it from that register. The consumer
  executed first in ``S + 2`` and now executes in ``S + 7``, five cycles late,
  however many errors were found in the same cycle.
* In ``S' + 1`` the port takes no select except another entry with fix bits,
  so corrected ops may follow each other in consecutive cycles and several
  readers of one flipped register stay within five cycles. A corrected op uses
  the EX, write, broadcast and LSU slots of an op selected in ``S' + 1``. An ALU
  op launches its tag one cycle late, applying the cancel and confirm of
  ``S' + 1`` and dropping the launch when the op is squashed. A branch keeps
  its PC response one more cycle.
* RC is a full stage record and takes cancel, confirm, kill and flush like RR
  and EX, because a bit inherited in ``S' - 1`` resolves in RC.
* On the corrected path the single-bit syndrome gates nothing. A double-bit
  or parity error still suppresses the LSU request, the store data and the
  resolution. Fix bits stay set until the scrub writes the register or the
  entry is freed, so an op cancelled for another reason before the scrub
  reissues on the corrected path again. The scrub takes a fix bit away at
  most once per source and dispatch write. After that the bit stays until
  the entry is freed, because a register found flipped again after its scrub
  may hold a stuck bit.
* A corrected op that finds a single-bit error on a source without its fix
  bit names that register in its error event, so it is counted and scrubbed,
  and the op still completes with the corrected value. The source whose flip
  gave it the fix bit is not named again, so one flip read by one consumer
  counts once.
* An ALU or store-data port reports its errors in R1 in one event (an ALU
  registers it at the end of EX). The ALU registers the tags and syndromes of
  both sources and one bit that says which is logged, and picks the logged
  register behind the flops, so that the syndrome flags of EX drive that bit
  and not the select of a whole tag and syndrome. The event names every source register with
  a single-bit error, also beside a double-bit or parity error, and names a
  register read by both sources once. Its kind is the worst error found. It
  logs the first source with a double-bit error, or else the first named
  single-bit source, and no register for a parity error. The replay bit is set only for a single-bit
  error alone on the normal path, where the op reverts, and ``rn_replay``
  cancels a read epoch only from the replay bit of an ALU port.
* Every register with a single-bit error is queued for the scrub engine, also
  when the other source of the same op has a double-bit error. An error event
  names each such source (``single_valid``, ``single_tag``) whatever its kind,
  and ``rn_replay`` queues every one named, so a parity error with two
  flipped sources queues both and a new flip found on the corrected path is
  queued too. The queue holds one bit per register and serves pending
  registers in rotating order. A flush leaves it as it is, because it names
  array words, not speculative state. The scrub only cleans the array so that
  later readers do not pay the corrected path, and nothing waits for it.
* The rotation starts above the last register sent and from the lowest
  pending register after reset. The pick loads only the request register and
  a one-hot copy of it. That copy masks the register out of the next pick and
  clears its pending bit one cycle later, so the pick never feeds the pending
  vector in its own cycle, which is what kept it from closing at full size.
* When nothing waits in the queue but the register sent last, and every
  register named in the cycle's events is the same one, that register goes
  straight into the request register, so its scrub reads at ``S + 4`` for an
  op selected in ``S`` and writes at ``S + 6``. The register sent last is left
  out of the test through its one-hot copy, because it stays in the pending
  vector for a cycle after it was sent, and a lone register found in that
  cycle would otherwise go through the queue and be written a cycle later.
  The direct register also enters the pending vector and leaves it a cycle
  later, like a picked one. Registers found together take the rotating pick,
  so the events never reach the pick.
* Only an ALU event with ``replay`` set (a normal-path single-bit error, whose
  op reverts) cancels its read epoch. A single-bit error found on the
  corrected path is counted and queued but cancels nothing.
* The scrub engine reads the register on its own port in the cycle the
  request is taken (``r``), decodes the word and registers the syndrome, the
  flags and the corrected word in ``r + 1``, and writes in ``r + 2``. It acts
  on the syndrome of its own read. A single-bit error is corrected and
  written. A clean word and a double-bit word are not written, and the latter
  is logged. The write enable therefore comes from flops and the compare with
  the normal write ports alone.
* A register named in an error event of cycle ``V`` is written back by the
  end of ``V + NUM_PREGS + 2`` at the latest, plus one cycle for each cycle
  in between in which every thread is flushed, because the port takes no
  request then. The queue sends one request a cycle, and in rotating order
  every other register goes ahead of a pending one at most once, so at most
  ``NUM_PREGS - 2`` requests come first. A register that waits behind none is
  written in ``V + 4``, or ``V + 3`` on the direct path. A normal write to the
  register before then ends the wait, since the scrub is then dropped or
  reads a clean word. The stress tests measure this latency from the error
  event at the ports to the corrected word in the array
  (``stress_scrub_latency_cycles``) and check every flipped register that is
  read against the bound.
* A read port that reads the register in the scrub's write cycle ``W`` takes
  the scrub's corrected word instead of the array's, since the write lands
  only at the end of ``W``. The select compares the registered read tag with
  the registered scrub tag beside the word mux. An op reverted without fix
  bits by the epoch cancel of ``S + 3`` reads at ``S + 6`` at the earliest,
  which is ``W`` for a lone register, so it reads the clean word. The scrub's
  own read port forwards the same way, so a register found again just before
  its scrub writes is read clean and not written twice.
* The scrub write of ``W`` is also a notice to every partition. Each source
  that names the register counts as plain in the pick of ``W`` and clears
  its fix bit at the end of ``W``, so a grant in ``W`` or later takes the
  normal path, because every read from ``W + 1`` on sees the clean word
  (see Scheduler partition). The notice wins over a revert with a fix bit
  for that source in ``W``, whose op read the word before ``W``. A scrub that finds a double-bit
  word, or that a normal write drops in its read or check cycle, sends no
  notice. A corrected load with a forwarding replay thus reissues on the
  normal path and completes five cycles late in all for a lone register
  (``ecc_corr_ports`` of ``make test`` prints it as
  ``ecc_replayed_corrected_load_delay_cycles``).
* A corrected op already in RR or RC when the notice arrives keeps the fix
  bits of its grant in its stage record, so it still does not name the
  register in its error event.
* A port does not set the fix bit of a source whose register the scrub wrote
  in the revert cycle or the one before. The op read the flipped word in
  ``W - 2`` or ``W - 1``, after the notice would have cleared the bit, and
  the scrub guard rules out normal writes from the scrub's read to ``W``, so
  the flip it saw is the one the scrub corrected. ``rn_prf`` sends the
  registered tags of the last two scrub writes, and each port compares its
  source tags with them. An op reverted in ``W`` or ``W + 1`` therefore
  reissues on the normal path and executes four cycles late, not five.
* The port drops a fix bit so only while the grant's ``src_scrubbed_once``
  bit of that source is clear, and the partition spends that bit with the
  notice of ``W - 1`` or ``W``, which finds the entry issued. Every later
  grant of the entry keeps the fix bit of the source. Without this a stuck
  bit in a lone register on the direct scrub path can loop. The plain
  reissue reads the flip again, its revert comes four cycles after the last
  one, and the scrub of the last event writes one cycle before it, so the
  port would drop the fix bit every time. The check of a removed op reverts
  an entry that is no longer issued, so its drop spends nothing, but a
  repeat of it needs another cancel after the read. The port carries the
  grant bits in its stage records beside the source tags, so the drop stays
  a compare of flops.
* A scrub is dropped when a normal port writes the register in ``r``,
  ``r + 1`` or ``r + 2``, since the register may have been freed and given to
  a new producer. The write in ``r + 2`` itself stops only the array write
  and is left out of the forward and the notice, so that both come from
  flops. Such a write means the register went to a new producer, whose
  readers take the bypass, and no live entry holds a fix bit on the old word.
  A flush does not drop a scrub, because a register freed by the flush is
  written by its next producer before anyone reads it. The port takes no
  request in the cycle of a registered flush of both threads, and the request
  waits in ``rn_replay``. A flush of one thread leaves the port open, so the
  other thread's scrubs are not delayed.
* Registers found together are written one a cycle from ``S + 7`` on, and a
  backlog in the queue delays a lone register in the same way. A reader held
  back by the error can then read a register that is still flipped and pay
  the corrected path on top of its hold, past the five-cycle bound. One scrub
  port cannot meet this case, and it stays a known miss.
* A double-bit error or a payload parity error completes the op with the
  machine-check flag, writes zero, sends nothing to the LSU and resolves no
  branch.

ALU check of a removed op
~~~~~~~~~~~~~~~~~~~~~~~~~

A plain ALU op that a cancel removes after its register read still has its
register-file words checked, so that its reissue takes the corrected path
when one of them is flipped.

* An RR record squashed by the cancel of cycle ``c``, and not by a kill or
  flush, enters EX in ``c + 1`` as a check-only record. An EX record squashed
  by the cancel of ``c`` becomes one on its way into R1. The record keeps its
  index, source tags, thread, branch mask and ROB index, and the bypass
  choice registered in RR tells the check which sources came from the
  register file.
* A check-only record sends no early tag, writes nothing, completes,
  releases and resolves nothing, and uses no PC. Kill and flush drop it in
  every stage. A corrected op gets no check record, because its reissue
  corrects every word it reads.
* The check follows the rules of a live op (register-file sources with a
  real tag only, and the single-bit flags of the EX syndrome), and it takes
  only the sources whose ``src_spec`` bit of the grant is clear. A source
  woken under a shadow that was not yet resolved is on the bypass or read a
  word that its producer has not written, so a flip in it is of no use to
  the reissue. Only a record that found a single-bit error moves into R1.
  Double-bit and parity findings are left to the reissue.
* In R1 the port reverts the entry on revert channel 1 with the fix bit of
  each flipped source, holds the entry (``alu_prt_hold``) and reports an
  event of kind ``ERR_ECC_SINGLE`` with ``replay`` clear. The event names the
  flipped registers and logs the first of them, and it cancels no read
  epoch, because every consumer of the op's broadcast is in the same cancel.
  Kill and flush of the R1 cycle gate the revert only, and the scrub guard
  of a live revert applies to its fix bits.
* All three drop when the entry is granted again in the cycle the check
  record spends in EX, which a fill notice taken in the cancel cycle allows.
  The reissue then finds the error itself. The port compares the grant with
  the index of the EX record and registers the result with the check, so
  that the hold and the event valid leave R1 straight from flops. The epoch
  cancel of ``rn_replay`` is formed from the event valid in its own cycle
  and reaches every entry's eligibility, so no compare may sit behind those
  flops. The grant counts whether or not the kill of its select cycle drops
  it, because that kill drops the check record as well.

Branches, kill and flush
------------------------

ALU0 and ALU1 read the PC and predicted next PC from the front end (request in
SC, answer in RR) and resolve in EX. The one-hot kill or clear mask is formed
and registered in EX, because the path from resolution to the credit update
has no slack. In ``S + 3`` ``rn_recover`` sends the masks to every partition,
stage, dispatch stage, the divider, rename and the LSU. Killed entries are free
at the end of ``S + 3``, and the killed count is part of the free count, so a
group taken in ``S + 3`` sees them in DS1 in ``S + 4``.

Inside its own cycle the kill clears valid bits and suppresses what leaves the
cluster (completions, resolutions, LSU requests, store data), and nothing else.
Select does not wait for it, because the branch result, a 16-bit mask compare
on every entry and the pick do not fit one cycle together. An entry killed in
``K`` can therefore be granted in ``K``. Every port registers the kill of the
select cycle and drops such a grant in RR, before it reads, reserves or sends
anything, and a dropped multiply gives its write slot back. Its ALU tag launch
in ``K`` is harmless, because every consumer of the tag is younger and killed
in the same cycle, and rename cannot hand the tag out again before ``K + 1``.
For the same reason register-file writes, payload and CAM data writes in ``K``
are not gated by the kill, which keeps it off every write enable. A resolution is dropped
when its read epoch is cancelled in ``S + 3``, because the branch will reissue.
When both branch ALUs resolve, both kills apply, and the younger one is not
reported when it is on the older one's wrong path.

Select does not wait for the kill of its own cycle, so a partition may grant
an entry that is killed in the same cycle. The ALU and store-data ports drop
such a grant in RR, from a registered copy of the kill of the select cycle
(``LATE_KILL`` of ``rn_port_stage``), before it reads anything that is used,
sends anything or resolves a branch. Only the PC request of the select cycle
may still go out, and its answer is ignored. The ALU's tag launch in that
cycle is harmless, because every consumer of the tag is younger and killed in
the same cycle.

Inside its own cycle a kill clears valid bits and suppresses completions,
resolutions and store data, and nothing else. The R1 write of an op killed or
flushed in that cycle still lands, and the early bypass tag of EX ignores kill,
flush and cancel, because rename cannot hand the register out again before the
next cycle and every consumer that matches the tag is removed in the same
cycle. That keeps kill and flush off the register-file write enables and the
data flop enables. A cancelled read epoch still stops the write, because the
op reissues and writes again.

The flush input would reach every entry and stage flop in its own cycle, which
at full size does not fit the cycle after an input delay. ``rn_flush``
therefore registers it into copies: one per group of eight entries of each
partition, one for the rest of each partition, one per port, one for each
other unit and one for the output suppression. No copy drives more than one
partition or port. Every unit clears its state from its copy at the end of
``F + 1``. The outputs that the ROB, front end or LSU act on (completions,
resolutions, kill and clear masks, LSU requests, store data, fill ready) are
suppressed in ``F`` from the raw input and in ``F + 1`` from the copy, and
dispatch ready is low in ``F + 1``. A flush wins over a kill and a cancel in
both cycles. Killed and flushed producers never broadcast or write afterwards,
because a stale write could land in a register that rename has already given
to another op.

Two threads
-----------

Two hardware threads share every partition, port, physical register, write
slot, tracked load and read epoch. Every micro-op carries a thread bit from
rename, and every entry and stage record keeps it. Kill and clear need no
thread, because rename keeps the 16 branch tags unique across both threads.
The thread bit is one wide in every build and is taken on every input through
``thread_of()``, which is constant zero when ``NUM_THREADS`` is 1. Synthesis
then removes the thread logic, and the min build is the one-thread cluster.

Select is oldest first over both threads. The thread plays no part in wakeup
or select, so the one age matrix grants the oldest eligible entry of either
thread, and no micro-op is passed by a younger one except by an urgent entry
of either thread. A thread priority would
break the issue bound, delay a corrected op past five cycles and let one
thread's multiplies starve the other's divide.

The unfairness left is at dispatch, where one thread waiting on a long miss
could fill a partition or hold the first dispatch stage. Every partition
counts its valid entries per thread, with the same next-state terms as its free
count, and registers the counts beside it. Dispatch compares the group's needs
of each partition with the credit less the other thread's reserve shortfall,
the reserve ``R_p`` less the entries that thread holds or has in DS2, floored
at zero. The counts, the reserve and the credit are all flops, so the check
adds one add and one compare per partition beside the existing credit
check. A thread that holds all it may still drains, because its waiting
micro-ops depend only on its own older micro-ops.

Dispatch has one DS1 stage and, in front of it, a holding register per thread
and one park register shared by the two threads. Each thread has its own
ready bit, high unless its holding register is full. At the end of every cycle
DS1's next group is chosen from flops and rename's offer. The oldest waiting
group of the thread not just served goes first, in the order park register,
holding register, offer, and otherwise the same thread continues. A group that
fails its credit or reserve check moves to the park register when the other
thread has a group that may go, and stays in DS1 when it has none. The park
register therefore always holds the thread not in DS1, and order within each
thread is kept. When a group parks its needs per partition are stored. While
the parked group would fit beside its own thread's entries, the other thread
must leave that many entries free in those partitions, so small groups of the
other thread cannot starve it. The entries promised to a group in DS2 are
always those of the thread in DS1 while a group is parked, because the turn
passes to the other thread only in a cycle that takes the parked group or
leaves DS2 without credit, so this claim counts no DS2 entries of the parked
group's thread. The dispatch checker asserts it. A parked group takes DS1 again when it would
pass now, or when the other thread has nothing waiting, so a thread stuck on a
miss does not take every other DS1 cycle. The check result only sets valid
bits and a few control flops, so no data register waits on it. With one
thread the park register and the second holding register reduce away.

``rn_flush`` registers the request per thread, so every unit receives one bit
per thread. Each unit applies its copy to the records of that thread only, and
the flush's precedence over kill, clear, cancel, confirm and wakeup holds for
those records alone. In the partitions a flushed thread's entries are kept out
of select in ``F + 1``, its dispatch writes are dropped, and its entries are
freed at the end of the cycle. A held corrected grant is launched unless its
own thread is flushed. The ports drop a record of the flushed thread as it
enters the next stage, so an op in R1 neither completes nor reverts. A
flushed multiply or divide (iterating or holding its result) gives its write
slot back through the same path as a kill, and the write-slot table is
cleared whole only by a flush of both threads. The load fill chain keeps the
thread of each load, so only the flushed thread's fill slots reopen. The load
tracker keeps the thread of each slot and frees a flushed thread's slots, with
their outcomes and budget charges, as if the outcomes had been ignored. A fill
notice is refused while its own thread is flushed, and fill ready for the
other thread's notice does not look at the flush.

``rn_flush`` mutes completions, resolutions, LSU requests and store data by
their own thread field. Kill and clear masks carry no thread, so
``rn_recover`` collects them per thread from each branch result's thread and
``rn_flush`` suppresses only the flushed thread's bits. The other thread's
tags are therefore never leaked. The rule that hides a younger resolution
behind an older mispredict applies only within one thread.

A one-thread flush leaves ``rn_regstat`` as it is. The flushed thread's map
then names only final registers, and every register its removed micro-ops
would have written is written not ready at its next dispatch. Read epochs are
cleared only by a flush of both threads, because the other thread's ops carry
them, and an error seen by an op whose thread alone is flushed cancels no
epoch in ``F + 1``. That is safe because every op that could have used the
result belongs to the flushed thread. In ``F`` itself such an error still
cancels its epoch, because the raw request would put an input on the cancel
vector, which reaches every entry in its own cycle. The other thread's epoch
siblings then reissue once, which costs time and nothing else. The scrub queue
survives every flush.

Error registers
---------------

``rn_recover`` registers every port's error event and the uncorrectable
results of both scrub engines once before anything counts or logs them. Without that
stage the wires from eight ports, the kind decode, the count of named
registers and the saturating add all fell in one cycle, which missed the
clock at full size. The counters, ``STATUS``, the log and ``cls_irq`` are
therefore one cycle behind the events, as the register map states. Only the
fields that the registers use are kept in that stage (kind, the
``single_valid`` bits, port, entry, register, syndrome and ROB index). The
counting and logging rules are those of the register map.

Reset
-----

Reset puts every control flop in the post-flush state. After release both
register files are cleared to zero with valid check bits through their write
ports (24 and 43 cycles in the default build), and dispatch and fill ready
stay low until both are done.

Floating-point partition
------------------------

The cluster has a ninth partition and port for the RV64 F and D operations
that do not touch memory. FP loads and stores stay on the AGU and store-data
ports. An FP partition entry has three sources, so a fused multiply-add
waits on its two multiplicands and its addend at once. FP registers live in
a file of their own, and every register tag carries a class bit, so the
buses, CAMs, register status, shadows, cancel and fix bits work on both
files unchanged. The FP port has its own result bus, the eighth, which every
partition compares because integer ops read the FP port's integer results.

Every pipelined FP op takes the FMA's four execute stages, so the FP port
has one write-slot offset and follows the MDU port's rules: a pipelined op
reserves its R1 slot at select and broadcasts in EX2 after its operand
check, and divide and square root share one iterative unit that claims its
slot like the integer divider. The FMA's latency was fixed by a synthesis of
the FMA alone before the port was written (see the FMA pipeline below).

Three-source partition and dispatch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FP partition is an instance of ``rn_sched_part`` with three sources per
entry. The number of sources is the parameter ``NUM_SRC``, two or three, and
``rn_pkg::part_sources`` gives it per partition: three for ``PART_FP`` and two
for every other. A two-source instance has no flops, compares or terms for a
third source, so its logic and timing are those of the integer design. Its
grant gives ``src3_tag`` as zero and the third bit of ``src_fix``,
``src_spec`` and ``src_scrubbed_once`` as zero, and it ignores the third
source of a dispatch write and the third fix bit of a revert.

Entries and wakeup
^^^^^^^^^^^^^^^^^^

Each source of an FP entry has its tag, ready bit, shadow, fix bit and
scrubbed-once bit, exactly as in the integer partitions. Every source
compares its tag with all eight buses (four ALU, MDU, LD0, LD1 and the FP
port's ``BUS_FPU``). An entry is ready when all its sources are, and its
shadow is the OR of its sources' shadows. A cancel that meets any source
clears that source and, on an issued entry, the issued bit. The three
compares of an entry run side by side and meet in one AND, so an FMA whose
three sources are woken by three buses in one cycle is eligible in that
cycle, the one after the broadcasts, as a two-source op would be.

Tags carry the class bit at the top (1 for FP), and every compare in the
partition, in dispatch and in ``rn_regstat`` takes the whole tag. Integer
register 5 and FP register 5 therefore never wake each other. Integer tag 0
is the unused source and is always ready. FP register 0 is an ordinary
register.

The FP partition's port conditions come from the FP port and are read as in
the MDU partition:

* ``kind.is_mul`` marks every pipelined FP op. It needs ``mul_open``, or
  ``mul_fix_open`` when the entry has a fix bit.
* ``kind.is_div`` marks FDIV and FSQRT. It needs ``div_open``.
* Any other op needs ``any_open``.

The grant carries ``mul_fix_kept`` for a corrected pipelined op. The age
matrix, issued bit, branch mask, thread, release at completion, kill, flush,
cancel, revert with fix bits, hold and the closed cycle after a corrected
grant are those of every partition.

Each register file has its own scrub engine and notice. A partition takes
both notices (``prf_prt_scrub_notice`` for the integer file and
``prf_prt_fp_scrub_notice`` for the FP file), and a source compares its tag
with each. The class bit keeps the two apart, so at most one of them can
name a source. Only the FP and STD partitions hold FP tags, so the cluster
ties the FP notice to zero on the others.

Register status
^^^^^^^^^^^^^^^

``rn_regstat`` covers both files in ``NUM_ALL_PREGS`` rows, the integer
registers first and the FP registers above them (``rn_pkg::reg_row``). Each
row keeps speculative ready, shadow and producer partition. Every bus wakes a
row by its whole tag, and allocation, cancel, confirm and flush act on both
files alike. Integer register 0 has no flops and always reads ready with an
empty shadow. A tag past the last register of its file reads ready with no
producer.

The flush of both threads reaches the rows through ``NUM_REG_FLUSH + 1``
copies, each driving about sixteen rows of either file.

Dispatch
^^^^^^^^

FP ops (``uop_class`` ``CLASS_FP``) go to the FP partition, which has its
credit, per-thread reserve and free-entry picker like every other partition.
FLW and FLD are loads and alternate between the AGU partitions. FSW and FSD
are store addresses with a store-data op whose source is an FP register.
Producer affinity only steers ALU ops, so an FP producer never draws one.
The steering class of each op (PC op, ALU, AGU, MDU, STD or FP) is decoded as
the op enters the DS1 slot and kept beside it, and beside the DS2 copy of the
steering fields for a group that does not move, so no op decode sits between
the recirculation bits and the credit check. Dispatch writes the kind bits
from the op: ``is_mul`` for every FP op but FDIV and FSQRT, ``is_div`` for
those two. The payload word carries ``fmt``
and ``rm``, and each payload RAM stays under 4,096 bits, checked at
elaboration, so it stays in flops behind its wrapper.

A group carries at most two ops with a non-zero ``src3_tag``. Rename keeps
this rule, and the dispatch checker asserts it on rename's offer and on the
DS1 group. The FP port issues one op a cycle, so two third-source reads per
group lose no throughput.

In DS2, ``rn_regstat`` is read for the two third sources on two ports of their
own. The first op of the group with a third source reads on port 0 and the
second on port 1. The ports and their tags are chosen from the DS1 group and
registered beside the DS2 slot, so the reads start from flops. A third source
then takes the same path as the other two:

* a tag of zero is ready
* a destination of an older op in the group leaves it waiting
* a bus of this cycle whose shadow misses the cancel makes it ready with the
  bus shadow after this cycle's confirm
* otherwise it takes the register status, less this cycle's cancel and
  confirm

.. list-table:: Third-source read ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``dsp_rgs_ds2_src3_tag[1:0]``
     - dispatch to ``rn_regstat``
     - ``preg_t``
     - third source of the first and second DS2 op that has one, zero when
       there is none
   * - ``rgs_dsp_ds2_src3_state[1:0]``
     - ``rn_regstat`` to dispatch
     - ``reg_state_t``
     - ready bit and shadow of that register

An entry is busy from its DS2 write until its release at completion. For a
pipelined FP op selected in ``S`` the release comes in R1 (``S + 6``), DS1
sees the freed entry in ``S + 7`` because credits and picks start from flops,
and the next op written there can be selected in ``S + 9``. An FP partition
of ``N`` entries therefore sustains at most ``N / 9`` issues per cycle, which
is 0.89 with the eight entries of the min and layout builds and more than one
from twelve entries up. A group of two FMAs waits for two free
entries, which brings the rate of a stream of such groups in eight entries
down to 0.80.

Verification
^^^^^^^^^^^^

* The partition unit bench runs an FP instance (``FP_ENTRIES``, three
  sources) beside the integer instances against its model, in the default,
  min and max builds. Its tags mix both classes with the same indices. A
  directed case wakes the three sources on three buses in one cycle and
  checks the grant in that cycle, with an integer tag of the same index
  left waiting, and a corrected grant on the third source.
* The dispatch unit bench sends FP ops of every operand shape, FP loads and
  FP store data, and groups with two FMAs. It checks every third-source
  read and entry write against its model, including a third source woken by
  a bus of the DS2 cycle and one written by an older op of the group.
* ``make formal`` proves the partition properties on a three-source FP
  instance of four entries with one thread and with two, beside the
  two-source proofs.

Register files
~~~~~~~~~~~~~~

The cluster has two register files, both instances of ``rn_prf``: the
integer file (``u_prf``, ``NUM_PREGS`` words) and the FP file (``u_fprf``,
``NUM_FP_PREGS`` words). Each has its own SECDED words, read-port checks,
scrub engine and scrub queue, and nothing is shared between them but the
flush copy that pauses the scrub port. The parameters of ``rn_prf`` set the
file's class (``FP_FILE``), its size and its number of read and write ports.
``rn_cluster`` refuses a build in which either file holds fewer than 32
registers per thread plus 32.

A file is indexed with ``tag_idx(tag)``, the register's index without the
class bit. Integer register 0 reads as zero whatever its word holds and is
never written. FP register 0 is an ordinary register.

.. list-table::
   :header-rows: 1

   * - File
     - Read ports
     - Write ports
   * - Integer
     - ``NUM_RD``: two per ALU and for the MDU, one per AGU, STD, the FP
       port's integer source (``RD_FPU``), and the scrub read
     - ``NUM_WR``: one per bus (ALU0 up, MDU, LD0, LD1, FPU), and the scrub
       write
   * - FP
     - ``NUM_FP_RD``: three for the FP port (``FRD_FPU`` + source), one for
       STD (``FRD_STD``), and the scrub read
     - ``NUM_FP_WR``: FPU, LD0, LD1 (``FWR_*``), and the scrub write

Routing by class
^^^^^^^^^^^^^^^^

Every write record (``wb_t``) carries its destination tag with the class
bit. We feed the records of the load ports and the FP port to both files,
and each file writes only the records whose class is its own, so no port
needs to know which file it writes. The check sits beside the tag decode and
does not lengthen the late write valid. ``fwb_r1`` in ``rn_cluster`` is the
FP file's write vector (``wb_r1`` of the FPU, LD0 and LD1 buses).

A read that names a register of the other class returns the zero word, with
a zero syndrome and no error flag. The ports themselves send each read to
one file only. The store-data port asks the file its source's class names
(``std_prf_rd_req`` or ``std_fprf_rd_req``), registers the class with the
read and takes the flags, syndrome and corrected word of that file in the
next cycle. Source 0 of the FP port, the only FP source that can name an
integer register, is read from one file in the same way.

Initialization
^^^^^^^^^^^^^^

After reset each file clears its words through its own write ports, one word
per port per cycle, in ``PRF_INIT_CYCLES`` cycles for the integer file and
``FP_PRF_INIT_CYCLES`` for the FP file (24 and 43 in the default build). The
integer file takes the FP file's done flag, and its output, high only when
both are done, holds dispatch ready, fill ready and both scrub ports low.

Scrub queues
^^^^^^^^^^^^

``rn_replay`` holds one ``rn_scrub_queue`` per file. Both see every register
named with a single-bit error in every port's event, three sources per
event, and each takes the registers of its own class. The rotating pick, the
direct path of a lone register and the rule that a flush leaves the queue are
the same in both. Each queue feeds the scrub port of
its own file, and the tags of scrub requests, results and notices keep their
class bit. The FP file's notice goes to the FP and store-data partitions and
to the ports that read the FP file.

Bypass
~~~~~~

``rn_bypass`` compares whole tags, class bit included, so an integer and an
FP register with the same index never match. It has one lane per read port
of each file. A lane compares only the write ports that can carry a register
of its class.

.. list-table::
   :header-rows: 1

   * - Operand
     - R1 and R2 of
     - Register file
   * - ALU, MDU, AGU
     - every write port (ALU copies, MDU, LD0, LD1, FPU)
     - integer
   * - STD
     - every write port
     - the one its source's class names
   * - FP port source 0
     - every write port
     - the one its source's class names
   * - FP port sources 1 and 2
     - FPU, LD0, LD1
     - FP

The store-data operand and FP source 0 each have an integer and an FP lane.
Only the lane of the file that was read has a choice, so the operand is the
OR of both lanes. The integer lane of FP source 0 takes the ALU R1 copy of
the MDU. The ALU's own R1 still enters its own operand at the last level of
the mux. The FPU's records come from flops and enter with the other sources.
The FP port forms its corrected operands itself, as the MDU does, so only the
ALU and AGU lanes have an RC mux in the bypass.

FP loads and stores
~~~~~~~~~~~~~~~~~~~

FLW and FLD are loads with an FP destination. The AGU sends them like any
load, with ``fp_single`` set for FLW, for which the LSU returns the word
NaN-boxed. FLD returns the whole doubleword. The hit or fill data goes on
the load port's write record with the FP tag and is written to the FP file.
The load bus carries the FP tag, so FP consumers wake as integer ones do.

FSW and FSD are SW and SD whose store-data micro-op names an FP source. The
store-data port reads the FP file and sends the whole 64-bit word, and the
LSU stores its low 32 bits for FSW.

Error log and counters by file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every error event names its registers with their class bits, so the file of
each register is known in ``rn_recover``. The FP port's event has up to three
single-bit sources and logs its partition index (``PART_FP``) as the port.

* Single-bit registers are counted in ``CNT_CORR`` or ``CNT_FP_CORR`` by
  their class.
* An uncorrectable event (operand double-bit or scrub double-bit) is counted
  in ``CNT_UNCORR`` or ``CNT_FP_UNCORR`` by the class of its logged
  register.
* Both scrub engines report uncorrectable results, after every port and the
  integer engine first in the order of the log.
* ``LOG_INFO.PORT`` is four bits wide. ``LOG_DATA.REG`` holds the register's
  index in its file and ``LOG_DATA.FP`` names the file.

Each event is also sorted, on its way into the event register, into one flop
per counter: uncorrectable by file, single-bit registers by file, and
parity. Every count then starts from flops, because with an event per port
and per scrub engine and up to three registers each, the counts did not fit
behind the event register at full size. A clearing write takes the count of
its own cycle, selected after the add, so the bus decode does not run through
the adder. ``make synth-unit UNIT=rn_recover`` gives the block a netlist
slack of +411 ps.

Bit flips
~~~~~~~~~

A testbench flips register-file bits through
``rn_cluster.u_prf.u_array.mem[tag_idx(tag)]`` and
``rn_cluster.u_fprf.u_array.mem[tag_idx(tag)]``. Bits 63 to 0 are data and 71
to 64 check bits.

FP port
~~~~~~~

The FP port (``rn_fpu``) executes every op of the FP partition. It has four
execute units behind one operand check: the FMA pipeline, the short ops
(sign injection, minimum and maximum, compares, class, moves), the
conversions, and one iterative divide and square-root unit. The first three
are pipelined and all take the FMA's latency, ``FP_EX_STAGES`` execute
cycles, so the port has one write-slot offset and follows the MDU's slot
rules unchanged. A short op holds its result to the FMA's last stage for
this reason. The divide unit is not speculative and claims its slot like the
integer divider.

The partition's op kind bits mean the following on this port: ``is_mul``
marks every pipelined op, which books a write slot at select, and ``is_div``
marks FDIV and FSQRT. Exactly one of them is set on every FP entry.

The port is split in two, like the MDU port:

* ``rn_fpu_issue`` holds RR, RC and the EX1 record with its operand check,
  the check of a removed op, the revert, the hold, the error event and the
  give-back of slots held in those stages.
* ``rn_fpu_exec`` holds the unit instances, the pipe records from EX2 to the
  last execute stage, the divide unit, the broadcast, R1, R2, the completion
  and the give-back of slots held behind EX1.

The record between them (``fpu_ex_t`` in ``rn_fpu_pkg``) carries the op's
control fields, the unit chosen in RR, the three operands, the
machine-check flag, the kill of its EX1 cycle and the pipe and divide
starts. ``rn_fpu`` merges the two give-back vectors and forms the port
conditions.

Stages
^^^^^^

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - SC
     - ``S``
     - select, R1 slot reserved in the FP table of ``rn_wbsched``
   * - RR
     - ``S + 1``
     - payload read, three register reads, unit decode
   * - RC
     - ``S' + 2``
     - corrected path only: up to three words corrected and registered
   * - EX1
     - ``S + 2``
     - operand mux, syndrome check of every register-file word, first
       stage of the chosen unit, divide start
   * - EX2
     - ``S + 3``
     - tag broadcast (``S + FP_BCAST_OFS``)
   * - EX3, EX4
     - ``S + 4``, ``S + 5``
     - unit stages, result picked by the unit in EX4
   * - R1
     - ``S + 6``
     - write, completion with flags, release
   * - R2
     - ``S + 7``
     - bypass

Source 0 of a conversion or move from integer names an integer register
and is read on the integer file's port ``RD_FPU``. Every other used source is
an FP register, read on ``FRD_FPU`` plus its source number. An unused source
names integer register 0. The port takes the syndrome flags, syndrome and
corrected word of each source from the file that its class bit names.

The units take their first stage straight from the operand mux in EX1, and
each gives its result at the end of the last execute stage. None of them sees
kill, flush or cancel. The port keeps a valid and a control record beside the
unit pipes, drops dead records itself and picks the result by the unit
recorded in the last stage. The unit results arrive late in that stage, so
each meets one AND with a select registered in the pipe record, followed by
one OR into the R1 flops. A machine check selects no unit, which gives data
zero and no flags, and the divide unit zeroes its own result. Records past
EX1 carry no shadow, because every bit an op inherits has resolved by its EX1
cycle.

Kill, clear, a flush of the op's thread, cancel and confirm act on every
stage record as in the MDU port. The grant stage takes the kill of the select
cycle one cycle late. A kill inside its own cycle clears valid bits and the
completion only, so a record killed in R1 still writes its register.

Write slots
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``FP_EX_STAGES``
     - 4
     - execute cycles of every pipelined op
   * - ``FP_SLOT_OFS``
     - ``FP_EX_STAGES + 2`` (6)
     - R1 slot of a pipelined op, from its select
   * - ``FP_FIX_SLOT_OFS``
     - ``FP_SLOT_OFS + 1`` (7)
     - R1 slot of a corrected pipelined op
   * - ``FP_BCAST_OFS``
     - ``FP_SLOT_OFS - 3`` (3)
     - broadcast cycle, EX2

A pipelined op reserves slot ``S + FP_SLOT_OFS`` when it is selected and is
not selected while that slot is busy. On the corrected path it reserves
``S' + FP_FIX_SLOT_OFS``, and the cycle after a corrected select takes only
another corrected op. The divide unit claims a free slot ``t + 3`` to
``t + FP_SLOT_OFS - 1``, or ``t + FP_FIX_SLOT_OFS + 1`` and later. It never
claims ``t + FP_SLOT_OFS`` or ``t + FP_FIX_SLOT_OFS``, because an op selected
in ``t`` may be reserving them in the same cycle. It holds its result until
its slot, launches its tag two cycles before its last cycle (three before
the slot), and never before ``S + 3``.

Broadcast and write therefore have the same spacing for every producer on
the port, so one table covers both. A pipelined op and a divide that are
killed, flushed or squashed give their slot back in the cycle they die.

With these rules only two things can close the port to a plain pipelined
op: the divider holding ``t + FP_SLOT_OFS`` from a far claim, or a
corrected op selected in ``t - 1``. Both last one cycle each. A plain op
never waits for another plain op, so a compare or move among streamed FMAs
of the other thread keeps the issue bound. The slot ``t + FP_FIX_SLOT_OFS``
can only be a divider claim, which a corrected op takes back, so a corrected
op never waits on its port.

A divide meeting a pipelined op
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The divider and a pipelined op never write in one cycle, because each takes
only a slot that is free in the table. Take a divide that is ready in cycle
``t`` while FMAs were selected in ``t - 3`` to ``t - 1``:

* Slots ``t + 3`` to ``t + 5`` are busy, so the divider claims ``t + 8``.
* FMAs selected in ``t`` and ``t + 1`` take ``t + 6`` and ``t + 7``.
* In ``t + 2`` the FMA's slot ``t + 8`` is busy, so no pipelined op is
  selected. The next FMA is selected in ``t + 3`` and writes in ``t + 9``.
* The divider launches its tag in ``t + 5`` and writes in ``t + 8``.

A stream of FMAs therefore delays a divide by a few cycles at most and
never starves it, and the divide costs the stream one select cycle.

When the divider holds a far slot that a corrected op wants, the corrected op
wins. Take a claim of ``t + 8`` made in ``t`` and a corrected op selected in
``t + 1``, which reserves ``t + 8``. The divider gives up its claim in that
cycle and claims again from ``t + 2``, taking the first free slot by the same
rules. It had not launched its tag, which happens three cycles before the
slot, and it still holds its result, so nothing is lost.

A corrected op after an FMA
^^^^^^^^^^^^^^^^^^^^^^^^^^^

An FMA selected in ``S`` writes in ``S + 6``. A corrected op selected in
``S + 1`` uses the EX, broadcast and write cycles of an op selected in
``S + 2``, so it broadcasts in ``S + 5`` and writes in ``S + 8``. The cycle
``S + 2`` is closed to plain ops, so no FMA can be selected there and take
``S + 8`` as well. The next plain FMA is selected in ``S + 3`` and writes in
``S + 9``, and slot ``S + 7`` stays empty. Because every pipelined op has
one latency, a long op and a corrected short op can no longer meet on one
slot, which they did when short ops had a shorter latency.

Corrected path
^^^^^^^^^^^^^^

A single-bit error found in EX1 (``S + 2``) keeps the op out of its unit,
and the port reverts it in ``S + 3`` with the fix bit of each flipped source,
so the entry is eligible again in ``S + 4``. Only that op is squashed. No
read epoch is cancelled, because the port broadcasts after the check. The op issues again on the corrected
path: select ``S'``, RR ``S' + 1``, RC ``S' + 2``, EX1 ``S' + 3``. In RC each
of the three words read in RR passes through the full correction of its own
read port, the integer one for an integer source 0, and the operand takes
the corrected word or the bypass as the RR choice says. The three operands
are registered and EX1 takes them from that register. An FMA whose three
sources were all found flipped in one cycle executes first in ``S + 2`` and
again in ``S + 7``, five cycles late, as with one flipped source.

On the corrected path a single-bit error no longer replays. A flip found on a
source without its fix bit is named in the error event, counted and queued
for the scrub of its file, and the op completes with the corrected value.
The port keeps the fix bit of a source whose register the scrub of its own
file wrote in the revert cycle or the one before, only while the grant's
``src_scrubbed_once`` bit of that source is clear, as the integer ports do.

An op that a cancel removes after its register read still has its words
checked. Its check looks only at sources whose ``src_spec`` bit is clear. A
removed op has at least one speculative source, so the check finds at most
two registers. A finding reverts the entry with those fix bits, holds it on
``fpu_prt_hold`` and sends an ``ERR_ECC_SINGLE`` event with ``replay``
clear, all from flops in the cycle after the check.

The error event names each flipped register once, also when two or three
sources read it, and the class bit of every tag names the file. The logged
register is the first uncorrectable source, or else the first named one. A
double-bit error or a payload parity error completes the op with the
machine-check flag, data zero and no flags, whichever unit it took. The op
kind that sets the timing comes from the CAM-side kind bits, so a corrupt
payload cannot move a write slot. It can hold any op and rounding mode,
though, so RR replaces an op that the op's path does not execute (FSGNJ for
a pipelined op, FDIV for a divide) and a reserved rounding mode (RNE). Every
unit therefore sees only its own ops.

Results on the two files
^^^^^^^^^^^^^^^^^^^^^^^^

The port has one result bus (``BUS_FPU``) and one R1 record a cycle. That
record goes to the integer file's write port ``BUS_FPU`` and to the FP
file's write port ``FWR_FPU``, and each file writes it only when the class
bit of the destination tag is its own. FEQ, FLT, FLE, FCLASS, FMV.X.W,
FMV.X.D and every FCVT to integer write the integer file, every other op the
FP file. The bus, the early tag and the R1 and R2 bypass records carry the
class-tagged tag, so an integer consumer and an FP consumer can each take
the result.

.. list-table::
   :header-rows: 1

   * - Op selected in
     - Destination
     - Written in
     - Write port
   * - ``S`` (FEQ)
     - integer
     - ``S + 6``
     - integer file ``BUS_FPU``
   * - ``S + 1`` (FADD)
     - FP
     - ``S + 7``
     - FP file ``FWR_FPU``
   * - ``S + 2`` (FCVT.W.D)
     - integer
     - ``S + 8``
     - integer file ``BUS_FPU``

Because both files take the port's one record, one slot table covers the two
write ports, and at most one of them is written in a cycle. The completion on
``CMP_FPU`` carries exactly the data written and the five flags of the op.
The flags are zero on a machine check and on every cycle without a live
completion.

FMA pipeline
~~~~~~~~~~~~

``rn_fma`` executes FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB and FMUL in
single and double precision. It takes one op a cycle and returns its result
at the end of the last EX stage, ``FP_EX_STAGES`` (four), with one rounding
of the exact result. Singles run through the double datapath. Their
significand sits at the top of the 53-bit field and their exponent is
rebiased to the double's bias, so only the rounding point, the exponent
limits and the packing depend on the format.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ex1_valid``
     - in
     - An FMA-class op is in EX1. It loads the EX1 flops and starts the
       unit's valid pipe.
   * - ``ex1_op``
     - in
     - ``fp_op_t``: uop, format and resolved rounding mode
   * - ``ex1_operand``
     - in
     - rs1, rs2 and rs3 words from the port's operand mux, singles still
       boxed
   * - ``ex4_result``
     - out
     - ``fp_result_t`` of the op that entered ``FP_EX_STAGES`` - 1 cycles
       before, formed from the last stage flops. It is not cleared between
       ops, so the port selects it by its own valid.

The unit has no kill, flush or cancel input. The port drops a dead result by
its own record. Data flops have no reset. The valid pipe is reset and only
enables the stage flops, so an idle stage holds its value.

Operand roles
^^^^^^^^^^^^^

Every op is computed as the product of two multiplicands plus an addend.

.. list-table::
   :header-rows: 1

   * - Op
     - Multiplicands
     - Addend
   * - FMADD, FMSUB
     - rs1, rs2
     - rs3, negated for FMSUB
   * - FNMSUB, FNMADD
     - rs1 negated, rs2
     - rs3, negated for FNMADD
   * - FADD, FSUB
     - rs1, one
     - rs2, negated for FSUB
   * - FMUL
     - rs1, rs2
     - zero of the product's sign

FMUL has no addend. A zero of the product's own sign leaves every nonzero
product unchanged and keeps the sign of an exact zero product in every
rounding mode, which a +0 addend would not do in RDN.

Stages
^^^^^^

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - EX1
     - ``rn_fma_unpack``
     - Unbox singles, classify the operands, resolve NaN and infinity
       results, compute the addend shift and the window exponent,
       radix-4 Booth encode the second multiplicand (27 digits)
   * - EX2
     - ``rn_fma_tree``
     - Form the 27 partial products and reduce them with a negate row and
       a sign constant to two rows in eight carry-save levels, shift the
       addend into place beside the tree, and add it in one more level
   * - EX3
     - ``rn_fma_sum``, ``rn_fma_norm``
     - Add the two 166-bit rows, count the leading zeros of each candidate
       magnitude up to the normalize limit, select the magnitude, its count
       and the sign
   * - EX4
     - ``rn_fma_round``
     - Normalize, round, detect overflow and tininess, pack and NaN-box

With ``FP_EX_STAGES`` = 5 a register is inserted between the wide add and
the leading-zero count, and the stage names above shift by one from the
count on. Nothing else changes.

Datapath
^^^^^^^^

The sum is formed in a window of 165 magnitude bits and a sign bit. The
product (106 bits) sits three bits above the window's LSB, which keeps the
guard and round bits inside the window when one multiplicand is subnormal
and the addend is far smaller. The addend starts with its LSB at bit 111,
two bits above the largest product, and shifts right by the exponent
difference. When the addend exceeds the product by more than that, it stays
at the top and the product becomes a borrow or sticky term below the round
bit. Addend bits shifted out of the bottom of the window set a sticky bit. A
zero product leaves the addend at the top, and a zero addend shifts out
completely.

An effective subtraction adds the inverted addend. The EX3 adder gives the
sum and the sum plus one from one Kogge-Stone carry network. A negative
total is inverted to give the exact difference. A positive one takes the sum
plus one, unless addend bits below the window already took the borrow, in
which case it takes the plain sum and the sticky bit stays set. The three
candidates (sum, sum plus one, inverted sum) are counted by three
leading-zero trees in parallel, so the wide select on the sum's sign bit
stays off the count.

The left shift that normalizes the result is limited so that the exponent
never drops below the format's minimum normal exponent. A result below the
smallest normal then stays denormal with its LSB at the denormal LSB. A
marker bit at the limit is ORed into the leading-zero count's input only,
so the count itself stops there.

In EX4 only the bits from the MSB down to the bit below a double's guard bit
are taken from the shifter. The sticky bits below them are taken from the
magnitude before the shift, through masks that the shift amount decodes,
and the incremented significand is formed beside the round decision.

Rounding and flags
^^^^^^^^^^^^^^^^^^

The round-up decision takes the LSB, the guard bit G and the sticky bit S of
the result (S includes the addend's sticky bit):

.. list-table::
   :header-rows: 1

   * - Mode
     - Rounds away from zero when
   * - RNE
     - G and (S or LSB)
   * - RTZ
     - never
   * - RDN
     - negative and (G or S)
   * - RUP
     - positive and (G or S)
   * - RMM
     - G

The flags follow IEEE 754-2008 as the F and D extensions apply it.

* NX is set when G or S is set, or on overflow.
* OF is set when the rounded exponent exceeds the format's largest. The
  result is the infinity in RNE and RMM, and toward zero the largest finite
  number (RTZ, RDN for a positive result, RUP for a negative one).
* UF is set when the result is tiny and inexact. Tininess is detected after
  rounding: a result is tiny when rounding it with an unbounded exponent,
  at full precision and one bit below the denormal LSB, gives a value below
  the smallest normal. An exact double result of 2^-1022 − 2^-1075
  therefore rounds to the smallest normal in RNE with UF and NX set, and
  one of 2^-1022 − 2^-1076 rounds to it with NX alone.
* NV is set for a signaling NaN operand, for infinity times zero (also when
  the addend is a quiet NaN), and for the sum of infinities of opposite sign
  when no operand is a NaN.
* DZ is never set.

Every NaN result is the canonical NaN (``QNAN_D``, or ``QNAN_S`` boxed), with
no flag other than NV. A single operand that is not properly boxed reads as
the canonical NaN and raises no flag. An infinity result from infinite
operands is exact.

An exact zero from operands of opposite sign is +0, or -0 in RDN. This
includes x + (-x) and a product cancelled exactly by its addend. An exact
zero from operands of the same sign keeps that sign. A result that is not
exactly zero keeps the sign of the exact result, also when it rounds to
zero.

Assertions
^^^^^^^^^^

The bound checker ``rn_fma_chk`` keeps its own valid and format pipe from
the ports and checks, for every valid result: the internal valid pipe, that
the EX2 flops hold while EX1 is idle, that the result is known, that a
single is boxed, that a NaN result is canonical, that NV comes only with a
NaN, that a NaN result carries no OF, UF or NX, that DZ is never set, that
OF and UF each imply NX, that an overflow gives an infinity or the largest
finite number, that UF comes only with a denormal, a zero or the smallest
normal, and that an inexact denormal or zero result always has UF set.

Unit synthesis
^^^^^^^^^^^^^^

``make synth-unit UNIT=rn_fma`` synthesizes the unit alone at 2.5 ns at the
ASAP7 slow corner under ``syn/rn_fma.sdc``. The operands arrive 600 ps
into the cycle, which stands for the port's operand bypass mux in EX1. The
op and valid arrive 80 ps in from the RR flops. The result must leave
200 ps before the edge, which stands for the port's result mux and the R1
flop setup. The netlist slack is taken before any repair, with high-fanout
nets left unbuffered. The layout estimate adds wires, clock tree and the
buffers layout is expected to build.

.. list-table::
   :header-rows: 1

   * - Figure (make synth-unit UNIT=rn_fma)
     - Value
   * - Netlist worst slack
     - −287.0 ps (EX1, from ``ex1_op`` into the EX2 flops)
   * - Layout estimate slack
     - 0.0 ps
   * - Cells
     - 15,182, of them 721 flops
   * - Area
     - 1,583 um²

Synthesis spends spare time on area, so the estimate lands near zero
whenever the clock is met. To size the margin we synthesized the same RTL
at 1.6 and 1.4 ns with the same port budgets (a private copy of the SDC,
not a make target). Both met by the estimate (+3.2 and +22.4 ps), with
netlist slacks of −190.9 and −77.4 ps. The netlist figure moves by some
200 ps with small RTL changes and with the clock, as the full-size
synthesis also shows. We therefore read four stages as meeting 2.5 ns, and
``FP_EX_STAGES`` is 4. No placement of the unit alone was run.

FP short ops and conversions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two units of the FP port take every pipelined FP op that is not an FMA-class
op: ``rn_fp_short`` runs sign injection, minimum and maximum, the compares,
FCLASS and the moves, and ``rn_fp_cvt`` runs every FCVT. Both take one op a
cycle and give its result at the end of the last EX stage
(``FP_EX_STAGES``), the FMA's latency, so that the port books one write slot
offset for every pipelined op. Neither unit knows about kill, flush or
cancel. The port drops a dead result by its own record, and the units'
valid pipes only enable their stage flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ex1_valid``
     - in
     - An op for this unit is in EX1. It loads the EX1 flops and starts the
       unit's valid pipe.
   * - ``ex1_op``
     - in
     - ``fp_op_t``: uop, format and resolved rounding mode, from the port's
       RR flops
   * - ``ex1_operand``
     - in
     - Register words from the port's operand mux (rs1 and rs2 for
       ``rn_fp_short``, rs1 alone for ``rn_fp_cvt``). An integer source
       comes in rs1.
   * - ``ex4_result``
     - out
     - ``fp_result_t`` of the op that entered ``FP_EX_STAGES`` - 1 cycles
       before. It is not cleared between ops, so the port selects it by its
       own valid.

Data flops have no reset. The valid pipes are reset.

Short ops
^^^^^^^^^

The result is formed in EX2 and held in stage flops up to the last EX
stage, so a longer FMA only adds hold flops.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - EX1
     - Unbox singles, classify both operands (sign, infinity, zero,
       subnormal, signaling and quiet NaN), form the move result
   * - EX2
     - Compare the magnitudes with one 63-bit subtraction, select the result
       and the NV flag
   * - EX3 to last
     - Hold

We apply the unboxing rule in EX1 to every single operand except the source
of FMV.X.W. Sign injection therefore sees an improperly boxed operand as the
canonical NaN, as the ratified F extension requires, so FSGNJN.S of an
unboxed rs1 and rs2 = +1.0 gives ``0xffffffff_ffc00000``. A single is
compared in the double layout, its exponent and fraction shifted to the top
of the 63-bit magnitude, so one comparator serves both formats.

Conversions
^^^^^^^^^^^

Every conversion goes through one datapath of four steps, with the rounding
point at a fixed bit of a 128-bit window.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - EX1
     - Unpack the FP source (a single into the double layout, a subnormal's
       exponent taken as one) or take the integer source (W forms extended
       from bit 31) and its magnitude. Compute the right shift and the
       exponent base of the result.
   * - EX2
     - Count the leading zeros of an integer or widened value and normalize
       it to the top of the window, or shift an FP-to-integer or narrowing
       significand right by the shift of EX1
   * - EX3
     - Take the kept bits, round bit and sticky bit for the result format,
       decide the increment from the rounding mode and add it. A negative
       integer result is formed here as the complement of the magnitude plus
       one minus the increment, so the same carry chain serves both.
   * - EX4
     - Pack the exponent and fraction, detect overflow, saturate an integer
       result, choose special results, box singles and set the flags

The right shift of an FP-to-integer conversion is 63 minus the unbiased
exponent, which puts the integer part in the upper 64 bits of the window.
Shifts past 65 put every bit into the sticky bit, and an exponent above 63
is taken as overflow before rounding. A narrowing conversion shifts right by
one minus its single exponent when that exponent is below one, which makes
the subnormal result in hardware. Shifts past 26 again leave only a sticky
bit.

The exponent field of an FP result is the exponent base plus the two bits at
and above the hidden bit of the rounded significand. A rounding carry out of
the significand and a subnormal that rounds up to the smallest normal both
reach the exponent that way, without a separate normalization.

Underflow follows tininess after rounding. A narrowed value whose single
exponent is below zero is tiny. One with exponent zero is tiny unless its
24-bit rounding with an unbounded exponent reaches ``2^-126``, which EX3
decides from the window beside the subnormal rounding. UF is raised only
with NX.

The saturating values of an invalid conversion:

.. list-table::
   :header-rows: 1

   * - Op
     - NaN, +inf, positive overflow
     - -inf, negative overflow
   * - FCVT.W
     - ``0x00000000_7fffffff``
     - ``0xffffffff_80000000``
   * - FCVT.WU
     - ``0xffffffff_ffffffff``
     - ``0``
   * - FCVT.L
     - ``0x7fffffff_ffffffff``
     - ``0x80000000_00000000``
   * - FCVT.LU
     - ``0xffffffff_ffffffff``
     - ``0``

Overflow is judged on the rounded value, so FCVT.WU of a value that rounds
to zero, such as -0.3 in RTZ, gives 0 with NX alone, and one that rounds to
-1 gives 0 with NV.

Timing
^^^^^^

Each unit was synthesized alone at 2.5 ns at the ASAP7 slow corner by
``make synth-unit UNIT=rn_fp_short`` and ``make synth-unit UNIT=rn_fp_cvt``,
with operands arriving 600 ps into EX1, the op and valid 150 ps in, and the
result due 200 ps before the R1 flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Netlist worst slack (ps)
     - Layout estimate (ps)
     - Worst netlist path
   * - ``rn_fp_short``
     - 1,326
     - -54.6
     - +53.6
     - EX2 compare, from the unbuffered format bit
   * - ``rn_fp_cvt``
     - 2,787
     - -221.4
     - +34.7
     - EX1 integer negate

The carry chains (the 63-bit compare, the integer negate and the 66-bit
rounding increment) use ``rn_adder``, because synthesis builds a plain ``+``
as a ripple chain. The rounding increment is added ahead of the sticky bit and
chosen late.

Checks
^^^^^^

The bound checkers ``rn_fp_short_chk`` and ``rn_fp_cvt_chk`` follow each op
to the last EX stage with a valid pipe of their own and assert that:

* single FP results are boxed and every NaN result is canonical
* compare results are 0 or 1 and FCLASS results are one-hot
* FMV.X.W and the W conversions are sign-extended from bit 31
* a conversion to integer never raises NV with NX, and an invalid one
  gives one of the two values of its row above
* every op raises only the flags it can raise, and OF and UF come with NX
* the unit's valid pipe matches the checker's own

FP divide and square root
~~~~~~~~~~~~~~~~~~~~~~~~~

``rn_fdiv`` executes FDIV and FSQRT in single and double precision. It is one
non-pipelined unit that takes a new op only while it is idle, and it keeps
the write-slot rules of the integer divider. ``rn_fdiv`` holds the control
(op record, state, claim, launch, hold, kill and flush) and ``rn_fdiv_core``
the datapath. Singles run through the double datapath with their significand
at the top of the 53-bit field, so only the number of iterations, the
rounding point, the exponent limits and the packing depend on the format.

Ports
^^^^^

The ports follow ``rn_div`` one for one, with the FP op and result types.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``rob_all_flush``, ``rcv_all_kill_mask``, ``rcv_all_clear_mask``
     - in
     - The port's flush copy, and the kill and clear masks
   * - ``fpu_fdiv_valid_ex``
     - in
     - An FDIV or FSQRT is in EX1, live or not. While the unit is idle it
       loads the operand and record flops.
   * - ``fpu_fdiv_start_ex``, ``fpu_fdiv_kill_ex``
     - in
     - Start of a live op, and the kill of its EX1 cycle, which cancels the
       start and touches no data enable
   * - ``fpu_fdiv_op_ex``
     - in
     - ``fp_op_t``: uop, format and resolved rounding mode
   * - ``fpu_fdiv_src1_ex``, ``fpu_fdiv_src2_ex``
     - in
     - rs1 and rs2 words from the operand mux, singles still boxed. FSQRT
       ignores rs2.
   * - ``fpu_fdiv_thread_ex``, ``fpu_fdiv_dest_tag_ex``,
       ``fpu_fdiv_rob_idx_ex``, ``fpu_fdiv_idx_ex``, ``fpu_fdiv_part_ex``,
       ``fpu_fdiv_br_mask_ex``, ``fpu_fdiv_mcheck_ex``
     - in
     - The op's record
   * - ``wbs_fdiv_slot_busy``
     - in
     - FP write-slot table, bit ``k`` for the R1 slot ``k`` cycles ahead
   * - ``fdiv_wbs_claim``
     - out
     - Claim of one slot by its offset
   * - ``fpu_fdiv_slot_taken``
     - in
     - A corrected-path op takes the slot that the unit holds at
       ``FP_FIX_SLOT_OFS``
   * - ``fdiv_fpu_slot_held``, ``fdiv_fpu_slot_free``
     - out
     - The held slot by its current offset, and its give-back when the op is
       killed or flushed
   * - ``fdiv_fpu_busy``
     - out
     - An op is in the unit
   * - ``fdiv_fpu_launch``, ``fdiv_fpu_last``
     - out
     - Launch the tag now (three cycles before R1), and last cycle (the port
       loads R1 from the result). Both stand only while ``fdiv_fpu_dead`` is
       low, which the port applies.
   * - ``fdiv_fpu_dead``
     - out
     - The op is killed or flushed in this cycle
   * - ``fdiv_fpu_dest_tag`` to ``fdiv_fpu_mcheck``
     - out
     - The record, with this cycle's clear applied to the branch mask
   * - ``fdiv_fpu_result``
     - out
     - ``fp_result_t`` from flops, valid in the last cycle, a single boxed

Operation
^^^^^^^^^

An op passes these states, one cycle each except ITER and HOLD.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - EX1 (idle)
     - Unbox, classify, count leading zeros and normalize both operands, and
       form their unbiased exponents
   * - PREP
     - Detect special operands, prescale, form the first remainder and take
       the first digit
   * - ITER
     - One radix-4 digit a cycle, with the exponent and rounding point of
       the result registered beside it
   * - ROUND
     - Final remainder, rounding, flags and packing into the result flops
   * - HOLD
     - The result waits for its slot. The last cycle is a HOLD cycle.

The recurrence is radix 4 with the digit set -2 to 2. The partial remainder
is kept in carry-save form on 58 bits (four integer bits, 54 fraction bits),
and each digit is chosen from an 8-bit estimate of four times the remainder
(the sum of the top bits of both halves, in sixteenths) and three bits of
the divisor below its leading one. Each step then adds the negated multiple
in one 3:2 compressor, so no carry propagates inside the loop. Quotient and
root digits are converted on the fly into two registers, the value so far and
that value less one unit of the last digit.

Division doubles the dividend when its significand is below the divisor's,
so every quotient lies in [1, 2) and the recurrence starts from
(x - d) / 2, which needs no adder because carry-save form holds it as is.
Square root scales the radicand into [1/4, 1) by the parity of its exponent
and starts from x - 1 with a root of one. From the second digit on it uses
the division table with twice the partial root as the divisor. The first
root digit is taken from the top four radicand bits (below 6/16: -2, below
12/16: -1, else 0), because the table needs a partial root within one digit
of its final value.

.. list-table::
   :header-rows: 1

   * - Divisor row (bits below the leading one)
     - Digit 2 from
     - Digit 1 from
     - Digit 0 from
     - Digit -1 from
   * - 000
     - 25
     - 8
     - -8
     - -25
   * - 001
     - 28
     - 8
     - -9
     - -28
   * - 010
     - 31
     - 10
     - -10
     - -32
   * - 011
     - 34
     - 11
     - -11
     - -34
   * - 100
     - 37
     - 12
     - -12
     - -36
   * - 101
     - 40
     - 13
     - -13
     - -40
   * - 110
     - 43
     - 14
     - -14
     - -43
   * - 111
     - 46
     - 15
     - -15
     - -46

Estimates are in sixteenths, and a digit is taken when the estimate is at
least its threshold and below the next one up. A partial root of exactly one
uses row 111. We derived the thresholds with exact rational arithmetic over
every estimate and divisor interval, for division and for the root's extra
term from its second digit on, and ran the bit-level recurrence on 400,000
random operands of each kind with the remainder bound checked at every step.

A double takes 27 digits (one in PREP, 26 in ITER) and a single 13 (one and
12), which gives every significand bit and the round bit. The sign and zero
test of the final remainder decide between the two quotient registers and
give the sticky bit. ROUND forms the rounded result of both registers beside
the remainder adder and picks one at the end:

* A quotient whose exponent is below the normal range is rounded at a point
  moved up by the difference, in the same shift that aligns every result,
  so a subnormal result takes no extra cycle.
* The packed exponent and fraction are incremented as one word, so a carry
  out of the significand raises the exponent, turns the largest subnormal
  into the smallest normal and the largest finite into infinity.
* An exponent above the range before rounding gives infinity or the largest
  finite number by the mode and sign, with OF and NX.
* Tininess is detected after rounding. An exponent one below the normal
  range is tiny unless rounding at full precision carries into the next
  binade. UF is raised for a tiny inexact result.

Special operands
^^^^^^^^^^^^^^^^

PREP detects these cases and skips the iterations. A single operand that is
not properly boxed reads as the canonical NaN. A machine check gives zero
with no flags.

.. list-table::
   :header-rows: 1

   * - Op
     - Operands
     - Result
     - Flags
   * - FDIV
     - either a NaN
     - canonical NaN
     - NV if either is signaling
   * - FDIV
     - 0 / 0, inf / inf
     - canonical NaN
     - NV
   * - FDIV
     - inf / finite
     - inf, sign of the quotient
     -
   * - FDIV
     - finite nonzero / 0
     - inf, sign of the quotient
     - DZ
   * - FDIV
     - 0 / nonzero, finite / inf
     - zero, sign of the quotient
     -
   * - FSQRT
     - NaN
     - canonical NaN
     - NV if signaling
   * - FSQRT
     - below zero, -inf included
     - canonical NaN
     - NV
   * - FSQRT
     - +0, -0
     - the operand
     -
   * - FSQRT
     - +inf
     - +inf
     -

Cycle counts
^^^^^^^^^^^^

With its slot free, the unit completes at these R1 cycles after select
``S``. It starts in EX1 (``S + 2``).

.. list-table::
   :header-rows: 1

   * - Case
     - Last cycle
     - R1
     - Limit
   * - FDIV.D, FSQRT.D
     - ``S + 31``
     - ``S + 32``
     - 32
   * - FDIV.S, FSQRT.S
     - ``S + 17``
     - ``S + 18``
     - 18
   * - Special operands, machine check
     - ``S + 5``
     - ``S + 6``
     -

Subnormal operands and results take no extra cycle.

Write slots
^^^^^^^^^^^

The unit keeps the integer divider's rules with the FP port's offsets.

* In cycle ``t`` it claims the first free R1 slot from the earliest one it
  can fill up to ``t + FP_SLOT_OFS - 1``, or else ``t + FP_FIX_SLOT_OFS + 1``.
  ``t + FP_SLOT_OFS`` and ``t + FP_FIX_SLOT_OFS`` (six and seven) are
  never claimed, because a pipelined or corrected-path op selected in ``t``
  may take them in the same cycle.
* When the earliest slot lies ``FP_FIX_SLOT_OFS + 1`` or more cycles ahead,
  the unit claims exactly that slot once it is within the table's
  ``WBS_SLOTS``.
* The earliest slot is three cycles after the last iteration, or three
  cycles after PREP for a special op.
* The result stays in its flops until the slot, so a stream of pipelined ops
  delays the unit by a few cycles and cannot starve it.
* The tag is launched three cycles before R1, two before the last cycle, and
  never before ``S + 3``. A special op therefore takes four unit cycles.
* A corrected-path op may take a slot that the unit holds at
  ``FP_FIX_SLOT_OFS``. The unit has not launched for it yet, and claims
  again in the next cycle.
* A killed or flushed op gives back the slot it holds in the cycle it dies,
  and the unit is idle in the next cycle.

The bound checker ``rn_fdiv_chk`` asserts these rules, one op at a time, the
result held unchanged until its slot, and the R1 limit while no other slot
is busy.

Timing
^^^^^^

The iteration is an 8-bit add, the table, the multiple select and a 3:2
compressor. The longest paths lie outside it:

* EX1 normalizes after the operand mux, in six stages that each shift when
  the top bits of their width are zero, so the count and the shifted
  fraction come out together. A single's box test only sets the class bits,
  and the unbiased exponent is formed later from the registered field and
  count.
* PREP compares the significands ahead of the first digit. The compare is
  the carry out of a prefix adder, because synthesis built the plain
  operator as a ripple chain, and so is the rounding increment.
* ROUND rounds both quotient registers in full beside the remainder adder.
  The zero test of the remainder needs no carry chain, so only its sign
  comes late, and it picks one of the two rounded results at the end.

``make synth-unit UNIT=rn_fdiv`` (2.5 ns, operands 600 ps into EX1, op and
record 80 ps, results 200 ps before their flops, ``syn/rn_fdiv.sdc``) gives
a netlist worst slack of -294.3 ps before repair, on the fan-out of the
format bit in EX1, a layout estimate of +15.3 ps, and 5,819 cells with 579
flops.

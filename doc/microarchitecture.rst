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
fill for a load. The age matrix picks the oldest eligible entry. Select sets issued, and
the entry is freed only at completion, on a kill or on a flush. An entry with a
fix bit is granted on the corrected path, and in the cycle after such a grant
the partition grants only entries with fix bits. That restriction is a
registered bit in the eligibility term, so the wakeup-select loop keeps its
length. The grant carries the fix bit of each source (``src_fix``) to the port.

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
keeps new loads off the port.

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
not write. The load ports keep the same kind of table for hits and fills.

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
thread and no micro-op is passed by a younger one. A thread priority would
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

# Renown-IQ

Renown-IQ is the integer schedule-and-execute cluster of a 6-wide out-of-order
RV64 core. It takes up to six renamed micro-ops a cycle, holds them in eight
scheduler partitions until their operands are ready, issues the oldest ready
micro-op of each partition on its own port, reads or bypasses its operands,
executes it, and recovers in place from load misses, forwarding replays,
register-file errors, mispredicts and flushes. Two hardware threads share
every partition, port, register and write slot, and each can be flushed on its
own.

```
             rename                                   ROB  front end  LSU
               |                                       ^      ^ |     ^ |
               v                                       |      | v     | v
   +-----------------------+   +------------+   +-----------------------------+
   | rn_dispatch  DS1, DS2 |<->| rn_regstat |   | completions, resolutions,   |
   +-----------------------+   +------------+   | PC reads, LSU requests,     |
      |  6 writes a cycle            ^          | fills, store data           |
      v                              |          +-----------------------------+
   +------------------------------------------------+          ^
   | rn_sched_part x8 + rn_payload x8               |          |
   |  ALU0..ALU3  MDU  AGU0  AGU1  STD              |  7 broadcast buses
   |  CAM wakeup, age-matrix select             SC  |<---------+----------+
   +------------------------------------------------+          |          |
      | one grant per partition                                 |          |
      v                                                         |          |
   +---------+  +--------+  +---------+  +--------+             |          |
   | rn_alu  |  | rn_mdu |  | rn_agu  |  | rn_std |  RR EX R1 R2 ----------+
   |   x4    |  | mul div|  |   x2    |  |        |             |
   +---------+  +--------+  +---------+  +--------+             |
      ^   |          ^           ^  |                           |
      |   v          |           |  v                           |
   +-----------+  +-----------+  +-----------+  +-------------+  +------------+
   | rn_bypass |  | rn_prf    |  | rn_replay |  | rn_wbsched  |  | rn_recover |
   | R1 R2 RF  |  | 72-bit    |  | tracker,  |  | write slots |  | kill, APB  |
   +-----------+  | SECDED    |  | epochs    |  +-------------+  +------------+
                  +-----------+  +-----------+
```

## Features

- 168 scheduler entries in eight partitions (four ALU of 24, MDU of 16, two
  AGU of 20, store data of 16), eight issue ports, seven result buses.
- Non-data-capture scheduler: CAM wakeup on seven buses and age-matrix select
  in one cycle, payload RAM with parity read after select.
- One-cycle back-to-back wakeup for ALU ops. The multiplier, loads, fills and
  the divider broadcast ahead of their result by their latency.
- Speculative load wakeup on an assumed L1 hit, with a one-cycle transitive
  cancel and in-place reissue on a miss or a store-forwarding replay.
- 192 x 64-bit register file with Hsiao SECDED, 14 read ports, 7 write ports
  and a scrub port. A single-bit error is corrected in line: the micro-op
  reissues from its own entry through a correction stage (RC) and completes
  five cycles late, however many errors are found at once. The scrub engine
  cleans the array behind it, from a queue that keeps one entry per register
  across flushes. Double-bit and payload parity errors complete with the
  machine-check flag.
- Branch-mask kill and clear from two branch ALUs. Select does not wait for
  the kill of its own cycle: the port drops such a grant in register read,
  which keeps the kill off the pick and off every RAM and register-file write
  enable. A full flush is registered at the boundary into one copy per
  partition, port and unit, and takes two cycles.
- Write slots of killed and cancelled multiplies and killed divides are given
  back at once.
- Two hardware threads. Every micro-op and record carries a thread bit, each
  thread has its own ROB index space, and a flush names one thread or both.
  Select stays oldest first over both threads from one age matrix per
  partition, so the issue bounds and the five-cycle corrected-error bound hold
  with two threads. Dispatch has a ready bit and a holding register per thread
  and a park register, so a thread stalled on a miss steps aside for the
  other, and an APB field sets a per-thread reserve of entries in every
  partition. A flush of one thread leaves the other thread's work, kills,
  cancels and branch tags untouched.
- APB error registers with counters, a first-error log and an interrupt, fed
  by error events registered once on their way. The C header is
  `sw/rn_cluster_regs.h`.
- Configurable at compile time: default, `PARAMS=min`, `PARAMS=max`, and the
  layout build (2 ALU partitions, 8 entries in every partition, 96 registers).
  The min build has one thread, where the thread logic reduces away, and the
  others have two.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/microarchitecture.rst`, the register map in `doc/registers.rst`, the
protocol models in `doc/protocol_model.rst` and the design review in
`doc/design_review.rst`.

## Building and testing

The test command is

```
make test
```

which runs every unit testbench and top-level test in `dv/tests/unitlist`
and `dv/tests/testlist`. One case runs as `make test TEST=load_miss_chain
SEED=11`, and `PARAMS=min` or `PARAMS=max` runs the test list in that
configuration. Every run but the `_xinit` tests starts the design from a
random state drawn from its seed. The runs go to the simulator as one batch,
which compiles each build once for the random start and once for the X
start.

The long random tests run three seeds in each build in `make test`, which is
the CI list. `make regress` runs the same lists plus `dv/tests/regresslist`,
which holds the other seeds of the mixed stress tests:

| Test | Seeds in `make test` | Further seeds in `make regress` |
|---|---|---|
| `stress` | 1 to 3 in default, min and max | 4 to 10 in default, min and max |
| `smt_stress` | 1 to 3 (default), 11 to 13 (min), 21 to 23 (max) | 4 to 10 (default), 14 to 20 (min), 24 to 30 (max) |
| `random`, `smt_random`, `smt_flush_random` | all, three in each build | none |

Both targets take `TEST`, `SEED` and `PARAMS` alike and honour
`dv/tests/known_issues`. A listed run that fails does not fail the target.
A listed run that passes is reported as a known issue that now passes, and
does not fail the target either. Other targets:

| Target | What it does |
|---|---|
| `make regress` | The test lists plus the further seeds of `dv/tests/regresslist` (outside CI) |
| `make lint` | Lint and parse of every build, waivers in `rtl/lint/verilator.vlt` |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | The one-line RTL faults of `dv/mutants/table.tsv`, each on a copy |
| `make model` | The protocol models (outside CI) |
| `make coverage` | Line and branch coverage and the test plan's cover points, over the CI list |
| `make formal` | Proofs of the scheduler partition at four entries |
| `make synth` | Synthesis and timing of the full default build (outside CI) |
| `make pnr` | Synthesis, place and route of the layout build, equivalence checks and netlist simulations (outside CI) |
| `make pnr-flow PNR_BUILD=default` | Synthesis, place and route of another build from the same config and SDC, without equivalence checks or netlist simulations (outside CI) |

`.ci/run` runs `make lint`, `make elab`, `make test`, `make formal`,
`make mutants` and `make coverage`, and prints the wall time and the CPU
time of each step and their totals. It must finish within 30 minutes on
eight cores, and its CPU time within what two cores finish in 90 minutes.
CI time of this tree: not yet measured. The tools behind each target, their
versions and notes on them are in `tools/README.rst`.

## Measured results

The figures below come from the make target named with each, run on this
tree. The test figures hold for every seed in `dv/tests/testlist` and
`dv/tests/regresslist`. The
default and max builds have two threads, and the figures of the first table
are measured there with thread 0 alone, so they are the one-thread figures of
the two-thread cluster.

| Figure | Target | default | min | max | Measured by |
|---|---|---|---|---|---|
| Dependent ALU chain, cycles per op | 1 | 1.0 | 1.0 | 1.0 | `make test` (`alu_chain`) |
| Load hit to dependent execute, cycles after the address cycle | 4 | 4 | 4 | 4 | `make test` (`load_hit_use`) |
| Independent ALU issues per cycle over 10,000 cycles | 3.9 (four ALU ports) | 4.00 | 1.58 (two ALU ports) | 4.00 | `make test` (`alu_throughput`) |
| Fill data in the bypass to first dependent execute, cycles | at most 1 | 1 | 1 | 1 | `make test` (`load_miss_chain`) |
| Delay of a consumer by a corrected register error, one register, cycles | at most 5 | 5 | 5 | 5 | `make test` (`ecc_single`) |
| The same, three registers found in one cycle | at most 5 | 5 | 5 | 5 | `make test` (`ecc_three_regs`) |
| The same, an error on every operand read port in one cycle (13, 9 and 13 ports) | at most 5 | 5 | 5 | 5 | `make test` (`ecc_all_ports`) |
| The same, two and three readers of one flipped register in one partition | at most 5 | 5 | 5 | 5 | `make test` (`ecc_readers`) |
| The same, on every port type (ALU, branch, multiply, divide, load, store) | at most 5 | 5 | 5 | 5 | `make test` (`ecc_corr_ports`) |
| Kill output to the first correct-path group taken, cycles | second cycle after resolution | 1 | 1 | 1 | `make test` (`branch_mispredict`) |
| Multiplies per cycle, one stream | | 0.99 | 0.86 | 0.99 | `make test` (`mdu_mix`) |
| Reset release to dispatch ready, cycles | | 28 | 26 | 37 | `make test` |

Two-thread figures, from the default and max builds (the min build has one
thread):

| Figure | Target | default | max | Measured by |
|---|---|---|---|---|
| One thread's dependent ALU chain of 1,000 ops while the other runs in other partitions, cycles per op | 1 | 1.0 | 1.0 | `make test` (`smt_chain_other`) |
| The same while the other thread is flushed 21 to 27 times | 1 | 1.0 | 1.0 | `make test` (`smt_chain_flush`) |
| Delay of a corrected op among 56 to 63 younger eligible ops of the other thread, cycles | at most 5 | 5 | 5 | `make test` (`smt_corr_bound`) |
| Divide with both threads streaming divides and multiplies, margin to the issue bound, cycles | at least 0 | 5 to 8 | 5 to 8 | `make test` (`smt_div_bound`) |
| Longest dispatch wait of one thread while the other is stalled on a long miss with dependents streaming in, reserve set, cycles | | 3 to 4 | 3 to 4 | `make test` (`smt_reserve_stall`) |
| The same with the reserve at zero (the shared scheduler), cycles the other thread is locked out | | 442 to 466 | 442 to 466 | `make test` (`smt_reserve_zero`) |

The kill figure counts from the cycle the kill mask is output, which is the
first cycle after the branch executes, so a group taken one cycle later is
taken in the second cycle after resolution. A corrected load that also gets
a store-forwarding replay completes six cycles late (see the known issues).

| Check | Result | Measured by |
|---|---|---|
| Micro-ops killed in their select cycle on every port type (ALU with a dependent, branch on ALU0 and ALU1, multiply, divide, load hit and miss, store address and data, corrected op), the killed tag handed out again at once, a kill meeting a cancel or a fill notice | pass in default, min and max, every case reached | `make test` (`kill_select`, `kill_reuse`, `kill_cancel`) |
| Error registers one cycle after the event for every kind, saturation, the scrub queue across a flush, a new flip on the corrected path counted once, parity beside two single-bit sources, a scrub whose register is rewritten in each of its cycles | pass in default, min and max | `make test` (`ecc_count_timing`, `apb_regs`, `scrub_flush`, `ecc_corr_new_flip`, `parity_two_single`, `scrub_rewrite`) |
| Mixed stress with every error source at once (misses, fills, replays, single- and double-bit flips, parity errors, mispredicts, flushes, backpressure, APB checks), 10 seeds in each of default, min and max, 20,000 retired micro-ops each | pass, 30 of 30 | `make regress` (`stress`), of which `make test` runs seeds 1 to 3 in each build |
| Two-thread select: every grant the oldest eligible op of either thread, issue bound per op, in a partition of each kind | pass, default and max, 3 seeds each | `make test` (`smt_fair_select`) |
| Dispatch reserve changed over APB while both threads run, a thread holding its limit in 6 to 19 partitions | pass, default and max | `make test` (`smt_reserve_apb`) |
| Flush of one thread in each pipeline position of each port type (58 positions a run) with the other thread's work beside it, and in the cycle of and after a kill, clear, cancel, confirm, fill notice, corrected-path op, divide completion and error event of the other thread, all 16 branch tags in use at the end | pass, default and max | `make test` (`smt_flush_position`, `smt_flush_beside`) |
| A register freed by a one-thread flush handed to the other thread in `F + 2` (36 a run), its value checked by a later reader | pass, default and max | `make test` (`smt_reg_reuse`) |
| Both threads with random work, interleave patterns and one-thread and full flushes, and the mixed stress with both threads (every error source on thread 0, traffic, misses, replays, mispredicts and flushes on both), 10 seeds of `smt_stress` and 3 of the others in each build, each thread to 20,000 retired micro-ops | pass | `make regress` (`smt_random`, `smt_flush_random`, `smt_stress`), of which `make test` runs three seeds of each in each build |
| Line and branch coverage of `rtl/` | 99.8% of lines (2,123 of 2,127), 99.5% of branches (751 of 755), all 23 cover points of the test plan hit | `make coverage` |
| One-line RTL faults (deliberate test bugs) | 32 rows, 30 killed, `m028` waived as equivalent (proved by eqy in all four builds on release 1.0 and in the default build on this tree), `m050` waived as equivalent by a written argument that no tool has checked | `make mutants` |
| Partition proofs, one thread (4 entries, 4-bit tags): valid plus free equals size, issue bound, granted again only after a revert or cancel, released once, never dropped, a write killed in its cycle leaves the entry free | proved (unbounded, abc pdr), ALU, MDU and AGU partitions | `make formal` |
| Partition proofs, two threads (4 entries, 4-bit tags, entries of both threads): the same properties under a flush of either thread or both, the count of each thread, and an entry of the thread not flushed neither freed nor changed by a one-thread flush | proved (unbounded, abc pdr), ALU, MDU and AGU partitions | `make formal` |
| Protocol models: message model, pipeline model with a corrected-path op and grants in their kill cycle | pass, 714,458 and 1,677,320 states; 20 planted model faults caught, two more shown unreachable on the revision before the kill rule and not run since | `make model` |
| Full-size default build, synthesis at 2.5 ns | 624,002 cells, netlist worst slack −443.2 ps (1,859 of 58,256 endpoints failing), layout estimate slack +49.1 ps | `make synth` |
| Layout build (2 ALU partitions, 8 entries, 96 registers), run whole | 308,005 cells, every net routed, 0 router DRC violations, setup slack +323.6 ps (slow) and +975.8 ps (fast), hold slack +50.9 ps (slow) and +19.0 ps (fast) | `make pnr` |
| Layout build, equivalence of the synthesized and the routed netlist to the RTL | equivalent, both | `make pnr` |
| Layout build, synthesized netlist in the simulator | `reset_traffic` from X passes with every control output known, `alu_chain` passes | `make pnr` |

Lint, elaboration, the unit testbenches, every top-level test, the proofs,
the mutants and coverage run in CI. `make pnr` ran the layout build whole,
without the unit-by-unit fallback, on the final RTL of this tree, in 53
minutes on a machine shared with other jobs. `make synth`, `make pnr`,
`make pnr-flow` and `make model` run outside CI.

This tree is release 1.0 with two hardware threads added, and the ID
register reads 1.1 (`0x524E0101`). The synthesis and layout rows and the
protocol models above were measured on release 1.0 with one thread and have
not been run with two threads yet. The partition proofs were run on this
tree, the two-thread ones in a formal build of the package with two threads. The tree misses
these requirement figures, each listed under the known issues with its best
figure:

- The 2.5 ns clock of the full-size default build: best netlist worst slack
  −437.3 ps, layout estimate +49.1 ps (`make synth`). The full-size build has
  not been placed and routed (`make pnr-flow PNR_BUILD=default`).
- The five-cycle bound of a corrected error, for a corrected load that also
  gets a store-forwarding replay: 6 cycles (`make test`, `ecc_corr_ports`).
  Two held-back readers found by reasoning may exceed it too and have no
  figure.
- The five-minute limit of a protocol model: the pipeline model ran 328 s
  (`make model`).
- One op per cycle for a thread's chain while the other thread is flushed:
  one op of 999 completes a cycle late in one row of the coverage build
  (`make coverage`, `smt_chain_flush` seed 3). Every simulator row meets it
  (`make test`).

### Two-thread cover points

The cover module of `make coverage` counts these points beside the 23
earlier ones, and `dv/coverage/summary.py` lists them all. A flush point
counts a request of the ROB that names one thread alone, and an op is placed
by the stage it holds in that request cycle. The hits below come from one build of
the default coverage model of `make coverage` and seed 1 of each of
`smt_flush_position`, `smt_flush_beside`, `smt_fair_select`,
`smt_reserve_stall`, `smt_reserve_apb` and `smt_random`, all six passing.
`make coverage` over the whole list has not been run with them.

| Cover point | Counted when | Hit by |
|---|---|---|
| `c_smt_grant_switch_alu` | Grants of both threads in consecutive cycles in an ALU partition | `smt_flush_position`, `smt_fair_select`, `smt_reserve_stall`, `smt_reserve_apb`, `smt_random` |
| `c_smt_grant_switch_mdu` | Grants of both threads in consecutive cycles in the MDU partition | `smt_flush_position`, `smt_flush_beside`, `smt_fair_select`, `smt_reserve_stall`, `smt_reserve_apb`, `smt_random` |
| `c_smt_grant_switch_agu` | Grants of both threads in consecutive cycles in an AGU partition | `smt_flush_position`, `smt_fair_select`, `smt_reserve_stall`, `smt_reserve_apb`, `smt_random` |
| `c_smt_grant_switch_std` | Grants of both threads in consecutive cycles in the store-data partition | `smt_flush_position`, `smt_fair_select`, `smt_reserve_stall`, `smt_reserve_apb`, `smt_random` |
| `c_smt_held_by_reserve` | A dispatch group held only by the entries kept for the other thread, no group parked | `smt_reserve_stall`, `smt_reserve_apb` |
| `c_smt_group_parked` | A failed dispatch group moved to the park register | `smt_reserve_stall`, `smt_reserve_apb` |
| `c_smt_held_by_claim` | A dispatch group held only by kept entries in a partition that the parked group of the other thread needs | `smt_reserve_stall`, `smt_reserve_apb` |
| `c_smt_flush_alu_sc` | A one-thread flush request with an op of that thread in SC of an ALU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_alu_rr` | A one-thread flush request with an op of that thread in RR of an ALU port | `smt_flush_position` |
| `c_smt_flush_alu_ex` | A one-thread flush request with an op of that thread in EX of an ALU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_alu_r1` | A one-thread flush request with an op of that thread in R1 of an ALU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_mdu_sc` | A one-thread flush request with an op of that thread in SC of the MDU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_mdu_rr` | A one-thread flush request with an op of that thread in RR of the MDU port | `smt_flush_position` |
| `c_smt_flush_mdu_ex` | A one-thread flush request with an op of that thread in EX of the MDU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_mdu_r1` | A one-thread flush request with an op of that thread in R1 of the MDU port | `smt_flush_position` |
| `c_smt_flush_agu_sc` | A one-thread flush request with an op of that thread in SC of an AGU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_agu_rr` | A one-thread flush request with an op of that thread in RR of an AGU port | `smt_flush_position` |
| `c_smt_flush_agu_ex` | A one-thread flush request with an op of that thread in EX of an AGU port | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_agu_r1` | A one-thread flush request with an op of that thread in R1 of an AGU port | `smt_flush_position` |
| `c_smt_flush_std_sc` | A one-thread flush request with an op of that thread in SC of the store-data port | `smt_flush_position` |
| `c_smt_flush_std_rr` | A one-thread flush request with an op of that thread in RR of the store-data port | `smt_flush_position` |
| `c_smt_flush_std_ex` | A one-thread flush request with an op of that thread in EX of the store-data port | `smt_flush_position` |
| `c_smt_flush_std_r1` | A one-thread flush request with an op of that thread in R1 of the store-data port | `smt_flush_position` |
| `c_smt_flush_divider` | A one-thread flush request with a divide of that thread in the divider | `smt_flush_position` |
| `c_smt_flush_rc` | A one-thread flush request with a corrected op of that thread in RC of any port | not hit |
| `c_smt_flush_beside_kill` | A one-thread flush request within a cycle of a kill of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_clear` | A one-thread flush request within a cycle of a clear of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_cancel` | A one-thread flush request within a cycle of a cancel of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_confirm` | A one-thread flush request within a cycle of a confirm of the other thread | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_beside_fill` | A one-thread flush request within a cycle of a fill notice taken of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_corrected` | A one-thread flush request within a cycle of a corrected-path op (select to RC) of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_divide` | A one-thread flush request within a cycle of a divide completion of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_error` | A one-thread flush request within a cycle of an error event of the other thread | `smt_flush_beside` |

## Known issues

Each item that has a test or check is also listed where it lives
(`dv/tests/known_issues`, `dv/mutants/waived`).

- The synthesized netlist of the full-size default build misses 2.5 ns
  (`make synth`). Two attempts were made in the RTL for this release. The
  first took the kill off the pick and the write enables, registered the error
  events, kept the scrub pick off the event path, shortened ALU EX and the
  divider step, and gave dispatch recirculating slots: worst slack −437.3 ps,
  6,097 of 56,269 endpoints failing, layout estimate +4.9 ps. The second drove
  each partition's writes from its own flops, decoded the register-file write
  select per group of words, and shortened the divider fix-up and ALU EX:
  worst slack −443.2 ps, 1,859 of 58,256 endpoints failing, layout estimate
  +49.1 ps. The worst paths of the second run are the wakeup-select loop from
  the load broadcast register of AGU0 into the grant stages, tracker budget
  and slot tables of the ports (−431.6 ps at AGU1, −411.5 ps in `rn_replay`,
  −405.7 ps in `rn_wbsched`, −388.3 ps at ALU0, −383.9 ps at the MDU) and the
  steering and pick of `rn_dispatch` (−443.2 ps from `recirc_op_q`, −410.6 ps
  into `ds2_pick_idx_q`). The load bus drives the tag compare of every entry
  and is left unbuffered in the netlist, which the layout estimate models.
  The best netlist figure is −437.3 ps. The same script gave −839.8 ps for the
  tree before this release on this machine, and the figure moves by 150 to
  250 ps between runs.
- The full-size default build has not been placed and routed. One run of the
  stock flow on the netlist of the first attempt (`make pnr-flow
  PNR_BUILD=default PNR_SYNTH=build/syn`, the layout build's config and SDC)
  took floorplan, tap cells, power grid and pin placement (624,838 instances
  on a 388.9 µm square die at 45% utilization) and stopped in global
  placement after 34 minutes. The kernel stopped it for lack of memory at a
  peak of 6.4 GB of its own, while coverage builds and the layout build shared
  the machine's 23 GB. It had reached iteration 420 with an overflow of 0.18
  and a timing-driven worst slack of −391 ps in placement. It was not run again.
- A load on the corrected path that also gets a store-forwarding replay
  reissues on the corrected path again, because fix bits stay until the entry
  is freed, and completes six cycles late in all (`ecc_corr_ports` prints
  `ecc_replayed_corrected_load_delay_cycles` 6).
- `ecc_corr_shadow` fails in all three builds and is listed. Its cases
  (design-review rows 18 and 22, and a corrected op whose other source comes
  from R1 or R2) cannot be built at the ports, because an entry gets fix bits
  only after every source it has is final. Its correctness checks pass.
- A plain op in the partition of a corrected op can lose up to two select
  cycles without an error of its own, because of the cycle after a corrected
  grant that only fix-bit entries may use. The partition's issue bound counts
  those cycles as closed.
- A run of corrected multiplies takes back every far divider claim, so the
  divider waits for the length of the run, at most the MDU partition's size.
- A reader held back by another effect of the same error can find the
  register still flipped and pay its own five cycles on top, over the bound.
  The scrub of a lone register writes in `S + 6` for an error found by a
  micro-op selected in `S`. Two cases were found by reasoning and have no
  test: a dependent of a clean epoch sibling that also reads the flipped
  register (reissued in `S + 5`, read in `S + 6`, nine cycles late), and a
  held-back reader of one of several registers found in one cycle, which go
  through the queue one a cycle.
- A multiply killed in its select cycle gives back write slot `S + 6`, which
  no later multiply can take, because a multiply reserves the slot six cycles
  after its own select. `kill_select` checks the give-back through the slot
  table, and the MDU unit testbench has the divider take the slot.
- The equivalence checks of `make pnr` leave registers free and take an
  unknown value in the RTL as any value. The netlist simulations run without
  timing, on the synthesized netlist only. `reset_traffic` has no flush, and
  the tests that use the register-file backdoor cannot run on a netlist.
- The hold slack of the layout build at the fast corner is +19.0 ps, on the
  path from the RC to the EX stage register of the store-data port.
- The pipeline model of `make model` ran 328 s in its last run, past the
  five-minute limit, on a machine that gave it about one of its eight cores.
  It has not been cut down. `make model` runs it without its liveness
  property, which was last run by hand on the revision before the kill rule
  (663 s, pass). The models leave out the multiplier and divider, the scrub
  queue, the error counters, the registered flush, double-bit and parity
  errors, register reuse, the register write and the PC request of a grant
  killed in its select cycle (`doc/protocol_model.rst`).
- Every simulator run but the `_xinit` tests starts the design from a random
  two-state value, so checks for unknown values fire only in those tests.
- The two-thread logic has not been through synthesis, layout or the
  protocol models. Its new paths are the per-thread
  flush terms on every entry and stage, the per-thread counts beside the free
  count, and in dispatch the reserve and claim compares and the choice of the
  first stage's next group among the park register, the holding registers and
  rename's offer. Their timing is not measured.
- In a partition of eight entries the reserve is two, and a group of six ALU
  ops puts three in each ALU partition, so the reserve does not keep such a
  group of one thread moving while the other thread fills the ALU partitions
  of the layout build. The default and max sizes are not affected.
- The reserve applies also while the other thread holds nothing, so a
  nonzero `CTRL.RESERVE` lowers the entries one thread alone may use. The
  figures are measured with the reset value 0.
- A register-file error found by an op of a flushed thread in the request
  cycle of its flush still cancels its read epoch, so an ALU op of the other
  thread selected in the same cycle reissues once. Only the cycle after the
  request is kept off the cancel, to keep the raw flush input off the cancel
  vector.
- The testbench's rename keeps offering a refused group until it is taken,
  so a thread whose ready bit is low blocks the other thread's offers. Only
  the dispatch-reserve tests switch threads on a low ready bit. `smt_stress`
  injects register-file and payload errors into thread 0 only, and thread 1
  runs traffic, misses, replays, mispredicts and flushes beside them.
- `smt_chain_flush` seed 3 in the default build fails in the coverage build,
  where op 22 of the 1,000-op chain completes two cycles after its producer
  while the other thread is flushed. The simulator run passes. The cause was
  not found, and the row is listed in `dv/tests/known_issues`.
- `c_smt_flush_rc` was hit by none of the six two-thread tests run on the
  coverage model, so `make coverage` will fail on it. It needs a corrected
  op of the flushed thread in RC. `smt_flush_position` flips no bit and
  `smt_flush_beside` flips only the other thread's sources.
- `smt_div_bound` never reached a divide waiting for its write slot, and
  `smt_flush_position` keeps the other thread's op older than the flushed one,
  so in the MDU, store-data and divider pipelines it is ahead of it rather
  than in the same stage.
- The unit testbenches of dispatch, the partition and the address ports run
  the default build in the test list. Their one-thread runs were made by hand.
- Mutant `m050` (the turn flop of dispatch loading without `choice_valid`)
  is waived as equivalent on a reading of `rtl/rn_dispatch.sv`. No
  equivalence tool was run on it.
- Not built yet: a floating-point partition, fused macro-op entries, a
  pre-scheduler for dependents of long-latency ops, and early register
  release, which the requirements list as later work.

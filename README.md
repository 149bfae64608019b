# Renown-IQ

Renown-IQ is the integer schedule-and-execute cluster of a 6-wide out-of-order
RV64 core, with a floating-point partition and port beside it. It takes up to
six renamed micro-ops a cycle, holds them in nine scheduler partitions until
their operands are ready, issues the oldest ready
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
   | rn_sched_part x9 + rn_payload x9               |          |
   |  ALU0..ALU3  MDU  AGU0  AGU1  STD  FP (3 src)  |  8 broadcast buses
   |  CAM wakeup, age-matrix select             SC  |<---------+----------+
   +------------------------------------------------+          |          |
      | one grant per partition                                 |          |
      v                                                         |          |
   +--------+ +--------+ +--------+ +--------+ +--------------+ |          |
   | rn_alu | | rn_mdu | | rn_agu | | rn_std | | rn_fpu       | RR EX R1 R2+
   |   x4   | | mul div| |   x2   | |        | | FMA, short,  | |
   +--------+ +--------+ +--------+ +--------+ | cvt, div/sqrt| |
      ^   |        ^          ^  |             +--------------+ |
      |   v        |          |  v                    ^  |      |
   +-----------+  +--------------+  +-----------+  +-------------+  +------------+
   | rn_bypass |  | rn_prf x2    |  | rn_replay |  | rn_wbsched  |  | rn_recover |
   | R1 R2 RF  |  | integer, FP  |  | tracker,  |  | write slots |  | kill, APB  |
   +-----------+  | 72-bit SECDED|  | epochs    |  +-------------+  +------------+
                  +--------------+  +-----------+
```

## Features

- 184 scheduler entries in nine partitions (four ALU of 24, MDU of 16, two
  AGU of 20, store data of 16, FP of 16), nine issue ports, eight result
  buses.
- Non-data-capture scheduler: CAM wakeup on eight buses and age-matrix select
  in one cycle, payload RAM with parity read after select.
- One-cycle back-to-back wakeup for ALU ops. The multiplier, loads, fills and
  the divider broadcast ahead of their result by their latency.
- Speculative load wakeup on an assumed L1 hit, with a one-cycle transitive
  cancel and in-place reissue on a miss or a store-forwarding replay.
- 192 x 64-bit integer register file with Hsiao SECDED, 15 read ports, 8
  write ports and a scrub port, and a 128 x 64-bit FP register file with 4
  read ports, 3 write ports and a scrub port of its own. Every register tag
  carries a class bit, so wakeup, cancel, bypass and fix bits work on both
  files alike. A single-bit error is corrected in line: the micro-op
  reissues from its own entry through a correction stage (RC) and completes
  at most five cycles late, for one register or several found in one cycle,
  with the listed cases at six (see the known issues). The corrected reissue
  and the ops its read-epoch cancel returned to waiting go ahead of every
  other op of their partition in select. A load among them may pass a
  pending fill notice where the notice's four cycles allow, a corrected load
  passes the load budget in its first select cycle, and for five cycles after
  the cancel a returned load keeps the budget slot of its squashed grant and
  its port gets the budget first, so contention at the port does not add to
  the five cycles outside the listed cases. An ALU or MDU
  micro-op that a cancel removes after its register read still has its final
  sources checked, so it reissues through the correction instead of reading
  the flipped word again. The scrub engine cleans the array behind it, from a
  queue that keeps one entry per register across flushes. A read in the
  cycle of the scrub's write takes the written word, and an entry whose
  register the scrub has written reissues on the plain path, once per
  source, so a bit that flips back after its scrub still ends on the
  corrected path. Double-bit and payload parity errors complete with the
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
  partition, with the reissues of an error ahead of it, so the issue bounds
  and the five-cycle corrected-error bound hold with two threads. Dispatch has a ready bit and a holding register per thread
  and a park register, so a thread stalled on a miss steps aside for the
  other, and an APB field sets a per-thread reserve of entries in every
  partition. A flush of one thread leaves the other thread's work, kills,
  cancels and branch tags untouched.
- Floating-point partition and port for the RV64 F and D operations that do
  not touch memory. A partition entry has three sources, so an FMA is woken
  by its multiplicands and its addend at once. The FP port has a fully
  pipelined fused multiply-add for S and D (four execute stages, one
  rounding, every rounding mode, subnormals in hardware, tininess after
  rounding), the short ops and every conversion at the same latency, and one
  radix-4 divide and square-root unit with the integer divider's write-slot
  rules. Each FP completion carries its five exception flags. FP loads and
  stores use the AGU and store-data ports, and a single load is NaN-boxed by
  the LSU. Corrected register-file errors on any of the three sources follow
  the MDU port's rules, and errors of either file are counted and logged by
  file.
- APB error registers with counters, a first-error log and an interrupt, fed
  by error events registered once on their way. The C header is
  `sw/rn_cluster_regs.h`.
- Configurable at compile time: default, `PARAMS=min`, `PARAMS=max`, and the
  layout build (2 ALU partitions, 8 entries in every partition, 96 integer
  and 96 FP registers). The FP partition has 16, 8, 32 and 8 entries and the
  FP file 128, 64, 192 and 96 registers in these builds.
  The min build has one thread, where the thread logic reduces away, and the
  others have two.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/microarchitecture.rst`, the register map in `doc/registers.rst`, the
protocol models in `doc/protocol_model.rst`, the full-size timing in
`doc/timing.rst`, the design review in `doc/design_review.rst` and notes on
the FP reference model, benches and tests in `doc/verification.rst`.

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

A unit testbench runs in the build that the define of its `tb.f` names,
which is the max build for dispatch and the default build for the others. A
row of `dv/tests/unitlist` can name another build in a third column, and then
runs from the unit's `tb_<build>.f`. The unit rows are:

| Unit testbench | Seeds in the build of `tb.f` | Seeds in the min build (one thread) | Seeds in the max build |
|---|---|---|---|
| `dispatch` | 1, 2 (max) | 1, 2 | |
| `sched_part` (two-source instances and the three-source FP instance) | 1, 2 (default) | 1, 2 | 1 |
| `agu` (with the store-data port) | 1, 2 (default) | 1, 2 | |
| `alu` | 1, 2 (default) | 1, 2 | |
| `mdu` | 1 to 5, 19 (default) | 1, 2 | |
| `prf` (both register files side by side) | 1, 2 (default) | 1, 2 | |
| `recover` | 1 (default) | none | |
| `fp_exec` (FMA, short ops and conversions, 10,000 ops of each a row) | 1, 2 (default) | 1 | 1 |
| `fdiv` (1,500 divides and square roots a row against a write-slot table) | 1, 2 (default) | 1 | 1 |
| `fpu` (the FP port with its slot table, about 20,000 grants a row) | 1, 2 (default) | 1 | 1 |

A unit row runs alone as `make test TEST=agu SEED=1`, and with `PARAMS=min`
it runs in that build instead.

The long random tests run three seeds in each build in `make test`, which is
the CI list. `make regress` runs the same lists plus `dv/tests/regresslist`,
which holds the other seeds of the mixed stress tests with the seeds of a
wider sweep that once failed, the long FP unit rows and further seeds of the
FP tests, then `make coverage`:

| Test | Seeds in `make test` | Further seeds in `make regress` |
|---|---|---|
| `stress` | 1 to 3 in default, min and max | 4 to 10 in default, min and max, and 39 and 61 in max |
| `smt_stress` | 1 to 3 (default), 11 to 13 (min), 21 to 23 (max) | 4 to 10 and 33 (default), 14 to 20 (min), 24 to 30, 34, 48 and 62 (max) |
| `random`, `smt_random`, `smt_flush_random` | all, three in each build | none |
| `fp_exec`, `fdiv`, `fpu` (unit rows) | as above | seed 11 of each in default: 100,000 checked ops of each FP execute unit, 110,000 divides and square roots of which at least 100,000 must complete and be checked, and every phase of the port bench eight times, which must reach 100,000 checked completions |
| `fp_fma_chain`, `fp_throughput`, `fp_three_wake`, `fp_load_hit_use`, `fp_load_miss_chain`, `fp_ecc`, `fp_slots`, `fp_kill_flush` | one seed in each build | three more seeds in each build |

Both targets take `TEST`, `SEED` and `PARAMS` alike and honour
`dv/tests/known_issues`. A listed run that fails does not fail the target.
A listed run that passes is reported as a known issue that now passes, and
does not fail the target either. Other targets:

| Target | What it does |
|---|---|
| `make regress` | The test lists plus the further seeds of `dv/tests/regresslist`, then `make coverage` (outside CI) |
| `make lint` | Lint and parse of every build, waivers in `rtl/lint/verilator.vlt`, and a check that every RTL and checker file keeps the formatter's layout |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | The one-line RTL faults of `dv/mutants/table.tsv`, each on a copy |
| `make model` | The protocol models (outside CI) |
| `make coverage` | Line and branch coverage and the test plan's cover points, over the CI list, with the points in `dv/coverage/known_not_hit` reported but not failing (outside CI, part of `make regress`) |
| `make formal` | Proofs of the scheduler partition at four entries |
| `make synth` | Synthesis and timing of the full default build (outside CI) |
| `make synth-unit UNIT=rn_fma` | Synthesis and timing of one unit alone under `syn/<unit>.sdc` (outside CI) |
| `make pnr` | Synthesis, place and route of the layout build, equivalence checks and netlist simulations (outside CI) |
| `make synth SYNTH_BUILD=pnr` | The same for another build, here the layout build (outside CI) |
| `make pnr-place PNR_BUILD=default` | Synthesis, then the stock flow through global placement, resizing, detailed placement and the timing repair after placement, with the setup slack and worst paths after that repair (outside CI) |
| `make pnr-flow PNR_BUILD=default` | Synthesis, place and route of another build from the same config and SDC, without equivalence checks or netlist simulations (outside CI) |

`.ci/run` runs `make lint`, `make elab`, `make test`, `make formal` and
`make mutants`, and prints the wall time and the CPU time of each step and
their totals. It must finish within 30 minutes on eight cores, and its CPU
time within what two cores finish in 90 minutes. The last `.ci/run` of this
tree, on a clean clone with an empty HOME and eight cores with nothing else
running, passed in 14.7 minutes and 98.4 CPU minutes: lint 56 s, elab 4 s,
test 571 s, formal 133 s and mutants 114 s (2.9, 0.2, 72.3, 10.3 and 12.7
CPU minutes). That is within both limits. A run of the same code an hour
earlier on the same machine took 12.5 minutes and 82.8 CPU minutes. The test step had 362 runs pass and
the 9 listed runs fail as listed, and the mutant step 82 rows killed and the
two waived. The tree before this change took 29.4 minutes and 201.0 CPU
minutes, over the CPU limit, on another machine of the same kind and with
fewer runs in each step, so the figures depend on the machine more than on
the tree. `make coverage` is not part of it. With the FP
partition its Verilator models take about 2 GB a compile and a model of
the FP port bench alone compiles for over half an hour, so it runs in
`make regress` as a release-time run. An earlier state of this tree ran
`.ci/run` without the second and third seeds of the long random tests in
10.2 minutes and 55.3 CPU minutes on a quiet machine. Runs beside other
work cost more CPU time as well as wall time: the same test step took 153.7
CPU minutes on a heavily loaded machine and 38.4 on a quiet one.
The tools behind each target, their
versions and notes on them are in `tools/README.rst`.

## Measured results

The figures below come from the make target named with each, run on this
tree. The test figures hold for every seed of `dv/tests/testlist`, which a
`.ci/run` of this tree ran. The test part of `make regress` (the test lists
and `dv/tests/regresslist`, without `make coverage`) ran on this tree with
eight jobs in 14 minutes 56 seconds: 482 of its 495 runs passed, the 12
listed runs failed as listed, and `smt_stress` seed 8 of the default build
failed on the stress model's own blocking of flipped registers, which is now
listed (see the known issues). Seed 52 of `smt_stress` in the min build,
listed before, passed and has left the list. On the tree before urgent
select the same part ran in 46 minutes 9 seconds with seven jobs on a
slower machine, with 454 of its 471 runs passing and the 17 listed runs
failing as listed. An
earlier run of the test part, under a load average of 12
to 38, took 1 hour 46 minutes, and 37 long random runs (`stress`,
`smt_stress`, `random_xinit`) reached the limit of 300 seconds a run. Each of
the 37 passed when run alone with the same seed and build, in 30 to 56
seconds. `make coverage JOBS=4` ran on the tree before urgent select beside other work in 65.4
minutes and failed, because the Verilator model of the FP port's unit bench
did not compile within its limit of 2,400 s, so that bench's two rows were
not counted. The other 313 runs passed and 7 listed runs failed as listed,
and over them the coverage of `rtl/` is 99.1% of lines and 97.8% of branches
and every one of the 99 cover points of the test plan is hit.
The default and max builds have two threads, and the figures of the first table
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
| The same, a corrected load that also gets a store-forwarding replay | at most 5 | 5 | 5 | 5 | `make test` (`ecc_corr_ports`, `ecc_bound_replay`) |
| The same, the dependent of a clean epoch sibling that also reads the flipped register | at most 5 | 5 | 5 | 5 | `make test` (`ecc_bound_sibling`) |
| The same, a held-back reader of one of three registers found in one cycle | at most 5 | 5 | 5 | 5 | `make test` (`ecc_bound_queued`) |
| The same, a reader that the epoch cancel removes in register read or execute, two and three registers found in one cycle | at most 5 | 5 | 5 | 5 | `make test` (`ecc_held_back`) |
| The same, an ALU or multiply dependent of a missed load removed in execute, fill notice in the cancel cycle, the next or later | at most 5 | 2, 1, 1 | 2, 1, 1 | 2, 1, 1 | `make test` (`ecc_held_back`) |
| The same, removed in register read, fill notice in the cancel cycle (selected again at once), the next or later | at most 5 | 5, 2, 1 | 5, 2, 1 | 5, 2, 1 | `make test` (`ecc_held_back`) |
| The same, a reader kept out of select past the revert of another error by port contention, two and three registers | at most 5 | 6 | 6 | 6 | `make test` (`ecc_held_back_after_revert`, listed) |
| The same, a reader kept out of select past that revert by a second source | at most 5 | 4 | 2 | 4 | `make test` (`ecc_held_back_after_revert`, listed) |
| The same, the erring ALU op's dependent that reads the same flipped register, a lone register | at most 5 | 5 | 5 | 5 | `make test` (`ecc_bound_dependent`) |
| The same, that dependent with two or three registers found in one cycle | at most 5 | 6 | 6 | 6 | `make test` (`ecc_bound_dependent_queued`, listed) |
| The same, a corrected reissue and its dependent with an older op of its partition eligible in the reissue's select cycle, one register | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_alu`) |
| The same, the reader and three levels of dependents in its partition with that older op | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_chain`) |
| The same, the reader's dependent in another ALU partition, where an older op becomes eligible in the dependent's first select cycle | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_other`) |
| The same, a corrected load with a fill notice refused in its select cycle, one register | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_load`) |
| The same, a corrected load after loads on both AGU ports in the three cycles before its select cycle, and fill notices around it | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_budget`) |
| The same, four corrected loads selected in four consecutive cycles on one AGU port with a fill notice pending, each load | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_notice_chain`) |
| The same, a load that the reader's read-epoch cancel returned to waiting, with six younger loads filling `A + 1` of its port around its wake cycle and fill notices at age 0, 1 and 2 there | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_epoch_notice`) |
| The same, with the younger loads of both AGU ports taking the load budget while it waits | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_epoch_budget`) |
| The same, a returned load that older loads kept from its first grant, with the other AGU port streaming loads | at most 5 | 5 | 5 | 5 | `make test` (`ecc_contend_epoch_late`) |
| The same, two returned loads of two readers one cycle apart on one port, after three plain hits there and with a fill notice first offered in the first one's wake cycle | at most 5 | 6 | 5 | 6 | `make test` (`ecc_contend_epoch_pair`, listed in default and max) |
| Fill notice, first offer to take, worst in the returned-load tests, cycles | at most 4 | 4 | 3 | 4 | `make test` (`ecc_contend_epoch_notice`, `ecc_contend_epoch_pair`) |
| The same, a miss cancelling a corrected issue, against the run without the flip | at most 5 | 1 | 1 | 1 | `make test` (`ecc_bound_miss`) |
| A bit that flips back after each scrub: a reader of two such registers, and the second of two readers of one, cycles late (one return to the plain path, then the corrected path) | at most 9 (the test's bound) | 9 | 9 | 9 | `make test` (`scrub_reflip`, `scrub_reflip_lone`) |
| Kill output to the first correct-path group taken, cycles | second cycle after resolution | 1 | 1 | 1 | `make test` (`branch_mispredict`) |
| Multiplies per cycle, one stream | | 0.99 | 0.86 | 0.99 | `make test` (`mdu_mix`) |
| Error event naming a flipped register to its scrub write, worst of a run, cycles | | 6 | 6 | 5 to 7 | `make test` (`stress`, `smt_stress`) |
| Reset release to dispatch ready, cycles (both register files cleared) | | 43 | 22 | 64 to 65 | `make test` |

FP partition figures, measured in every seed and build of the FP tests of the
test list. Only `fp_slots` and `fp_kill_flush` run both threads of the default
and max builds, and the other FP tests run thread 0 alone:

| Figure | Target | default | min | max | Measured by |
|---|---|---|---|---|---|
| Dependent FMA chain of 1,000 with the result as addend, then as multiplicand, cycles per FMA | one FMA latency (4) | 4.0, 4.0 | 4.0, 4.0 | 4.0, 4.0 | `make test` (`fp_fma_chain`) |
| Independent FMA issues per cycle on the FP port over 10,000 cycles | at least 0.95 | 1.00 | 0.80 (eight FP entries, listed) | 1.00 | `make test` (`fp_throughput`) |
| FMA whose three sources are woken by three buses in one cycle, or the last one closed in the second dispatch stage, cycles to select | 1 | 1 | 1 | 1 | `make test` (`fp_three_wake`) |
| FP load hit to dependent FMA execute, cycles after the address cycle | 4 | 4 | 4 | 4 | `make test` (`fp_load_hit_use`) |
| Fill data in the bypass to first dependent FMA execute, missed addend or multiplicand, cycles | at most 1 | 1 | 1 | 1 | `make test` (`fp_load_miss_chain`) |
| Delay of an FP op by a corrected error on each of its three sources, on all three and on its integer source, cycles | at most 5 | 5 | 5 | 5 | `make test` (`fp_ecc`) |
| FP divide or square root beside an FMA stream with corrected FMAs, select to completion, cycles | at most 32 (D), 18 (S) | 32 | 32 | 32 | `make test` (`fp_slots`) |
| Compare, move and sign injection of one thread among FMAs of the other, wait to grant, cycles (bound: older ready entries) | within the bound | 8 | 1 | 11 | `make test` (`fp_slots`) |
| One-thread flushes with that thread's FP ops in every FP port stage and the divider, the other thread's FMAs waiting | all pass, 6 a run | 6 | 6 | 6 | `make test` (`fp_kill_flush`) |
| FP results and flags against the reference model, every rounding mode | bit for bit | pass | pass | pass | `make test` (units `fp_exec`, `fdiv`, `fpu`, the FP tests and the FP share of the random tests), `make regress` (seed 11 of the units: 100,000 checked ops of each FP execute unit, 102,528 checked divides and square roots, 116,827 checked completions of the port) |

Two-thread figures, from the default and max builds (the min build has one
thread):

| Figure | Target | default | max | Measured by |
|---|---|---|---|---|
| One thread's dependent ALU chain of 1,000 ops while the other runs in other partitions, cycles per op | 1 | 1.0 | 1.0 | `make test` (`smt_chain_other`) |
| The same while the other thread is flushed 22 to 25 times | 1 | 1.0 | 1.0 | `make test` (`smt_chain_flush`) |
| Delay of a corrected op among 53 to 61 younger eligible ops of the other thread, cycles | at most 5 | 5 | 5 | `make test` (`smt_corr_bound`) |
| Divide with both threads streaming divides and multiplies, margin to the issue bound, cycles | at least 0 | 5 | 5 | `make test` (`smt_div_bound`) |
| Short divide whose own slot a multiply of the other thread holds, cycles past that slot (4 or 5 such divides a run) | at most 5 | 3 to 4 | 3 to 4 | `make test` (`smt_div_bound`) |
| Longest dispatch wait of one thread while the other is stalled on a long miss with dependents streaming in, reserve set, cycles | | 4 to 5 | 5 to 7 | `make test` (`smt_reserve_stall`) |
| The same with the reserve at zero (the shared scheduler), cycles the other thread is locked out | | 460 to 472 | 432 to 441 | `make test` (`smt_reserve_zero`) |

The kill figure counts from the cycle the kill mask is output, which is the
first cycle after the branch executes, so a group taken one cycle later is
taken in the second cycle after resolution.

| Check | Result | Measured by |
|---|---|---|
| Micro-ops killed in their select cycle on every port type (ALU with a dependent, branch on ALU0 and ALU1, multiply, divide, load hit and miss, store address and data, corrected op), the killed tag handed out again at once, a kill meeting a cancel or a fill notice | pass in default, min and max, every case reached | `make test` (`kill_select`, `kill_reuse`, `kill_cancel`) |
| Error registers one cycle after the event for every kind, saturation, the scrub queue across a flush, a new flip on the corrected path counted once, parity beside two single-bit sources, a scrub whose register is rewritten in each of its cycles | pass in default, min and max | `make test` (`ecc_count_timing`, `apb_regs`, `scrub_flush`, `ecc_corr_new_flip`, `parity_two_single`, `scrub_rewrite`) |
| A reader on the store-data, ALU, load and multiply ports whose execute cycle falls in each cycle from three before to four after the scrub's write of its flipped register, found first by another port | pass in default, min and max, every port four cycles late where the write falls in its execute cycle or the next, five where it falls later, on time where it falls earlier | `make test` (`scrub_revert`) |
| A store whose address half finds a flip on its base while older stores hold its data half back, so that the data half reads the same register in the scrub's write cycle or later | pass in default, min and max, CNT_CORR counting the register once, for the address half only | `make test` (`scrub_revert`) |
| Mixed stress with every error source at once (misses, fills, replays, single- and double-bit flips, parity errors, mispredicts, flushes, backpressure, APB checks), 10 seeds in each of default, min and max, 20,000 retired micro-ops each | seeds 1 to 3 of each build pass on this tree in `make test`, and seeds 4 to 10 of each build and seeds 39 and 61 of max pass in `make regress` on this tree | `make test` (`stress`), `make regress` for the other seeds |
| Seeds 31 to 60 of `stress`, `smt_stress`, `random`, `smt_random` and `smt_flush_random` in default, min and max, and 61 to 70 of the stress tests in default and max (490 runs) | 482 passed on the tree before the fixes of this release. The eight failures were the store-data checker's revert rule (five seeds), the stress model's count of a store's second reader (two seeds) and seed 39's missing case. With the fixes, each failing seed but 39 passes when run alone, and 39, listed then, passes in `make regress` on this tree | the test runner's batch on a list of these seeds, then `make test TEST=… SEED=… PARAMS=…` for each failing seed |
| Two-thread select: every grant the oldest eligible op of either thread, issue bound per op, in a partition of each kind | pass, default and max, 3 seeds each, every round with consumers waiting on grants of the other thread | `make test` (`smt_fair_select`) |
| Dispatch reserve changed over APB while both threads run, a thread holding its limit in 12 to 18 partitions (default) and 6 to 8 (max) | pass, default and max | `make test` (`smt_reserve_apb`) |
| Flush of one thread in each pipeline position of each port type (58 to 60 positions a run, corrected-path ops in RC among them) with the other thread's work beside it, and in the cycle of and after a kill, clear, cancel, confirm, fill notice, corrected-path op, divide completion and error event of the other thread, all 16 branch tags in use at the end | pass, default and max | `make test` (`smt_flush_position`, `smt_flush_beside`) |
| Flush of one thread from SC to R1 of a multiply, a store and a divide (21 positions a run), with an op of the other thread eligible in the same cycle and granted one stage behind, a divide of the other thread waiting for the divider, and the two store addresses in one stage of the two address ports | pass, default and max, every position reached | `make test` (`smt_flush_position`) |
| A register freed by a one-thread flush handed to the other thread in `F + 2` (36 a run), its value checked by a later reader | pass, default and max | `make test` (`smt_reg_reuse`) |
| A multiply of one thread flushed at every offset from its dispatch through one cycle past its completion, the MDU write-slot table empty from `F + 2` to `F + 7` of each flush | pass, default and max | `make test` (`smt_flush_slot`) |
| Both threads with random work, interleave patterns and one-thread and full flushes, and the mixed stress with both threads (every error source, traffic, misses, replays, mispredicts and flushes on both), 10 seeds of `smt_stress` and 3 of the others in each build, each thread to 20,000 retired micro-ops | every seed of the test list passes on this tree in `make test`, and the further seeds of `smt_stress`, with errors on both threads, and of `smt_random` pass in `make regress` on this tree, but for seed 8 of `smt_stress` in the default build (listed) | `make test` (`smt_random`, `smt_flush_random`, `smt_stress`), `make regress` for the further seeds |
| Line and branch coverage of `rtl/`, and the cover points of the test plan | 99.1% of lines (3,372 of 3,403), 97.8% of branches (1,348 of 1,378), all 99 cover points hit, `dv/coverage/known_not_hit` empty, over 313 passing runs of the CI list, on the tree before urgent select (not run on this tree). The run failed, because the model of the FP port's unit bench did not compile within 2,400 s, so its two rows are not counted. On the integer tree before the FP partition: 99.7% of lines and 99.0% of branches | `make coverage` |
| One-line RTL faults (deliberate test bugs), ten of the rows on the two-thread logic, six on the entry hold, the scrub notice and the check-only records, eighteen on the FP logic, five on the urgent select and the load-port passes, and sixteen on the notice age, the kept charge, the returned-load window and the thresholds | 84 rows, 82 killed, `m005` and `m050` waived as equivalent on eqy proofs. `m011`, `m018`, `m028`, `m042` and `m077` left when the partition's per-source lines became a loop over two or three sources and the register status covered both files, `m020` when the store-data port read either file, and `m036`, `m039` and `m041` when the scrub queue moved into a module of its own per file. `m078` to `m086` were drawn in their place and `m087` to `m096` on the FP units and port. The FP units joined the mutant step only with `m097` to `m104`, which were drawn one FP area at a time: three-source ready, the class compare of tags, the FP slot table, the FP divider's slot claim, the third-source read of dispatch, the flags and the FP file's scrub. Of these eight, a bound checker assertion of the write-slot table catches `m100` and the testbench checks catch the rest. `m083` moved to `ecc_corr_ports`, whose corrected store data reaches its line. `m005` became equivalent when the all-ones tag left both files, and its proof covers the steering alone, in the default, min, max and pnr builds, with DS2 destination tags inside their files. `m105`, `m106` and `m110` to `m112`, on the blocker rows, the load eligibility terms, the epoch mark and the budget reservation, and `m113` to `m128` are killed by the partition and AGU unit benches. `m107` to `m109` left when the notice age and the kept charge rewrote their lines. `m123` counts the returned-load window down instead of up, which still ends it after five cycles, so only the partition checker's assertion on the window's age kills it | `make mutants`, `dv/mutants/equiv/prove.py` |
| Partition proofs, one thread (4 entries, 4-bit tags with the class bit): valid plus free equals size, issue bound (cycles with an urgent grant count as closed for a plain entry), no plain grant while an urgent entry is eligible, every grant the oldest eligible entry of its urgency, the epoch mark set and cleared as specified, the fresh window, its age and the kept charge of a returned load against an abstract model, a fresh load never issued, granted again only after a revert or cancel, released once, never dropped, a write killed in its cycle leaves the entry free | proved (unbounded, abc pdr), ALU, MDU and AGU partitions and the three-source FP partition | `make formal` |
| Partition proofs, two threads (4 entries, 4-bit tags with the class bit, entries of both threads): the same properties under a flush of either thread or both, the count of each thread, and an entry of the thread not flushed neither freed nor changed by a one-thread flush | proved (unbounded, abc pdr), ALU, MDU and AGU partitions and the three-source FP partition | `make formal` |
| Protocol models: message model, pipeline model with a corrected-path op and grants in their kill cycle, a two-thread pipeline model with a flush per thread, and an FP pipeline model with a three-source consumer of two loads and an FMA | pass, 1,348,708, 274,715 and 177,730 states for the message, two-thread and FP models, the longest 154 s, 5 min 47 s in all with two threads per verifier (`MODEL_THREADS=2`) on a shared eight-core machine, on the models before urgent select, which these three keep. The pipeline model with urgent select, the notice age, the budget reservation and the five-cycle window of a returned load (kept charge, threshold choice): pass, 355,895 states, 42.8 s with two threads (`MODEL_THREADS=2 model/run.sh build_model cancel_pipe`) | `make model` |
| Protocol model copies outside `make model`: liveness of the pipeline, two-thread and FP models, and the pipeline model with two tracker slots | pass, 482,162, 549,420, 355,457 and 443,122 states on the models before urgent select. On this tree's pipeline model the two-slot copy passes with 668,319 states in 77 s and the liveness copy with 711,782 states in 244 s (two threads, liveness pass on one), and the other liveness copies were not run again | `model/run.sh --liveness`, `model/run.sh --two-slot` |
| Planted protocol model faults (deliberate test bugs) | 35 caught, two more shown unreachable at exactly the pipeline model's states, on the models before urgent select. Of the three rows added with it, two are caught and the one that drops the budget reservation is not (listed). On this tree's pipeline model and its two copies all rows were run. Of the five added with the notice age and the kept charge, one is caught by a property, two only by cover points and two are not caught (listed). Of the four on the returned-load window, the two whose window or kept charge never ends are caught by the watchdog, both through the kept charge, the one that reverses the threshold choice only by a cover point, and the one that makes a load fresh while it stays issued reaches no new state. A fresh bit that alone never ends is not caught (listed). The closed-cycle row is caught on the corrected op's S + 4 check, and the two-slot reservation row is still not caught | `model/run.sh --faults` |
| Full-size default build with the FP partition, synthesis at 2.5 ns, RTL before urgent select (not run on this tree) | 884,234 cells, netlist worst slack −731.2 ps before any repair (4,560 of 85,149 endpoints failing; dispatch's credit check −731.2 ps, the FMA's last stage into R1 −700.3 ps), layout estimate slack +4.4 ps; 16 min 27 s with four threads on a shared machine | `make synth` |
| The FP units alone at 2.5 ns: FMA (four stages), short ops, conversions, divide and square root | netlist −287.0, −54.6, −221.4 and −294.3 ps before repair, layout estimate 0.0, +53.6, +34.7 and +15.3 ps | `make synth-unit UNIT=rn_fma` (and `rn_fp_short`, `rn_fp_cvt`, `rn_fdiv`) |
| Integer tree before the FP partition, synthesis at 2.5 ns | 655,119 cells, netlist worst slack −497.7 ps before any repair, layout estimate slack +10.9 ps | `make synth` |
| Integer tree before the FP partition, after global placement, resizing, detailed placement and the timing repair after placement, layout build's config and SDC | 795,071 cells after repair; setup slack +415.5 ps at the slow corner and +995.0 ps at the fast corner, no failing endpoint. Not run on this tree | `make pnr-place PNR_BUILD=default` |
| Layout build with the FP partition, synthesis at 2.5 ns, two threads | 417,068 cells, netlist worst slack −628.8 ps before any repair (1,658 of 45,390 endpoints failing; dispatch and the FP port), layout estimate slack +1.5 ps | `make pnr` |
| Layout build (2 ALU partitions, 8 entries in every partition, 96 integer and 96 FP registers) with the FP partition, two threads, run whole | 534,687 cells, every net routed, 0 router DRC violations, setup slack +80.4 ps (slow) and +890.9 ps (fast), hold slack +28.4 ps (slow) and +15.1 ps (fast), with no clock uncertainty, derate or repair margin in the constraints; 17 min 54 s with six threads, layout peak memory 7.1 GB | `make pnr` |
| Layout build, equivalence of the synthesized and the routed netlist to the RTL | equivalent, both (191 s and 174 s) | `make pnr` |
| Layout build, synthesized netlist in the simulator | `reset_traffic` from X passes with every control output known (5 s), `alu_chain` passes (123 s). No FP op runs on the netlist | `make pnr` |

Lint, elaboration, the unit testbenches, the top-level tests of the test
list, the proofs and the mutants run in CI, and the further seeds and
coverage in `make regress`. `make pnr JOBS=6`
ran the layout build with the FP partition whole, without the unit-by-unit
fallback, with two threads, on the RTL of this tree, in 17 minutes 54 seconds
on an eight-core machine with one two-thread model check beside it. The
layout was made anew from this RTL, with no patch of an earlier layout, so
the tree holds no engineering-change scripts. The tree before this change
took 36 minutes 2 seconds and the tree before urgent select 16 minutes 22
seconds for the same run, and three runs of the latter on the machine loaded
by other jobs did not finish, for lack of memory (see the known issues).
`doc/timing.rst` gives each step's time. `make synth`, `make pnr`,
`make pnr-flow` and `make model` run outside CI.

This tree is release 1.1 (release 1.0 with two-way SMT, per-thread flush
and fair select, and the ID register reads 1.1, `0x524E0101`) with the
corrected-error and placement work that follows it and the floating-point
partition: three-source entries, the FP register file, the FP port with its
FMA, short ops, conversions and divide and square-root unit, FP loads and
stores, and errors counted and logged by file. The rows above were measured on
this tree, with two threads in the default and max builds, except where a row
says otherwise. This tree misses these requirement figures, each listed
under the known issues with its best figure:

- The five-cycle bound of a corrected error, for a reader that first reads
  its register after the revert of another error, and for the dependent of
  an erring ALU op that reads the same flipped register, both when two or
  three registers are found in one cycle: 6 cycles (`make test`,
  `ecc_held_back_after_revert` and `ecc_bound_dependent_queued`).
- The same bound for two loads that epoch cancels returned to waiting on
  one port in consecutive cycles, with three plain hits before them and a
  fill notice first offered between them: 6 cycles (`make test`,
  `ecc_contend_epoch_pair`, listed in the default and max builds).
- The same bound, by reasoning and with no test, for two error reissues of
  one partition that become eligible two cycles apart when two or three
  registers are found in one cycle (one of them six or seven cycles late),
  and for the other cases the interface lists under register-file errors.
- The five-minute limit of a protocol model, for the liveness pass of the
  two-thread pipeline model: 431 s on a shared machine
  (`model/run.sh --liveness`), which therefore runs outside `make model`.
- Independent FMAs at 0.95 issues per cycle in the min build: 0.80
  (`make test`, `fp_throughput`, listed).

The integer tree before the FP partition met 2.5 ns at both corners after
placement and repair. The build with the FP partition, on the RTL before
urgent select, meets it by the layout estimate of synthesis (+4.4 ps), and
its synthesized netlist, taken before any repair, has a worst slack of
−731.2 ps. The full-size build of this tree's RTL has not been synthesized. Its placement has not been run,
so whether it meets the clock after placement and repair is not known. The
layout build with the FP partition meets 2.5 ns at both corners after
routing (`make pnr`, +80.4 ps setup at the slow corner), from a synthesized
netlist that missed by 628.8 ps before repair.

### Two-thread cover points

The cover module of `make coverage` counts these points beside the 23
earlier ones, and `dv/coverage/summary.py` lists them all. A flush point
counts a request of the ROB that names one thread alone, and an op is placed
by the stage it holds in that request cycle. The hits below come from one build of
the default coverage model of `make coverage` and seed 1 of each of
`smt_flush_position`, `smt_flush_beside`, `smt_fair_select`,
`smt_reserve_stall`, `smt_reserve_apb` and `smt_random`, all six passing.
`make coverage` over the whole CI list hits every point, `c_smt_flush_rc` 18
times through the corrected-path rounds of `smt_flush_position`.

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
| `c_smt_flush_rc` | A one-thread flush request with a corrected op of that thread in RC of any port | `smt_flush_position` |
| `c_smt_flush_beside_kill` | A one-thread flush request within a cycle of a kill of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_clear` | A one-thread flush request within a cycle of a clear of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_cancel` | A one-thread flush request within a cycle of a cancel of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_confirm` | A one-thread flush request within a cycle of a confirm of the other thread | `smt_flush_position`, `smt_flush_beside` |
| `c_smt_flush_beside_fill` | A one-thread flush request within a cycle of a fill notice taken of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_corrected` | A one-thread flush request within a cycle of a corrected-path op (select to RC) of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_divide` | A one-thread flush request within a cycle of a divide completion of the other thread | `smt_flush_beside` |
| `c_smt_flush_beside_error` | A one-thread flush request within a cycle of an error event of the other thread | `smt_flush_beside` |

### FP cover points

The cover module counts these points beside the others, and
`dv/coverage/summary.py` lists them all. The bus is a register, so an entry
compares a tag in the cycle after its launch and can be selected in that
cycle, and a wakeup point names the buses of the grant's own cycle. An entry
that the second dispatch stage wrote in the cycle before was closed there by
the buses of that cycle. The tests named below hit each point in Verilator
coverage models of the default, min and max builds run on the rows of the FP
tests, and `make coverage` over the CI list hits every point (its run failed
only on the compile of the FP port bench, see Known issues). The two-thread
points are hit in the default and max builds only.

| Cover point | Counted when | Hit by |
|---|---|---|
| `c_smt_grant_switch_fp` | Grants of both threads in consecutive cycles in the FP partition | `fp_slots`, `fp_kill_flush` |
| `c_fp_three_buses_one_cycle` | An FMA granted in the cycle its entry finds its three sources on three different buses | `fp_three_wake` (12 a run in each build) |
| `c_fp_three_buses_in_ds2` | An FMA granted in the cycle after the second dispatch stage wrote it and found its three sources on three different buses | `fp_three_wake` (3 a run in each build) |
| `c_fp_chain_addend` | An FMA granted in the cycle its addend is on the FP port's bus | `fp_fma_chain`, `fp_three_wake` |
| `c_fp_chain_multiplicand` | An FMA granted in the cycle a multiplicand is on the FP port's bus | `fp_fma_chain`, `fp_three_wake`, `fp_load_miss_chain`, `fp_kill_flush` |
| `c_fp_port_full` | FP grants in seven consecutive cycles, so that every stage from select to R1 holds an FP op | `fp_throughput`, `fp_slots`, `fp_kill_flush` |
| `c_fp_load_hit_use` | An FP op granted in the cycle a load's speculative broadcast of one of its sources is on a load bus | `fp_load_hit_use`, `fp_three_wake`, `fp_load_miss_chain`, `fp_ecc`, `fp_kill_flush` |
| `c_fp_woken_by_fill` | An FP op granted in the cycle after the fill notice of one of its sources was taken | `fp_load_miss_chain`, `fp_ecc`, `fp_kill_flush` |
| `c_fp_grant_cancelled_by_miss` | An FP grant under a load's shadow reverted by a cancel of that load within three cycles | `fp_load_miss_chain`, `fp_ecc`, `fp_kill_flush` |
| `c_fp_addend_miss_reverted` | The same for an FMA whose addend alone was woken under a shadow, reverted by a miss | `fp_load_miss_chain` |
| `c_fp_corrected_op` | A corrected FP op completes without a machine check | `fp_ecc`, `fp_slots` |
| `c_fp_corrected_fma` | The same for an FMA | `fp_ecc`, `fp_slots` |
| `c_fp_corrected_three_sources` | The same for an FMA with all three sources corrected | `fp_ecc` |
| `c_fp_single_error_fp_file` | The FP port finds a single-bit error in a word of the FP file | `fp_ecc`, `fp_slots` |
| `c_fp_single_error_source1` | The same on source 1 | `fp_ecc`, `fp_slots` |
| `c_fp_single_error_source2` | The same on source 2 | `fp_ecc`, `fp_slots` |
| `c_fp_single_error_source3` | The same on source 3, the addend | `fp_ecc`, `fp_slots` |
| `c_fp_single_error_int_source` | The FP port finds a single-bit error in its integer source | `fp_ecc` |
| `c_fp_double_error` | The FP port reports a double-bit error | `fp_ecc` |
| `c_fp_parity_error` | The FP port reports a payload parity error | `fp_ecc` |
| `c_fp_scrub_fp_file` | The scrub writes a corrected word into the FP file | `fp_ecc`, `fp_slots` |
| `c_fp_corrected_after_pipelined` | A corrected pipelined FP op granted in the cycle after a plain one (design-review row 48) | `fp_slots` |
| `c_fp_short_after_other_fma` | A compare, move, sign injection, minimum, maximum or FCLASS granted in the cycle after an FMA of the other thread (design-review row 49) | `fp_slots` (default and max) |
| `c_fp_divide_past_reserved_slot` | The FP divider claims a slot beyond the corrected offset while the three slots three to five cycles ahead are reserved (design-review row 52) | `fp_slots` (default and max) |
| `c_fp_killed_grant` | An FP grant killed in its select cycle | `fp_kill_flush` |
| `c_fp_flush_full_port` | A one-thread flush with that thread's FP ops granted in each of the seven cycles from select to R1 | `fp_kill_flush` (default and max) |
| `c_fp_flush_divider` | A one-thread flush with the FP divider busy | `fp_kill_flush` (default and max) |

## Known issues

Each item that has a test or check is also listed where it lives
(`dv/tests/known_issues`, `dv/mutants/waived`).

- The synthesized netlist of the full-size default build, taken before any
  repair, misses 2.5 ns: worst slack −731.2 ps with the FP partition on the
  RTL before urgent select (`make synth`), after −497.7 ps on the integer
  tree before it. It was not run again on this tree's RTL, whose layout
  build meets the clock after routing. Its worst
  paths are dispatch's credit check, the FMA's last stage into R1, the FP
  divider's rounding and the scrub queues' picks, and `doc/timing.rst` gives
  the worst path of every unit. The layout estimate of synthesis meets the
  clock (+4.4 ps). The integer tree met 2.5 ns at both corners after
  placement and the timing repair (+415.5 ps slow,
  `make pnr-place PNR_BUILD=default`), but that run has not been made with
  the FP partition, so the placed timing of this tree is not known. No clock
  tree or routing was run on the full-size build.
- The FP units alone meet 2.5 ns by the layout estimate only, and each
  misses in its netlist before repair (`make synth-unit`). The FMA's
  estimate is 0.0 ps, because synthesis spends spare time on area, and the
  same RTL also met by the estimate at 1.4 ns.
- Two cases miss the five-cycle bound of a corrected error by one cycle,
  both only when two or three registers are found in one cycle, so that the
  one scrub port writes the micro-op's own register after it reads it. A
  reader that older ops of its partition or a second source keep out of
  select until after the epoch revert of another error pays that revert and
  then its own error, 6 cycles (`ecc_held_back_after_revert`, listed in all
  three builds). The dependent of an erring ALU op that reads the same
  flipped register is woken by the erring op's late launch and takes the
  corrected path, 6 cycles (`ecc_bound_dependent_queued`, listed in all
  three builds). Writing the corrected word back through the idle write
  port of the squashed op would meet the second case and was not built. By
  reasoning, with no test, a corrected load replayed by forwarding while the
  scrub queue is busy with other registers is 6 cycles late too.
- The reader and the dependents that the read-epoch cancel returned to
  waiting go ahead of plain ops, and a returned load passes a pending fill
  notice and the load budget where the notice's bound allows, but the
  interface lists cases they do not cover. One is tested: two loads that
  epoch cancels of one register return to waiting, waking in consecutive
  cycles on one port after three plain hits there, meet a notice first
  offered in the first one's wake cycle, and the second is 6 cycles late
  (`ecc_contend_epoch_pair`, listed in the default and max builds). Holding
  plain loads off the port for a few cycles after the cancel would meet it,
  but it idles the port and delays the first dependent of a fill past its
  one-cycle target, so it was not built. The others come from reasoning and the
  design reviews and are reached by no test. With two or three registers
  found in one cycle, two error reissues of one partition that become
  eligible two cycles apart cannot both be on time, because a corrected
  grant closes the next cycle, so one of them is six or seven cycles late.
  Two reissues of one partition eligible in the same cycle are served one
  at a time. A corrected load whose port has a load in `A + 1` in this cycle
  and each of the next three while a fill notice is first offered waits for
  the notice. A returned load that was never granted before the cancel
  keeps no budget slot, and where other reissues also charge the budget of
  the min build it can wait past its bound. `ecc_contend_epoch_late`, written
  for that load, passes on the tree before the change too, so it does not
  show the case.
  Dependents that were never woken before the error (those of a multiply,
  load, store-data or FP reader, and a fourth level) are woken five cycles
  late and then selected oldest first, so the bound is not stated for them.
- The CPU time of `.ci/run` depends on the machine. This tree took 82.8 and
  98.4 CPU minutes, within the limit of 180, and the tree before it 201.0 on another
  machine of the same kind, over the limit. Why machines of one kind run the
  same steps at such different speeds was not settled, so a slow machine may
  again take this tree past the limit.
- The random generator never gives a load destination x0, and no directed
  test does, so the rule that a micro-op with destination tag 0 reports its
  result is checked at the top level for ALU, jump, MDU and FP ops, not for
  loads.
- A scrub sends a source of a micro-op back to the plain path at most once,
  so a bit that flips back after each scrub ends on the corrected path
  (`scrub_reflip`, `scrub_reflip_lone`). The check of a micro-op that a
  cancel removed does not spend that once, because its entry is no longer
  issued. It cannot loop, because each removal needs a cancel
  after the read and a load gives at most its replays and one miss.
  `ecc_stuck_removed` removes a reader of a stuck bit after its read by one
  to three replays and a miss of its load, and the reader completes with the
  right value at most one cycle after the run with the same load outcomes and
  no flip, in the default, min and max builds.
- `smt_fair_select` has the testbench's rename take the two loads of each
  round back to back, ahead of every consumer, because with the thread
  chosen at random one thread's consumers could all go in between and be
  granted before the other thread's became ready. The consumers of the two
  threads therefore become ready in the same cycle or one apart, and the
  rounds never see them further apart.
- A plain op in the partition of a corrected op loses select cycles without
  an error of its own: the cycles in which an entry with fix bits or an entry
  hit by a read-epoch cancel is granted ahead of it, and the cycle after each
  corrected grant, which only fix-bit entries may use. The partition's issue
  bound counts those cycles as closed, so the proofs do not show that a plain
  op cannot wait without end while errors keep arriving. Urgent entries come
  only from errors, and the epoch mark lasts one grant. For five cycles
  after an epoch cancel returns a load of one AGU partition, the other AGU
  port needs a budget of two, and loads that keep their charge close the
  budget to other loads.
- A run of corrected multiplies takes back every far divider claim, so the
  divider waits for the length of the run, at most the MDU partition's size.
- A multiply killed in its select cycle gives back write slot `S + 6`, which
  no later multiply can take, because a multiply reserves the slot six cycles
  after its own select. `kill_select` checks the give-back through the slot
  table, and the MDU unit testbench has the divider take the slot.
- The equivalence checks of `make pnr` leave registers free and take an
  unknown value in the RTL as any value. The netlist simulations run without
  timing, on the synthesized netlist only. `reset_traffic` has no flush, and
  the tests that use the register-file backdoor cannot run on a netlist.
- No FP op runs in the netlist simulations of `make pnr`. The FP tests time
  every FP completion from the FP partition's grant, which the testbench
  reads from a net that the netlist does not keep, so only the equivalence
  proofs cover the FP partition in the netlist.
- The equivalence proofs of the layout build with the FP partition need about
  14 GB each. On the shared machine, with other jobs' builds filling its
  memory, one run of `make pnr` lost the router to an out-of-memory kill in
  the clock tree step, and two more ended with a proof that gave no answer
  within its 1,800 s budget (once each netlist). The routed netlist of the
  second of these was proved equal when the proof ran again alone.
- The hold slack of the layout build at the fast corner is +15.1 ps with the
  FP partition (+18.7 ps on release 1.1), the thinnest margin of its
  sign-off, after 34,831 hold buffers.
- The pipeline and FP models are cut down to stay within the five-minute
  limit of `make model`, and `doc/protocol_model.rst` lists what each model
  leaves out. The liveness passes of the pipeline, two-thread and FP models
  and the two-slot copy of the pipeline model run outside `make model`,
  because the liveness pass of the two-thread model took 431 s.
- The protocol models do not show that the budget reservation of a squashed
  load is needed: with two loads the tracker never fills, and the fault that
  drops the reservation is not caught (`model/run.sh --faults`). The
  two-thread and FP models keep plain oldest-first select and the load rules
  from before urgent select, and only the pipeline model has the epoch flag,
  on loads only. The AGU unit bench checks the reservation against its own
  budget model. Nor do they show the delay bound of a load that a
  read-epoch cancel returns to waiting. Three younger plain loads on one port
  ahead of two returned loads need more loads than the pipeline model runs,
  the fault that reverses the threshold choice is caught only by a cover
  point, and a fresh bit that alone never ends is not caught, because only
  AGU0 is ever fresh in the model.
- The pipeline protocol model reaches the notice-age pass of an epoch-urgent
  load at age 0 only, and in its two-slot copy only. The passes at age 1 or
  more need more loads than the model runs, so the three faults on those
  lines reach no new state (`model/run.sh --faults`).
- In the FP protocol model the three-source consumer reads the FMA, so the
  FP partition never has two eligible entries, and select contention, the
  closed cycle and the write slots of the FP port are not model-checked.
- No protocol model runs the check of an op that a cancel removes after its
  register read. The model notes' rule on such an op (no fix bit, the next
  plain read finds the flip) was written before the interface specified the
  check, and the two disagree.
- Every simulator run but the `_xinit` tests starts the design from a random
  two-state value, so checks for unknown values fire only in those tests.
- In a partition of eight entries the reserve is two, and a group of six ALU
  ops puts three in each ALU partition, so the reserve does not keep such a
  group of one thread moving while the other thread fills the ALU partitions
  of the layout build. The default and max sizes are not affected.
- The reserve applies also while the other thread holds nothing, so a
  nonzero `CTRL.RESERVE` lowers the entries one thread alone may use. The
  figures are measured with the reset value 0.
- A register-file error of an op of a flushed thread whose epoch cancel falls
  in the request cycle of its flush still cancels its read epoch, so an ALU
  op of the other thread selected in the same cycle as the erring op
  reissues once. Only the cycle after the request is kept off the cancel, to
  keep the raw flush input off the cancel vector.
- `smt_div_bound` reaches a divide waiting for its write slot only with
  short divides, which complete seven to ten cycles after select while
  multiplies of the other thread hold the next slots. They waited three or
  four cycles. A divide that completes six cycles after select never waits,
  because no multiply can be selected in its select cycle, and divides of
  eleven cycles or more never waited in these runs, which fits a claim made
  eight cycles ahead, before any multiply can reserve that slot.
- In the MDU and store-data partitions, which grant one op a cycle, and in
  the divider, which holds one divide, `smt_flush_position` cannot place the
  other thread's op in the same stage as the flushed one. Its nearest case
  is an op of the other thread eligible in the same cycle, so both are
  candidates in SC and the other's op follows one stage behind, or its
  divide waits for the divider. Only the store addresses, on two ports,
  meet in one stage. The earlier position rounds still keep the other
  thread's op older. The corrected-path rounds place the flush from a run
  without it and cannot see RC at the ports, and one of their four RC rounds
  does not reach the RC cover point.
- When two micro-ops of a store read one flipped register and the second
  reads it in or after the scrub's write cycle, the stress tests' model
  cannot tell which half counted, so it takes that register as 0 or 1 in
  `CNT_CORR` and skips the five-cycle check of that reader (13 to 48 such
  reads a row in the test list, against 359 to 830 exact ones).
  `scrub_revert` checks that case exactly, and in the min build its read
  lands one cycle after the scrub's write, so a change to dispatch or
  store-data timing could leave the case unreached there.
- The stress tests reach their required error cases by biasing each draw
  towards a case still missing (seed 39 of the max build, listed before,
  now passes on its own merit). A case can still be missed by a seed whose
  traffic never offers it, and the run then fails its own check. Seed 52 of
  `smt_stress` in the min build failed that way on earlier trees (no
  single-bit error landed on a value written by a replayed load) and passes
  on this one, whose timing offers the case.
- The stress model keeps new random code from reading a register that holds
  a flip, but not the code a thread runs again after a flush. Seed 8 of
  `smt_stress` in the default build (`make regress`) flushes thread 1 while
  its x24 maps to a register with a double-bit flip, the code run again
  reads it, and the cluster's machine check of that read is reported as a
  machine check without an error. The row is listed. The seed passes on the
  two trees before this change, whose timing differs.
- The stress tests hold a few flipped registers at a time, so the scrub
  queue never comes near its bound there, and a register that the queue
  loses goes unseen if it is written again before the bound runs out.
- With four jobs on the shared eight-core machine, the long random runs of
  `make regress` take far longer than alone: up to 156 s for `smt_stress` in
  the max build at a load average up to 23, against 45 to 56 s alone. Under
  a load average of 12 to 38, 37 of them reached the limit of 300 seconds a
  run (`TIMEOUT`) and failed, and each passed when run alone with the same
  seed and build. On a busy machine `make regress` can therefore fail on
  time alone.
- The recovery testbench has no one-thread row. Run once in the min build
  outside the lists on release 1.1, it passed seeds 1 and 2.
- Independent FMAs issue at 0.80 a cycle in the min build, below the 0.95
  target, which the default and max builds meet (1.00). An FP entry is busy
  from its write in the second dispatch stage until nine cycles after its
  select, so eight entries allow at most 0.89 a cycle, and the test's
  rename sends the FMAs two a group, which waits for two free entries, so
  the rate measured is 0.80 (`make test`, `fp_throughput`). The layout build
  has eight entries too. The rows of `fp_throughput` in the min build are
  listed.
- `make coverage` was not run on this tree, only on the tree before urgent
  select, so the coverage figures are of that tree.
- `make coverage` fails on the tree before urgent select: the Verilator model of the FP port's
  unit bench (`fpu`) puts most of its code in one C++ file of 122 MB, which
  did not compile within the build limit of 2,400 s, so that bench's rows
  are not counted in the coverage figures. The line and branch coverage and
  the cover points are those of the other 313 runs. The top-level models
  take about 2 GB a compile, and eight at once ran an eight-core machine
  with 24 GB out of memory, so the run now compiles two models a time for
  every four jobs. Coverage runs in `make regress` and not in `.ci/run`.
- `fp_slots` cannot see whether the FP divider found its nearest write
  slots reserved, the case of design-review row 52, so only
  `c_fp_divide_past_reserved_slot` shows that the case is reached. It was
  hit in both rows of the default build and in the max build, and never in
  the min build, whose eight FP entries cannot keep the port busy every
  cycle. A divide there must still complete within the unit's 32 or 18
  cycles.
- The FP port, its issue and execute halves, the FP divider and their
  checkers and unit benches repeat much of the MDU port's structure and
  slot rules, file by file. A shared module for the two ports' slot and
  check logic was not written.
- Not built yet: fused macro-op entries, a pre-scheduler for dependents of
  long-latency ops, and early register release, which the requirements list
  as later work.

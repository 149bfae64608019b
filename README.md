# Renown-IQ

Renown-IQ is the integer schedule-and-execute cluster of a 6-wide out-of-order
RV64 core. It takes up to six renamed micro-ops a cycle, holds them in eight
scheduler partitions until their operands are ready, issues the oldest ready
micro-op of each partition on its own port, reads or bypasses its operands,
executes it, and recovers in place from load misses, forwarding replays,
register-file errors, mispredicts and flushes.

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
  and a scrub port. Single-bit errors are corrected and replayed, double-bit
  and payload parity errors complete with the machine-check flag.
- Branch-mask kill and clear from two branch ALUs, full flush.
- APB error registers with counters, a first-error log and an interrupt. The
  C header is `sw/rn_cluster_regs.h`.
- Configurable at compile time: default, `PARAMS=min`, `PARAMS=max`, and the
  layout build (2 ALU partitions, 8 entries in every partition, 96 registers).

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
and `dv/tests/testlist`. One case runs as `make test TEST=random SEED=11`,
and `PARAMS=min` or `PARAMS=max` selects a configuration. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Lint and parse of every build, waivers in `rtl/lint/verilator.vlt` |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | The one-line RTL faults of `dv/mutants/table.tsv`, each on a copy |
| `make model` | The protocol models (outside CI) |
| `make coverage` | Line and branch coverage and the test plan's cover points |
| `make formal` | Proofs of the scheduler partition at four entries |
| `make synth` | Synthesis and timing of the full default build (outside CI) |
| `make pnr` | Synthesis, place and route of the layout build (outside CI) |

`.ci/run` runs `make lint`, `make elab`, `make test`, `make formal`,
`make mutants` and `make coverage`. The tools behind each target, their versions and notes on them are in
`tools/README.rst`.

## Measured results

The figures below come from the make target named with each, run on this
tree. The test figures hold for every seed in `dv/tests/testlist`.

| Figure | Target | default | min | max | Measured by |
|---|---|---|---|---|---|
| Dependent ALU chain, cycles per op | 1 | 1.0 | 1.0 | 1.0 | `make test` (`alu_chain`) |
| Load hit to dependent execute, cycles after the address cycle | 4 | 4 | 4 | 4 | `make test` (`load_hit_use`) |
| Independent ALU issues per cycle over 10,000 cycles | 3.9 (four ALU ports) | 4.00 | 1.58 (two ALU ports) | 4.00 | `make test` (`alu_throughput`) |
| Fill data in the bypass to first dependent execute, cycles | at most 1 | 1 | 1 | 1 | `make test` (`load_miss_chain`) |
| Delay of a consumer by a corrected register error, cycles | at most 5 | 5 | 5 | 5 | `make test` (`ecc_single`) |
| Kill output to the first correct-path group taken, cycles | second cycle after resolution | 1 | 1 | 1 | `make test` (`branch_mispredict`) |
| Multiplies per cycle, one stream | | 0.99 | 0.86 | 0.99 | `make test` (`mdu_mix`) |
| Reset release to dispatch ready, cycles | | 28 | 26 | 37 | `make test` |

The kill figure counts from the cycle the kill mask is output, which is the
first cycle after the branch executes, so a group taken one cycle later is
taken in the second cycle after resolution.

| Check | Result | Measured by |
|---|---|---|
| Line and branch coverage of `rtl/` | 99.7% of lines, 99.3% of branches, all five cover points of the test plan hit | `make coverage` |
| One-line RTL faults | 29 of 30 killed, one equivalent and waived | `make mutants` |
| Partition proofs (4 entries): valid plus free equals size, issue bound | proved (unbounded), ALU, MDU and AGU partitions | `make formal` |
| Protocol models: message model, pipeline model | pass, 151,200 and 1,842,344 states | `make model` |
| Full-size default build, synthesis | 613,351 cells, layout estimate slack +5 ps at 2.5 ns, netlist slack before buffering −772 ps | `make synth` |
| Layout build (2 ALU partitions, 8 entries, 96 registers), run whole | 296,264 cells, every net routed, 0 router DRC violations, setup slack +283 ps (slow) and +920 ps (fast), hold slack +66 ps (slow) and +23 ps (fast) | `make pnr` |
| Layout build, equivalence of the synthesized and the routed netlist to the RTL | equivalent, both | `make pnr` |
| Layout build, synthesized netlist in the simulator | `reset_traffic` from X passes with every control output known, `alu_chain` passes | `make pnr` |

Lint, elaboration, the unit testbenches and every top-level test run in CI.
`make pnr` ran the layout build whole, without the unit-by-unit fallback.
`make synth`, `make pnr` and `make model` run outside CI.

## Known issues

Each item is also listed where its test or check lives (`dv/tests/known_issues`,
`dv/mutants/waived`).

- Single-bit errors in three registers found in one cycle delay the last
  consumer by six cycles, over the five-cycle target, because the scrub engine
  has one port. Two registers stay within five. Test `ecc_three_regs`
  fails and is listed.
- `tracker_budget` seed 2 in the min build cannot reach its case of both AGU
  ports ready with a budget of one, because a group that waits in DS1 for
  credit is not visible at the ports. The budget swap itself is checked by the
  unit testbench `agu` and `make model`.
- The full-size default build has not been placed and routed. Its synthesized
  netlist misses the clock by 772 ps before wide nets are buffered, and every
  one of its 20 worst paths is the fan-out of `rob_cls_flush` to the entries.
  The synthesis layout estimate, which buffers them, closes with 5 ps to spare.
- The equivalence checks of `make pnr` leave registers free and take an
  unknown value in the RTL as any value. The netlist simulations run without
  timing and cover the synthesized netlist only.
- Fault `m028` is waived as equivalent on a Yosys equivalence proof of the
  default build. Its eqy setup did not finish.
- A single-bit error on one source and a double-bit error on the other source
  of the same op complete it with the machine-check flag, but the single-bit
  register is neither counted nor scrubbed.
- The scrub queue serves the lowest register first, so steady errors on low
  registers could delay a high one.
- The write slot of a killed divide, or of a killed or replayed multiply,
  stays reserved and unused.
- The partition proofs run with the 8-bit tags of the package, restricted by
  assumption to tags below 16, rather than with 4-bit tags.
- Every simulator run but the `_xinit` tests starts the design from a random
  two-state value, so checks for unknown values fire only in those tests.
- Counter saturation at 0xFFFF is not reached by `apb_regs`, and the parity
  test never lands a payload error on a store address in AGU0.
- Not built yet: two-way SMT, a floating-point partition, fused macro-op
  entries, a pre-scheduler for dependents of long-latency ops, and early
  register release, which the requirements list as later work.

Full-size timing
================

The full-size default build (four ALU partitions, 168 integer entries and
16 FP entries, 192 integer and 128 FP registers, two threads) is synthesized by ``make synth`` at 2.5 ns at the
ASAP7 slow corner. Synthesis times the netlist with an ideal clock and wires
estimated by fan-out, before any repair. Its layout estimate adds wires, the
clock tree and the buffers that layout is expected to build. The figure that
decides whether the build meets the clock is its setup slack after
placement and repair, measured by ``make pnr-place PNR_BUILD=default`` from
the layout build's config and SDC.

We made two synthesis attempts on the two-thread design, each after a round
of RTL changes, and then one run on the final RTL of the integer tree, after the
changes to the ALU's execute loop described below. The tables list every
unit with a failing endpoint and its worst path, with bit indexes folded.

Summary
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Netlist worst slack (ps)
     - Failing endpoints
     - Layout estimate (ps)
   * - Before the changes
     - 637,062
     - −624.6
     - 2,474 of 60,237
     - +0.7
   * - First attempt
     - 656,497
     - −764.9
     - 5,517 of 61,363
     - +40.7
   * - Second attempt
     - 649,523
     - −420.9
     - 2,178 of 61,514
     - +3.2
   * - Final RTL of the integer tree
     - 655,119
     - −497.7
     - 2,595 of 63,745
     - +10.9

First attempt
-------------

Each group of eight partition entries got its own registered flush copy per
thread, each partition its own register copy of every wakeup bus (dispatch
and the register status take their own), and the grant's flush and cancel
terms were formed per entry ahead of the pick. Dispatch counted its promises
as thermometer codes and split the reserve compares. The partitions'
occupancy counts then became the worst paths, because the flush, kill and
release of the cycle went through the whole count adder.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - From
     - To
   * - ``g_part[3].u_part``
     - −764.9
     - ``u_flush.flush_q[*]``
     - ``g_part[3].u_part.thread_count_q[*]``
   * - ``g_part[2].u_part``
     - −688.0
     - ``u_flush.flush_q[*]``
     - ``g_part[2].u_part.thread_count_q[*]``
   * - ``u_dispatch``
     - −658.3
     - ``u_dispatch.recirc_op_q[*]``
     - ``u_dispatch.park_q[*]``
   * - ``g_part[0].u_part``
     - −652.5
     - ``u_flush.flush_q[*]``
     - ``g_part[0].u_part.thread_count_q[*]``
   * - ``g_part[4].u_part``
     - −652.3
     - ``u_flush.flush_q[*]``
     - ``g_part[4].u_part.thread_count_q[*]``
   * - ``g_part[1].u_part``
     - −642.2
     - ``u_flush.flush_q[*]``
     - ``g_part[1].u_part.ent_valid_q[*]``
   * - ``g_part[5].u_part``
     - −640.4
     - ``u_flush.flush_q[*]``
     - ``g_part[5].u_part.thread_count_q[*]``
   * - ``g_part[6].u_part``
     - −623.3
     - ``u_flush.flush_q[*]``
     - ``g_part[6].u_part.thread_count_q[*]``
   * - ``g_part[7].u_part``
     - −611.6
     - ``u_flush.flush_q[*]``
     - ``g_part[7].u_part.free_count_q[*]``
   * - ``g_agu[1].u_agu``
     - −444.0
     - ``u_flush.flush_q[*]``
     - ``g_agu[1].u_agu.u_rr_stage.stage_q[*]``
   * - ``u_wbsched``
     - −443.8
     - ``u_flush.flush_q[*]``
     - ``u_wbsched.slot_busy_q[*]``
   * - ``u_regstat``
     - −429.4
     - ``u_flush.flush_q[*]``
     - ``u_regstat.reg_shadow_q[*]``
   * - ``u_replay``
     - −418.4
     - ``u_flush.flush_q[*]``
     - ``u_replay.load_sel_q[*][*]``
   * - ``u_mdu``
     - −409.4
     - ``u_flush.flush_q[*]``
     - ``u_mdu.u_rr_stage.stage_q[*]``
   * - ``g_alu[2].g_plain.u_alu``
     - −356.9
     - ``u_flush.flush_q[*]``
     - ``g_alu[2].g_plain.u_alu.u_rr_stage.stage_q[*]``
   * - ``g_alu[3].g_plain.u_alu``
     - −295.8
     - ``u_flush.flush_q[*]``
     - ``g_alu[3].g_plain.u_alu.u_rr_stage.load_valid_q``
   * - ``u_std``
     - −236.4
     - ``u_flush.flush_q[*]``
     - ``u_std.u_rr_stage.load_valid_q``
   * - ``g_agu[0].u_agu``
     - −221.0
     - ``u_flush.flush_q[*]``
     - ``g_agu[0].u_agu.u_rr_stage.stage_q[*]``
   * - ``u_bypass``
     - −196.4
     - ``u_flush.flush_q[*]``
     - ``u_bypass.choice_ex_q[*]``
   * - ``g_alu[1].g_branch.u_alu``
     - −116.2
     - ``u_bypass.choice_ex_q[*]``
     - ``g_alu[1].g_branch.u_alu.r1_q[*]``
   * - ``g_part[6].u_payload``
     - −77.4
     - ``u_dispatch.ds2_slot_thread_q``
     - ``g_part[6].u_payload.u_ram.mem[*][*]``
   * - ``ports``
     - −61.3
     - ``u_flush.flush_q[*]``
     - ``cls_fe_pc_req[*]``
   * - ``g_alu[0].g_branch.u_alu``
     - −13.3
     - ``u_flush.flush_q[*]``
     - ``g_alu[0].g_branch.u_alu.u_rr_stage.load_valid_q``

Second attempt
--------------

The occupancy counts are formed per thread ahead of the release and the
flush, which now pick among precomputed sums. The register status takes one
flush copy per sixteen registers. Each partition gets its own copy of the
DS2 thread, and the dispatch check result is formed in copies of about eight
loads each.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - From
     - To
   * - ``u_wbsched``
     - −420.9
     - ``u_flush.flush_q[*]``
     - ``u_wbsched.slot_busy_q[*]``
   * - ``g_alu[0].g_branch.u_alu``
     - −395.0
     - ``u_flush.flush_q[*]``
     - ``g_alu[0].g_branch.u_alu.u_rr_stage.stage_q[*]``
   * - ``u_dispatch``
     - −380.1
     - ``g_part[3].u_part.ent_valid_q[*]``
     - ``u_dispatch.ds2_pick_idx_q[*]``
   * - ``g_part[3].u_part``
     - −352.5
     - ``u_flush.flush_q[*]``
     - ``g_part[3].u_part.free_count_q[*]``
   * - ``u_mdu``
     - −332.4
     - ``u_flush.flush_q[*]``
     - ``u_mdu.u_rr_stage.load_valid_q``
   * - ``g_part[2].u_part``
     - −292.3
     - ``u_replay.slot_cancel_q[*]``
     - ``g_part[2].u_part.g_launch.launch_copy_q[*]``
   * - ``g_alu[1].g_branch.u_alu``
     - −259.4
     - ``u_replay.slot_cancel_q[*]``
     - ``g_alu[1].g_branch.u_alu.u_rr_stage.stage_q[*]``
   * - ``ports``
     - −257.6
     - ``u_flush.flush_q[*]``
     - ``cls_fe_pc_req[*]``
   * - ``u_replay``
     - −253.9
     - ``u_replay.slot_cancel_q[*]``
     - ``u_replay.budget_two_q``
   * - ``g_alu[3].g_plain.u_alu``
     - −253.5
     - ``u_flush.flush_q[*]``
     - ``g_alu[3].g_plain.u_alu.u_rr_stage.load_valid_q``
   * - ``g_alu[2].g_plain.u_alu``
     - −250.5
     - ``u_replay.slot_cancel_q[*]``
     - ``g_alu[2].g_plain.u_alu.u_rr_stage.load_valid_q``
   * - ``g_part[1].u_part``
     - −238.6
     - ``u_dispatch.ds2_thread_part_q[*]``
     - ``g_part[1].u_part.u_age.older_q[*]``
   * - ``g_part[0].u_part``
     - −234.8
     - ``u_flush.flush_q[*]``
     - ``g_part[0].u_part.free_count_q[*]``
   * - ``g_part[7].u_part``
     - −230.1
     - ``u_flush.flush_q[*]``
     - ``g_part[7].u_part.free_count_q[*]``
   * - ``g_part[6].u_part``
     - −227.9
     - ``u_dispatch.ds2_rank_sel_q[*]``
     - ``g_part[6].u_part.u_age.older_q[*]``
   * - ``g_part[4].u_part``
     - −188.3
     - ``u_dispatch.ds2_thread_part_q[*]``
     - ``g_part[4].u_part.u_age.older_q[*]``
   * - ``g_agu[0].u_agu``
     - −177.9
     - ``u_replay.slot_cancel_q[*]``
     - ``g_agu[0].u_agu.u_rr_stage.stage_q[*]``
   * - ``g_part[5].u_part``
     - −165.2
     - ``u_flush.flush_q[*]``
     - ``g_part[5].u_part.free_count_q[*]``
   * - ``u_recover``
     - −100.5
     - ``u_recover.event_valid_q[*]``
     - ``u_recover.cnt_uncorr_q[*]``
   * - ``u_bypass``
     - −60.7
     - ``u_flush.flush_q[*]``
     - ``u_bypass.choice_ex_q[*]``
   * - ``g_agu[1].u_agu``
     - −41.9
     - ``u_replay.slot_cancel_q[*]``
     - ``g_agu[1].u_agu.u_rr_stage.stage_q[*]``
   * - ``u_regstat``
     - −30.8
     - ``u_flush.flush_q[*]``
     - ``u_regstat.reg_shadow_q[*]``

The paths left start at the registered flush copies and at the tracker's
registered cancel vector (``slot_cancel_q``), and run through eligibility and
the pick into the grant stages, the write-slot table, the counts and the
launch register. In dispatch they run from the partitions' valid bits into
the picker and from the recirculated group through the check. The layout
estimate of both attempts is positive, because these nets are left to
layout to buffer.

Final RTL of the integer tree
-----------------------------

The placed second attempt missed by 96.6 ps in the execute loop of the ALU
ports, with most of the worst path spent on buffers that carried ALU0's R1
result to every port's bypass mux. We changed the following:

* Each ALU port keeps kept copies of its R1 data, tag and write valid, one
  per reader group (each ALU port, the MDU, the AGU and store-data ports).
  The copy read by the port's own operands drives those two operands alone.
* In every 16-bit slice of an operand mux the own R1 term joins at the last
  level, and the other sources form one net ahead of it, so sources added
  later stay off the own loop.
* The logged register of an ALU error event is chosen after the event flops,
  which takes a mux off the path into them.
* An AGU op on the corrected path takes its base from the bypass like the ALU
  ports, so no mux sits ahead of the address adder on the LSU request, and
  the late register-file flags enter the request valid at its last gate.

The same tree also gained the check of an op removed by a cancel and the
entry hold, and lost the grant's flush, cancel and give-back fields. One
``make synth`` ran on the final RTL, alone on an eight-core machine, in 3
minutes 50 seconds with a peak of 5.6 GB.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - From
     - To
   * - ``u_replay``
     - −497.7
     - ``u_replay.request_bit_q[*]``
     - ``u_replay.request_bit_q[*]``
   * - ``u_wbsched``
     - −459.7
     - ``u_mdu.u_exec.u_div.shift_q[*]``
     - ``u_wbsched.slot_busy_q[*]``
   * - ``u_dispatch``
     - −435.8
     - ``u_dispatch.recirc_op_q[*]``
     - ``u_dispatch.turn_fail_q[*]``
   * - ``g_part[3].u_part``
     - −413.8
     - ``u_flush.flush_q[*]``
     - ``g_part[3].u_part.g_launch.launch_copy_q[*]``
   * - ``u_mdu``
     - −356.2
     - ``u_mdu.u_exec.u_div.shift_q[*]``
     - ``u_mdu.u_exec.u_div.claimed_q``
   * - ``u_std``
     - −330.8
     - ``g_agu[1].u_agu.u_load.bus_q[*]``
     - ``u_std.u_rr_stage.stage_q[*]``
   * - ``g_alu[3].g_plain.u_alu``
     - −298.6
     - ``u_flush.flush_q[*]``
     - ``g_alu[3].g_plain.u_alu.u_rr_stage.stage_q[*]``
   * - ``g_part[2].u_part``
     - −297.1
     - ``u_flush.flush_q[*]``
     - ``g_part[2].u_part.g_launch.launch_copy_q[*]``
   * - ``g_part[7].u_part``
     - −294.6
     - ``u_dispatch.u_pick.ds2_thread_part_q[*]``
     - ``g_part[7].u_part.u_age.older_q[*]``
   * - ``g_part[1].u_part``
     - −250.8
     - ``u_dispatch.u_pick.ds2_thread_part_q[*]``
     - ``g_part[1].u_part.u_age.older_q[*]``
   * - ``g_agu[0].u_agu``
     - −236.8
     - ``u_flush.flush_q[*]``
     - ``g_agu[0].u_agu.u_rr_stage.stage_q[*]``
   * - ``g_part[6].u_part``
     - −232.4
     - ``g_alu[0].g_branch.u_alu.g_branch.result_q[*]``
     - ``g_part[6].u_part.free_count_q[*]``
   * - ``g_agu[1].u_agu``
     - −220.0
     - ``u_flush.flush_q[*]``
     - ``g_agu[1].u_agu.u_rr_stage.stage_q[*]``
   * - ``g_alu[2].g_plain.u_alu``
     - −214.3
     - ``u_flush.flush_q[*]``
     - ``g_alu[2].g_plain.u_alu.err_valid_q``
   * - ``g_part[0].u_part``
     - −201.4
     - ``u_dispatch.u_pick.ds2_thread_part_q[*]``
     - ``g_part[0].u_part.src_scrubbed_once_q[*]``
   * - ``g_part[5].u_part``
     - −163.2
     - ``g_alu[0].g_branch.u_alu.g_branch.result_q[*]``
     - ``g_part[5].u_part.free_count_q[*]``
   * - ``g_part[4].u_part``
     - −106.7
     - ``u_dispatch.u_pick.ds2_thread_part_q[*]``
     - ``g_part[4].u_part.u_age.older_q[*]``
   * - ``g_alu[0].g_branch.u_alu``
     - −43.4
     - ``g_alu[1].g_branch.u_alu.r2_data_q[*]``
     - ``g_alu[0].g_branch.u_alu.r1_copy_data_q[*]``

The netlist figures lead with the scrub queue's pick (``request_bit_q``), the
divider's claim into the write-slot table and dispatch's recirculated group.
These nets are left to layout to buffer, and the layout estimate is
positive. Two earlier synthesis runs of intermediate trees of this round gave
−744.6 ps and −366.2 ps, so the netlist figure moves by a few hundred
picoseconds with small changes, while the placed figure below is the one
that decides.

Floating-point partition
------------------------

The FP partition adds a ninth partition with three-source entries, an eighth
bus, the FP port and the FP register file. Before the port was written we
synthesized the FMA alone to fix its latency, and then the FP units one by
one, each with ``make synth-unit UNIT=...`` at 2.5 ns under its own
constraints (``syn/rn_*.sdc``). Each unit's operands arrive 600 ps into EX1,
which stands for the port's operand mux, and its result must leave 200 ps
before the edge for the port's result mux and the R1 setup. The figures are
those of the final RTL of each unit, with the netlist slack taken before any
repair.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Netlist worst slack (ps)
     - Layout estimate (ps)
     - Worst netlist path
   * - ``rn_fma``
     - 15,182
     - −287.0
     - 0.0
     - EX1, fan-out of the op decode
   * - ``rn_fp_short``
     - 1,326
     - −54.6
     - +53.6
     - fan-out of the format bit
   * - ``rn_fp_cvt``
     - 2,787
     - −221.4
     - +34.7
     - EX1 integer negate
   * - ``rn_fdiv``
     - 5,819
     - −294.3
     - +15.3
     - EX1 normalization after the format bit
   * - ``rn_scrub_queue`` (192 rows)
     - 
     - +156.1
     - +7.7
     - rotating pick
   * - ``rn_recover``
     - 
     - +411
     - 
     - counters from the per-counter event flops

The first FMA run, on the RTL before its bring-up, met by the estimate with
four stages (+19.5 ps, netlist −282.6 ps), so ``FP_EX_STAGES`` is 4 and the
plan's five-stage fallback was not needed. Synthesis spends spare time on
area, so an estimate near zero means the clock was met. The same FMA RTL met
by the estimate at 1.6 and 1.4 ns as well (+3.2 and +22.4 ps), which we read
as margin at 2.5 ns.

Full-size build with the FP partition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran twice on the build with the FP partition. The second run
is on the RTL before urgent select, which changed the partitions, the AGU
ports, the replay unit and the write-slot scheduler, and was not run again
on this tree's RTL. It ran with four threads on
a shared eight-core machine in 16 minutes 27 seconds.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Netlist worst slack (ps)
     - Failing endpoints
     - Layout estimate (ps)
   * - First run, FP port just wired
     - 884,642
     - −708.8
     - 
     - +7.9
   * - RTL of this tree
     - 884,234
     - −731.2
     - 4,560 of 85,149
     - +4.4

The build meets 2.5 ns by the layout estimate. The netlist slack before
repair is worse than the −497.7 ps of the integer tree. The worst units of
the second run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Worst path
   * - ``u_dispatch``
     - −731.2
     - ``u_pick.ds2_idle_credit_q`` to ``ds1_read_part_q`` (the credit
       check of nine partitions into the first stage's register-status read)
   * - ``u_fpu``
     - −700.3
     - ``u_fma.stage_ex4_q`` to ``r1_q`` (rounding and pack into R1)
   * - ``u_fpu``
     - −651.4
     - ``u_fdiv.u_core.round_pos_q`` to ``result_q``
   * - ``u_replay``
     - −536.3
     - ``u_fpu.u_issue.err_data_q`` to ``u_int_queue.above_q`` (the FP
       port's error event into the integer scrub queue)
   * - ``u_wbsched``
     - −489.7
     - ``u_flush.flush_q`` to ``load_thread_q``
   * - ``g_part[2].u_part``
     - −446.1
     - an ALU partition, dispatch write into the age matrix
   * - ``g_part[8].u_part``
     - −247.9
     - the FP partition, ``ds2_thread_part_q`` to ``u_age.older_q``
   * - ``u_regstat``
     - −51.6
     - ``u_flush.flush_q`` to ``reg_shadow_q``

The second dispatch stage writes the third sources it reads and compares
into the FP partition's source flops. Every path into those flops has at
least +46.5 ps in the netlist (``ds2_thread_part_q`` to ``src_shadow_q``, the
worst of them in the unit's list), and ``u_regstat``'s worst path is the
flush, so the third-source reads meet the clock in the netlist. The FMA's stages fail
in the netlist by up to 700.3 ps (EX4 into R1), which the unit alone showed
at −287.0 ps, because the full-size run leaves unbuffered fan-out nets and
rebuilds adders for area.

The netlist slack moves by about 200 ps between runs of nearly the same RTL
(the dispatch path above was −447.2 ps in the first run). Whether the build
with the FP partition meets the clock is decided by its slack after
placement and repair, which ``make pnr-place PNR_BUILD=default`` has not
measured on this tree.

Placement
---------

``make pnr-place PNR_BUILD=default`` takes the netlist of ``make synth``
through the stock flow up to placement (floorplan, tap cells, power grid,
global placement, resizing, detailed placement and the stock timing repair
that follows placement), from the layout build's config and SDC, and reports
the setup slack from the parasitics that placement estimates. The reset
release is timed from the repair on, with the input delays of the data
inputs. On the final RTL of the integer tree, before the FP partition, it ran once, alone on an eight-core
machine, in 6.0 minutes with a peak of 6.5 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Second attempt, slow
     - Second attempt, fast
     - Final RTL, slow
     - Final RTL, fast
   * - Setup slack, data and reset release (ps)
     - −96.6
     - +921.0
     - +415.5
     - +995.0
   * - Total negative slack (ps)
     - −486.0
     - 0
     - 0
     - 0
   * - Failing endpoints
     - 15
     - 0
     - 0
     - 0
   * - Cells after repair
     - 805,556
     -
     - 795,071
     -

The final RTL meets 2.5 ns at both corners after placement and repair. The
data paths alone have the same slack, so the reset release is not the worst
path either.

The second attempt's run stopped after detailed placement, before the timing
repair. Every failing endpoint was in the EX stage of an ALU port or at an
output. The worst path ran from ALU0's R1 result register through the bypass
mux and the 64-bit adder back into R1 (−96.6 ps), and about 600 ps of it were
buffers on the R1 result's wires to the other ports' bypass muxes. ALU0's
error-data register (−45.6 ps), ALU2's (−5.3 ps) and one LSU request output
(−3.6 ps) followed.

We added the timing repair after a run of an intermediate tree of this round
without it. Its data paths had +155.5 ps, but the reset release missed by
301.3 ps at the slow corner, through a chain of buffers that placement's
electrical repair had built along the reset net without timing it. The same
netlist met with +377.9 ps once the repair had run with the reset timed. No
clock tree or routing was run on the full-size build.

Layout build
------------

``make pnr`` takes the layout build (two ALU partitions, eight entries in
every partition including the FP partition, 96 integer and 96 FP registers,
two threads) from synthesis to GDS at the slow (WC) and fast (BC) corners,
proves the synthesized and the routed netlist equal to the RTL, and runs the
synthesized netlist in the simulator. It uses the config and SDC of every
layout run, with the clock at 2.5 ns, separate minimum and maximum delays on
every port, and no clock uncertainty, derate or repair margin in the
constraints. We ran it whole with ``JOBS=6``, so that the
flow, the proofs and the netlist compile used six threads, on the RTL of
this tree with the notice age, the kept charge and the returned-load window.
That RTL was laid out anew, and no earlier layout of the build was patched.

.. list-table::
   :header-rows: 1

   * - Figure
     - Release 1.1, no FP partition
     - This tree, with the FP partition
   * - Cells after synthesis
     -
     - 417,068
   * - Netlist worst slack before repair (ps)
     -
     - −628.8 (1,658 of 45,390 endpoints failing)
   * - Layout estimate of synthesis (ps)
     -
     - +1.5
   * - Cells after routing, less fill and tap cells
     - 318,681
     - 534,687
   * - Unrouted nets
     - 0
     - 0
   * - Router DRC violations
     - 0
     - 0
   * - Setup slack, slow corner (ps)
     - +207.7
     - +80.4
   * - Setup slack, fast corner (ps)
     - +906.2
     - +890.9
   * - Hold slack, slow corner (ps)
     - +58.0
     - +28.4
   * - Hold slack, fast corner (ps)
     - +18.7
     - +15.1
   * - Synthesized netlist equal to the RTL
     - yes
     - yes
   * - Routed netlist equal to the RTL
     - yes
     - yes
   * - ``reset_traffic`` from X, ``alu_chain`` on the synthesized netlist
     - pass, pass
     - pass, pass

The synthesized netlist fails by up to 628.8 ps before repair, worst in
dispatch, then the FP port (−625.4 ps), the replay unit's load budget and
scrub pick (−409.5 ps) and the AGU partitions (−304.8 and −275.1 ps). Layout
repairs every one of them. After detailed placement the setup slack is
+295.0 ps at the slow corner and +1,030.5 ps at the fast corner, and after
routing it is +80.4 ps and +890.9 ps. The worst routed path at the slow
corner runs, as before, from the rename group input (``ren_dsp_group``) into
the first dispatch stage's producer-partition read
(``u_dispatch.ds1_read_part_q``).

The repair after the clock tree inserted 23,706 hold buffers against the
ports' minimum input delay of 50 ps, and the repair after global routing
11,125 more. The thinnest hold margin left is +15.1 ps at the fast corner,
from the MDU port's correction stage register into its execute stage
register (``u_mdu.u_issue.u_rc_stage.stage_q`` to ``u_ex_stage.stage_q``).

No FP op runs on the netlist. The FP tests time each completion from the FP
partition's grant, which the testbench reads from a combinational net that
the netlist does not keep, so the two netlist runs are the integer tests
``reset_traffic`` and ``alu_chain``. The equivalence proofs cover the FP
partition with the rest of the design.

The run that counts took 17 minutes 54 seconds on an eight-core machine with
one two-thread model check running beside it. The layout's own peak memory
was 7.1 GB, in detailed routing. The memory of synthesis and of the proofs
was not sampled in this run, and in an earlier run of the tree before urgent
select each proof peaked at about 14 GB.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - Synthesis
     - 2 min 27 s
   * - ``reset_traffic`` from X on the synthesized netlist
     - 5 s
   * - ``alu_chain`` on the synthesized netlist
     - 123 s
   * - Proof of the synthesized netlist
     - 191 s
   * - Layout, floorplan to GDS
     - 7 min 13 s
   * - Proof of the routed netlist
     - 174 s

The same run took 36 minutes 2 seconds on the tree before this change and
16 minutes 22 seconds on the tree before urgent select. Why the middle run
took twice as long was not found.

Three earlier runs of the tree before urgent select, with the machine loaded by other jobs
whose builds filled its memory, did not finish. The first lost the router to
the kernel's out-of-memory kill during the clock tree step, after 27
minutes. In the second the proof of the synthesized netlist, and in the
third that of the routed netlist, gave no answer within the checker's
1,800 s budget, after 43 and 61 minutes. Short of memory, the checker had
left out the part of its search that needs about 14 GB. The routed netlist
of the third run was proved equal when the same command ran again alone
(169 s), and every figure of the third run that finished equals that of the
run above, so the flow gave the same layout each time.

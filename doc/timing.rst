Full-size timing
================

The full-size default build (four ALU partitions, 168 entries, 192
registers, two threads) is synthesized by ``make synth`` at 2.5 ns at the
ASAP7 slow corner. Synthesis times the netlist with an ideal clock and wires
estimated by fan-out, before any repair. Its layout estimate adds wires, the
clock tree and the buffers that layout is expected to build. The figure that
decides whether the build meets the clock is its setup slack after
placement and repair, measured by ``make pnr-place PNR_BUILD=default`` from
the layout build's config and SDC.

We made two synthesis attempts on the two-thread design, each after a round
of RTL changes. The tables list every unit with a failing endpoint and its
worst path, with bit indexes folded.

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

Placement
---------

``make pnr-place PNR_BUILD=default`` takes the second attempt's netlist
through the stock flow up to detailed placement (floorplan, tap cells, power
grid, global placement, resizing and detailed placement), from the layout
build's config and SDC, and reports the setup slack from the parasitics that
placement estimates. It ran once, alone on an eight-core machine, in 4.5
minutes with a peak of 6.0 GB in global placement.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner
     - Fast corner
   * - Setup slack, data and reset release (ps)
     - −96.6
     - +921.0
   * - Total negative slack (ps)
     - −486.0
     - 0
   * - Failing endpoints
     - 15
     - 0

The placed netlist holds 805,556 cells after repair. Every failing endpoint
is in the EX stage of an ALU port or at an output. The worst path runs from
ALU0's R1 result register through the bypass mux and the 64-bit adder back
into R1 (−96.6 ps), and about 600 ps of it are buffers on the R1 result's
wires to the other ports' bypass muxes. ALU0's error-data register
(−45.6 ps), ALU2's (−5.3 ps) and one LSU request output (−3.6 ps) follow.
The wakeup-select loop, dispatch, the write-slot table and the occupancy
counts, which lead the netlist figures, all meet the clock after placement.

The same flow on the first attempt's netlist, run earlier at low priority
beside other jobs, gave +38.6 ps at the slow corner with no failing
endpoint. No clock tree or routing was run on the full-size build.

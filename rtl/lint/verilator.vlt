`verilator_config

// WAIVERS
// Each waiver names one rule on one file or line range, with the reason on
// the line above it.

// rn_sched_part: the partition index is fixed by the port list and is read
// only by the bound checker.
lint_off -rule UNUSEDPARAM -file "*/rn_sched_part.sv" -match "*PART_ID*"
// rn_payload: the payload words are data and are not reset; dispatch writes
// nothing while reset is asserted.
lint_off -rule UNUSEDSIGNAL -file "*/rn_payload.sv" -match "*rst_n*"

// rn_dispatch: the pick-valid bit per op and the needs of the parked group
// are read only by the bound checker, which proves every written op had a free
// entry and recomputes the claim.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_dispatch.sv" -match "*ds2_pick_ok*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_dispatch.sv" -match "*park_need_q*"

// rn_cluster: only the two AGU partitions keep load charges and returned loads, so the others
// drive zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_cluster.sv" -match "*'prt_rpl_kept_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_cluster.sv" -match "*'prt_rpl_fresh'*"
// rn_wbsched: only the valid and kind bits of a grant place a reservation.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_wbsched.sv" -match "*'prt_wbs_*_sel'*"
// rn_wbsched: bit 0 of the give-back names the slot in R1 now, which leaves the table anyway.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_wbsched.sv" -match "*'mdu_wbs_slot_free'*"
// rn_alu, rn_mdu, rn_wbsched checkers: each checker takes whole interface structs and reads a few fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/rn_alu_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/rn_mdu_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/rn_wbsched_chk.sv"
// rn_alu, rn_wbsched: the bound checker uses the reset in disable iff, which reads as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/rn_alu.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/rn_wbsched.sv" -match "*'rst_n'*"

// rn_agu, rn_replay checkers: each checker takes whole interface structs and reads a few fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/rn_agu_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/rn_replay_chk.sv"
// rn_agu, rn_replay: the bound checker uses the reset in disable iff, which reads as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/rn_agu.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/rn_replay.sv" -match "*'rst_n'*"
// rn_dispatch, rn_regstat: the bound checker uses the reset in disable iff, which reads as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/rn_dispatch.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/rn_regstat.sv" -match "*'rst_n'*"

// rn_pkg: the package holds the constants of every unit, the testbench and
// the software header, so a given build leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/rn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rn_fp_pkg.sv"
// rn_cluster: only the ALU partitions broadcast at select, so the bus launch
// outputs of the MDU, AGU and STD partitions are left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_cluster.sv" -match "*prt_bus_launch*"

// rn_alu, rn_agu, rn_std: RR holds no payload of the port's own, so
// the load enable of its stage register is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_alu.sv" -match "*'rr_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_agu.sv" -match "*'sel_live'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_std.sv" -match "*'load_rr'*"

// rn_alu, rn_agu, rn_std: the RC and EX fields of the port load on every valid
// entry, so that the cancel and kill reach only the valid flops, and the
// squash-gated enables of those stages are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_alu.sv" -match "*'rc_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_alu.sv" -match "*'ex_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_agu.sv" -match "*'rc_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_agu.sv" -match "*'ex_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_std.sv" -match "*'load_rc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_std.sv" -match "*'load_ex'*"

// rn_pkg: tag_idx drops the class bit of the tag by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rn_pkg.sv" -match "*'tag'*"

// rn_fp_short, rn_fp_cvt: the bound checker uses the reset in disable iff,
// which reads as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/rn_fp_short.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/rn_fp_cvt.sv" -match "*'rst_n'*"

rtl/rn_pkg.sv
rtl/rn_fp_pkg.sv
rtl/rn_secded_pkg.sv
rtl/rn_prefix_pick.sv
rtl/rn_age_matrix.sv
rtl/rn_ram_flop.sv
rtl/rn_secded_enc.sv
rtl/rn_secded_dec.sv
rtl/rn_dispatch_pkg.sv
rtl/rn_dispatch_steer.sv
rtl/rn_dispatch_pick.sv
rtl/rn_dispatch.sv
rtl/rn_regstat.sv
rtl/rn_sched_part.sv
rtl/rn_payload.sv
rtl/rn_adder.sv
rtl/rn_alu_exec.sv
rtl/rn_branch_unit.sv
rtl/rn_port_stage.sv
rtl/rn_alu.sv
rtl/rn_csa_tree.sv
rtl/rn_mul.sv
rtl/rn_div.sv
rtl/rn_mdu_pkg.sv
rtl/rn_mdu_issue.sv
rtl/rn_mdu_exec.sv
rtl/rn_mdu.sv
rtl/rn_wbsched.sv
rtl/rn_agu_pkg.sv
rtl/rn_agu_load.sv
rtl/rn_agu.sv
rtl/rn_std.sv
rtl/rn_prf_array.sv
rtl/rn_prf.sv
rtl/rn_bypass.sv
rtl/rn_scrub_queue.sv
rtl/rn_replay.sv
rtl/rn_recover.sv
rtl/rn_flush.sv
rtl/rn_fp_short.sv
rtl/rn_fp_cvt.sv
rtl/rn_fma_pkg.sv
rtl/rn_fma_unpack.sv
rtl/rn_fma_tree.sv
rtl/rn_fma_sum.sv
rtl/rn_fma_norm.sv
rtl/rn_fma_round.sv
rtl/rn_fma.sv
rtl/rn_fdiv_core.sv
rtl/rn_fdiv.sv
rtl/rn_fpu_pkg.sv
rtl/rn_fpu_issue.sv
rtl/rn_fpu_exec.sv
rtl/rn_fpu.sv
rtl/rn_cluster.sv

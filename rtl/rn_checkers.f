rtl/chk/rn_age_matrix_chk.sv
rtl/chk/rn_agu_chk.sv
rtl/chk/rn_agu_load_chk.sv
rtl/chk/rn_alu_chk.sv
rtl/chk/rn_bypass_chk.sv
rtl/chk/rn_cluster_chk.sv
rtl/chk/rn_dispatch_chk.sv
rtl/chk/rn_dispatch_pick_chk.sv
rtl/chk/rn_mdu_chk.sv
rtl/chk/rn_mdu_issue_chk.sv
rtl/chk/rn_mdu_exec_chk.sv
rtl/chk/rn_prf_chk.sv
rtl/chk/rn_recover_chk.sv
rtl/chk/rn_regstat_chk.sv
rtl/chk/rn_replay_chk.sv
rtl/chk/rn_sched_part_chk.sv
rtl/chk/rn_sched_part_thread_chk.sv
rtl/chk/rn_scrub_queue_chk.sv
rtl/chk/rn_std_chk.sv
rtl/chk/rn_wbsched_chk.sv
rtl/chk/rn_fp_short_chk.sv
rtl/chk/rn_fp_cvt_chk.sv
rtl/chk/rn_fma_chk.sv
rtl/chk/rn_fpu_chk.sv
rtl/chk/rn_fpu_issue_chk.sv
rtl/chk/rn_fpu_exec_chk.sv

rtl/rn_pkg.sv
rtl/rn_ram_flop.sv
rtl/rn_payload.sv
rtl/rn_age_matrix.sv
rtl/rn_sched_part.sv
rtl/chk/rn_age_matrix_chk.sv
rtl/chk/rn_sched_part_chk.sv
rtl/chk/rn_sched_part_thread_chk.sv
dv/unit/sched_part/rn_sched_part_model.sv
dv/unit/sched_part/rn_sched_part_env.sv
dv/unit/sched_part/rn_payload_env.sv
dv/unit/sched_part/rn_sched_part_tb.sv

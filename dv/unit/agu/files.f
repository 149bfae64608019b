rtl/rn_pkg.sv
rtl/rn_port_stage.sv
rtl/rn_adder.sv
rtl/rn_agu_pkg.sv
rtl/rn_agu_load.sv
rtl/rn_agu.sv
rtl/rn_std.sv
rtl/rn_bypass.sv
rtl/rn_scrub_queue.sv
rtl/rn_replay.sv
rtl/rn_wbsched.sv
rtl/chk/rn_agu_chk.sv
rtl/chk/rn_agu_load_chk.sv
rtl/chk/rn_std_chk.sv
rtl/chk/rn_scrub_queue_chk.sv
rtl/chk/rn_replay_chk.sv
rtl/chk/rn_wbsched_chk.sv
dv/unit/agu/rn_agu_tb.sv

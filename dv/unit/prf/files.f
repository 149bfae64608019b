rtl/rn_pkg.sv
rtl/rn_secded_pkg.sv
rtl/rn_secded_enc.sv
rtl/rn_secded_dec.sv
rtl/rn_prf_array.sv
rtl/rn_prf.sv
rtl/rn_scrub_queue.sv
rtl/rn_replay.sv
rtl/chk/rn_prf_chk.sv
rtl/chk/rn_scrub_queue_chk.sv
rtl/chk/rn_replay_chk.sv
dv/unit/prf/rn_prf_tb.sv

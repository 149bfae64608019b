rtl/rn_pkg.sv
rtl/rn_prefix_pick.sv
rtl/rn_dispatch_pkg.sv
rtl/rn_dispatch_steer.sv
rtl/rn_dispatch_pick.sv
rtl/rn_dispatch.sv
rtl/rn_regstat.sv
rtl/chk/rn_dispatch_chk.sv
rtl/chk/rn_dispatch_pick_chk.sv
rtl/chk/rn_regstat_chk.sv
dv/unit/dispatch/rn_dispatch_tb.sv

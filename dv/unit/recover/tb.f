+define+RN_CFG_DEFAULT
rtl/rn_pkg.sv
rtl/rn_recover.sv
rtl/chk/rn_recover_chk.sv
dv/unit/recover/rn_recover_tb.sv

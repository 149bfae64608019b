[tasks]
alu
mdu
agu
alu_smt
mdu_smt
agu_smt
fp
fp_smt

[options]
mode prove

[engines]
abc pdr

[script]
alu: read_slang -D RN_CFG_FORMAL -G CLASS_ID=0 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
mdu: read_slang -D RN_CFG_FORMAL -G CLASS_ID=1 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
agu: read_slang -D RN_CFG_FORMAL -G CLASS_ID=2 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
alu_smt: read_slang -D RN_CFG_FORMAL_SMT -G CLASS_ID=0 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
mdu_smt: read_slang -D RN_CFG_FORMAL_SMT -G CLASS_ID=1 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
agu_smt: read_slang -D RN_CFG_FORMAL_SMT -G CLASS_ID=2 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
fp: read_slang -D RN_CFG_FORMAL -G CLASS_ID=4 -G NUM_SRC=3 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
fp_smt: read_slang -D RN_CFG_FORMAL_SMT -G CLASS_ID=4 -G NUM_SRC=3 --top rn_sched_part_fv rn_pkg.sv rn_age_matrix.sv rn_sched_part.sv rn_sched_part_fv.sv
prep -top rn_sched_part_fv

[files]
../../rtl/rn_pkg.sv
../../rtl/rn_age_matrix.sv
../../rtl/rn_sched_part.sv
rn_sched_part_fv.sv

# TOOL COMMANDS
SIMULATOR   := poppy
SYNTHESIS   := gatesyn
LINTER      := verilator
PARSER      := slang

REQUIRED_TOOLS := $(SIMULATOR) $(SYNTHESIS) $(LINTER) $(PARSER)

# LINT
# Both tools read the build list from the repository root, so the paths in
# every .f file are relative to it.
LINT_VERILATOR = $(LINTER) --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f rtl/build_$(1).f
LINT_SLANG     = $(PARSER) --top $(TOP) --error-limit 0 -Werror -f rtl/build_$(1).f

# ELABORATION CHECK
# Modules named here stay black boxes, which the clock gate wrapper needs.
ELAB_BLACKBOXES ?=

# Assertions in the bound checkers are not built, which --no-guess would
# otherwise refuse (GUESS-109). Every other guess stays an error.
ELAB_ALLOWED := GUESS-109

ELAB_CHECK = $(SYNTHESIS) --no-guess --allow $(ELAB_ALLOWED) --run-record $(OUT)/elab/$(1).json \
             lint --top $(TOP) --rules chip --no-latches --portable \
             $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) -f rtl/build_$(1).f

# A warning is also a finding, so the target fails on it as on an error,
# except for the allowed codes above.
ELAB_FINDINGS         := ^(Warning|ERROR):
ELAB_ALLOWED_FINDINGS := \[($(ELAB_ALLOWED))\]

# SIMULATION
# Every run goes through a batch of plain simulations, one row a run. Rows
# whose words differ only in the seed and the plusargs share one compile.
SIMULATE    := $(SIMULATOR) sim
SIM_OPTIONS := --threads 1 --build-threads 1 --cache $(OUT)/sim-cache

SIM_BATCH = $(SIMULATOR) batch --plain -j {jobs} --timeout {timeout} --compile-timeout {timeout} \
            --lanes {rows} --out {out}

SIM_TOP_ROW  = $(SIM_OPTIONS) -f rtl/build_{build}.f -f rtl/rn_checkers.f -f dv/tb.f tools/rn_start_state.sv \
               --top rn_tb --top rn_start_state --seed {seed} +SEED={seed} +TEST={test}
SIM_UNIT_ROW = $(SIM_OPTIONS) -f {unit_list} tools/rn_start_state.sv \
               --top rn_{unit}_tb --top rn_start_state --seed {seed} +SEED={seed} +TEST={unit}

# Random start state of the design, added to every row but the X-start tests.
# With --two-state=random:N on the command line every run compiles anew, so
# the rows carry the option without a seed, and rn_start_state redraws the
# two-state part from +START_SEED at time 0 with $poppy_redraw. The redrawn
# state equals that of --two-state=random:N for the same N. Rows that carry
# the same option words share a compile, while the option on the batch
# command line gives each row its own. --redraw-fast keeps the fast forms,
# without which a redrawing design runs about three times slower.
SIM_TOP_START  = --two-state=random --two-state-module $(TOP) --redraw-fast +START_SEED={seed}
SIM_UNIT_START = --two-state=random --two-state-module={dut} --redraw-fast +START_SEED={seed}

# Compile without running, to tell a build error from a failing test. The
# design module is elaborated as a second top because a start-state module
# that matches nothing is ignored without a word. A unit's {dut} word stands
# once for each design module of its bench.
SIM_TOP_BUILD  = $(SIMULATE) --lint-only -f rtl/build_{build}.f -f rtl/rn_checkers.f -f dv/tb.f --top rn_tb --top $(TOP)
SIM_UNIT_BUILD = $(SIMULATE) --lint-only -f {unit_list} --top rn_{unit}_tb --top={dut}

# SYNTHESIS
# Slow-corner RVT cells of the ASAP7 platform of OpenROAD-flow-scripts, whose
# folder the environment gives as FLOW_HOME. The first library sets the units.
ROUTER    := laypnr
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
             asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)

SYNTH_RUN = test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }; \
            $(SYNTHESIS) tools/synth.tcl $(TOP) rtl/build_$(1).f syn/constraints.sdc $(2) $(JOBS) $(SYNTH_LIBS)

# One unit alone, as its own top, under its own constraints in syn/UNIT.sdc.
SYNTH_UNIT_RUN = test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }; \
                 $(SYNTHESIS) tools/synth.tcl $(1) rtl/build_$(2).f syn/$(1).sdc $(3) $(JOBS) $(SYNTH_LIBS)

# The run must leave its netlist, every report section and all three figures.
# A unit run names its top as the second argument.
SYNTH_SECTIONS := SUMMARY "WORST SLACK BY UNIT" "WORST PATHS" "WORST PATHS BY UNIT" "CELL USAGE"

SYNTH_CHECK = test -s $(1)/$(or $(2),$(TOP)).v || { echo "synth: no netlist in $(1)" >&2; exit 1; }; \
              for section in $(SYNTH_SECTIONS); do \
                grep -qx "$$section" $(1)/report.txt || { echo "synth: no $$section in $(1)/report.txt" >&2; exit 1; }; \
              done; \
              ! grep 'SDC-002' $(1)/synth.log || { echo "synth: a constraint was not applied" >&2; exit 1; }; \
              test $$(grep -c '^RN_FIGURE synth_' $(1)/synth.log) -eq 3 || { echo "synth: figures missing in $(1)/synth.log" >&2; exit 1; }; \
              grep '^RN_FIGURE' $(1)/synth.log; \
              echo "synth: report in $(1)/report.txt"

# A synthesis folder taken from an earlier run must hold the build asked for.
SYNTH_BUILD_CHECK = grep -Eqx 'build +$(2)' $(1)/report.txt || { echo "synth: $(1) is not a synthesis of build $(2)" >&2; exit 1; }

# LAYOUT
# The stock OpenROAD-flow-scripts flow runs with the router in place of
# openroad and takes the netlist in the synth folder of the layout run as it
# stands. Every build shares one config and one SDC.
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(CURDIR)/$(1) \
            OPENROAD_EXE=$$(command -v $(ROUTER)) NUM_CORES=$(JOBS) \
            RN_BUILD=$(2) RN_NETLIST=$(CURDIR)/$(1)/synth/$(TOP).v RN_SYN_DIR=$(CURDIR)/syn

PNR_CHECK = $(PYTHON) syn/pnr/signoff.py $(1)

# EQUIVALENCE
# The reference is written from the same file list as the netlist, and the
# stages of the synthesis run guide the proof. Fill, tap and decap cells are
# left out of the routed netlist. Only exit code 0 of the checker passes.
EQUIVALENCE := eqcheck
EQ_BUDGET_S ?= 1800

EQ_RUN = $(PYTHON) tools/equivalence.py --synthesis $(SYNTHESIS) --checker $(EQUIVALENCE) \
           --top $(TOP) --file-list rtl/build_$(1).f --netlist $(2) --stages $(3) --work $(4) --budget $(EQ_BUDGET_S) --threads $(JOBS) \
           $(addprefix --lib ,$(SYNTH_LIBS))

PNR_FINAL_NETLIST = $(1)/results/asap7/$(TOP)_$(2)/base/6_final.v

# NETLIST SIMULATION
# The synthesized netlist runs with the platform's RVT cell models, timing
# checks off, under a top that leaves out the testbench's backdoor. The X
# start runs without a random start state, so every register begins unknown
# and the testbench's checks for X in the control outputs can fire. The
# second run starts from the random state of make test.
GLS_CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS       = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_XSTART_TEST := reset_traffic
GLS_TEST        := alu_chain
GLS_SEED        ?= 1

GLS_SIM = $(SIMULATE) --threads 1 --build-threads $(JOBS) -nospecify --timescale 1ns/1ps \
          -f dv/gls/tb.f $(1) $(addprefix -v ,$(GLS_CELLS)) --top rn_gls_tb \
          --seed $(GLS_SEED) +SEED=$(GLS_SEED) +TEST=$(2) $(3)

GLS_RUN = test -s $(1) || { echo "gls: no netlist $(1)" >&2; exit 1; }; \
          start=$$(date +%s); \
          $(call GLS_SIM,$(1),$(2),$(3)) > $(4) 2>&1; status=$$?; \
          echo "gls $(2): exit $$status in $$(( $$(date +%s) - start )) s, log in $(4)"; \
          test $$status -eq 0 && grep -qx 'RN_TEST PASS $(2)' $(4) || { tail -n 20 $(4); exit 1; }

GLS_XSTART = $(call GLS_RUN,$(1),$(GLS_XSTART_TEST),,$(2)/xstart.log)
GLS_TOP    = $(call GLS_RUN,$(1),$(GLS_TEST),--two-state=random:$(GLS_SEED) --two-state-module $(TOP),$(2)/test.log)

# COVERAGE
# Verilator measures line and branch coverage from the same testbenches that
# the simulator runs, and counts the cover points of the bound cover module.
# Its warnings are left to make lint. The generated C++ is compiled at -O1,
# which builds in about a third of the time of the default -Os and runs as fast.
COVERAGE       := verilator
COVERAGE_MERGE := verilator_coverage

COV_OPTIONS := --binary --timing --assert --coverage-line --coverage-user \
               --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

COV_TOP_BUILD  = $(COVERAGE) $(COV_OPTIONS) -j {jobs} -Mdir {dir} --top-module rn_tb \
                 -f rtl/build_{build}.f -f rtl/rn_checkers.f -f dv/tb.f dv/coverage/rn_cover_points.sv
COV_UNIT_BUILD = $(COVERAGE) $(COV_OPTIONS) -j {jobs} -Mdir {dir} --top-module rn_{unit}_tb \
                 -f {unit_list}

# Every variable starts random, which stands for the random start state of
# the simulator runs. The X-start tests also start random here, because a
# two-state model has no unknown value.
COV_RANDOM_START = +verilator+seed+{seed} +verilator+rand+reset+2

COV_TOP_RUN  = {dir}/Vrn_tb +SEED={seed} +TEST={test} $(COV_RANDOM_START) +verilator+coverage+file+{data}
COV_UNIT_RUN = {dir}/Vrn_{unit}_tb +SEED={seed} +TEST={unit} $(COV_RANDOM_START) +verilator+coverage+file+{data}

COV_MERGE    = $(COVERAGE_MERGE) --write {merged}
COV_ANNOTATE = $(COVERAGE_MERGE) --annotate {dir} --annotate-all --annotate-min 1 {merged}

# FORMAL
# Each task of a proof runs in its own folder under the build folder, and only a
# PASS status line counts.
PROVER       := sby
FORMAL_PROOFS := sched_part.alu sched_part.mdu sched_part.agu sched_part.alu_smt sched_part.mdu_smt sched_part.agu_smt sched_part.fp sched_part.fp_smt
FORMAL_RUN    = cd formal/$(1) && $(PROVER) -f $(1).sby -d $(CURDIR)/$(OUT)/formal/$(1).$(2) $(2)

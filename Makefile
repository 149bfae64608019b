TOP     := rn_cluster
BUILDS  := default min max pnr
JOBS    ?= $(shell nproc)
TIMEOUT ?= 300
PYTHON  ?= python3
OUT     ?= build

TEST   ?=
SEED   ?=
PARAMS ?=

include tools/flow.mk

SIM_TEMPLATES = --batch '$(SIM_BATCH)' --top-row '$(SIM_TOP_ROW)' --unit-row '$(SIM_UNIT_ROW)' \
                --top-build '$(SIM_TOP_BUILD)' --unit-build '$(SIM_UNIT_BUILD)' \
                --top-start '$(SIM_TOP_START)' --unit-start '$(SIM_UNIT_START)'

.PHONY: all check-tools lint lint-format test regress elab model mutants coverage formal synth synth-unit pnr pnr-flow pnr-place clean

all: lint elab test

check-tools:
	@for tool in $(REQUIRED_TOOLS) $(PROVER) $(COVERAGE) $(COVERAGE_MERGE) $(FORMATTER) $(PYTHON) shuf; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done

# LINT
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-format

# The RTL and its checkers keep the formatter's default layout.
FORMATTER := verible-verilog-format

lint-format:
	@command -v $(FORMATTER) > /dev/null || { echo "error: $(FORMATTER) is not on PATH" >&2; exit 1; }
	@status=0; for file in rtl/*.sv rtl/chk/*.sv; do \
	  $(FORMATTER) --verify $$file > /dev/null 2>&1 || { echo "lint-format: $$file is not formatted" >&2; status=1; }; \
	done; exit $$status
	@echo "lint-format: every RTL file formatted"

lint-verilator-%:
	$(call LINT_VERILATOR,$*)

lint-slang-%:
	$(call LINT_SLANG,$*)

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(OUT)/elab
	@rm -f $(OUT)/elab/$*.json
	$(call ELAB_CHECK,$*) > $(OUT)/elab/$*.log 2>&1 || { cat $(OUT)/elab/$*.log; exit 1; }
	@if grep -E '$(ELAB_FINDINGS)' $(OUT)/elab/$*.log | grep -v -E '$(ELAB_ALLOWED_FINDINGS)'; then echo "elab $*: findings in $(OUT)/elab/$*.log" >&2; exit 1; fi
	@echo "elab $*: no findings"

# SIMULATION
RUN_TESTS = $(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TIMEOUT) $(SIM_TEMPLATES) \
            $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED)) $(if $(PARAMS),--params $(PARAMS))

test:
	$(RUN_TESTS) --out $(OUT)/test

# The test lists plus their further seeds, then coverage over the CI list,
# all outside CI. A run narrowed by TEST, SEED or PARAMS leaves coverage out.
regress:
	$(RUN_TESTS) --out $(OUT)/regress --regress
	$(if $(TEST)$(SEED)$(PARAMS),,$(MAKE) coverage)

mutants:
	$(PYTHON) dv/mutants/run.py --out $(OUT)/mutants --jobs $(JOBS) --timeout $(TIMEOUT) $(SIM_TEMPLATES)

model:
	bash model/run.sh

# SYNTHESIS AND LAYOUT
# SYNTH_BUILD picks another build, such as the layout build, whose netlist
# figures then stand beside its routed ones.
SYNTH_BUILD ?= default
SYNTH_DIR   := $(OUT)/syn$(if $(filter-out default,$(SYNTH_BUILD)),-$(SYNTH_BUILD))

synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	$(call SYNTH_RUN,$(SYNTH_BUILD),$(SYNTH_DIR)) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
	$(call SYNTH_CHECK,$(SYNTH_DIR))

# One unit alone at the cluster's clock, under its own port budgets in
# syn/UNIT.sdc, for a latency that must be settled before the units around it.
UNIT          ?=
SYNTH_UNIT_DIR = $(OUT)/syn-$(UNIT)

synth-unit:
	@test -n "$(UNIT)" || { echo "error: name the unit, as in UNIT=rn_fma" >&2; exit 1; }
	@test -f syn/$(UNIT).sdc || { echo "error: no syn/$(UNIT).sdc" >&2; exit 1; }
	@rm -rf $(SYNTH_UNIT_DIR)
	@mkdir -p $(SYNTH_UNIT_DIR)
	$(call SYNTH_UNIT_RUN,$(UNIT),$(SYNTH_BUILD),$(SYNTH_UNIT_DIR)) > $(SYNTH_UNIT_DIR)/synth.log 2>&1 || { tail -n 20 $(SYNTH_UNIT_DIR)/synth.log; exit 1; }
	$(call SYNTH_CHECK,$(SYNTH_UNIT_DIR),$(UNIT))

# The layout takes PNR_BUILD, and PNR_SYNTH names an earlier synthesis folder
# of that build to place instead of synthesizing again.
PNR_BUILD ?= pnr
PNR_SYNTH ?=
PNR_DIR   := $(OUT)/pnr$(if $(filter-out pnr,$(PNR_BUILD)),-$(PNR_BUILD))

define PNR_SYNTHESIS
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/synth
	$(if $(PNR_SYNTH),cp -a $(PNR_SYNTH)/. $(PNR_DIR)/synth,$(call SYNTH_RUN,$(PNR_BUILD),$(PNR_DIR)/synth) > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; })
	$(call SYNTH_CHECK,$(PNR_DIR)/synth)
	$(call SYNTH_BUILD_CHECK,$(PNR_DIR)/synth,$(PNR_BUILD))
endef

define PNR_FLOW
	$(call PNR_RUN,$(PNR_DIR),$(PNR_BUILD)) > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	$(call PNR_CHECK,$(PNR_DIR))
endef

# The netlist testbench is built for the layout build alone, so make pnr
# refuses any other. Larger builds take pnr-flow, which runs synthesis and the
# flow without the netlist simulations and equivalence proofs.
pnr:
	@test "$(PNR_BUILD)" = pnr || { echo "pnr: build $(PNR_BUILD) takes make pnr-flow" >&2; exit 1; }
	$(PNR_SYNTHESIS)
	@mkdir -p $(PNR_DIR)/gls
	$(call GLS_XSTART,$(PNR_DIR)/synth/$(TOP).v,$(PNR_DIR)/gls)
	$(call GLS_TOP,$(PNR_DIR)/synth/$(TOP).v,$(PNR_DIR)/gls)
	$(call EQ_RUN,$(PNR_BUILD),$(PNR_DIR)/synth/$(TOP).v,$(PNR_DIR)/synth/stages,$(PNR_DIR)/eq/synth)
	$(PNR_FLOW)
	$(call EQ_RUN,$(PNR_BUILD),$(call PNR_FINAL_NETLIST,$(PNR_DIR),$(PNR_BUILD)),$(PNR_DIR)/synth/stages,$(PNR_DIR)/eq/route)

pnr-flow:
	$(PNR_SYNTHESIS)
	$(PNR_FLOW)

# The same flow stopped after global placement, resizing, detailed placement
# and the stock timing repair that follows placement, with the reset release
# timed before that repair, and with no clock tree or routing, for builds too
# large to route here.
pnr-place:
	$(PNR_SYNTHESIS)
	$(call PNR_RUN,$(PNR_DIR),$(PNR_BUILD)) place_repair_timing > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	$(PYTHON) syn/pnr/placed.py $(PNR_DIR)

# COVERAGE
COV_TEMPLATES = --top-build '$(COV_TOP_BUILD)' --unit-build '$(COV_UNIT_BUILD)' \
                --top-run '$(COV_TOP_RUN)' --unit-run '$(COV_UNIT_RUN)' \
                --merge '$(COV_MERGE)' --annotate '$(COV_ANNOTATE)'

coverage:
	@for tool in $(COVERAGE) $(COVERAGE_MERGE); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done
	$(PYTHON) dv/coverage/run.py --out $(OUT)/coverage --jobs $(JOBS) --timeout $(TIMEOUT) $(COV_TEMPLATES)

# FORMAL
formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@mkdir -p $(OUT)/formal
	@rm -rf $(OUT)/formal/$*
	( $(call FORMAL_RUN,$(basename $*),$(subst .,,$(suffix $*))) ) > $(OUT)/formal/$*.log 2>&1 || { tail -n 20 $(OUT)/formal/$*.log; exit 1; }
	@grep -q "DONE (PASS" $(OUT)/formal/$*.log || { echo "formal $*: no PASS status" >&2; exit 1; }
	@echo "formal $*: proved"

clean:
	rm -rf build

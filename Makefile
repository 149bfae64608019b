TOP     := rn_cluster
BUILDS  := default min max pnr
JOBS    ?= $(shell nproc)
TIMEOUT ?= 300
PYTHON  ?= python3

TEST   ?=
SEED   ?=
PARAMS ?=

include tools/flow.mk

SIM_TEMPLATES = --top-run '$(SIM_TOP_RUN)' --unit-run '$(SIM_UNIT_RUN)' \
                --top-build '$(SIM_TOP_BUILD)' --unit-build '$(SIM_UNIT_BUILD)' \
                --top-start '$(SIM_TOP_START)' --unit-start '$(SIM_UNIT_START)'

.PHONY: all check-tools lint test elab model mutants coverage formal synth pnr clean

all: lint elab test

check-tools:
	@for tool in $(REQUIRED_TOOLS) $(PROVER) $(COVERAGE) $(COVERAGE_MERGE) $(PYTHON) shuf; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done

# LINT
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(call LINT_VERILATOR,$*)

lint-slang-%:
	$(call LINT_SLANG,$*)

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p build/elab
	@rm -f build/elab/$*.json
	$(call ELAB_CHECK,$*) > build/elab/$*.log 2>&1 || { cat build/elab/$*.log; exit 1; }
	@if grep -E '$(ELAB_FINDINGS)' build/elab/$*.log | grep -v -E '$(ELAB_ALLOWED_FINDINGS)'; then echo "elab $*: findings in build/elab/$*.log" >&2; exit 1; fi
	@echo "elab $*: no findings"

# SIMULATION
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TIMEOUT) $(SIM_TEMPLATES) \
	  $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED)) $(if $(PARAMS),--params $(PARAMS))

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(TIMEOUT) $(SIM_TEMPLATES)

model:
	bash model/run.sh

# SYNTHESIS AND LAYOUT
synth:
	@rm -rf build/syn
	@mkdir -p build/syn
	$(call SYNTH_RUN,default,build/syn) > build/syn/synth.log 2>&1 || { tail -n 20 build/syn/synth.log; exit 1; }
	$(call SYNTH_CHECK,build/syn)

pnr:
	@rm -rf build/pnr
	@mkdir -p build/pnr/synth
	$(call SYNTH_RUN,pnr,build/pnr/synth) > build/pnr/synth/synth.log 2>&1 || { tail -n 20 build/pnr/synth/synth.log; exit 1; }
	$(call SYNTH_CHECK,build/pnr/synth)
	@mkdir -p build/pnr/gls
	$(call GLS_XSTART,build/pnr/synth/$(TOP).v,build/pnr/gls)
	$(call GLS_TOP,build/pnr/synth/$(TOP).v,build/pnr/gls)
	$(call EQ_RUN,pnr,build/pnr/synth/$(TOP).v,build/pnr/synth/stages,build/pnr/eq/synth)
	$(call PNR_RUN,build/pnr) > build/pnr/flow.log 2>&1 || { tail -n 40 build/pnr/flow.log; exit 1; }
	$(call PNR_CHECK,build/pnr)
	$(call EQ_RUN,pnr,$(call PNR_FINAL_NETLIST,build/pnr),build/pnr/synth/stages,build/pnr/eq/route)

# COVERAGE
COV_TEMPLATES = --top-build '$(COV_TOP_BUILD)' --unit-build '$(COV_UNIT_BUILD)' \
                --top-run '$(COV_TOP_RUN)' --unit-run '$(COV_UNIT_RUN)' \
                --merge '$(COV_MERGE)' --annotate '$(COV_ANNOTATE)'

coverage:
	@for tool in $(COVERAGE) $(COVERAGE_MERGE); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done
	$(PYTHON) dv/coverage/run.py --jobs $(JOBS) --timeout $(TIMEOUT) $(COV_TEMPLATES)

# FORMAL
formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@mkdir -p build/formal
	@rm -rf build/formal/$*
	( $(call FORMAL_RUN,$(basename $*),$(subst .,,$(suffix $*))) ) > build/formal/$*.log 2>&1 || { tail -n 20 build/formal/$*.log; exit 1; }
	@grep -q "DONE (PASS" build/formal/$*.log || { echo "formal $*: no PASS status" >&2; exit 1; }
	@echo "formal $*: proved"

clean:
	rm -rf build

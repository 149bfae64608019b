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

ELAB_CHECK = $(SYNTHESIS) --no-guess --allow $(ELAB_ALLOWED) --run-record build/elab/$(1).json \
             lint --top $(TOP) --rules chip --no-latches --portable \
             $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) -f rtl/build_$(1).f

# A warning is also a finding, so the target fails on it as on an error,
# except for the allowed codes above.
ELAB_FINDINGS         := ^(Warning|ERROR):
ELAB_ALLOWED_FINDINGS := \[($(ELAB_ALLOWED))\]

# SIMULATION
# The compile cache is keyed on the sources and options, but the random start
# state bypasses it, so most runs compile anew for now.
SIMULATE    := $(SIMULATOR) sim
SIM_OPTIONS := --threads 1 --build-threads 1 --cache build/sim-cache

SIM_TOP_RUN  = $(SIMULATE) $(SIM_OPTIONS) -f rtl/build_{build}.f -f rtl/rn_checkers.f -f dv/tb.f --top rn_tb \
               --seed {seed} +SEED={seed} +TEST={test}
SIM_UNIT_RUN = $(SIMULATE) $(SIM_OPTIONS) -f dv/unit/{unit}/tb.f --top rn_{unit}_tb \
               --seed {seed} +SEED={seed} +TEST={unit}

# Random start state of the design, added to every run but the X-start tests.
SIM_TOP_START  = --two-state=random:{seed} --two-state-module $(TOP)
SIM_UNIT_START = --two-state=random:{seed} --two-state-module rn_{unit}

# Compile without running, to tell a build error from a failing test. The
# design module is elaborated as a second top because a start-state module
# that matches nothing is ignored without a word.
SIM_TOP_BUILD  = $(SIMULATE) --lint-only -f rtl/build_{build}.f -f rtl/rn_checkers.f -f dv/tb.f --top rn_tb --top $(TOP)
SIM_UNIT_BUILD = $(SIMULATE) --lint-only -f dv/unit/{unit}/tb.f --top rn_{unit}_tb --top rn_{unit}

# Daphnite-FC build

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
# Wall-clock limit of one test in seconds; the 95% exact fill runs about 13 minutes alone
TEST_TIMEOUT ?= 2400

TOP ?= dfc_top
TOP_F ?= rtl/$(TOP).f
SDC ?= syn/$(TOP).sdc
MACRO_MODELS := $(sort $(wildcard dv/models/fake*.v))
MACROS := $(basename $(notdir $(MACRO_MODELS)))

# The top-level harness build sets TOP_HARNESS to its binary
TOP_HARNESS ?=
-include dv/top/top.mk

.PHONY: all ci lint elab test mutants formal synth equiv gate-sim top-harness tool-versions clean

all: ci

# Run every CI step, then fail if any of them failed
ci:
	@status=0; \
	for step in lint elab formal mutants test; do \
	  echo "ci: $$step"; \
	  $(MAKE) --no-print-directory $$step || { echo "ci: $$step failed"; status=1; }; \
	done; \
	exit $$status

lint:
	$(PYTHON) dv/scripts/lint.py --build $(BUILD)/lint --models "$(MACRO_MODELS)"

# A harness that fails to build leaves no binary, so its tests fail as not run
test:
	@if [ -n "$(TOP_HARNESS)" ]; then \
	  $(MAKE) --no-print-directory top-harness || rm -f $(TOP_HARNESS); \
	fi
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD)/tests --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --harness "$(TOP_HARNESS)"

top-harness: $(TOP_HARNESS)

# Run every mutant, or only the rows listed in MUTANTS (for example MUTANTS="M031 M032")
MUTANTS ?=

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --harness "$(TOP_HARNESS)" \
	  $(addprefix --only ,$(MUTANTS))

# Prove the formal properties of dv/formal, one line per proof
SBY ?= sby

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --sby $(SBY)

clean:
	rm -rf $(BUILD)

include tools/tools.mk

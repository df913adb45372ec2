# Tool commands and recipes

# Simulator: one run of a testbench, compiled and started in one call
SIM_RUN = poppy sim --two-state=random:{seed} {parts} --seed {seed} --status {status} --status-ended \
	{plusargs} {defines} -f {files} {tb} --top {top}
SIM_REFUSED = refused
# One design module started from random state, repeated for each module
SIM_PART = --two-state-module {module}
# One define of a unit's seeds line, repeated for each define
SIM_DEFINE = +define+{define}
SIM_CXX = poppy verilate

# Synthesis, layout and equivalence
SYNTH = gatesyn
PNR = laypnr
EQCHECK = eqcheck

export SIM_RUN SIM_PART SIM_DEFINE SIM_REFUSED SIM_CXX

ELAB_FLAGS = --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACROS))

# Read the whole design, then each container level of the layout at the
# reduced sizes of its row, and refuse latches, loops, bad drivers and any
# warning. Each read keeps its log in $(BUILD)/elab.
ELAB_LEVELS = pnr/levels.txt
ELAB_DIR = $(BUILD)/elab

elab:
	@test -f $(TOP_F) || { echo "elab: $(TOP_F) is missing, nothing to read"; exit 1; }
	@test -f $(ELAB_LEVELS) || { echo "elab: $(ELAB_LEVELS) is missing"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@{ echo "$(TOP) $(TOP)"; \
	  awk '!/^#/ && $$3 == "reduced" { line = $$2 ":" $$1 " " $$2; \
	    for (i = 5; i <= NF; i++) line = line " -G " $$i; print line }' $(ELAB_LEVELS); } | \
	{ reads=0; failed=0; \
	  while read name top parameters; do \
	    reads=$$((reads + 1)); log=$(ELAB_DIR)/$$(echo $$name | tr : .).log; \
	    echo "elab: reading $$top $$parameters from $(TOP_F)" > $$log; \
	    if $(SYNTH) lint --top $$top $(ELAB_FLAGS) $$parameters -f $(TOP_F) >> $$log 2>&1 && \
	      ! grep -q '^\(Warning\|Error\|ERROR\)' $$log; then \
	      echo "elab: $$name ok"; \
	    else \
	      echo "elab: $$name FAILED"; failed=$$((failed + 1)); \
	      grep '^\(Warning\|Error\|ERROR\)' $$log | head -20 | sed 's/^/    /'; \
	    fi; \
	  done; \
	  echo "elab: $$reads reads, $$failed failed"; \
	  if [ $$reads -lt 2 ]; then echo "elab: no reduced level in $(ELAB_LEVELS)"; exit 1; fi; \
	  [ $$failed -eq 0 ]; }

# Print the tool versions
tool-versions:
	@poppy --version
	@$(SYNTH) --version
	@$(PNR) --version
	@$(EQCHECK) --version

# Lay out each level of pnr/levels.txt with the stock flow, the router
# standing in for OpenROAD, and prove its routed netlist against the RTL
PNR_LEVELS ?=
PNR_EQUIV_WALL ?= 3600
PNR_BUDGETS ?=

.PHONY: pnr
pnr:
	@command -v $(PNR) > /dev/null || { echo "pnr: $(PNR) is not installed"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "pnr: $(EQCHECK) is not installed"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: no flow in FLOW_HOME ($(FLOW_HOME))"; exit 1; }
	OPENROAD_EXE=$$(command -v $(PNR)) DFC_PNR_SYNTH=tools/pnr_synth.sh DFC_PNR_EQUIV=tools/pnr_equiv.sh \
	  PNR_EQUIV_WALL=$(PNR_EQUIV_WALL) PNR_BUDGETS=$(PNR_BUDGETS) pnr/run.sh $(BUILD)/pnr $(PNR_LEVELS)

# Hierarchical synthesis
#
# Every block of syn/blocks.txt is synthesized once with its child blocks as
# black boxes, then the netlists are stitched, timed, buffered and timed for
# hold level by level.
SYNTH_BLOCK_DIR ?= $(BUILD)/synth
SYNTH_TOP ?= dfc_top
SYNTH_THREADS ?= 2
SYNTH_STEP_WALL ?= 3600

# Three steps at once: the largest step peaks at 5.6 GB and a core's hold
# repair at 3.9 GB, so three stay within 17 GB of a 24 GB machine.
SYNTH_JOBS ?= 3
SYNTH_OPTIONS = --out $(SYNTH_BLOCK_DIR) --threads $(SYNTH_THREADS) --jobs $(SYNTH_JOBS) \
	--step-wall $(SYNTH_STEP_WALL)
SYNTH_BLOCK = $(PYTHON) tools/synth_block.py $(SYNTH_OPTIONS)

synth:
	$(SYNTH_BLOCK) --top $(SYNTH_TOP)
	$(PYTHON) tools/time_levels.py $(SYNTH_OPTIONS) --top $(SYNTH_TOP)

# Prove every block's netlist against its RTL, one proof at a time. The
# budget is wall time for one proof, with room for a loaded machine.
EQUIV_WALL ?= 7200
EQUIV_THREADS ?= 4

equiv:
	$(SYNTH_BLOCK)
	$(PYTHON) tools/equiv_blocks.py --out $(SYNTH_BLOCK_DIR) --wall $(EQUIV_WALL) --threads $(EQUIV_THREADS)

# Unit tests on the netlists of their units, and top-level tests of the C++
# bench on the whole netlist of dfc_top at full size, all from unknown values
GATE_SIM_DIR ?= $(BUILD)/gate-sim
GATE_TOP_TESTS ?= smoke:1

gate-sim: $(TOP_DEFS_H)
	$(SYNTH_BLOCK)
	$(PYTHON) tools/gate_sim.py --out $(GATE_SIM_DIR) \
	  --drop dv/checkers/dfc_ram_checker.sv \
	  --rebind dv/checkers/dfc_cntmtr_checker.sv=dv/gate/dfc_cntmtr_gate_bind.sv \
	  --rebind dv/checkers/dfc_parser_checker.sv=dv/gate/dfc_parser_gate_bind.sv \
	  --test cntmtr:$(SYNTH_BLOCK_DIR)/units/dfc_cntmtr_rx/net.v:dfc_cntmtr:rtl/core/dfc_cntmtr.v:DIRECTION=0 \
	  --test parser:$(SYNTH_BLOCK_DIR)/units/dfc_parser/net.v:dfc_parser:rtl/core/dfc_parser.v \
	  $(addprefix --top-test ,$(GATE_TOP_TESTS)) --top-netlist $(SYNTH_BLOCK_DIR)/netlists/dfc_top_full.v \
	  --harness-sources "$(TOP_MODEL_SRC) $(TOP_BENCH_SRC)" --harness-flags "$(TOP_CXXFLAGS)"

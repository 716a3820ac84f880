# Tool commands for the top-level Makefile

SIM ?= listed
# make test runs each row as the row chooses (Verilator with coverage, or Poppy for random start
# states and testbenches without RTL), every row in Poppy with SIM=poppy or SIM=simulator, or every
# row in Verilator with SIM=verilator
TEST_SIM := $(subst poppy,simulator,$(SIM))
# Mutant runs take no coverage, so under listed they stay in Poppy
MUTANT_SIM := $(subst listed,simulator,$(TEST_SIM))
MACRO_MODELS := $(shell sed 's@\s*\(#\|//\).*@@' dv/macro_models.f)

lint-%:
	@echo "lint $*: Verilator -Wall"
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f dv/macro_models.f -f rtl/hfg_$*.f
	@echo "lint $*: slang"
	slang --quiet --top $(TOP) -Wextra -Werror -f dv/macro_models.f -f rtl/hfg_$*.f

# gatesyn lint exits 0 on warnings, so any warning or error line fails the step
elab-%:
	@mkdir -p $(OUT)/elab
	@echo "elab $*: synthesis reads the design"
	gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/hfg_macro_ports.sv --empty-blackboxes \
	  -f rtl/hfg_$*.f 2>&1 | tee $(OUT)/elab/$*.log
	@if grep -qE '^(Warning|Error)' $(OUT)/elab/$*.log; then \
	  echo "elab $*: findings, see $(OUT)/elab/$*.log" >&2; exit 1; fi
	@echo "elab $*: no findings"

# Synthesis of the build's top, or of the module that UNIT names
SYNTH_TOP := $(or $(UNIT),$(TOP))

synth:
	SYNTH_THREADS=$(JOBS) tools/synth.sh $(if $(UNIT),--unit) $(SYNTH_TOP) $(BUILD) $(OUT)/synth/$(BUILD)/$(SYNTH_TOP)

# Gate-level simulation of a build's top: one row of dv/tests.list and the reset from X
# Synthesis runs first unless NETLIST names a netlist of the same build
GATESIM_BUILD := $(if $(filter command line,$(origin BUILD)),$(BUILD),small)
GATESIM_TEST ?= small_sf_pair
NETLIST ?=

gatesim: $(VENV)/ready
	SYNTH_THREADS=$(JOBS) PYTHON=$(PYTHON) tools/gatesim.sh $(GATESIM_BUILD) $(GATESIM_TEST) $(OUT) $(NETLIST)

# Layout at a reduced size, outside CI: every unit in turn, or the one that PNR_UNIT names
PNR_UNITS := hfg_reset_sync hfg_rx_admit hfg_regs hfg_time_base hfg_pon_sched hfg_stats \
  hfg_mode_select hfg_classifier hfg_launcher hfg_booker hfg_cell_buffer
PNR_UNIT ?=
PNR_BUILD ?= formal
PNR_LIST := $(or $(PNR_UNIT),$(PNR_UNITS))

# A unit that misses sign-off does not stop the others, but fails the target
pnr:
	@failed=; \
	for unit in $(PNR_LIST); do \
	  NUM_CORES=$(JOBS) SYNTH_THREADS=$(JOBS) tools/pnr.sh $$unit $(PNR_BUILD) $(OUT)/pnr/$(PNR_BUILD)/$$unit \
	    || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: sign-off missed by$$failed" >&2; exit 1; fi; \
	echo "pnr: sign-off met by $(PNR_LIST)"

# Equivalence of the routed and synthesized netlists of make pnr to the RTL
eq:
	@failed=; \
	for unit in $(PNR_LIST); do \
	  EQ_THREADS=$(JOBS) tools/eq.sh $$unit $(OUT)/pnr/$(PNR_BUILD)/$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "eq: not proved for$$failed" >&2; exit 1; fi; \
	echo "eq: proved for $(PNR_LIST)"

# Layout and equivalence of each unit in turn, with the time of each step. A unit that
# misses either goes on to the next, and the target fails at the end.
.PHONY: signoff

signoff:
	@failed=; \
	for unit in $(PNR_LIST); do \
	  out=$(OUT)/pnr/$(PNR_BUILD)/$$unit; \
	  start=$$(date +%s); \
	  NUM_CORES=$(JOBS) SYNTH_THREADS=$(JOBS) tools/pnr.sh $$unit $(PNR_BUILD) $$out || failed="$$failed $$unit:pnr"; \
	  middle=$$(date +%s); \
	  EQ_THREADS=$(JOBS) tools/eq.sh $$unit $$out || failed="$$failed $$unit:eq"; \
	  echo "signoff $$unit: layout $$((middle - start)) s, equivalence $$(($$(date +%s) - middle)) s"; \
	done; \
	if [ -n "$$failed" ]; then echo "signoff: missed by$$failed" >&2; exit 1; fi; \
	echo "signoff: layout and equivalence met by $(PNR_LIST)"

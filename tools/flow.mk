# Tool commands for the top-level Makefile

SIM ?= poppy
# make test runs every test in Poppy unless SIM names verilator, or listed for each row's own
# choice (Verilator with coverage, Poppy for random start states)
TEST_SIM := $(subst poppy,simulator,$(SIM))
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

# Layout of one unit at a reduced size, outside CI
PNR_UNIT ?= hfg_booker
PNR_BUILD ?= formal

pnr:
	tools/pnr.sh $(PNR_UNIT) $(PNR_BUILD) $(OUT)/pnr/$(PNR_BUILD)/$(PNR_UNIT)

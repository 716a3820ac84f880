# Highlander-FHGW

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

# Lint and elaboration cover both builds unless BUILD is given
BUILD ?= large
BUILDS := $(if $(filter command line,$(origin BUILD)),$(BUILD),large small)
TOP := hfg_top
# Synthesis takes one unit alone when UNIT names its module
UNIT ?=
TESTS ?=
JOBS ?= $(shell nproc)
OUT ?= build

VENV := build/venv
PYTHON := $(VENV)/bin/python

include tools/flow.mk

.PHONY: lint lists test elab coverage mutants synth gatesim pnr eq formal formal-long formal-faults clean

lint: lists $(addprefix lint-,$(BUILDS))

# Refuse RTL that no file list names
lists:
	@unlisted=$$(comm -23 <(find rtl -name '*.sv' | sort) <(cat rtl/*.f | sed 's@\s*\(#\|//\).*@@;/^\s*$$/d' | sort -u)); \
	if [ -n "$$unlisted" ]; then echo "lint: in no file list:" $$unlisted >&2; exit 1; fi
	@echo "lint: every RTL file is in a file list"

elab: $(addprefix elab-,$(BUILDS))

test: $(VENV)/ready
	$(PYTHON) dv/scripts/run_tests.py --simulator $(TEST_SIM) --build $(BUILD) --jobs $(JOBS) \
	  --out $(OUT) --tests "$(TESTS)"

# Line, branch and cover point coverage of the Verilator runs, with exclusions in dv/coverage.vlt
# The tests run first unless make test has left their data in the same OUT
coverage: $(VENV)/ready
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD) --jobs $(JOBS) --out $(OUT) \
	  --tests "$(TESTS)"

mutants: $(VENV)/ready
	$(PYTHON) dv/mutants/run.py --simulator $(MUTANT_SIM) --jobs $(JOBS) --out $(OUT)

# Proofs at the formal build size; formal-faults shows that each proof can fail
formal:
	python3 formal/run.py --out $(OUT)/formal --jobs $(JOBS)

formal-faults:
	python3 formal/run.py --faults --out $(OUT)/formal --jobs $(JOBS)

# The induction proofs that take longer than the limit of make formal, outside continuous integration
formal-long:
	python3 formal/run.py --long --timeout 2400 --out $(OUT)/formal --jobs $(JOBS)

# Python for stimulus and scripts
$(VENV)/ready:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check scapy==2.8.0
	touch $@

clean:
	rm -rf build

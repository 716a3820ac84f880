# Highlander-FHGW

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

# Lint and elaboration cover both builds unless BUILD is given
BUILD ?= large
BUILDS := $(if $(filter command line,$(origin BUILD)),$(BUILD),large small)
TOP := hfg_top
TESTS ?=
JOBS ?= $(shell nproc)
OUT ?= build

VENV := build/venv
PYTHON := $(VENV)/bin/python

include tools/flow.mk

.PHONY: lint lists test elab mutants synth clean

lint: lists $(addprefix lint-,$(BUILDS))

# Refuse RTL that no file list names
lists:
	@unlisted=$$(comm -23 <(find rtl -name '*.sv' | sort) <(cat rtl/*.f | sed 's@\s*\(#\|//\).*@@;/^\s*$$/d' | sort -u)); \
	if [ -n "$$unlisted" ]; then echo "lint: in no file list:" $$unlisted >&2; exit 1; fi
	@echo "lint: every RTL file is in a file list"

elab: $(addprefix elab-,$(BUILDS))

test: $(VENV)/ready
	$(PYTHON) dv/scripts/run_tests.py --simulator $(SIM) --build $(BUILD) --jobs $(JOBS) \
	  --out $(OUT) --tests "$(TESTS)"

mutants: $(VENV)/ready
	$(PYTHON) dv/mutants/run.py --simulator $(SIM) --jobs $(JOBS) --out $(OUT)

synth:
	@echo "synth: synthesis is not set up yet, there are no constraints in syn/" >&2
	@exit 1

# Python for stimulus and scripts
$(VENV)/ready:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check scapy==2.8.0
	touch $@

clean:
	rm -rf build

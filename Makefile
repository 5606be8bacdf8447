# vetiver-dmc: lint, elaboration, simulation and model checks
SHELL := /bin/bash
BUILD ?= $(CURDIR)/build
VENV ?= $(CURDIR)/.venv
PYTHON := $(VENV)/bin/python
BUILDS := large small
VERILATOR ?= verilator
YOSYS ?= yosys
export TMPDIR ?= /tmp

.PHONY: all lint elab test coverage model venv clean synth $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint vt_dmc_$*"
	@$(VERILATOR) --lint-only -Wall -f rtl/vt_dmc_$*.f --top-module vt_dmc_$*
	@slang --quiet -f rtl/vt_dmc_$*.f --top vt_dmc_$*

# No latch, no combinational loop, no undriven or multiply driven net.
# read_slang lowers its processes with a proc_prune of its own, which took a
# third of the large build's time, so we read with --no-proc and list the
# passes of proc without proc_prune. It only drops assignments that a later
# one overwrites. Latches are found by proc_dlatch either way.
# read_slang drives every undriven bit from an x constant through a buffer,
# which check takes for a driver. We give those buffers an anyseq source
# instead (the RTL assigns no x) and fail if opt_clean keeps one, because
# then the undriven net is read.
ELAB_PROC = proc_clean; proc_rmdead; proc_init; proc_arst; proc_rom; proc_mux; \
  proc_dlatch; proc_dff; proc_memwr; proc_clean; opt_expr -keepdc

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab vt_dmc_$*"
	@$(YOSYS) -q -l $(BUILD)/elab/vt_dmc_$*.log -p " \
	  read_slang --no-proc --unroll-limit=65536 -f rtl/vt_dmc_$*.f --top vt_dmc_$*; \
	  hierarchy -check -top vt_dmc_$*; \
	  setundef -anyseq t:\$$buf; \
	  $(ELAB_PROC); \
	  opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$anyseq %co3 w:* %i; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# Tests spread over one worker per core; each simulation is compiled once.
# Workers take one item at a time in the order of dv/tests/conftest.py.
# TESTS narrows the run to a folder, file or pytest node id.
TESTS ?= dv/tests
JOBS ?= auto
test: venv
	VT_BUILD=$(BUILD)/sim VT_JOBS=2 $(PYTHON) -m pytest -q -rfEX -n $(JOBS) --dist load --maxschedchunk 1 \
	  --durations=20 $(TESTS)

# Coverage of the last full make test, whose simulations are all built with
# Verilator's --coverage-line and leave one .dat per run. Of rtl/ alone, a
# line point is a block, a case item or an arm of an if-else-if chain, and
# a branch point is the if or the else arm of an if (an absent else
# included) or one arm of a ?: conditional. Both must reach 90%, every
# cover point of the test plan must be hit by some test (the bins no test
# hit are listed), and every simulation must have left its data. Points
# that no test can reach are listed in dv/coverage/exclusions.txt.
coverage: venv $(filter test,$(MAKECMDGOALS))
	$(PYTHON) dv/coverage/report.py $(BUILD)/sim

# Timing-safe evidence: the victim's largest bin difference with the mode on and off
.PHONY: safe-histogram
SAFE_FIGURES = $(foreach b,$(BUILDS),$(foreach c,use_case mode_off,$(BUILD)/sim/top_$(b)/run_$(c)_histogram/histogram.txt))
safe-histogram: venv
	@rm -f $(SAFE_FIGURES)
	VT_BUILD=$(BUILD)/sim VT_JOBS=2 $(PYTHON) -m pytest -q -rfEX -n $(JOBS) dv/tests/top/test_top.py \
	  -k 'top_safe and (use_case_histogram or mode_off_histogram)'
	@cat $(SAFE_FIGURES)

clean:
	rm -rf $(BUILD)

include dv/murphi/model.mk
-include dv/mutants/mutants.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/formal/formal.mk

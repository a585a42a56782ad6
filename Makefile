# Shelduck-BDM build and verification targets.
SHELL := bash
BUILD ?= build
TOP := sd_bdm
RTL_F := rtl/sd_bdm.f
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

LINT_WAIVERS := dv/lint_waivers.vlt

.PHONY: all lint elab test test-% model clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) --top-module $(TOP)
	slang --top $(TOP) -f $(RTL_F) -Wextra --error-limit=50

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "script syn/elab.ys; write_rtlil $(BUILD)/elab/sd_bdm.il"
	@# read_slang turns an undriven net into x constants, so any x left on a cell input is one
	@! grep -nE "connect .*'[01]*x" $(BUILD)/elab/sd_bdm.il || { echo 'elab: undriven net'; exit 1; }

test:
	bash dv/bin/run_tests $(BUILD) dv/tests.d $(JOBS)

test-%:
	bash dv/bin/run_tests $(BUILD) dv/tests.d 1 $*

model:
	bash model/run_models $(BUILD)/model

clean:
	rm -rf $(BUILD)

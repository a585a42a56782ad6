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
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test:
	bash dv/bin/run_tests $(BUILD) dv/tests.d $(JOBS)

test-%:
	bash dv/bin/run_tests $(BUILD) dv/tests.d 1 $*

model:
	bash model/run_models $(BUILD)/model

clean:
	rm -rf $(BUILD)

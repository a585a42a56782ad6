# Shelduck-BDM build and verification targets.
SHELL := bash
BUILD ?= build
TOP := sd_bdm
RTL_F := rtl/sd_bdm.f
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

LINT_WAIVERS := dv/lint_waivers.vlt

.PHONY: all lint elab test test-% coverage model formal formal-btp formal-dma formal-equiv mutants clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) --top-module $(TOP)
	@# Width casts that stop a context from widening a modulo difference are kept on purpose.
	slang --top $(TOP) -f $(RTL_F) -Wextra -Wno-useless-cast -Werror --error-limit=50

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "script syn/elab.ys; write_rtlil $(BUILD)/elab/sd_bdm.il"
	@# read_slang ties an undriven net to x, which opt leaves as a module-level connection
	@! grep -nE "^  connect \\\\[^ ]+ .*'[01]*x" $(BUILD)/elab/sd_bdm.il || { echo 'elab: undriven net'; exit 1; }

test:
	bash dv/bin/run_tests $(BUILD) dv/tests.d $(JOBS)

test-%:
	bash dv/bin/run_tests $(BUILD) dv/tests.d 1 $*

coverage:
	SD_COVERAGE=1 bash dv/bin/run_tests $(BUILD)/cov dv/tests.d $(JOBS) || true
	verilator_coverage --write-info $(BUILD)/cov/merged.info $$(find $(BUILD)/cov/out -name coverage.dat)
	@# a shortfall listed in dv/known_failing.list is reported but does not fail the target
	python3 scripts/coverage_report.py $(BUILD)/cov/merged.info dv/coverage_exclusions.list || grep -q '^coverage ' dv/known_failing.list

formal: formal-btp formal-dma formal-equiv

# Bounded proofs: plan switch to depth 24, record ordering to depth 12.
formal-btp:
	mkdir -p $(BUILD)/formal
	cd formal/btp && sby -f -d $(abspath $(BUILD))/formal/btp_switch btp_switch.sby bmc

formal-dma:
	mkdir -p $(BUILD)/formal
	cd formal/dma && sby -f -d $(abspath $(BUILD))/formal/dma_seq seq.sby

# Equivalence proofs of surviving mutants, one folder each under formal/equiv
formal-equiv: formal-equiv-M23

formal-equiv-%:
	bash formal/equiv/run $* $(BUILD)/formal/equiv

mutants:
	bash scripts/run_mutants $(BUILD)/mutants

model:
	bash model/run_models $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Synthesis and slow-corner timing (outside CI)
# The whole design takes well over 20 minutes in the flow, so the units are
# synthesized and timed one by one, in parallel, from one config and SDC.
SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_UNITS = sd_fe sd_chan sd_tune sd_mf sd_det sd_est sd_trk sd_map sd_btp sd_dma sd_regs
SYNTH_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist
SYNTH_SRAM_LIBS = $(foreach m,$(SYNTH_MACROS),$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
SYNTH_SLOW_LIBS = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(SYNTH_SRAM_LIBS)

.PHONY: synth

synth:
	@for tool in yosys sta python3; do command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; done
	@test -f "$(FLOW_HOME)/Makefile" || { echo 'synth: FLOW_HOME does not hold the OpenROAD flow'; exit 1; }
	@for lib in $(SYNTH_SLOW_LIBS); do test -f $$lib || { echo "synth: $$lib missing"; exit 1; }; done
	mkdir -p $(SYNTH_BUILD)/units $(SYNTH_BUILD)/arith
	printf '%s\n' $(SYNTH_UNITS) | xargs -P $(JOBS) -I{} bash syn/synth_unit.sh {} $(SYNTH_BUILD)/units "$(SYNTH_SLOW_LIBS)"
	TMPDIR=/tmp yosys -q -l $(SYNTH_BUILD)/arith/yosys.log -p "script syn/arith.ys; write_json $(SYNTH_BUILD)/arith/sd_bdm.json"
	python3 syn/arith_paths.py $(SYNTH_BUILD)/arith/sd_bdm.json $(SYNTH_BUILD)/arith_paths.txt
	python3 syn/report.py $(SYNTH_BUILD)/units $(SYNTH_BUILD)/arith_paths.txt $(SYNTH_BUILD)/summary.txt \
	  $(SYNTH_UNITS) -- $(SYNTH_SRAM_LIBS)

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
	@# read_slang ties an undriven net to x, which opt leaves as a module-level connection
	@! grep -nE "^  connect \\\\[^ ]+ .*'[01]*x" $(BUILD)/elab/sd_bdm.il || { echo 'elab: undriven net'; exit 1; }

test:
	bash dv/bin/run_tests $(BUILD) dv/tests.d $(JOBS)

test-%:
	bash dv/bin/run_tests $(BUILD) dv/tests.d 1 $*

model:
	bash model/run_models $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Synthesis and slow-corner timing (outside CI)
SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_RESULTS = $(SYNTH_BUILD)/orfs/results/ihp-sg13g2/sd_bdm/base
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
	mkdir -p $(SYNTH_BUILD)/orfs $(SYNTH_BUILD)/arith
	TMPDIR=/tmp $(MAKE) -C $(SYNTH_BUILD)/orfs -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS) synth
	SD_LIBS="$(SYNTH_SLOW_LIBS)" SD_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v SD_OUT=$(SYNTH_BUILD) \
	  TMPDIR=/tmp yosys -q -l $(SYNTH_BUILD)/stat.log -c syn/stat.tcl
	SD_LIBS="$(SYNTH_SLOW_LIBS)" SD_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v SD_SDC=syn/constraint.sdc SD_OUT=$(SYNTH_BUILD) \
	  sta -no_init -exit syn/sta.tcl > $(SYNTH_BUILD)/sta.log
	TMPDIR=/tmp yosys -q -l $(SYNTH_BUILD)/arith/yosys.log -p "script syn/arith.ys; write_json $(SYNTH_BUILD)/arith/sd_bdm.json"
	python3 syn/arith_paths.py $(SYNTH_BUILD)/arith/sd_bdm.json $(SYNTH_BUILD)/arith_paths.txt
	python3 syn/report.py $(SYNTH_BUILD)/stat.json $(SYNTH_BUILD) $(SYNTH_BUILD)/arith_paths.txt \
	  $(SYNTH_BUILD)/summary.txt $(SYNTH_SRAM_LIBS)

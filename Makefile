# Shelduck-BDM build and verification targets.
SHELL := bash
BUILD ?= build
TOP := sd_bdm
RTL_F := rtl/sd_bdm.f
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

LINT_WAIVERS := dv/lint_waivers.vlt

.PHONY: all lint elab test test-% coverage model formal formal-btp formal-btp-frame formal-btp-frame-sim \
  formal-btp-frame-prove formal-btp-switch-sim formal-btp-timer formal-btp-adv formal-btp-switch formal-dma \
  formal-dma-sim formal-dma-prove formal-equiv mutants known-check clean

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

# COVERAGE=1 runs the tests with coverage on, in $(BUILD)/cov. CI runs each
# test once that way, and make coverage then reports on that run's data,
# running the tests itself only when a file of rtl or dv is newer.
COV_BUILD := $(BUILD)/cov
TEST_SOURCES := $(shell find rtl dv -type f -not -path '*/__pycache__/*')

test:
	$(if $(COVERAGE),SD_COVERAGE=1) bash dv/bin/run_tests $(if $(COVERAGE),$(COV_BUILD),$(BUILD)) dv/tests.d $(JOBS)

test-%:
	bash dv/bin/run_tests $(BUILD) dv/tests.d 1 $*

# every test of one unit bench, for example make test-unit/chan
test-unit/%:
	bash dv/bin/run_tests $(BUILD) dv/tests.d 1 unit/$*

$(COV_BUILD)/results.txt: $(TEST_SOURCES)
	-SD_COVERAGE=1 bash dv/bin/run_tests $(COV_BUILD) dv/tests.d $(JOBS)

coverage: $(COV_BUILD)/results.txt
	@test -f $< || { echo 'coverage: the test run did not finish'; exit 1; }
	verilator_coverage --write-info $(COV_BUILD)/merged.info $$(find $(COV_BUILD)/out -name coverage.dat)
	@# a shortfall recorded under coverage in dv/known_failing.list is reported but does not fail the target
	python3 scripts/coverage_report.py $(COV_BUILD)/merged.info dv/coverage_exclusions.list > $(COV_BUILD)/coverage.txt 2>&1; \
	  status=$$?; cat $(COV_BUILD)/coverage.txt; \
	  [ $$status -eq 0 ] || bash dv/bin/known_failure coverage $(COV_BUILD)/coverage.txt

# A listed test that fails with one error more than its entry records must
# fail: top_reg_rules with a deliberately wrong expectation of the write at w + 3
KNOWN_CHECK := $(BUILD)/known_check
KNOWN_CHECK_ERROR := ERROR: plan write set up at w + 3 of a switch request taken

known-check:
	rm -rf $(KNOWN_CHECK)/logs $(KNOWN_CHECK)/results.txt
	bash dv/bin/run_tests $(KNOWN_CHECK) dv/known_check.d 1 || true
	grep -q '^FAIL top_reg_rules .*not as recorded' $(KNOWN_CHECK)/results.txt
	test "$$(grep '^not recorded' $(KNOWN_CHECK)/logs/top_reg_rules.known)" = 'not recorded: $(KNOWN_CHECK_ERROR)'
	@echo 'known-check: top_reg_rules fails on its one unrecorded error'

formal: formal-btp formal-dma formal-equiv

# Plan switch: unbounded (PDR) on the superframe timer and bank window in both
# modes. Ticket banks on the whole unit, both modes: tasks timer and adv prove
# their invariants by k-induction, and the bank check itself is bounded to
# depth 24 (task bmc), because with wrap-safe instant compares the induction of
# task prove does not close (nothing bounds how long a due slot is overdue).
# Record ordering: unbounded (k-induction). The frame, ticket-bank and
# ordering harnesses first run their properties as concurrent assertions in
# Verilator under random stimulus.
FORMAL_SIM = verilator --binary --timing --assert -O1 -Wno-fatal

# Build a harness's simulation, top $(1) from files $(2), and run it on eight seeds
define formal_sim
mkdir -p $(BUILD)/formal
$(FORMAL_SIM) --top-module $(1) -Mdir $(BUILD)/formal/$(1) -o Vsim $(2) > $(BUILD)/formal/$(1).log 2>&1
for seed in 1 2 3 4 5 6 7 8; do $(BUILD)/formal/$(1)/Vsim +seed=$$seed || exit 1; done
endef

BTP_FRAME_FILES = rtl/pkg/sd_pkg.sv rtl/common/sd_ram_sp.sv rtl/common/sd_ram_model.sv \
  rtl/btp/sd_btp_pkg.sv \
  rtl/btp/sd_btp_time_add.sv rtl/btp/sd_btp_frame.sv rtl/btp/sd_btp_bank.sv \
  formal/btp/btp_frame_fv.sv formal/btp/btp_frame_sim.sv
BTP_SWITCH_FILES = rtl/pkg/sd_pkg.sv rtl/common/sd_ram_sp.sv rtl/common/sd_ram_model.sv \
  rtl/btp/sd_btp_pkg.sv rtl/btp/sd_btp_time_add.sv rtl/btp/sd_btp_frame.sv rtl/btp/sd_btp_bank.sv \
  rtl/btp/sd_btp_fetch.sv rtl/btp/sd_btp_issue.sv rtl/btp/sd_btp.sv \
  -Iformal/btp formal/btp/btp_switch_sim.sv
SEQ_FILES = rtl/pkg/sd_pkg.sv rtl/dma/sd_dma_pkg.sv rtl/common/sd_ram_tp.sv rtl/common/sd_ram_model.sv rtl/dma/sd_dma_fifo.sv \
  rtl/dma/sd_dma_seq.sv \
  formal/dma/seq_harness.sv formal/dma/seq_sim.sv

formal-btp: formal-btp-frame formal-btp-switch-sim formal-btp-timer formal-btp-adv formal-btp-switch

# The simulation and the proof of a harness are independent runs
formal-btp-frame: formal-btp-frame-sim formal-btp-frame-prove

formal-btp-frame-sim:
	$(call formal_sim,btp_frame_sim,$(BTP_FRAME_FILES))

formal-btp-frame-prove:
	mkdir -p $(BUILD)/formal
	cd formal/btp && sby -f -d $(abspath $(BUILD))/formal/btp_frame btp_frame.sby prove

formal-btp-switch-sim:
	$(call formal_sim,btp_switch_sim,$(BTP_SWITCH_FILES))

# The three tasks of the ticket bank proof are independent runs
formal-btp-timer:
	mkdir -p $(BUILD)/formal
	cd formal/btp && sby -f -d $(abspath $(BUILD))/formal/btp_switch_timer btp_switch.sby timer

formal-btp-adv:
	mkdir -p $(BUILD)/formal
	cd formal/btp && sby -f -d $(abspath $(BUILD))/formal/btp_switch_adv btp_switch.sby adv

formal-btp-switch:
	mkdir -p $(BUILD)/formal
	cd formal/btp && sby -f -d $(abspath $(BUILD))/formal/btp_switch btp_switch.sby bmc

formal-dma: formal-dma-sim formal-dma-prove

formal-dma-sim:
	$(call formal_sim,seq_sim,$(SEQ_FILES))

formal-dma-prove:
	mkdir -p $(BUILD)/formal
	cd formal/dma && sby -f -d $(abspath $(BUILD))/formal/dma_seq seq.sby

# Equivalence proofs of surviving mutants, one folder each under formal/equiv,
# for every row of dv/mutants_proved.list that names a formal-equiv target
EQUIV_IDS = $(patsubst formal-equiv-%,%,$(filter formal-equiv-%,$(shell awk '{print $$2}' dv/mutants_proved.list)))

formal-equiv: $(addprefix formal-equiv-,$(EQUIV_IDS))

# A proof that passed stands until a file of rtl, the mutant table or the
# proof's folder changes, so make mutants reuses the proofs of make formal.
.SECONDEXPANSION:
.PRECIOUS: $(BUILD)/formal/equiv/%.proved
formal-equiv-%: $(BUILD)/formal/equiv/%.proved
	@echo "equiv: $* proved equivalent ($<)"

$(BUILD)/formal/equiv/%.proved: $$(shell find rtl formal/equiv/$$* -type f) dv/mutants.tsv formal/equiv/run
	rm -f $@
	bash formal/equiv/run $* $(BUILD)/formal/equiv
	touch $@

# Each mutant runs its tests on two job slots
mutants:
	bash scripts/run_mutants $(BUILD)/mutants $(shell echo $$(( ($(JOBS) + 1) / 2 ))) $(BUILD)

model:
	bash model/run_models $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Synthesis and slow-corner timing (outside CI)
# The whole design takes well over an hour in one flow run, so the units are
# synthesized one by one, in parallel, from one config and SDC, and joined
# with the glue of sd_bdm into one netlist that is timed as a whole.
SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_UNITS = sd_fe sd_chan sd_tune sd_mf sd_det sd_est sd_trk sd_map sd_btp sd_dma sd_regs
# Largest first, so that the parallel runs end together
SYNTH_RUNS = sd_det sd_mf sd_chan sd_est sd_btp sd_dma sd_trk sd_tune sd_tune_lane1 sd_map sd_regs sd_fe \
  sd_bdm_glue
SYNTH_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist
SYNTH_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SYNTH_PLATFORM := $(FLOW_HOME)/platforms/ihp-sg13g2
SYNTH_SRAM_LIBS = $(foreach m,$(SYNTH_MACROS),$(SYNTH_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
SYNTH_SLOW_LIBS = $(SYNTH_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(SYNTH_SRAM_LIBS)
SYNTH_FAST_LIBS = $(SYNTH_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
  $(foreach m,$(SYNTH_MACROS),$(SYNTH_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/sg13g2_tech.lef $(SYNTH_PLATFORM)/lef/sg13g2_stdcell.lef \
  $(foreach m,$(SYNTH_MACROS),$(SYNTH_SRAM)/lef/$(m).lef)
SYNTH_NETLIST = orfs/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
WHOLE = $(SYNTH_BUILD)/whole

.PHONY: synth synth-tools pnr gate

synth-tools:
	@for tool in yosys sta openroad python3; do command -v $$tool > /dev/null || { echo "$$tool not found"; exit 1; }; done
	@test -f "$(FLOW_HOME)/Makefile" || { echo 'FLOW_HOME does not hold the OpenROAD flow'; exit 1; }
	@for file in $(SYNTH_SLOW_LIBS) $(SYNTH_FAST_LIBS) $(SYNTH_LEFS); do test -f $$file || { echo "$$file missing"; exit 1; }; done

synth: synth-tools
	mkdir -p $(SYNTH_BUILD)/units $(SYNTH_BUILD)/arith $(WHOLE)
	printf '%s\n' $(SYNTH_RUNS) | xargs -P $(JOBS) -I{} nice bash syn/synth_unit.sh {} $(SYNTH_BUILD)/units \
	  "$(SYNTH_SLOW_LIBS)" "$(SYNTH_LEFS)"
	@# whole design from the buffered unit netlists
	python3 syn/stitch.py $(WHOLE)/sd_bdm.v $(SYNTH_BUILD)/units/sd_bdm_glue/$(call SYNTH_NETLIST,sd_bdm_glue) \
	  $(foreach u,$(SYNTH_UNITS),$(u):$(u):$(SYNTH_BUILD)/units/$(u)/buffered.v) \
	  sd_tune_lane1:sd_tune:$(SYNTH_BUILD)/units/sd_tune_lane1/buffered.v
	SD_TOP=sd_bdm SD_NETLIST=$(WHOLE)/sd_bdm.v SD_OUT=$(WHOLE) SD_SDC=syn/constraint.sdc SD_LIBS="$(SYNTH_SLOW_LIBS)" \
	  SD_BUFFERED=1 nice sta -no_init -exit syn/sta.tcl > $(WHOLE)/sta.log 2>&1 || { echo 'synth: whole-design timing failed'; exit 1; }
	TMPDIR=/tmp yosys -q -l $(SYNTH_BUILD)/arith/yosys.log -p "script syn/arith.ys; write_json $(SYNTH_BUILD)/arith/sd_bdm.json"
	python3 syn/arith_paths.py $(SYNTH_BUILD)/arith/sd_bdm.json $(SYNTH_BUILD)/arith_paths.txt
	python3 syn/report.py $(SYNTH_BUILD) $(SYNTH_BUILD)/arith_paths.txt $(SYNTH_BUILD)/summary.txt \
	  $(SYNTH_UNITS) sd_tune_lane1 -- $(SYNTH_SRAM_LIBS)

# One unit alone, for example make synth-sd_det
synth-%: synth-tools
	mkdir -p $(SYNTH_BUILD)/units
	nice bash syn/synth_unit.sh $* $(SYNTH_BUILD)/units "$(SYNTH_SLOW_LIBS)" "$(SYNTH_LEFS)"

# Layout (outside CI)
# Every layout run of syn/runs.txt, smallest first: whole units, reduced forms and
# the pieces of the larger units (synthesis notes, Layout).
PNR_BUILD ?= $(BUILD)/pnr
PNR_UNITS ?= sd_trk_gain sd_fe sd_regs sd_mf_farrow sd_tune_mix sd_map \
  sd_dma_rest sd_est_post_rotation_lc2uw4 sd_mf_lc2t3_rest sd_det_corr_lc2_uw32 sd_chan_lc4t2 \
  sd_est_post_lc2uw4_rest sd_est_calc_lc2uw4_rest sd_est_lc2uw4_rest sd_est_cubic_uw_lc2uw4 sd_dma_axi \
  sd_det_lc2_uw32_rest sd_trk_lc2_rest sd_tune_rest sd_btp_lc2
PNR_JOBS ?= 1
PNR_CORES ?= 4

pnr: synth-tools
	@command -v klayout > /dev/null || { echo 'pnr: klayout not found'; exit 1; }
	mkdir -p $(PNR_BUILD)
	printf '%s\n' $(PNR_UNITS) | SD_SLOW_LIBS="$(SYNTH_SLOW_LIBS)" SD_FAST_LIBS="$(SYNTH_FAST_LIBS)" \
	  xargs -P $(PNR_JOBS) -I{} nice bash syn/pnr_unit.sh {} $(PNR_BUILD) NUM_CORES=$(PNR_CORES); \
	  python3 syn/pnr_check.py $(PNR_BUILD) $(PNR_UNITS)

# Gate-level checks (outside CI, after make synth)
# Each unit netlist leaves reset from X with known control outputs in Icarus,
# with the PDK's cell models. Verilator runs one top-level test with the
# listed units taken from their synthesized netlists and the rest from RTL.
# gate-chip runs the reset check on the whole netlist with the cell models
# inlined as primitives, because Icarus needs about 10 KB per cell instance.
# gate-chip-top runs the top-level test on the whole netlist in Verilator.
GATE_BUILD ?= $(BUILD)/gate
GATE_X_UNITS ?= $(SYNTH_UNITS) sd_tune_lane1
GATE_UNITS ?= $(SYNTH_UNITS)
GATE_TEST ?= gate_mix
GATE_JOBS ?= 3
GATE_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_SRAM_MODELS = $(foreach m,$(SYNTH_MACROS),$(SYNTH_SRAM)/verilog/$(m).v) \
  $(SYNTH_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SYNTH_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
  $(SYNTH_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_ideal.v
GATE_MODELS = $(GATE_CELLS)/sg13g2_stdcell.v $(GATE_CELLS)/sg13g2_udp.v $(GATE_SRAM_MODELS)
# sd_tune brings the netlist of the second lane along
GATE_NETLISTS = $(foreach u,$(GATE_UNITS) $(if $(filter sd_tune,$(GATE_UNITS)),sd_tune_lane1),\
  $(u)=$(SYNTH_BUILD)/units/$(u)/buffered.v)

.PHONY: gate-tools gate-reset gate-top gate-chip gate-chip-top gate-ram

gate-tools: synth-tools
	@for tool in iverilog vvp verilator; do command -v $$tool > /dev/null || { echo "$$tool not found"; exit 1; }; done
	@for file in $(GATE_MODELS); do test -f $$file || { echo "$$file missing"; exit 1; }; done

gate: gate-reset gate-top

# Reset from X, unit by unit. GATE_INLINE=1 runs the netlists with the cells
# inlined as for gate-chip, as a cross-check of the inlining.
GATE_RESET = $(GATE_BUILD)/reset$(if $(GATE_INLINE),_inline)

gate-reset: gate-tools
	@for unit in $(GATE_X_UNITS); do test -f $(SYNTH_BUILD)/units/$$unit/buffered.v \
	  || { echo "gate: no netlist of $$unit, run make synth first"; exit 1; }; done
	mkdir -p $(GATE_RESET)
	@status=0; for unit in $(GATE_X_UNITS); do \
	  netlist=$(SYNTH_BUILD)/units/$$unit/buffered.v; models="$(GATE_MODELS)"; \
	  if [ -n "$(GATE_INLINE)" ]; then \
	    python3 dv/gate/inline_cells.py $(GATE_CELLS)/sg13g2_stdcell.v $$netlist $(GATE_RESET)/$$unit.v > /dev/null \
	      || { status=1; continue; }; \
	    netlist=$(GATE_RESET)/$$unit.v; models="$(GATE_CELLS)/sg13g2_udp.v $(GATE_SRAM_MODELS)"; \
	  fi; \
	  python3 dv/gate/unit_reset.py . $$netlist $${unit%_lane1} $(GATE_RESET)/tb_$$unit.sv \
	  && /usr/bin/time -f "%e s, %M KB" -o $(GATE_RESET)/$$unit.build.time \
	    nice iverilog -g2012 -gno-specify -DFUNCTIONAL -o $(GATE_RESET)/$$unit.vvp -s tb_unit_reset \
	    $(GATE_RESET)/tb_$$unit.sv $$netlist $$models > $(GATE_RESET)/$$unit.build.log 2>&1 \
	  && /usr/bin/time -f "%e s, %M KB" -o $(GATE_RESET)/$$unit.time \
	    nice vvp -n $(GATE_RESET)/$$unit.vvp > $(GATE_RESET)/$$unit.log 2>&1 \
	  && grep -q '^TEST PASSED' $(GATE_RESET)/$$unit.log \
	  && echo "gate: $$unit leaves reset with known control outputs" \
	  || { echo "gate: reset from X failed for $$unit, see $(GATE_RESET)/$$unit.log"; status=1; }; \
	done; exit $$status

# One top-level test with the units of GATE_UNITS from their netlists
gate-top: gate-tools
	GATE_JOBS=$(GATE_JOBS) nice bash dv/gate/run_top.sh $(GATE_BUILD)/top $(GATE_TEST) $(GATE_CELLS)/sg13g2_stdcell.v $(GATE_SRAM_MODELS) \
	  $(GATE_NETLISTS)

gate-chip: gate-tools
	@test -f $(WHOLE)/sd_bdm.v || { echo "gate-chip: no whole netlist, run make synth first"; exit 1; }
	mkdir -p $(GATE_BUILD)/chip
	python3 dv/gate/inline_cells.py $(GATE_CELLS)/sg13g2_stdcell.v $(WHOLE)/sd_bdm.v $(GATE_BUILD)/chip/sd_bdm.v
	/usr/bin/time -f "%e s, %M KB" -o $(GATE_BUILD)/chip/build.time \
	  nice iverilog -g2012 -gno-specify -DFUNCTIONAL -o $(GATE_BUILD)/chip/reset.vvp -s tb_reset dv/gate/tb_reset.sv \
	  $(GATE_BUILD)/chip/sd_bdm.v $(GATE_CELLS)/sg13g2_udp.v $(GATE_SRAM_MODELS) > $(GATE_BUILD)/chip/build.log 2>&1 \
	  || { echo 'gate-chip: Icarus build failed'; exit 1; }
	/usr/bin/time -f "%e s, %M KB" -o $(GATE_BUILD)/chip/reset.time nice vvp -n $(GATE_BUILD)/chip/reset.vvp \
	  > $(GATE_BUILD)/chip/reset.log 2>&1; grep -q '^TEST PASSED' $(GATE_BUILD)/chip/reset.log \
	  || { echo "gate-chip: reset from X failed, see $(GATE_BUILD)/chip/reset.log"; exit 1; }

# One top-level test with sd_bdm from the whole netlist and no RTL but the packages
gate-chip-top: gate-tools
	@test -f $(WHOLE)/sd_bdm.v || { echo "gate-chip-top: no whole netlist, run make synth first"; exit 1; }
	GATE_JOBS=$(GATE_JOBS) nice bash dv/gate/run_top.sh $(GATE_BUILD)/chip_top $(GATE_TEST) $(GATE_CELLS)/sg13g2_stdcell.v \
	  $(GATE_SRAM_MODELS) sd_bdm=$(WHOLE)/sd_bdm.v

# RAM wrappers mapped onto the PDK's functional macro models against the flop model
gate-ram:
	@command -v iverilog > /dev/null || { echo 'iverilog not found'; exit 1; }
	@for file in $(GATE_SRAM_MODELS); do test -f $$file || { echo "$$file missing"; exit 1; }; done
	bash dv/gate/ram_map.sh $(GATE_BUILD)/ram_map $(GATE_SRAM_MODELS)

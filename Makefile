# =============================================================================
# Makefile : lint, elaboration and tests of Lullaby-LSTM
# =============================================================================

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equivalence.mk

BUILD   ?= build
JOBS    ?= $(shell nproc)
SEED    ?= 1
CONFIGS := barrel endcap
PYTHON  ?= python3

VERILATOR     ?= verilator
VL_SIM_FLAGS  := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique
VL_LINT_FLAGS := --lint-only -Wall --timing rtl/lint.vlt
SLANG         ?= slang
SLANG_FLAGS   := --error-limit=50

UNITS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

.PHONY: all lint elab test units units-sim model tests tests-vl accuracy mutants upsets upsets-short \
        formal synth ci clean
all: lint elab test

# -----------------------------------------------------------------------------
# Lint and elaboration, both builds
# -----------------------------------------------------------------------------

lint: $(addprefix lint-,$(CONFIGS))

lint-%:
	$(VERILATOR) $(VL_LINT_FLAGS) -f rtl/lul.f rtl/lul_$*.sv --top-module lul_$*
	$(SLANG) $(SLANG_FLAGS) -f rtl/lul.f rtl/lul_$*.sv --top lul_$*

elab: $(addprefix elab-,$(CONFIGS))

elab-%:
	@mkdir -p $(BUILD)/elab/$*
	$(SYN_LINT) $(SYN_TOP) lul_$* -f rtl/lul.f rtl/lul_$*.sv > $(BUILD)/elab/$*/elab.log 2>&1 \
	  || (cat $(BUILD)/elab/$*/elab.log; exit 1)
	@tail -5 $(BUILD)/elab/$*/elab.log

# -----------------------------------------------------------------------------
# Unit tests, each on both simulators
# -----------------------------------------------------------------------------

units: $(addprefix unit-,$(UNITS))
units-sim: $(addprefix unit-sim-,$(UNITS))

unit-sim-%:
	@mkdir -p $(BUILD)/unit/$*
	$(SIM) -f dv/unit/$*/files.f $(SIM_TOP) tb_$* $(SIM_SEED) $(SEED) > $(BUILD)/unit/$*/sim.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$*/sim.log; exit 1)
	@grep -E "passed|failed" $(BUILD)/unit/$*/sim.log | tail -1

# unit-sim-NAME first, then the same test under Verilator
unit-%: unit-sim-%
	$(VERILATOR) $(VL_SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(BUILD)/unit/$*/vl -o tb > $(BUILD)/unit/$*/vl_build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$*/vl_build.log; exit 1)
	$(BUILD)/unit/$*/vl/tb +verilator+seed+$(SEED) > $(BUILD)/unit/$*/vl.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$*/vl.log; exit 1)
	@grep -E "passed|failed" $(BUILD)/unit/$*/vl.log | tail -1

# -----------------------------------------------------------------------------
# Formal proofs at small sizes
# -----------------------------------------------------------------------------

FORMAL_PROOFS := tmr_reg fifo ingest_layer candidate_queue fault_manager fault_manager_endcap \
                 sequencer_port sequencer_port_endcap sequencer_bound sequencer_bound_endcap \
                 sequencer_retire sequencer_retire_endcap

formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	bash dv/formal/run.sh $* $(BUILD)/formal

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------

# test keeps to the event-driven simulator apart from the accuracy run. Under
# Verilator, CI runs only the top-level tests of the coverage list, and units
# and tests-vl run the rest outside it.
test: units-sim model tests accuracy

TEST_JOBS ?= $(JOBS)

tests:
	BUILD=$(BUILD) JOBS=$(TEST_JOBS) SIM_CMD="$(SIM)" SIM_TOP_FLAG="$(SIM_TOP)" SIM_SEED_FLAG="$(SIM_SEED)" \
	  SIM_DEFINE_FLAG="$(SIM_DEFINE)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" SIM_LABEL=sim \
	  bash dv/tb/run_tests.sh

# the same list under Verilator, compiled once per build
tests-vl:
	BUILD=$(BUILD) SIM_LABEL=verilator SIM_RANDOM_INIT="+verilator+rand+reset+2" \
	  SIM_BUILD="$(VERILATOR) $(VL_SIM_FLAGS) --timescale 1ns/1ps --top-module tb_top -Mdir @DIR@ -o tb" \
	  SIM_RUN="@DIR@/tb +verilator+seed+@SEED@" bash dv/tb/run_tests.sh

# -----------------------------------------------------------------------------
# Line and branch coverage under Verilator, with the cover points
# -----------------------------------------------------------------------------

# The top-level tests of COVERAGE_LIST, a subset of dv/tb/tests.list chosen
# to reach the figures and every cover point, run once more under Verilator,
# each build's model built once with coverage. dv/coverage/coverage.vlt leaves
# the testbench out, so the summary of verilator_coverage counts rtl/ alone.
# The run fails on a failed test, a cover point never hit, or a line or branch
# figure of a build below the target.
COVERAGE_DIR     = $(BUILD)/coverage
COVERAGE_TARGET ?= 90
COVERAGE_LIST   ?= dv/coverage/tests.list
COVERAGE_GROUPS ?= 16
VL_COV_FLAGS    := --coverage-line --coverage-user dv/coverage/coverage.vlt

# The unit tests are not needed for the figures and each unit model costs a
# compile of its own, so none runs unless named here (UNITS names them all).
COVERAGE_UNITS  ?=

# -O1 compiles the megabyte files of the top-level models several times
# faster than Verilator's default -Os.
COVERAGE_OPT    ?= -O1

# Verilator writes the C++ only. A sub-make compiles it in the job slots of
# this make, so the models and unit tests share JOBS compilers instead of
# each starting its own JOBS.
VL_COV_MODEL    := $(filter-out --binary,$(VL_SIM_FLAGS)) --cc --exe --main $(VL_COV_FLAGS) \
                   --output-groups $(COVERAGE_GROUPS)

# folder, top module, sources, log
define coverage_model
	@mkdir -p $(1)
	$(VERILATOR) $(VL_COV_MODEL) $(3) --top-module $(2) -Mdir $(1) -o tb > $(4) 2>&1 \
	  || (tail -40 $(4); exit 1)
	$(MAKE) -C $(1) -f V$(2).mk OPT_FAST=$(COVERAGE_OPT) >> $(4) 2>&1 || (tail -40 $(4); exit 1)
endef

.PHONY: coverage coverage-units coverage-tests coverage-report
coverage:
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	$(MAKE) -k -j $(JOBS) coverage-tests $(addprefix coverage-unit-,$(COVERAGE_UNITS)) \
	  > $(COVERAGE_DIR)/runs.log 2>&1; \
	  status=$$?; grep -E "^(FAIL|KNOWN|PASS +.*known)|passed|failed|Error" $(COVERAGE_DIR)/runs.log; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-units: $(addprefix coverage-unit-,$(UNITS))

coverage-unit-%:
	$(call coverage_model,$(COVERAGE_DIR)/unit/$*/vl,tb_$*,-f dv/unit/$*/files.f,$(COVERAGE_DIR)/unit/$*/vl_build.log)
	$(COVERAGE_DIR)/unit/$*/vl/tb +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(COVERAGE_DIR)/unit/$*/coverage.dat > $(COVERAGE_DIR)/unit/$*/vl.log 2>&1 \
	  || (tail -40 $(COVERAGE_DIR)/unit/$*/vl.log; exit 1)
	@grep -E "passed|failed" $(COVERAGE_DIR)/unit/$*/vl.log | tail -1

# tb_top of one build, in the folder where run_tests.sh looks for it
coverage-model-%:
	$(call coverage_model,$(COVERAGE_DIR)/tb/verilator/$*,tb_top,--timescale 1ns/1ps -f dv/tb/files.f \
	  $(if $(filter endcap,$*),+define+LUL_ENDCAP),$(COVERAGE_DIR)/tb/verilator/model_$*.log)

# Both models are built before the first test, so run_tests.sh only checks
# that each is there. Each test keeps its data summed over instances.
coverage-tests: $(addprefix coverage-model-,$(CONFIGS))
	@awk 'NR == FNR { if ($$1 !~ /^#/) listed[$$1 " " $$2 " " $$3]; next } \
	      $$1 !~ /^#/ && NF && !(($$1 " " $$2 " " $$3) in listed) { print "not in dv/tb/tests.list: " $$0; bad = 1 } \
	      END { exit bad }' dv/tb/tests.list $(COVERAGE_LIST)
	BUILD=$(COVERAGE_DIR) JOBS=$(JOBS) TESTS_LIST=$(COVERAGE_LIST) SIM_LABEL=verilator \
	  SIM_RANDOM_INIT="+verilator+rand+reset+2" PYTHON=$(PYTHON) \
	  SIM_BUILD="bash dv/coverage/run_test.sh --built @DIR@" \
	  SIM_RUN="bash dv/coverage/run_test.sh @DIR@ @SEED@" bash dv/tb/run_tests.sh

# merged per build with the unit tests run; the figures are verilator_coverage's
coverage-report:
	for build in $(CONFIGS); do \
	  verilator_coverage --write $(COVERAGE_DIR)/$$build.dat $(COVERAGE_DIR)/tb/verilator/$$build/data/*.dat \
	    $(wildcard $(COVERAGE_DIR)/unit/*/coverage.dat) || exit 1; \
	  mkdir -p $(COVERAGE_DIR)/annotated/$$build; \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotated/$$build --annotate-min 1 \
	    $(COVERAGE_DIR)/$$build.dat > /dev/null || exit 1; \
	done
	$(PYTHON) dv/coverage/cover_points.py --out $(COVERAGE_DIR)/cover_points.txt \
	  --logs $(COVERAGE_DIR)/tb/verilator --builds $(CONFIGS); status=$$?; \
	$(PYTHON) dv/coverage/report.py --target $(COVERAGE_TARGET) --out $(COVERAGE_DIR)/report.txt \
	  $(foreach b,$(CONFIGS),--build $(b)=$(COVERAGE_DIR)/$(b).dat) || status=1; exit $$status

# -----------------------------------------------------------------------------
# Synthesis of the whole design, both builds
# -----------------------------------------------------------------------------

synth: synth-barrel synth-endcap

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Accuracy against the float model
# -----------------------------------------------------------------------------

ACCURACY_ROADS ?= 20000

accuracy: accuracy-barrel

accuracy-%:
	@mkdir -p $(BUILD)/accuracy/$*
	$(PYTHON) dv/accuracy/tracks.py --count $(ACCURACY_ROADS) --seed 2024 --out $(BUILD)/accuracy/$*
	$(VERILATOR) $(VL_SIM_FLAGS) -f dv/tb/files.f $(if $(filter endcap,$*),+define+LUL_ENDCAP) \
	  --top-module tb_top -Mdir $(BUILD)/accuracy/$*/vl -o tb > $(BUILD)/accuracy/$*/vl_build.log 2>&1 \
	  || (tail -40 $(BUILD)/accuracy/$*/vl_build.log; exit 1)
	$(BUILD)/accuracy/$*/vl/tb +TEST=accuracy +ROADS=$(BUILD)/accuracy/$*/roads.txt \
	  +SCORES=$(BUILD)/accuracy/$*/scores.txt > $(BUILD)/accuracy/$*/sim.log 2>&1 \
	  || (tail -40 $(BUILD)/accuracy/$*/sim.log; exit 1)
	$(PYTHON) dv/accuracy/compare.py --roads $(BUILD)/accuracy/$*/roads.txt \
	  --scores $(BUILD)/accuracy/$*/scores.txt > $(BUILD)/accuracy/$*/compare.log 2>&1; \
	  status=$$?; cat $(BUILD)/accuracy/$*/compare.log; exit $$status

# -----------------------------------------------------------------------------
# SystemVerilog reference model against the Python model
# -----------------------------------------------------------------------------

model:
	@rm -rf $(BUILD)/model/check
	@mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/check_model.py write $(BUILD)/model/check
	$(SIM) rtl/lul_pkg.sv -f dv/model/files.f dv/model/tb_model.sv $(SIM_TOP) tb_model \
	  +dir=$(BUILD)/model/check +sets=$$(ls $(BUILD)/model/check/weights_*.hex | wc -l) \
	  > $(BUILD)/model/sim.log 2>&1 || (tail -40 $(BUILD)/model/sim.log; exit 1)
	@grep -E "passed|failed" $(BUILD)/model/sim.log | tail -1
	$(PYTHON) dv/model/check_model.py check $(BUILD)/model/check > $(BUILD)/model/check.log 2>&1; \
	  status=$$?; tail -1 $(BUILD)/model/check.log; exit $$status

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs, each applied to a copy of the tree
# -----------------------------------------------------------------------------

# files whose own tests pass, so their share of the table runs
MUTANT_UNITS := lul_mac_array lul_activation lul_road_builder lul_secded_dec lul_output \
                lul_param_store lul_ingest_layer lul_ingest lul_candidate_queue lul_sequencer \
                lul_sequencer_slot lul_fault_manager lul_regfile lul_i2c_target lul_fifo

MUTANT_JOBS ?= 4

mutants:
	BUILD=$(BUILD) JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh dv/mutants/mutants.tsv $(MUTANT_UNITS)

# -----------------------------------------------------------------------------
# Upset campaign, both builds
# -----------------------------------------------------------------------------

# The full campaign runs outside CI, for its time (test plan, section 5.4).
# upsets-short is the same campaign with fewer draws per build, judged on the
# same criteria, and runs in CI only when named in CI_TARGETS.
UPSETS       ?= 5000
UPSETS_SHORT ?= 500
UPSET_CHUNKS ?= 8
UPSET_OUT    ?= $(BUILD)/upset
UPSET_JOBS   ?= $(JOBS)

upsets:
	$(PYTHON) dv/upset/campaign.py --out $(UPSET_OUT) --upsets $(UPSETS) --chunks $(UPSET_CHUNKS) \
	  --jobs $(UPSET_JOBS) $(UPSET_FLAGS) --sim "$(SIM)" --sim-top="$(SIM_TOP)" --sim-seed="$(SIM_SEED)" \
	  --verilator "$(VERILATOR) --lint-only --timing -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps"

upsets-short:
	$(MAKE) --no-print-directory upsets UPSETS=$(UPSETS_SHORT) UPSET_OUT=$(BUILD)/upset-short

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------

# The targets run side by side, each with a fixed number of jobs, and each
# writes its own log. The jobs add up to more than 8 cores while the short
# targets run, so that the cores stay full when the tests and coverage are left
# alone. Sub-makes share the job slots, so the formal proofs and unit tests run
# in parallel on the slots that the short targets give back. upsets-short does
# not fit in the half hour beside the others (test plan, section 5.4), so it
# runs only when named, as in CI_TARGETS="lint elab test coverage formal
# mutants upsets-short".
CI_TARGETS  ?= lint elab test coverage formal mutants
CI_DIR       = $(BUILD)/ci
CI_SLOTS    ?= 8

# Coverage compiles its two top-level models with JOBS compile jobs between
# them, each job up to 1 GB, and then runs its tests TEST_JOBS at a time. The
# event-driven tests are most of the CPU time of CI, so they run eight at once
# and take the whole machine once the other targets have ended.
CI_ARGS_test         := TEST_JOBS=8 JOBS=2
CI_ARGS_coverage     := JOBS=4 TEST_JOBS=4
CI_ARGS_mutants      := MUTANT_JOBS=2
CI_ARGS_upsets-short := UPSET_JOBS=2

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@$(MAKE) --no-print-directory -k -j $(CI_SLOTS) $(addprefix ci-,$(CI_TARGETS)); \
	  status=$$?; \
	  echo; printf '%-16s %6s %8s %8s\n' target exit wall_s cpu_s; \
	  for target in $(CI_TARGETS); do \
	    if [ -f $(CI_DIR)/$$target.status ]; then printf '%-16s %6s %8s %8s\n' $$(cat $(CI_DIR)/$$target.status); \
	    else printf '%-16s %6s %8s %8s\n' $$target none - -; status=1; fi; \
	  done; \
	  passed=$$(awk '$$2 == 0' $(CI_DIR)/*.status 2>/dev/null | wc -l); \
	  echo "targets: $$passed passed, $$(( $(words $(CI_TARGETS)) - passed )) failed"; \
	  exit $$status

# The shell's own times builtin gives the CPU time of the whole target, so it
# runs in this shell with its output to a file rather than in a pipe.
ci-%:
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* $(CI_ARGS_$*) > $(CI_DIR)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	times > $(CI_DIR)/$*.times; \
	cpu=$$(awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
	                      printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $(CI_DIR)/$*.times); \
	echo "$* $$status $$seconds $$cpu" > $(CI_DIR)/$*.status; \
	if [ $$status -eq 0 ]; then \
	  grep -E "[0-9]+ passed, [0-9]+ failed|^(correct|silent wrong) " $(CI_DIR)/$*.log | sed "s/^/$*: /"; \
	  echo "PASS   $* after $$seconds s"; \
	else \
	  tail -40 $(CI_DIR)/$*.log; echo "FAIL   $* after $$seconds s, see $(CI_DIR)/$*.log"; \
	fi; \
	exit $$status

# -----------------------------------------------------------------------------
# Power of the synthesized netlist, outside CI
# -----------------------------------------------------------------------------

# The throughput test runs on the netlist and dumps an idle window and a roads
# window into one VCD. The windows are chosen in the power estimate document,
# section Method. power-reset-BUILD takes one window shortly after reset only.
STA             ?= sta
POWER_DIR        = $(BUILD)/power
POWER_KIT       := $(PDK_ROOT)/ihp-sg13g2/libs.ref
POWER_MODELS    := $(POWER_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                   $(POWER_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                   $(POWER_KIT)/sg13g2_sram/verilog/$(SYNTH_MACRO).v \
                   $(POWER_KIT)/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
POWER_LIBS_TYP  := $(POWER_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
                   $(POWER_KIT)/sg13g2_sram/lib/$(SYNTH_MACRO)_typ_1p20V_25C.lib
POWER_LIBS_SLOW := $(POWER_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                   $(POWER_KIT)/sg13g2_sram/lib/$(SYNTH_MACRO)_slow_1p08V_125C.lib
# shorter I2C bits for the parameter load, a testbench setting of the power run
POWER_I2C       := +I2C_LOW_CYCLES=24 +I2C_HIGH_CYCLES=12
POWER_WINDOWS   := +POWER_IDLE_AFTER=60 +POWER_IDLE_DELAY=40 +POWER_IDLE_CYCLES=500 \
                   +POWER_ROADS_FROM=90 +POWER_ROADS=10
POWER_RESET     := +POWER_IDLE_AFTER=0 +POWER_IDLE_DELAY=1000 +POWER_IDLE_CYCLES=500

# build, folder, plusargs of the windows, names of the windows, and for the
# routed netlist its folder of results
define power_run
	@mkdir -p $(2)
	@rm -f $(2)/*
	sed 's|^-f rtl/lul.f$$|rtl/lul_pkg.sv|' dv/tb/files.f > $(2)/gate.f
	$(SIM) $(SIM_GATE) -f $(2)/gate.f dv/power/lul_power_window.sv dv/power/lul_power_bind.sv \
	  +define+LUL_GATE_LEVEL $(if $(filter endcap,$(1)),+define+LUL_ENDCAP) \
	  $(call power_netlist,$(1),$(5)) $(POWER_MODELS) $(SIM_TOP) tb_top $(SIM_SEED) 21 +TEST=throughput \
	  $(POWER_I2C) $(3) +POWER_VCD=$(2)/windows.vcd > $(2)/gate.log 2>&1 || { tail -20 $(2)/gate.log; exit 1; }
	index=0; for window in $(4); do \
	  index=$$((index + 1)); \
	  awk -v window=$$index -f dv/power/vcd_window.awk $(2)/windows.vcd > $(2)/$$window.vcd || exit 1; \
	done
	rm $(2)/windows.vcd
	for window in $(4); do \
	  POWER_LIBS_TYP="$(POWER_LIBS_TYP)" POWER_LIBS_SLOW="$(POWER_LIBS_SLOW)" \
	  POWER_NETLIST=$(call power_netlist,$(1),$(5)) POWER_TOP=lul_$(1) \
	  POWER_SDC=$(if $(5),$(5)/6_final.sdc,$(SYNTH_SDC)) $(if $(5),POWER_SPEF=$(5)/6_final.spef) \
	  POWER_VCD=$(2)/$$window.vcd POWER_SCOPE=tb_top/dut \
	  POWER_OUT=$(2)/$$window $(STA) -no_init -exit dv/power/power.tcl \
	    > $(2)/sta_$$window.log 2>&1 & jobs="$$jobs $$!"; \
	done; \
	for job in $$jobs; do wait $$job || status=1; done; \
	[ -z "$$status" ] || { tail -20 $(2)/sta_*.log; exit 1; }
endef

# The judged windows hold the hit lines of idle layers steady, as the
# interface asks of a sender. A second run with random lines on idle layers
# gives the idle figure beside it.
POWER_STEADY    := +STEADY_LINES
POWER_RANDOM    := $(filter-out +POWER_ROADS%,$(POWER_WINDOWS))

# build, folder, windows, routed results folder
define power_report
	$(PYTHON) dv/power/power.py --build $(1) --dir $(2) --windows $(3) $(if $(4),--routed) \
	  $(if $(filter roads,$(3)),--random-dir $(2)-random)
endef

power_netlist = $(if $(2),$(2)/6_final.v,$(SYNTH_DIR)/$(1)/lul_$(1).v)

# both builds at once, each simulator on two threads
.PHONY: power
power:
	$(MAKE) -j2 $(addprefix power-,$(CONFIGS))

# A netlist newer than every source of synthesis is reused by the power and
# gate-level runs. As a prerequisite the phony synth-BUILD synthesized both
# builds again at every run and rewrote the netlist that the layout and the
# equivalence proofs read.
SYNTH_SOURCES = $(shell find rtl -type f) $(SYNTH_SDC) syn/sg13g2 tools/synth.tcl tools/synth.mk
# netlist, its synthesis target, and the sources of that run
define netlist_ready
	@netlist=$(1); \
	if [ -s $$netlist ] && [ -z "$$(find $(3) -newer $$netlist)" ]; then \
	  echo "netlist $$netlist is current"; \
	else \
	  $(MAKE) --no-print-directory $(2) || exit 1; \
	fi
endef

power-reset-%:
	$(call netlist_ready,$(SYNTH_DIR)/$*/lul_$*.v,synth-$*,$(SYNTH_SOURCES))
	$(call power_run,$*,$(POWER_DIR)/reset-$*,$(POWER_RESET) $(POWER_STEADY),idle)
	$(call power_report,$*,$(POWER_DIR)/reset-$*,idle)

power-%:
	$(call netlist_ready,$(SYNTH_DIR)/$*/lul_$*.v,synth-$*,$(SYNTH_SOURCES))
	$(call power_run,$*,$(POWER_DIR)/$*,$(POWER_WINDOWS) $(POWER_STEADY),idle roads)
	$(MAKE) --no-print-directory power-random-$*
	$(call power_report,$*,$(POWER_DIR)/$*,idle roads)

# the idle window with random lines alone, as power-BUILD runs it
power-random-%:
	$(call netlist_ready,$(SYNTH_DIR)/$*/lul_$*.v,synth-$*,$(SYNTH_SOURCES))
	$(call power_run,$*,$(POWER_DIR)/$*-random,$(POWER_RANDOM),idle)

# -----------------------------------------------------------------------------
# Power of the MAC array alone, outside CI
# -----------------------------------------------------------------------------

# Generated roads with the trained weights run through the RTL and the netlist
# of the unit alone, which must give the same sums. The lanes and adder trees
# are kept as modules in that netlist, so their energy can be read per issue.
UNIT_POWER_DIR    = $(POWER_DIR)/unit-mac_array
UNIT_POWER_ROADS ?= 16
SYNTH_UNIT_KEEP   = lul_booth_rows lul_row_csa lul_row_sum lul_clock_gate
UNIT_SOURCES      = $(shell cat syn/lul_mac_array.f) syn/lul_mac_array.f syn/lul_unit.sdc syn/sg13g2 \
                    tools/synth_unit.tcl tools/synth.mk
UNIT_POWER_ARGS   = +WEIGHTS=dv/tests/cases/weights.hex +OPERANDS=$(UNIT_POWER_DIR)/operands.txt

.PHONY: power-unit-mac_array
power-unit-mac_array:
	$(call netlist_ready,$(SYNTH_DIR)/unit-mac_array/lul_mac_array.v,synth-unit-mac_array,$(UNIT_SOURCES))
	@mkdir -p $(UNIT_POWER_DIR)
	@rm -f $(UNIT_POWER_DIR)/*
	$(PYTHON) dv/power/lul_mac_operands.py --weights dv/tests/cases/weights.hex \
	  --roads $(UNIT_POWER_ROADS) --out $(UNIT_POWER_DIR)/operands.txt
	$(SIM) -f syn/lul_mac_array.f dv/power/tb_mac_power.sv $(SIM_TOP) tb_mac_power $(UNIT_POWER_ARGS) \
	  > $(UNIT_POWER_DIR)/rtl.log 2>&1 || { tail -20 $(UNIT_POWER_DIR)/rtl.log; exit 1; }
	$(SIM) $(SIM_GATE) rtl/lul_pkg.sv $(SYNTH_DIR)/unit-mac_array/lul_mac_array.v $(POWER_MODELS) \
	  dv/power/tb_mac_power.sv $(SIM_TOP) tb_mac_power $(UNIT_POWER_ARGS) +VCD=$(UNIT_POWER_DIR)/run.vcd \
	  > $(UNIT_POWER_DIR)/gate.log 2>&1 || { tail -20 $(UNIT_POWER_DIR)/gate.log; exit 1; }
	@rtl=$$(grep '^CHECKSUM' $(UNIT_POWER_DIR)/rtl.log); gate=$$(grep '^CHECKSUM' $(UNIT_POWER_DIR)/gate.log); \
	if [ -z "$$rtl" ] || [ "$$rtl" != "$$gate" ]; then \
	  echo "sums of the netlist differ from the RTL: '$$gate', '$$rtl'"; exit 1; fi
	POWER_LIBS_TYP="$(POWER_LIBS_TYP)" POWER_NETLIST=$(SYNTH_DIR)/unit-mac_array/lul_mac_array.v \
	POWER_TOP=lul_mac_array POWER_SDC=syn/lul_unit.sdc POWER_VCD=$(UNIT_POWER_DIR)/run.vcd \
	POWER_SCOPE=tb_mac_power/u_dut POWER_OUT=$(UNIT_POWER_DIR)/run \
	  $(STA) -no_init -exit dv/power/lul_unit_power.tcl > $(UNIT_POWER_DIR)/sta.log 2>&1 \
	  || { tail -20 $(UNIT_POWER_DIR)/sta.log; exit 1; }
	$(PYTHON) dv/power/lul_unit_power.py --dir $(UNIT_POWER_DIR)

# -----------------------------------------------------------------------------
# Power of the routed netlist, outside CI
# -----------------------------------------------------------------------------

# The same run on the netlist of make pnr-BUILD, with its extracted wires and
# its clock tree. The layout is not redone here, because it takes an hour.
.PHONY: power-routed
power-routed:
	$(MAKE) -j2 $(addprefix power-routed-,$(CONFIGS))

power-routed-%:
	@for file in 6_final.v 6_final.sdc 6_final.spef; do \
	  [ -s $(call pnr_results,$*)/$$file ] || { echo "$(call pnr_results,$*)/$$file missing, run make pnr-$* first"; exit 1; }; \
	done
	$(call power_run,$*,$(POWER_DIR)/routed-$*,$(POWER_WINDOWS) $(POWER_STEADY),idle roads,$(call pnr_results,$*))
	$(call power_run,$*,$(POWER_DIR)/routed-$*-random,$(POWER_RANDOM),idle,$(call pnr_results,$*))
	$(call power_report,$*,$(POWER_DIR)/routed-$*,idle roads,$(call pnr_results,$*))

# -----------------------------------------------------------------------------
# Layout of both builds, outside CI
# -----------------------------------------------------------------------------

PNR_DIR   = $(BUILD)/pnr
PNR_CORES ?= $(JOBS)

pnr_results = $(PNR_DIR)/$(1)/results/ihp-sg13g2/lul_$(1)/base

.PHONY: pnr
pnr: $(addprefix pnr-,$(CONFIGS))

pnr-%: synth-%
	@[ -x "$(PNR_EXE)" ] || { echo "router not found"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/runtime.txt $(PNR_DIR)/$*/signoff.log $(PNR_DIR)/$*/summary.txt
	start=$$(date +%s); \
	$(MAKE) -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  PNR_BUILD=$* PNR_ROOT=$(CURDIR) PNR_NETLIST=$(CURDIR)/$(SYNTH_DIR)/$*/lul_$*.v \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -40 $(PNR_DIR)/$*/flow.log; exit 1; }; \
	echo "$$(( $$(date +%s) - start )) s of wall time for the flow" > $(PNR_DIR)/$*/runtime.txt
	PNR_RESULTS=$(call pnr_results,$*) PNR_TOP=lul_$* \
	  $(STA) -no_init -exit pnr/signoff.tcl > $(PNR_DIR)/$*/signoff.log 2>&1 || { tail -20 $(PNR_DIR)/$*/signoff.log; exit 1; }
	$(PYTHON) pnr/report.py --build $* --dir $(PNR_DIR)/$* --synth $(SYNTH_DIR)/$*

# -----------------------------------------------------------------------------
# Sign-off checks of the netlists, outside CI
# -----------------------------------------------------------------------------

# gls-BUILD runs one top-level test on the synthesized netlist from unknown
# values, with the check of the control outputs after reset. gls-upsets-BUILD
# runs the upset tests on the routed netlist, or on the synthesized one while
# no routed netlist exists, GLS_JOBS at a time. The equivalence targets are in
# tools/equivalence.mk.
GLS_DIR         = $(BUILD)/gls
GLS_TEST       ?= throughput
GLS_UPSET_TESTS := upset_tmr upset_param_scrub gls_weight_upset
GLS_JOBS       ?= 3
GLS_MODELS      = $(POWER_MODELS)
GLS_I2C         = $(POWER_I2C)

ROUTED_NETLIST_barrel ?= $(PNR_DIR)/barrel/results/ihp-sg13g2/lul_barrel/base/6_final.v
ROUTED_NETLIST_endcap ?= $(PNR_DIR)/endcap/results/ihp-sg13g2/lul_endcap/base/6_final.v

.PHONY: gls gls-upsets signoff
gls: $(addprefix gls-,$(CONFIGS))
gls-upsets: $(addprefix gls-upsets-,$(CONFIGS))
signoff: equivalence gls gls-upsets

# build, folder, netlist, test, seed, extra files
define gls_run
	$(SIM) $(SIM_GATE) -f $(2)/gate.f dv/gls/lul_gls_tests_pkg.sv $(6) -I$(2) \
	  +define+LUL_GATE_LEVEL +define+LUL_GLS $(if $(filter endcap,$(1)),+define+LUL_ENDCAP) \
	  $(3) $(GLS_MODELS) $(SIM_TOP) tb_top $(SIM_SEED) $(5) +TEST=$(4) $(GLS_I2C) \
	  > $(2)/$(4).log 2>&1 || { tail -30 $(2)/$(4).log; echo "$(4) failed on $(3)"; exit 1; }
	@grep -q "^TEST $(4) PASSED" $(2)/$(4).log || { echo "$(4) did not pass on $(3)"; exit 1; }
	@echo "$(4) passed on $(3)"
endef

define gls_files
	@mkdir -p $(1)
	sed 's|^-f rtl/lul.f$$|rtl/lul_pkg.sv|' dv/tb/files.f > $(1)/gate.f
endef

$(addprefix gls-,$(CONFIGS)): gls-%:
	$(call netlist_ready,$(SYNTH_DIR)/$*/lul_$*.v,synth-$*,$(SYNTH_SOURCES))
	@rm -rf $(GLS_DIR)/$*
	$(call gls_files,$(GLS_DIR)/$*)
	$(call gls_run,$*,$(GLS_DIR)/$*,$(SYNTH_DIR)/$*/lul_$*.v,$(GLS_TEST),$(if $(filter endcap,$*),22,21),dv/gls/lul_gls_x_check.sv)
	@grep "^X CHECK" $(GLS_DIR)/$*/$(GLS_TEST).log
	@grep -q "^X CHECK PASSED" $(GLS_DIR)/$*/$(GLS_TEST).log

# The sites are found in the netlist at every run, because its flop names
# change with each synthesis and layout. The run fails when the netlist has
# fewer TMR copy flops or datapath copy flops than the synthesized one.
$(addprefix gls-upsets-,$(CONFIGS)): gls-upsets-%:
	@rm -rf $(GLS_DIR)/upsets-$*
	$(call gls_files,$(GLS_DIR)/upsets-$*)
	@[ -f $(SYNTH_DIR)/$*/lul_$*.v ] || $(MAKE) --no-print-directory synth-$*
	@if [ -f "$(ROUTED_NETLIST_$*)" ]; then \
	  echo "routed netlist $(ROUTED_NETLIST_$*)"; \
	  cp $(ROUTED_NETLIST_$*) $(GLS_DIR)/upsets-$*/netlist.v; \
	else \
	  echo "no routed netlist of $*, the synthesized netlist is used"; \
	  cp $(SYNTH_DIR)/$*/lul_$*.v $(GLS_DIR)/upsets-$*/netlist.v; \
	fi
	$(PYTHON) dv/gls/sites.py --netlist $(GLS_DIR)/upsets-$*/netlist.v --top lul_$* \
	  --reference $(SYNTH_DIR)/$*/lul_$*.v --out $(GLS_DIR)/upsets-$*/gls_sites.svh
	$(MAKE) --no-print-directory -k -j $(GLS_JOBS) $(addprefix gls-upset-$*-,$(GLS_UPSET_TESTS))

define gls_upset_rule
.PHONY: gls-upset-$(1)-$(2)
gls-upset-$(1)-$(2):
	$$(call gls_run,$(1),$$(GLS_DIR)/upsets-$(1),$$(GLS_DIR)/upsets-$(1)/netlist.v,$(2),$(if $(filter endcap,$(1)),372,371),dv/gls/lul_gls_faults.sv)
endef
$(foreach build,$(CONFIGS),$(foreach test,$(GLS_UPSET_TESTS),$(eval $(call gls_upset_rule,$(build),$(test)))))

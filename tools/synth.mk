# ============================================================================
# synth.mk : synthesis of both builds with gatesyn
# ============================================================================

SYNTH         := gatesyn
SYNTH_BUILDS  := barrel endcap
SYNTH_DIR      = $(or $(BUILD),build)/synth
SYNTH_THREADS ?= $(shell nproc)
SYNTH_PYTHON  ?= $(or $(PYTHON),python3)

# 1 adds automatic clock gating, for the gated copy of the flow
SYNTH_CLOCK_GATING ?= 0

SYNTH_KIT     := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_CORNER  := slow_1p08V_125C
SYNTH_MACRO   := RM_IHPSG13_2P_256x32_c2_bm_bist

# macros' Liberty last
SYNTH_LIBS    := $(SYNTH_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib \
                 $(SYNTH_KIT)/sg13g2_sram/lib/$(SYNTH_MACRO)_$(SYNTH_CORNER).lib
SYNTH_LEFS    := $(SYNTH_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef \
                 $(SYNTH_KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
                 $(SYNTH_KIT)/sg13g2_sram/lef/$(SYNTH_MACRO).lef

SYNTH_SDC     := syn/lul.sdc
SYNTH_UNITS   := lul_top lul_ingest lul_road_builder lul_candidate_queue lul_sequencer \
                 lul_param_store lul_mac_array lul_activation lul_fault_manager lul_output \
                 lul_regfile lul_i2c_target lul_clock_gate

SYNTH_OUTPUTS := results.rpt timing.rpt endpoints.rpt estimate.rpt cells.rpt memories.rpt counts.rpt \
                 free_clock.rpt registers.tsv summary.txt synth.log

# -----------------------------------------------------------------------------
# One build
# -----------------------------------------------------------------------------

# Old reports are removed first, because a report that the run fails to write
# would otherwise be read from the previous run.
.PHONY: $(addprefix synth-,$(SYNTH_BUILDS))
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(addprefix $(SYNTH_DIR)/$*/,$(SYNTH_OUTPUTS) lul_$*.v)
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_CLOCK_GATING=$(SYNTH_CLOCK_GATING) \
	SYNTH_FILE_LIST=rtl/lul.f SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_UNITS="$(SYNTH_UNITS)" \
	  $(SYNTH) tools/synth.tcl $* $(SYNTH_DIR)/$* > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || (tail -40 $(SYNTH_DIR)/$*/synth.log; echo "synthesis of $* failed"; exit 1)
	@if grep -q '\[SDC-' $(SYNTH_DIR)/$*/synth.log; then \
	  grep '\[SDC-' $(SYNTH_DIR)/$*/synth.log; echo "constraints of $* not applied"; exit 1; \
	fi
	@grep -E '\[FLOW-04[0-2]\]' $(SYNTH_DIR)/$*/synth.log || true
	$(SYNTH_PYTHON) syn/report.py --build $* --dir $(SYNTH_DIR)/$*

# -----------------------------------------------------------------------------
# One engine unit alone, for the unit power runs
# -----------------------------------------------------------------------------

# A unit takes its file list from syn/ and its kept modules from SYNTH_UNIT_KEEP.
SYNTH_UNIT_LIST  ?= syn/lul_$*.f

.PHONY: synth-unit-mac_array
synth-unit-mac_array: synth-unit-%:
	@mkdir -p $(SYNTH_DIR)/unit-$*
	@rm -f $(SYNTH_DIR)/unit-$*/timing.rpt $(SYNTH_DIR)/unit-$*/cells.rpt $(SYNTH_DIR)/unit-$*/lul_$*.v
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" \
	SYNTH_UNIT_LIST=$(SYNTH_UNIT_LIST) SYNTH_UNIT_KEEP="$(SYNTH_UNIT_KEEP)" SYNTH_UNIT_SDC=syn/lul_unit.sdc \
	  $(SYNTH) tools/synth_unit.tcl lul_$* $(SYNTH_DIR)/unit-$* > $(SYNTH_DIR)/unit-$*/synth.log 2>&1 \
	  || (tail -40 $(SYNTH_DIR)/unit-$*/synth.log; echo "synthesis of lul_$* failed"; exit 1)
	@if grep -q '\[SDC-' $(SYNTH_DIR)/unit-$*/synth.log; then \
	  grep '\[SDC-' $(SYNTH_DIR)/unit-$*/synth.log; echo "constraints of lul_$* not applied"; exit 1; \
	fi
	@grep -m1 'slack' $(SYNTH_DIR)/unit-$*/timing.rpt

# =============================================================================
# Makefile : lint, test, elab and model targets
# =============================================================================
include tools/tools.mk

BUILD      ?= build
DPI_LIB     = $(BUILD)/dpi/libpprdpi
RTL_F       = rtl/ppr_default.f
RTL_LEAN_F  = rtl/ppr_lean.f
TOP         = ppr_hstap
UNIT_TESTS  = $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))
CFLAGS_DPI  = -O2 -fPIC -shared

export SIM_CMD SIM_ARGS SIM_SEED_OPT SIM_TOP_OPT SIM_LIB_OPT SIM_DEF_OPT SIM_CACHE_OPT SIM_RANDOM_INIT
export EQUIV_RESET_CMD EQUIV_VERSION_CMD
export DPI_LIB := $(abspath $(DPI_LIB))

.PHONY: dpi coverage cover-bins formal formal-long openocd synth pnr eqcheck gls tools-check regress all lint lint-format lint-verilator lint-slang lint-verilator-default lint-verilator-lean lint-slang-default lint-slang-lean test unit-tests top-tests elab model mutants mutant-proofs clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator: lint-verilator-default lint-verilator-lean

lint-slang: lint-slang-default lint-slang-lean

lint-verilator-default:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_F)

lint-verilator-lean:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_LEAN_F)

lint-slang-default:
	slang --quiet --top $(TOP) -f $(RTL_F)

lint-slang-lean:
	slang --quiet --top $(TOP) -f $(RTL_LEAN_F)

# Every RTL and testbench file must already be in the committed format
FORMAT_FLAGS = rtl/lint/format.flags
FORMAT_FILES = $(sort $(shell find rtl dv formal -name '*.sv' -o -name '*.svh'))
lint-format:
	@tmp=$$(mktemp); bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=$(FORMAT_FLAGS) $$f > $$tmp 2>&1 || { echo "format: $$f does not parse"; bad=1; continue; }; \
	  cmp -s $$f $$tmp || { echo "format: $$f differs from the committed format"; bad=1; }; \
	done; rm -f $$tmp; exit $$bad

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
DPI_SRC = $(wildcard dv/common/dpi/*.c) dv/unit/tap_header/ppr_header_dpi.c

$(DPI_LIB).so: $(DPI_SRC) sw/ppr_hstap_regs.h
	@mkdir -p $(dir $@)
	gcc $(CFLAGS_DPI) -Isw -o $@ $(DPI_SRC) -lz

dpi: $(DPI_LIB).so

test: $(DPI_LIB).so
	@dv/bin/run_suite $(BUILD)/test $(UNIT_TESTS)

unit-tests: $(DPI_LIB).so
	@dv/bin/run_suite $(BUILD)/test $(UNIT_TESTS) --no-top

top-tests: $(DPI_LIB).so
	@dv/bin/run_suite $(BUILD)/test --top-only

test-%: $(DPI_LIB).so
	@dv/bin/run_test $* dv/unit/$*/files.f $(BUILD)/test/$*

# Long seeds kept out of make test (dv/top/testlist_long, dv/unit/*/seeds_long),
# and a longer sweep of random seeds and settings (outside CI)
.PHONY: regress regress-long regress-random
regress: regress-long regress-random

regress-long: $(DPI_LIB).so
	@dv/bin/run_suite $(BUILD)/regress_long $(UNIT_TESTS) --long

REGRESS_LIST ?= dv/top/regress_seeds
regress-random: $(DPI_LIB).so
	@dv/bin/run_suite $(BUILD)/regress --list=$(REGRESS_LIST)

# One top-level test: make top-NAME [SEED=n] [LEAN=1] [STANDIN=1] [ARGS="+RING=1 ..."]
# STANDIN=1 runs it against the behavioural stand-in of the device
SEED ?= 1
TOP_FILES = $(if $(STANDIN),dv/unit/tb_ring_selftest/files.f,dv/top/files$(if $(LEAN),_lean).f)
TOP_BUILD = $(if $(STANDIN),standin,$(if $(LEAN),lean,default))
top-%: $(DPI_LIB).so
	@dv/bin/run_test top_$(TOP_BUILD)_$*_$(SEED) $(TOP_FILES) \
	    $(BUILD)/test/top_$(TOP_BUILD) --seed-list=$(SEED) $(if $(STANDIN),,--cache=$(BUILD)/test/cache) \
	    +TEST=$* $(ARGS)

# OpenOCD reads IDCODE and walks the IR of one device over remote_bitbang
openocd: $(DPI_LIB).so
	@dv/bin/run_openocd $(TOP_FILES) $(BUILD)/test/top_$(TOP_BUILD)

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) --top $(TOP) -f $(RTL_F) > $(BUILD)/elab/default.log 2>&1 || (cat $(BUILD)/elab/default.log; exit 1)
	$(ELAB_CMD) --top $(TOP) -f $(RTL_LEAN_F) > $(BUILD)/elab/lean.log 2>&1 || (cat $(BUILD)/elab/lean.log; exit 1)
	@echo "elab: default and lean builds clean"

# -----------------------------------------------------------------------------
# Synthesis of both builds (outside CI)
# -----------------------------------------------------------------------------
# The lean build is synthesized whatever the default build gave.
synth:
	@status=0; \
	$(SYNTH_CMD) default $(BUILD)/synth || status=1; \
	$(SYNTH_CMD) lean $(BUILD)/synth -D PPR_LEAN || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Place and route of both builds to GDS (outside CI)
# -----------------------------------------------------------------------------
# The lean build is laid out whatever the default build gave, and the summary
# then fails on a miss in either.
pnr:
	@status=0; \
	$(PNR_CMD) default $(BUILD)/pnr || status=1; \
	$(PNR_CMD) lean $(BUILD)/pnr -D PPR_LEAN || status=1; \
	syn/layout_summary.sh $(BUILD)/pnr default lean || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# The short jobs run in CI, the long ones in formal-long outside it.
# clock_mux_race fails, a known issue of the clock switch (README).
FORMAL_SHORT = async_fifo clock_mux tap_fsm forward shift_sequencer
FORMAL_LONG  = deskew_fifo deskew_fifo_order forward_order shift_sequencer_order \
               fail_reclaim fail_hold tap_reset clock_mux_race
formal:
	@formal/run_formal $(BUILD)/formal $(FORMAL_SHORT)

# The unbounded deskew FIFO order proof takes up to about 900 s on a busy machine
formal-long:
	@FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-1800} formal/run_formal $(BUILD)/formal_long $(FORMAL_LONG)

# -----------------------------------------------------------------------------
# Equivalence of the netlists and gate-level tests (outside CI)
# -----------------------------------------------------------------------------
# The netlist keeps its units as modules. Each unit module is proved against
# the RTL of its unit, and the top level against the top RTL with the units as
# black boxes. EQ_WHOLE=1 adds the proof of the whole netlist. The routed
# netlists and the netlists that the layout started from are taken from where
# make pnr writes them, unless they are given on the command line, and a
# layout netlist must be the netlist written here.
EQ_DIR          = $(BUILD)/eqcheck
EQ_BUILDS      ?= default lean
EQ_WHOLE       ?=
LAYOUT_default ?= $(BUILD)/pnr/default/default.v
LAYOUT_lean    ?= $(BUILD)/pnr/lean/lean.v
ROUTED_default ?= $(BUILD)/pnr/default/results/asap7/ppr_hstap/default/6_final.v
ROUTED_lean    ?= $(BUILD)/pnr/lean/results/asap7/ppr_hstap/lean/6_final.v

eqcheck:
	@status=0; for build in $(EQ_BUILDS); do \
	  case $$build in default) layout=$(LAYOUT_default); routed=$(ROUTED_default); defines= ;; \
	                  lean)    layout=$(LAYOUT_lean);    routed=$(ROUTED_lean);    defines="-D PPR_LEAN" ;; esac; \
	  EQUIV_WHOLE=$(EQ_WHOLE) $(SYNTH_EQUIV_CMD) $$build $(EQ_DIR) $$defines || { status=1; continue; }; \
	  $(EQUIV_UNITS_CMD) $$build $(EQ_DIR)/$$build.v $(EQ_DIR)/units $$defines || status=1; \
	  $(EQUIV_TOP_CMD) $$build $(EQ_DIR)/$$build.v $(EQ_DIR)/$${build}_top $$defines || status=1; \
	  if [ -n "$(EQ_WHOLE)" ]; then \
	    $(EQUIV_CMD) $${build}_whole $(EQ_DIR)/$$build.ref.v $(EQ_DIR)/$$build.v $(TOP) \
	        $(EQ_DIR)/$${build}_whole $(EQ_DIR)/$$build.stages || status=1; \
	  fi; \
	  if cmp -s $$layout $(EQ_DIR)/$$build.v; then \
	    $(EQUIV_CMD) $${build}_routed $$layout $$routed $(TOP) $(EQ_DIR)/$${build}_routed || status=1; \
	  else \
	    echo "$${build}_routed: no answer, $$layout is missing or not the netlist written here"; status=1; \
	  fi; \
	done; exit $$status

# Gate-level tests from unknown values on the kit's cell models, on the netlist
# of make synth and then on the routed one. Each test is a line of the test
# list, as name and seed.
GLS_BUILD    ?= default
GLS_TESTS    ?= one_lane_e2e/1 $(if $(filter lean,$(GLS_BUILD)),random_traffic/5,raw_clear/2)
GLS_TIMEOUT  ?= 14400
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_LIST      = dv/top/testlist$(if $(filter lean,$(GLS_BUILD)),_lean)
GLS_DEFINES   = $(if $(filter lean,$(GLS_BUILD)),-D PPR_LEAN)
export GLS_CELLS = $(addprefix $(GLS_CELL_DIR)/,asap7sc7p5t_SEQ_RVT_TT_220101.v \
    asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
    asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v empty.v)
export SIM_GLS_ARGS

gls: $(DPI_LIB).so
	@export TEST_TIMEOUT=$(GLS_TIMEOUT); status=0; \
	dv/bin/run_gls gls_$(GLS_BUILD)_synth $(BUILD)/synth/$(GLS_BUILD).v $(BUILD)/gls/$(GLS_BUILD)_synth \
	    $(GLS_LIST) "$(GLS_TESTS)" $(GLS_DEFINES) || status=1; \
	dv/bin/run_gls gls_$(GLS_BUILD)_routed $(ROUTED_$(GLS_BUILD)) $(BUILD)/gls/$(GLS_BUILD)_routed \
	    $(GLS_LIST) "$(GLS_TESTS)" $(GLS_DEFINES) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Line and branch coverage under Verilator (outside CI)
# -----------------------------------------------------------------------------
# Top-level runs as NAME/SEED of a line of the test list or its long list.
# Each runs about six times as long as in the simulator, so the default list
# keeps a representative set: x1, x2 and x4 links, the ring, capture, compare,
# RAW, the TAP, random traffic and the functional bins that only some runs
# reach. The lean list takes every lean line but random_traffic seeds 6, 7
# and 8. COV_UNITS_LONG adds the seeds_long seeds of the lean unit
# testbenches as UNIT/SEED.
COV_UNITS    = $(filter-out tb_%,$(UNIT_TESTS))
COV_TOP     ?= one_lane_e2e/1 crc_last_frame/1 crc_last_frame/2 xoff_mid_packet/1 \
               raw_count/7 raw_trst/2 bond_lock_loss/1 xoff_mid_packet/2 \
               raw_count/5 capture_trains/2 \
               capture_stopped_clock/1 hold_deselected/1 bcast_compare/1 raw_trst/1 \
               tap_idcode/1 interleave_regs/1 bridge_reset_tms/1 status_counters/1 \
               framing_errors/1 layout_sweep/1 raw_clear/1 raw_clear/2 raw_clear/4 \
               raw_count/3 raw_trst/4 one_lane_e2e/5 one_lane_e2e/6 one_lane_e2e/7 \
               target_two_packets_one_word/3 bridge_moves/1 scan_kinds/1 \
               random_traffic/1 random_traffic/10
COV_TOP_LEAN ?= one_lane_e2e/1 interleave_examples/1 crc_last_frame/1 \
               target_two_packets_one_word/1 xoff_mid_packet/1 reset_core/1 \
               reset_lane/1 xoff_level_single/1 xoff_level_ring/1 back_to_back/1 \
               capture_timeout/1 reset_tck/1 tap_idcode/1 tap_walk/1 reg_pin/1 \
               interleave_regs/1 reg_scan_in_flight/1 tap_trst/1 tap_after_reset/1 \
               status_counters/1 status_timeout/1 status_overflow/1 \
               bridge_reset_tms/1 reg_bridge/1 write_tck_stopped/1 scan_duty/1 \
               scan_no_stall/1 one_lane_e2e/4 random_traffic/1 random_traffic/5 \
               bond_lane_reset/1 \
               lean_capture/1 trst_pin_bonded/1 trst_packet_bonded/1 \
               status_align_saturation/1 status_overflow_saturation/1 \
               deselect_no_xoff/1 deselect_flow/1 forward_overlength/1 \
               framing_errors/1 hold_deselected/1 reg_same_cycle/1 layout_sweep/1 \
               bond_idle_damage/1 bond_lane_repeat/1 bond_skew_past/1 \
               bond_lock_loss/1 scan_duty_csu/1 bridge_moves/1 scan_kinds/1
COV_UNITS_LONG ?= $(foreach unit,$(filter %_lean,$(COV_UNITS)),\
                  $(addprefix $(unit)/,$(shell cat dv/unit/$(unit)/seeds_long 2>/dev/null)))
COV_BUILDS  ?= default lean
JOBS        ?= 3
COV_REUSE   ?= 0
coverage: $(DPI_LIB).so
	@COV_JOBS=$(JOBS) COV_REUSE=$(COV_REUSE) dv/bin/run_coverage $(BUILD)/coverage --units "$(COV_UNITS) $(COV_UNITS_LONG)" \
	    --top "$(COV_TOP)" --top-lean "$(COV_TOP_LEAN)" --builds "$(COV_BUILDS)"

# Functional coverage bins of the top-level runs of make test or make top-NAME
cover-bins:
	@dv/bin/cover_bins $(wildcard $(BUILD)/test/top_default $(BUILD)/test/top_lean)

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
model:
	@model/run_models $(BUILD)/model

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants: $(DPI_LIB).so
	@dv/mutants/run_mutants $(BUILD)/mutants

# Every proof of a surviving mutant run again, recorded in dv/mutants/proved
# with the key of its inputs, so that make mutants keeps it while the key holds
mutant-proofs:
	@dv/mutants/record_proofs $(BUILD)/mutant_proofs

clean:
	rm -rf $(BUILD)

tools-check:
	@for t in $(TOOLS_USED); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

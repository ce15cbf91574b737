# Cordierite-D2D checks. Every output goes under build/.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
PYTHON ?= python3
BUILD ?= build

# make test TEST=<name> SEED=<n> FER=1e-3 LOAD=5 FAIL_LANE=6
TEST ?=
SEED ?=
FER ?=
BER ?=
LOAD ?=
FAIL_LANE ?=
TIMEOUT ?= 600
# COVERAGE=1 makes make test write coverage data as well, which make coverage does by itself
COVERAGE ?= 0

ROW_ARGS := --timeout $(TIMEOUT) \
  $(if $(TEST),--test $(TEST)) \
  $(if $(SEED),--seed $(SEED)) \
  $(if $(FER),--plusarg +FER=$(FER)) \
  $(if $(BER),--plusarg +BER=$(BER)) \
  $(if $(LOAD),--plusarg +LOAD=$(LOAD)) \
  $(if $(FAIL_LANE),--plusarg +FAIL_LANE=$(FAIL_LANE))
SUBSET := $(strip $(foreach name,TEST SEED FER BER LOAD FAIL_LANE,$(if $($(name)),$(name)=$($(name)))))
TEST_ARGS := $(ROW_ARGS) --out $(BUILD)/test $(if $(filter 1,$(COVERAGE)),--coverage)

# Verilator's C++ goes through ccache when it is there, so mutant rows reuse the
# runtime objects and every generated file their change leaves the same. The
# precompiled headers are rebuilt in every folder, hence the sloppiness.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

COMMON_TOPS := cd_sync cd_rst_sync cd_clk_gate cd_fifo cd_async_fifo cd_ram_1r1w

.PHONY: all lint elab test coverage model mutants

all: lint test coverage elab

lint:
	LINT_DIR=$(BUILD)/lint scripts/lint.sh

# Wrappers on their own, then the whole design
elab:
	@failed=0; \
	for top in $(COMMON_TOPS); do \
	  if scripts/elab.sh rtl/common/cd_common.f $$top $(BUILD)/elab; then \
	    echo "PASS elab $$top"; else echo "FAIL elab $$top"; failed=1; fi; \
	done; \
	if [ ! -f rtl/top/cd_top.f ]; then \
	  echo "FAIL elab cd_top (no file list rtl/top/cd_top.f)"; failed=1; \
	elif scripts/elab.sh rtl/top/cd_top.f cd_top $(BUILD)/elab; then \
	  echo "PASS elab cd_top"; else echo "FAIL elab cd_top (see $(BUILD)/elab/cd_top.log)"; failed=1; fi; \
	exit $$failed

test:
	$(PYTHON) scripts/run_tests.py $(TEST_ARGS)

# Instrumented builds of the test list in a folder of their own, then the merge.
# The judge runs even when a row failed, and either failure fails the target.
coverage:
	@status=0; \
	$(PYTHON) scripts/run_tests.py $(ROW_ARGS) --out $(BUILD)/coverage/test --coverage || status=1; \
	$(PYTHON) scripts/coverage.py --data $(BUILD)/coverage/test/coverage --out $(BUILD)/coverage \
	  $(if $(SUBSET),--subset "$(SUBSET)") || status=1; \
	exit $$status

model:
	MODEL_DIR=$(BUILD)/model scripts/run_models.sh

# make mutants IDS="m01 m08" runs those rows only
IDS ?=

mutants:
	$(PYTHON) scripts/mutants.py run $(IDS)

.PHONY: formal

formal:
	dv/formal/run.sh $(BUILD)/formal

# make synth [UNIT=cd_pck], make pnr [UNIT=cd_crd], make synth UNIT=cd_upk SUB=cd_upk_prs
UNIT ?=
SUB ?=
STOP ?=
LAYOUT_UNITS := cd_axs cd_axm cd_stm cd_pck cd_upk cd_crd cd_rtx cd_lan cd_trn cd_sbd cd_pwr cd_reg

.PHONY: synth pnr

synth:
	syn/flow.sh synth $(or $(UNIT),cd_top) $(BUILD)/synth $(SUB)

# Timing of a unit from the routed blocks under PNR, or with SPEF=0 from the
# synthesized blocks there without parasitics
# make routed UNIT=cd_rtx [PNR=build/pnr] [SPEF=0]
PNR ?= $(BUILD)/pnr
SPEF ?= 1

.PHONY: routed

routed:
	@[ $(words $(UNIT)) = 1 ] || { echo "FAIL routed: name exactly one UNIT"; exit 1; }
	CD_PNR_DIR=$(PNR) CD_ROUTED_SPEF=$(SPEF) syn/flow.sh routed $(UNIT) $(BUILD)/routed

# STOP=floorplan ends the layout after the floorplan
pnr:
	@[ -z "$(SUB)" ] || [ $(words $(UNIT)) = 1 ] || { echo "FAIL pnr: SUB needs exactly one UNIT"; exit 1; }
	@failed=0; \
	for unit in $(or $(UNIT),$(LAYOUT_UNITS)); do \
	  syn/flow.sh $(if $(filter floorplan,$(STOP)),floorplan,pnr) $$unit $(BUILD)/pnr $(SUB) || failed=1; \
	done; \
	exit $$failed

# make gate UNIT="cd_pwr cd_sbd"
.PHONY: gate

gate:
	@[ -n "$(UNIT)" ] || { echo "FAIL gate: name the units with UNIT"; exit 1; }
	@failed=0; \
	for unit in $(UNIT); do \
	  $(PYTHON) scripts/gate.py $$unit --build $(BUILD) || failed=1; \
	done; \
	exit $$failed

# Top-level tests with each unit's netlist in turn inside the RTL top, cells
# written from the ASAP7 liberty functions. UNIT names one or more units, or
# cd_top for the whole netlist. LOCK is held while the testbench builds.
# make gate_top [UNIT=cd_pwr] [TEST="bringup_x16 axi_basic:3:+FEC"] [SEED=1] [LOCK=<file>] [MAX_MEMORY=9]
LOCK ?=
MAX_MEMORY ?=
.PHONY: gate_top

gate_top:
	$(PYTHON) scripts/gate_top.py --build $(BUILD) $(if $(UNIT),--unit "$(UNIT)") \
	  $(foreach test,$(TEST),--test $(if $(findstring :,$(test)),$(test),$(test):$(or $(SEED),1))) \
	  $(if $(LOCK),--lock $(LOCK)) $(if $(MAX_MEMORY),--max-memory $(MAX_MEMORY))

# Cartmel-HA build, lint and test

REPO := $(abspath .)
BUILD ?= $(REPO)/build
RTL_DIR ?= $(REPO)/rtl
export BUILD RTL_DIR
NPROC ?= $(shell nproc)
TEST ?= host_basic
SEED ?= 1
SIM_OPTS ?=

include $(REPO)/tools/flow.mk

RTL_LIST := $(BUILD)/rtl.f
TB_LIST := $(BUILD)/tb.f
FORMAL_DEFINE := +define+CHA_FORMAL_SIZE

.PHONY: all lint test vl-build elab synth sim unit model formal formal-deep mutants filelists clean

all: lint test elab

# Build file lists against RTL_DIR, so a copy of rtl/ can stand in for it
filelists:
	@mkdir -p $(BUILD)
	@sed 's#^rtl/#$(RTL_DIR)/#' $(REPO)/rtl/cha_top.f > $(RTL_LIST).$$$$ && mv -f $(RTL_LIST).$$$$ $(RTL_LIST)
	@{ cat $(RTL_LIST); sed -e 's#^dv/#$(REPO)/dv/#' -e 's#^+incdir+dv/#+incdir+$(REPO)/dv/#' $(REPO)/dv/tb/cha_tb.f $(REPO)/dv/sva/cha_sva.f; } > $(TB_LIST).$$$$ && mv -f $(TB_LIST).$$$$ $(TB_LIST)

lint: filelists
	@echo "lint: verilator, product size"
	verilator --lint-only -Wall $(REPO)/rtl/lint/cha_lint.vlt -f $(RTL_LIST) --top-module cha_top
	@echo "lint: verilator, formal size"
	verilator --lint-only -Wall $(FORMAL_DEFINE) $(REPO)/rtl/lint/cha_lint.vlt -f $(RTL_LIST) --top-module cha_top
	@echo "lint: slang, product size"
	slang -q --top cha_top -f $(RTL_LIST)
	@echo "lint: slang, formal size"
	slang -q --top cha_top -DCHA_FORMAL_SIZE -f $(RTL_LIST)

VL_DIR := $(BUILD)/verilator
VL_OPT ?= -O0

# The simulator runs the unit and top-level lists; Verilator runs the top-level list again
test: filelists
	@echo "test: simulator $(SIMULATOR)"
	@bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/units.list $(REPO)/dv/tests/tests.list
	@echo "test: simulator $(SIMULATOR), formal size"
	@SIZE=formal bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/tests_formal_size.list
	@$(MAKE) -s vl-build
	@echo "test: Verilator"
	@SIM_BINARY=$(VL_DIR)/obj_dir/cha_tb_sim bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/tests.list

vl-build: filelists
	@mkdir -p $(VL_DIR)
	@echo "vl-build: testbench and design in Verilator, log in $(VL_DIR)/build.log"
	@cd $(VL_DIR) && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --build-jobs $(NPROC) --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)" \
	  -f $(TB_LIST) --top-module cha_tb -o cha_tb_sim > build.log 2>&1 \
	  || { tail -20 build.log; exit 1; }

sim: filelists
	@mkdir -p $(BUILD)/sim/$(TEST)_$(SEED)
	cd $(BUILD)/sim/$(TEST)_$(SEED) && $(call SIM_RUN,$(TB_LIST),$(SEED),$(TEST),$(SIM_OPTS),cha_tb)

# Unit testbench: UNIT names the testbench module, whose file list sits beside it
unit: filelists
	@mkdir -p $(BUILD)/unit/$(UNIT)
	@sed -e 's#^rtl/#$(RTL_DIR)/#' -e 's#^dv/#$(REPO)/dv/#' $(wildcard $(REPO)/dv/unit/*/$(UNIT).f) > $(BUILD)/unit/$(UNIT)/files.f
	cd $(BUILD)/unit/$(UNIT) && $(call SIM_RUN,$(BUILD)/unit/$(UNIT)/files.f,$(SEED),$(UNIT),$(SIM_OPTS),$(UNIT))

elab: filelists
	@echo "elab: latches, loops, undriven and multiply driven nets"
	$(call ELAB_RUN,$(RTL_LIST))

synth: filelists
	@mkdir -p $(BUILD)/syn
	@echo "synth: cha_top at 333 MHz, slow corner"
	$(call SYNTH_RUN,$(RTL_LIST),$(REPO)/syn/cha_top.sdc,$(BUILD)/syn/cha_top.v,$(BUILD)/syn/synth.log)
	@bash $(REPO)/tools/synth_report.sh $(BUILD)/syn/synth.log

model:
	@bash $(REPO)/model/run.sh $(BUILD)/model

formal: filelists
	@bash $(REPO)/formal/run.sh $(BUILD)/formal ci

formal-deep: filelists
	@bash $(REPO)/formal/run.sh $(BUILD)/formal deep

mutants: filelists
	@bash $(REPO)/dv/mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

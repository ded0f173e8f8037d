# Cartmel-HA build, lint and test

REPO := $(abspath .)
BUILD ?= $(REPO)/build
RTL_DIR ?= $(REPO)/rtl
export BUILD RTL_DIR
NPROC ?= $(shell nproc)
VL_BUILD_JOBS ?= $(NPROC)
TEST ?= host_basic
SEED ?= 1
SIM_OPTS ?=
# Start the design's flops and memories from random two-state values, drawn from START_STATE
START_STATE ?=

include $(REPO)/tools/flow.mk

START_OPTS := $(if $(START_STATE),$(call SIM_RANDOM_START,$(START_STATE)) +start_state=$(START_STATE))
RC_START_OPTS := $(if $(START_STATE),$(call RC_SIM_RANDOM_START,$(START_STATE)) +start_state=$(START_STATE))

RTL_LIST := $(BUILD)/rtl.f
TB_LIST := $(BUILD)/tb.f
RC_LINT_LIST := $(BUILD)/rc_lint.f
FORMAL_DEFINE := +define+CHA_FORMAL_SIZE

.PHONY: all lint test vl-build coverage elab synth rc-synth sim unit model formal formal-deep mutants filelists clean
.PHONY: rc-filelists rc-sim rc-vl-build rc-test rc-test-sim rc-test-vl test-sim test-vl ci
.PHONY: sys-filelists sys-sim

all: lint test elab

# The test command of continuous integration. The checks come first, then the simulator's lists,
# the Verilator lists and the proofs side by side, then coverage and the deliberate test bugs
# side by side; each list shares the cores with the others.
CI_JOBS ?= $(shell echo $$(( $(NPROC) * 3 / 8 > 1 ? $(NPROC) * 3 / 8 : 1 )))
ci:
	@$(MAKE) -s lint elab
	@JOBS=$(CI_JOBS) FORMAL_JOBS=$(CI_JOBS) MUTANT_JOBS=$(CI_JOBS) $(MAKE) -s -j3 test-sim test-vl formal \
	  VL_BUILD_JOBS=$(CI_JOBS)
	@JOBS=$(CI_JOBS) MUTANT_JOBS=$(NPROC) $(MAKE) -s -j2 coverage mutants

# Build file lists against RTL_DIR, so a copy of rtl/ can stand in for it
filelists:
	@mkdir -p $(BUILD)
	@sed 's#^rtl/#$(RTL_DIR)/#' $(REPO)/rtl/cha_rc_top.f > $(RC_LINT_LIST).$$$$ && mv -f $(RC_LINT_LIST).$$$$ $(RC_LINT_LIST)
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
	@echo "lint: region cache, verilator and slang at both sizes"
	verilator --lint-only -Wall $(REPO)/rtl/lint/cha_rc_lint.vlt -f $(RC_LINT_LIST) --top-module cha_rc_top
	verilator --lint-only -Wall $(FORMAL_DEFINE) $(REPO)/rtl/lint/cha_rc_lint.vlt -f $(RC_LINT_LIST) --top-module cha_rc_top
	slang -q --top cha_rc_top -f $(RC_LINT_LIST)
	slang -q --top cha_rc_top -DCHA_FORMAL_SIZE -f $(RC_LINT_LIST)

VL_DIR := $(BUILD)/verilator
VL_OPT ?= -O0
VL_BINARY := $(VL_DIR)/obj_dir/cha_tb_sim
COVERAGE_DIR := $(BUILD)/coverage

# The simulator runs the unit and top-level lists; Verilator runs the top-level lists again and
# keeps the line, branch and cover point data of every test. The two halves are independent, so
# make -j runs them side by side.
test: test-sim test-vl

test-sim: filelists rc-filelists sys-filelists
	@echo "test: register map of the specification, sw/cha_regs.h and the RTL"
	@python3 $(REPO)/dv/unit/regs/check_register_map.py $(REPO)
	@echo "test: simulator $(SIMULATOR)"
	@bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/units.list $(REPO)/dv/tests/tests.list
	@echo "test: simulator $(SIMULATOR), formal size"
	@SIZE=formal bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/tests_formal_size.list
	@$(MAKE) -s rc-test-sim

test-vl: filelists rc-filelists
	@$(MAKE) -s vl-build
	@echo "test: Verilator, with coverage data for make coverage"
	@rm -rf $(COVERAGE_DIR)/data
	@SIM_BINARY=$(REPO)/dv/coverage/run_sim.sh VL_BINARY=$(VL_BINARY) COVERAGE_DATA=$(COVERAGE_DIR)/data \
	  bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/tests.list
	@$(MAKE) -s rc-test-vl

vl-build: filelists
	@mkdir -p $(VL_DIR)
	@echo "vl-build: testbench and design in Verilator, log in $(VL_DIR)/build.log"
	@cd $(VL_DIR) && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --coverage-line --coverage-user $(REPO)/dv/coverage/cha_coverage.vlt \
	  --build-jobs $(VL_BUILD_JOBS) --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)" \
	  -f $(TB_LIST) --top-module cha_tb -o cha_tb_sim > build.log 2>&1 \
	  || { tail -20 build.log; exit 1; }

# Region cache: the testbench's file list names the RTL through RC_RTL_SOURCE, which is expanded in place
RC_RTL_SOURCE ?= $(REPO)/rtl/cha_rc_top.f
RC_RTL_LIST := $(BUILD)/rc_rtl.f
RC_TB_LIST := $(BUILD)/rc_tb.f
RC_VL_DIR := $(BUILD)/verilator_rc
RC_VL_BINARY := $(RC_VL_DIR)/obj_dir/cha_rc_tb_sim
RC_COVERAGE_DIR := $(BUILD)/coverage_rc

rc-filelists:
	@mkdir -p $(BUILD)
	@sed 's#^rtl/#$(RTL_DIR)/#' $(RC_RTL_SOURCE) > $(RC_RTL_LIST).$$$$ && mv -f $(RC_RTL_LIST).$$$$ $(RC_RTL_LIST)
	@{ while read -r line; do \
	    case "$$line" in "-f rtl/"*) cat $(RC_RTL_LIST) ;; \
	      *) echo "$$line" | sed -e 's#^dv/#$(REPO)/dv/#' -e 's#^+incdir+dv/#+incdir+$(REPO)/dv/#' ;; esac; \
	  done < $(REPO)/dv/tb_rc/cha_rc_tb.f; sed 's#^dv/#$(REPO)/dv/#' $(REPO)/dv/sva/cha_rc_sva.f; } \
	  > $(RC_TB_LIST).$$$$ && mv -f $(RC_TB_LIST).$$$$ $(RC_TB_LIST)

RC_SIM_DIR := $(BUILD)/rc_sim/$(TEST)_$(SEED)$(if $(START_STATE),_start_$(START_STATE))

rc-sim: rc-filelists
	@mkdir -p $(RC_SIM_DIR)
	cd $(RC_SIM_DIR) && $(call SIM_RUN,$(RC_TB_LIST),$(SEED),$(TEST),$(SIM_OPTS) $(RC_START_OPTS),cha_rc_tb)

rc-vl-build: rc-filelists
	@mkdir -p $(RC_VL_DIR)
	@echo "rc-vl-build: region cache testbench and design in Verilator, log in $(RC_VL_DIR)/build.log"
	@cd $(RC_VL_DIR) && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --coverage-line --coverage-user $(REPO)/dv/coverage/cha_coverage.vlt \
	  --build-jobs $(VL_BUILD_JOBS) --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)" \
	  -f $(RC_TB_LIST) --top-module cha_rc_tb -o cha_rc_tb_sim > build.log 2>&1 \
	  || { tail -20 build.log; exit 1; }

# The region cache's lists in the simulator, then in Verilator
rc-test: rc-test-sim rc-test-vl

rc-test-sim: rc-filelists sys-filelists
	@echo "test: region cache register map of the specification, sw/cha_rc_regs.h and the RTL"
	@python3 $(REPO)/dv/unit/rc_regs/check_rc_register_map.py $(REPO)
	@echo "test: region cache, simulator $(SIMULATOR)"
	@TB=rc bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/rc_units.list $(REPO)/dv/tests/rc_tests.list
	@echo "test: region cache, simulator $(SIMULATOR), formal size"
	@SIZE=formal TB=rc bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/rc_tests_formal_size.list
	@echo "test: region cache on the home agent, simulator $(SIMULATOR)"
	@TB=sys bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/sys_tests.list

rc-test-vl: rc-filelists
	@$(MAKE) -s rc-vl-build
	@echo "test: region cache, Verilator, with coverage data for make coverage"
	@rm -rf $(RC_COVERAGE_DIR)/data
	@TB=rc SIM_BINARY=$(REPO)/dv/coverage/run_sim.sh VL_BINARY=$(RC_VL_BINARY) \
	  COVERAGE_DATA=$(RC_COVERAGE_DIR)/data bash $(REPO)/dv/run_tests.sh $(REPO)/dv/tests/rc_tests.list

# System testbench: the home agent with the region cache on its region port 0. Nested lists are
# expanded in place, and files that both tops list are kept once
SYS_TB_LIST := $(BUILD)/sys_tb.f
SYS_SIM_DIR := $(BUILD)/sys_sim/$(TEST)_$(SEED)

sys-filelists:
	@mkdir -p $(BUILD)
	@while read -r line; do \
	    case "$$line" in "-f "*) cat $(REPO)/$${line#-f } ;; *) echo "$$line" ;; esac; \
	  done < $(REPO)/dv/tb_sys/cha_sys_tb.f \
	  | sed -e 's#^rtl/#$(RTL_DIR)/#' -e 's#^dv/#$(REPO)/dv/#' -e 's#^+incdir+dv/#+incdir+$(REPO)/dv/#' \
	  | awk '!seen[$$0]++' > $(SYS_TB_LIST).$$$$ && mv -f $(SYS_TB_LIST).$$$$ $(SYS_TB_LIST)

sys-sim: sys-filelists
	@mkdir -p $(SYS_SIM_DIR)
	cd $(SYS_SIM_DIR) && $(call SIM_RUN,$(SYS_TB_LIST),$(SEED),$(TEST),$(SIM_OPTS),cha_sys_tb)

# Line and branch coverage of the design and the test plan's cover points, from the data of the
# Verilator run in make test; without that data it builds and runs the list itself
VL_SOURCES = $(shell find $(RTL_DIR) $(REPO)/dv/tb $(REPO)/dv/sva $(REPO)/dv/coverage \
  \( -name '*.sv' -o -name '*.svh' -o -name '*.vlt' -o -name '*.f' \) -newer $(VL_BINARY) 2> /dev/null)

RC_VL_SOURCES = $(shell find $(RTL_DIR) $(REPO)/dv/tb_rc $(REPO)/dv/sva $(REPO)/dv/coverage \
  \( -name '*.sv' -o -name '*.svh' -o -name '*.vlt' -o -name '*.f' \) -newer $(RC_VL_BINARY) 2> /dev/null)

# The region cache is measured apart, over its own files and with its own exclusions, so the
# home's figures stay those of the home's RTL alone
RC_COVERAGE_FILES := rc/*.sv common/cha_sync.sv common/cha_reset_sync.sv common/cha_ram_1rw.sv

coverage: filelists rc-filelists
	@status=0; \
	if [ ! -x $(VL_BINARY) ] || [ -n "$(VL_SOURCES)" ]; then $(MAKE) -s vl-build || status=1; fi; \
	bash $(REPO)/dv/coverage/run.sh $(VL_BINARY) $(COVERAGE_DIR)/data $(COVERAGE_DIR) \
	  $(REPO)/dv/tests/tests.list || status=1; \
	echo "coverage: region cache"; \
	if [ ! -x $(RC_VL_BINARY) ] || [ -n "$(RC_VL_SOURCES)" ]; then $(MAKE) -s rc-vl-build || status=1; fi; \
	TB=rc COVERAGE_EXCLUSIONS=$(REPO)/dv/coverage/rc_exclusions.tsv COVERAGE_FILES="$(RC_COVERAGE_FILES)" COVERAGE_COVER=user \
	  bash $(REPO)/dv/coverage/run.sh $(RC_VL_BINARY) $(RC_COVERAGE_DIR)/data $(RC_COVERAGE_DIR) \
	  $(REPO)/dv/tests/rc_tests.list || status=1; \
	exit $$status

SIM_DIR := $(BUILD)/sim/$(TEST)_$(SEED)$(if $(START_STATE),_start_$(START_STATE))

sim: filelists
	@mkdir -p $(SIM_DIR)
	cd $(SIM_DIR) && $(call SIM_RUN,$(TB_LIST),$(SEED),$(TEST),$(SIM_OPTS) $(START_OPTS),cha_tb)

# Unit testbench: UNIT names the testbench module, whose file list sits beside it
unit: filelists
	@mkdir -p $(BUILD)/unit/$(UNIT)
	@sed -e 's#^rtl/#$(RTL_DIR)/#' -e 's#^dv/#$(REPO)/dv/#' $(wildcard $(REPO)/dv/unit/*/$(UNIT).f) > $(BUILD)/unit/$(UNIT)/files.f
	cd $(BUILD)/unit/$(UNIT) && $(call SIM_RUN,$(BUILD)/unit/$(UNIT)/files.f,$(SEED),$(UNIT),$(SIM_OPTS),$(UNIT))

elab: filelists
	@echo "elab: latches, loops, undriven and multiply driven nets"
	$(call ELAB_RUN,$(RTL_LIST))
	@echo "elab: region cache"
	$(call RC_ELAB_RUN,$(RC_LINT_LIST))

rc-synth: filelists
	@mkdir -p $(BUILD)/syn_rc
	@echo "rc-synth: cha_rc_top at 333 MHz (home clock) and 400 MHz (fabric clock), slow corner"
	$(call RC_SYNTH_RUN,$(RC_LINT_LIST),$(REPO)/syn/cha_rc_top.sdc,$(BUILD)/syn_rc/cha_rc_top.v,$(BUILD)/syn_rc/synth.log)
	@bash $(REPO)/tools/synth_report.sh $(BUILD)/syn_rc/synth.log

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

# Deliberate test bugs: every row of the home's table, then every row of the region cache's.
# RC_MUTANT_UNITS keeps the region cache's rows of the units named, for a run by hand.
RC_MUTANT_UNITS ?=

mutants: filelists
	@status=0; \
	  bash $(REPO)/dv/mutants/run.sh $(BUILD)/mutants || status=1; \
	  echo "mutants: region cache$(if $(RC_MUTANT_UNITS), units $(RC_MUTANT_UNITS))"; \
	  MUTANT_SET=rc MUTANT_UNITS="$(RC_MUTANT_UNITS)" bash $(REPO)/dv/mutants/run.sh $(BUILD)/mutants_rc \
	    || status=1; \
	  exit $$status

clean:
	rm -rf $(BUILD)

# Layout, equivalence and the gate-level test, outside continuous integration
PNR_DIR ?= $(BUILD)/pnr
PNR_UNITS ?= cha_region_ctrl cha_sf_walk cha_regs cha_ingress cha_snoop_engine cha_snoop_filter \
  cha_data_buffer cha_response cha_mem_if cha_tracker
GL_TEST ?= host_basic
GL_DIR := $(BUILD)/gl

include $(REPO)/tools/layout.mk

.PHONY: pnr pnr-unit equiv equiv-unit gl

unit_work = $(PNR_DIR)/$(UNIT)

pnr: filelists
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) -s --no-print-directory pnr-unit equiv-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; [ -z "$$failed" ] || { echo "pnr: failed:$$failed"; exit 1; }

# One unit from RTL to a checked layout
pnr-unit: filelists
	@rm -rf $(unit_work) && mkdir -p $(unit_work)/syn
	@echo "pnr: $(UNIT): synthesis"
	@$(call UNIT_SYNTH_RUN,$(UNIT),$(RTL_LIST),$(unit_work)/syn/$(UNIT).v,$(unit_work)/syn/stages,$(unit_work)/syn/synth.log,)
	@bash $(REPO)/tools/synth_report.sh $(unit_work)/syn/synth.log
	@echo "pnr: $(UNIT): layout, log in $(unit_work)/flow.log"
	@start=$$(date +%s); $(call LAYOUT_RUN,$(UNIT),$(unit_work),$(unit_work)/syn/$(UNIT).v,$(unit_work)/flow.log) \
	  || { tail -20 $(unit_work)/flow.log; exit 1; }; \
	  echo "pnr: $(UNIT): layout took $$(( $$(date +%s) - start )) s"
	@bash $(REPO)/syn/pnr_check.sh $(UNIT) $(unit_work)/reports/asap7/$(UNIT)/base

# Equivalence of the routed netlist of one unit with its RTL
equiv-unit: filelists
	@$(call EQUIV_RUN,$(UNIT),$(unit_work)/equiv,$(RTL_LIST),$(unit_work)/results/asap7/$(UNIT)/base/6_final.v,$(unit_work)/syn/stages,)

equiv: filelists
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) -s --no-print-directory equiv-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; [ -z "$$failed" ] || { echo "equiv: failed:$$failed"; exit 1; }

# The synthesized netlist of the whole design runs one top-level test from unknown values
gl: synth
	@mkdir -p $(GL_DIR)/$(GL_TEST)_$(SEED)
	@{ echo $(REPO)/rtl/pkg/cha_pkg.sv; echo $(BUILD)/syn/cha_top.v; \
	  for model in $(ASAP7_CELL_MODELS); do echo -v $$model; done; \
	  echo $(REPO)/dv/gl/cha_gl_regfile.sv; echo $(REPO)/dv/gl/fakeregfile_64x64.sv; \
	  echo $(REPO)/dv/gl/fakeregfile_128x64.sv; \
	  sed -e 's#^dv/#$(REPO)/dv/#' -e 's#^+incdir+dv/#+incdir+$(REPO)/dv/#' $(REPO)/dv/tb/cha_tb.f; \
	  echo $(REPO)/dv/sva/cha_top_checker.sv; echo $(REPO)/dv/gl/cha_gl_reset_check.sv; \
	  echo $(REPO)/dv/gl/cha_gl_tracker_scope.sv; } > $(GL_DIR)/gl.f
	@echo "gl: $(GL_TEST) seed $(SEED) on the synthesized netlist, log in $(GL_DIR)/$(GL_TEST)_$(SEED)/sim.log"
	@cd $(GL_DIR)/$(GL_TEST)_$(SEED) && $(call GL_SIM_RUN,$(GL_DIR)/gl.f,$(SEED),$(GL_TEST)) > sim.log 2>&1; \
	  status=$$?; grep -E "^gl:|^TEST " sim.log; \
	  [ $$status -eq 0 ] && grep -q "^TEST $(GL_TEST) PASSED" sim.log && grep -q "^gl: control outputs known" sim.log

# Tool commands for layout, equivalence and the gate-level test

LAYOUT_EXE := /usr/local/bin/laypnr
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Synthesis of one unit, keeping the inner stages that guide the equivalence check
# $(1) unit, $(2) file list, $(3) netlist, $(4) stages folder, $(5) log, $(6) extra options
UNIT_SYNTH_RUN = gatesyn --top $(1) $(foreach lib,$(ASAP7_SLOW_LIBS),--lib $(lib)) \
  --sdc $(REPO)/syn/cha_top.sdc --threads $(NPROC) --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  -D CHA_RAM_MACROS $(6) --stages $(4) -f $(2) -o $(3) > $(5) 2>&1

# Stock flow from netlist to GDS; $(1) unit, $(2) work folder, $(3) netlist, $(4) log.
# The port clock follows the latency of the clock tree, and hold repair may add
# as many buffers as it needs.
# The -o options keep make from rebuilding the netlist that synthesis already wrote.
LAYOUT_RESULTS = $(2)/results/asap7/$(1)/base
LAYOUT_RUN = mkdir -p $(LAYOUT_RESULTS) && cp $(3) $(LAYOUT_RESULTS)/1_2_yosys.v \
  && cp $(REPO)/syn/cha_top.sdc $(LAYOUT_RESULTS)/1_2_yosys.sdc \
  && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(REPO)/syn/config.mk PNR_SYN_DIR=$(REPO)/syn DESIGN_NAME=$(1) PNR_NETLIST=$(3) \
  WORK_HOME=$(2) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(NPROC) POST_FLOORPLAN_TCL=$(REPO)/tools/port_clock.tcl \
  PRE_CTS_TCL=$(REPO)/syn/hold_repair.tcl PRE_GLOBAL_ROUTE_TCL=$(REPO)/syn/hold_repair.tcl \
  -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc finish > $(4) 2>&1

# Equivalence of a routed unit with its RTL; $(1) unit, $(2) work folder, $(3) file list,
# $(4) routed netlist, $(5) stages folder, $(6) extra options
EQUIV_RUN = bash $(REPO)/tools/equiv.sh $(1) $(2) $(3) $(4) $(5) '$(6)' $(ASAP7_SLOW_LIBS)

# Gate-level test: $(1) file list, $(2) seed, $(3) test name
GL_SIM_RUN = poppy sim -f $(1) --top cha_tb --seed $(2) -nospecify +test=$(3) +seed=$(2) +case_dir=$(REPO)/dv/tests/cases

# Tool commands for the make targets

SIMULATOR := poppy
SYNTHESIS := gatesyn

# Simulation: $(1) file list, $(2) seed, $(3) test name, $(4) extra options, $(5) top module
SIM_RUN = poppy sim -f $(1) --top $(5) --seed $(2) $(4) +test=$(3) +seed=$(2) +case_dir=$(REPO)/dv/tests/cases

# Random two-state start of the design's flops and memories, drawn from $(1)
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module cha_top

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_RUN = gatesyn lint --top cha_top --rules chip --no-latches -f $(1)

# Synthesis of the whole design at the slow corner
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib
SYNTH_RUN = gatesyn --top cha_top $(foreach lib,$(ASAP7_SLOW_LIBS),--lib $(lib)) \
  --sdc $(2) --threads $(NPROC) --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  -D CHA_RAM_MACROS -f $(1) -o $(3) > $(4) 2>&1

# The same for the region cache's top
RC_SIM_RANDOM_START = --two-state=random:$(1) --two-state-module cha_rc_top

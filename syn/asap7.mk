# ASAP7 libraries for synthesis at the slow corner

# The layout flow's folder comes from the environment. Only synthesis, layout and the mutants'
# equivalence proofs need it.
ifneq ($(filter synth pnr mutant-proofs,$(MAKECMDGOALS)),)
  ifeq ($(strip $(FLOW_HOME)),)
    $(error FLOW_HOME is not set: make synth, make pnr and make mutant-proofs take the ASAP7 platform from the OpenROAD-flow-scripts flow folder it names)
  endif
endif
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

SYN_SDC = syn/cal.sdc

# Standard cells first, because the first library sets the time unit (ps); the macros are in ns
SYN_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram_256x128.lib \
  $(ASAP7_LIB_DIR)/fakeram_256x64.lib \
  $(ASAP7_LIB_DIR)/fakeram7_128x64.lib

SYN_LEFS = \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_DIR)/lef/fakeram_256x128.lef \
  $(ASAP7_DIR)/lef/fakeram_256x64.lef \
  $(ASAP7_DIR)/lef/fakeram7_128x64.lef

# The platform's list of cells kept out of synthesis, but for the integrated clock gates,
# which the clock-gate wrapper instantiates by name
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# Cell models of the platform for gate-level simulation, with the empty physical cells
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v

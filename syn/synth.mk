# Synthesis settings of the full design for ASAP7 at the slow corner

SYNTH_TOP := gi_top
SYNTH_FILELIST := rtl/gi.f
SYNTH_SDC := syn/gi_top.sdc
SYNTH_RESET := rst_n

# Only synthesis sets this, so simulation keeps the flop model of the RAM wrappers
SYNTH_DEFINES := GI_RAM_MACROS

SYNTH_THREADS ?= 2
SYNTH_SEED ?= 0

# Standard cells at the slow corner (SS, 0.63 V, 100 C), regular threshold voltage
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
SYNTH_LIBERTY = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Every macro that the RAM wrappers can choose. The platform models them at one corner only.
SYNTH_MACROS := \
  fakeram_32x46 fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
  fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_MACRO_LIBERTY = $(patsubst %,$(ASAP7_LIB_DIR)/%.lib,$(SYNTH_MACROS))
SYNTH_MACRO_LEF = $(patsubst %,$(ASAP7_DIR)/lef/%.lef,$(SYNTH_MACROS))

# Wires of the process for the estimate of the layout
SYNTH_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACRO_LEF)
SYNTH_WIRE_RC = $(ASAP7_DIR)/setRC.tcl

# Fractional drive strengths crowd the routing, and the design has no scan or clock gates
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Report groups. A path belongs to the module that holds its end point. Modules whose file
# is in SYNTH_COMMON_DIR form the group common, the others the first pattern they match.
SYNTH_UNITS := gi_parse* gi_egress* gi_patch* gi_rtc* gi_phc* gi_regs* gi_trk* gi_pdly* gi_servo*
SYNTH_COMMON_DIR := rtl/common

# ASAP7 libraries and macros

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# Standard cells, RVT, one list per corner
asap7_cells = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
              $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
              $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
              $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
              $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz
MZ_SLOW_CELL_LIBS = $(call asap7_cells,SS)
MZ_FAST_CELL_LIBS = $(call asap7_cells,FF)

# Macros that the RAM wrappers may map to. The list is the whole fakeram set of
# the platform, so a change of wrapper mapping needs no change here.
MZ_MACROS = $(sort $(basename $(notdir $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))))
MZ_MACRO_LIBS = $(foreach macro,$(MZ_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
MZ_MACRO_LEFS = $(foreach macro,$(MZ_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Cells the platform keeps out of designs
MZ_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Cell models for gate-level simulation, with bodies for the physical cells
MZ_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                 $(ASAP7_DIR)/verilog/stdcell/empty.v

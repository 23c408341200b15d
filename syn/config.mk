export PLATFORM = asap7

export DESIGN_NAME = $(UGR_UNIT)
export DESIGN_NICKNAME = $(UGR_UNIT)
export VERILOG_FILES = $(UGR_VERILOG_FILES)
export VERILOG_TOP_PARAMS = $(UGR_TOP_PARAMS)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# slow corner for synthesis, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# every fakeram7 and fakeregfile macro the RAM wrappers can pick
UGR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_2048x39 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(UGR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UGR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Every macro has all of its pins on one side edge, which the macro placer may turn towards a
# neighbour. Macros are kept 12 um apart side by side, so each pin edge has room for its escapes and
# for the tie cells of the unused data and mask pins.
# The layer banks of ugr_code stand in columns with every pin edge towards the logic, so the nets
# of the far columns cross the near ones, where M6 is the only horizontal layer. Their rows are kept
# 12 um apart as well, to give those nets M2 and M4 tracks between the macros.
UGR_MACRO_PLACE_HALO_ugr_code = 6 6
export MACRO_PLACE_HALO = $(or $(UGR_MACRO_PLACE_HALO_$(UGR_UNIT)),6 2)

# lower utilization where the macros and their halos take most of the core
UGR_CORE_UTILIZATION_ugr_regs = 30
UGR_CORE_UTILIZATION_ugr_out = 30
UGR_CORE_UTILIZATION_ugr_code = 20
UGR_CORE_UTILIZATION_ugr_xor = 30

export CORE_UTILIZATION ?= $(or $(UGR_CORE_UTILIZATION_$(UGR_UNIT)),40)
export PLACE_DENSITY ?= 0.60

# Hold is repaired with a margin, because the parasitics of the detailed route take a few
# picoseconds from the paths into macro pins that the repair leaves at exactly 0.
export HOLD_SLACK_MARGIN ?= 20
export NUM_CORES ?= $(shell nproc)

# OpenROAD flow configuration for one build, FM_BUILD=large or small

export DESIGN_NAME = fm_mlse_$(FM_BUILD)
export DESIGN_NICKNAME = fm_mlse_$(FM_BUILD)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(FM_ROOT)/,$(shell grep -vE '^[[:space:]]*($$|\#|//)' $(FM_ROOT)/rtl/fm_$(FM_BUILD).f)) \
                       $(FM_ROOT)/syn/fm_ram_macros.sv
export VERILOG_DEFINES = -D FM_SYNTH_MACROS
export SDC_FILE = $(FM_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Memory macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The stock adder map slows synthesis and gains nothing at this clock.
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

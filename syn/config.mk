# OpenROAD flow configuration for one build, FM_BUILD=large or small

# FM_DESIGN is the top, or one unit of it synthesized alone (make synth FM_UNIT=...)
FM_DESIGN ?= fm_mlse_$(FM_BUILD)
export DESIGN_NAME = $(FM_DESIGN)
export DESIGN_NICKNAME = $(FM_DESIGN)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(FM_ROOT)/,$(shell grep -vE '^[[:space:]]*($$|\#|//)' $(FM_ROOT)/rtl/fm_$(FM_BUILD).f)) \
                       $(FM_ROOT)/syn/fm_ram_1r1w_macro.sv \
                       $(FM_ROOT)/syn/fm_ram_1p_macro.sv
export VERILOG_DEFINES = -D FM_SYNTH_MACROS
export SDC_FILE = $(FM_ROOT)/syn/constraint.sdc

# A unit synthesized alone takes the build's configuration through slang's -G. A unit without
# CFG (fm_reset_sync) ignores it.
FM_CFG_large = FM_CFG_LARGE
FM_CFG_small = FM_CFG_SMALL
ifneq ($(FM_DESIGN),fm_mlse_$(FM_BUILD))
export VERILOG_TOP_PARAMS = CFG fm_pkg::$(FM_CFG_$(FM_BUILD))
endif

export SYNTH_HDL_FRONTEND = slang
# FSM extraction is off because it does not finish on the large build. It takes the traceback
# round-robin pointer of fm_burst_job (job_rr_q) for a state machine with 66 control inputs, one
# per context and two more, and enumerates their combinations. The pointer of fm_sched
# (rr_last_q) has the same form. Our state machines are hand-encoded, so re-encoding them gains
# nothing.
export SYNTH_ARGS = -noabc -nofsm
# Hierarchical synthesis maps each large module on its own, because technology mapping of the
# flattened large build ran past 14.8 GB. Its first synth pass does not take SYNTH_ARGS, so the
# canonicalize hook marks every wire as no FSM to keep extraction off there too.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_CANONICALIZE_TCL = $(FM_ROOT)/syn/canonicalize.tcl
# fm_egress declares Contexts after the port list that uses it, which slang refuses by default.

# The four RLS lanes of the large fm_est did not map within hours inside it, so that run leaves
# fm_est_rls_lane as a black box. make timing-buffered links the lane's netlist from its own run
# (make synth FM_UNIT=fm_est_rls_lane) back in to time the whole unit.
ifeq ($(FM_DESIGN)_$(FM_BUILD),fm_est_large)
export SYNTH_BLACKBOXES = fm_est_rls_lane
endif

# Memory macros
FM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
            fakeram7_64x21 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(FM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The stock adder map slows synthesis and gains nothing at this clock.
export ADDER_MAP_FILE :=

# Hold is repaired with a 20-ps margin, because routing still moves the clock arrival at the
# macro pins after the repair: fm_egress laid out alone ended at -0.74 ps at BC without it.
export HOLD_SLACK_MARGIN = 20

# A unit laid out alone has every bus bit as a pin on the die edge. fm_branch of the small build
# has 6,195 pin bits, which need a perimeter of 595 um, and at 40% its die had 389 um, so the
# pins size its die. The command line can still set CORE_UTILIZATION for another unit.
ifeq ($(FM_DESIGN),fm_branch)
export CORE_UTILIZATION = 15
else ifeq ($(FM_DESIGN),fm_acs)
# fm_acs of the small build has 7,539 pin bits, and at 40% its first run left 134 overflows in
# global routing, most of them beside the pins of the select and issue buses.
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.60

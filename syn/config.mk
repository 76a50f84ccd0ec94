# Bandsaw-TLB on ASAP7

export PLATFORM = asap7

# Design and size
SYN_TOP ?= bsw_top
SYN_PARAMS ?=
SYN_FILELIST ?= rtl/bsw_full.f
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = bandsaw_$(SYN_TOP)
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)

# Sources, without the bound checkers
BSW_SOURCES := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' -e '/rtl\/sva\//d' \
	$(abspath $(BSW_ROOT)/$(SYN_FILELIST)))
export VERILOG_FILES = $(addprefix $(BSW_ROOT)/,$(BSW_SOURCES))
export VERILOG_INCLUDE_DIRS = $(BSW_ROOT)/rtl/include
export SDC_FILE = $(BSW_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# The definitions file is included in each module body, after the ports that use it
export SYNTH_SLANG_ARGS = --allow-use-before-declare
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# RAM macros behind bsw_ram_sp, named as the platform's fakeram files
SYN_MACROS ?= fakeram7_64x256
export VERILOG_DEFINES = -D BSW_ASAP7_MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Hold repair
# Hold is repaired to 10 ps above zero, because repair sees global-route parasitics and the final
# figures are taken on the extracted parasitics of the detailed route.
export HOLD_SLACK_MARGIN ?= 10

# Take the hold buffers HB1xp67 to HB4xp67 off the platform's dont-use list, which blocks every
# xp cell. Where hold needs padding, for example between flops of unequal insertion delay, hold
# repair with BUFx2 alone stops at the resizer's buffer limit. Synthesis (the flow's yosys steps)
# keeps the platform's list, so its netlists do not change.
ifeq ($(filter do-yosys%,$(MAKECMDGOALS)),)
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* *xp5_ASAP7* \
	*xp75_ASAP7* AOI31xp67_ASAP7* INVxp67_ASAP7* NAND2xp67_ASAP7* NOR2xp67_ASAP7* \
	OAI31xp67_ASAP7* SDF* ICG*
endif

# Final report
# Add the worst slack of each corner and a count of unrouted nets to the flow's own reports.
export POST_FINAL_REPORT_TCL = $(BSW_ROOT)/syn/corner_report.tcl

# ORFS design configuration for the ASAP7 reference flow.
# DESIGN_NAME selects the unit or bru_top; syn/synth_unit.sh sets it.
export PLATFORM = asap7
export DESIGN_NAME ?= bru_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

BRU_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# SOURCES
export VERILOG_FILES = $(addprefix $(BRU_ROOT)/,$(shell grep -v '^ *$$' $(BRU_ROOT)/rtl/bru_top.f)) \
                       $(BRU_ROOT)/rtl/lib/bru_ram_macro.v
export VERILOG_INCLUDE_DIRS = $(BRU_ROOT)/rtl/include
export VERILOG_DEFINES = -DBRU_ASAP7_MACROS
export SDC_FILE = $(BRU_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM MACROS
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

export NUM_CORES ?= 4

# PLACE AND ROUTE
# Read by syn/pnr_unit.sh only. Hold is repaired with a margin of 20 ps because the
# fast corner loses a few picoseconds between the repair and the extracted parasitics.
export HOLD_SLACK_MARGIN ?= 20
export TNS_END_PERCENT ?= 100
export POST_FINAL_REPORT_TCL = $(BRU_ROOT)/syn/pnr_report.tcl

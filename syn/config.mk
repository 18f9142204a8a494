VARIANT ?= v16
SOURCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(SOURCE_ROOT)/syn/macros.mk

# DESIGN
export PLATFORM = ihp-sg13g2
export DESIGN_NICKNAME = mlw_$(VARIANT)

# The admission engine can also be synthesized on its own at V8 and V16 size, to time its slot
# cycle without the rest of the block. Units are laid out on their own at 4 ports, 2 classes and 32
# cells. The queue manager keeps 1,024 cells, so that its entry, record and stash RAMs land on
# macros as they do at full size. The cell buffer is laid out at full size, because at 32 cells its
# banks become 18,000 flops. The replication engine and the scheduled-traffic egress are synthesized
# at their shipped sizes and laid out whole at the reduced sizes of frer_reduced and tas_reduced.
#
# Every SRAM macro has all its pins on one edge and blocks Metal1 to Metal4, so the pins of two
# facing macro rows leave through the channel between them. The halo keeps cells out of that
# channel (80 um wide in the queue manager). The cell buffer's channels are 350 um wide, and only
# their middle 150 um holds cells.
SMALL_PARAMS = NUM_PORTS 4 NUM_CLASSES 2 NUM_CELLS 32
FILE_LIST = rtl/mlw_tm_small.f

ifeq ($(VARIANT),v16)
export DESIGN_NAME = mlw_tm_v16
FILE_LIST = rtl/mlw_tm_v16.f
else ifeq ($(VARIANT),v8)
export DESIGN_NAME = mlw_tm_v8
FILE_LIST = rtl/mlw_tm_v8.f
else ifeq ($(VARIANT),small)
export DESIGN_NAME = mlw_tm
export VERILOG_TOP_PARAMS = $(SMALL_PARAMS)
else ifeq ($(VARIANT),queue_manager)
export DESIGN_NAME = mlw_queue_manager
export VERILOG_TOP_PARAMS = NUM_PORTS 4 NUM_CLASSES 2 NUM_CELLS 1024
export DIE_AREA = 0 0 2400 2000
export CORE_AREA = 20 20 2380 1980
export MACRO_PLACE_HALO = 40 40
else ifeq ($(VARIANT),admission_v8)
export DESIGN_NAME = mlw_admission
export VERILOG_TOP_PARAMS = NUM_PORTS 8 NUM_CLASSES 8 NUM_CELLS 4096 EXACT_VICTIM 1
else ifeq ($(VARIANT),admission_v16)
export DESIGN_NAME = mlw_admission
export VERILOG_TOP_PARAMS = NUM_PORTS 16 NUM_CLASSES 8 NUM_CELLS 4096
else ifneq ($(filter $(VARIANT),egress replicator),)
export DESIGN_NAME = mlw_$(VARIANT)
export VERILOG_TOP_PARAMS = NUM_PORTS 4 NUM_CLASSES 2
else ifeq ($(VARIANT),frer)
export DESIGN_NAME = mlw_frer_v16
FILE_LIST = rtl/mlw_frer_v16.f
else ifeq ($(VARIANT),frer_reduced)
# Two ports keep a beat buffer in flops per port, and 32 streams keep the counter RAM on its
# 64-word macros, which 16 streams would turn into flops.
export DESIGN_NAME = mlw_frer
FILE_LIST = rtl/mlw_frer_v16.f
export VERILOG_TOP_PARAMS = NUM_PORTS 2 NUM_STREAMS 32 USER_W 19
export MACRO_PLACE_HALO = 40 40
else ifeq ($(VARIANT),tas)
export DESIGN_NAME = mlw_tas
FILE_LIST = rtl/mlw_tas.f
else ifeq ($(VARIANT),tas_reduced)
# Two classes keep both 1,024-word macro types of the open-time table. The list depth stays at 64,
# because at 32 the table would move to the 64-word macros.
export DESIGN_NAME = mlw_tas
FILE_LIST = rtl/mlw_tas.f
export VERILOG_TOP_PARAMS = NUM_CLASSES 2 LIST_DEPTH 64
export MACRO_PLACE_HALO = 40 40
else ifeq ($(VARIANT),cell_buffer)
export DESIGN_NAME = mlw_cell_buffer
export VERILOG_TOP_PARAMS = NUM_CELLS 4096
export DIE_AREA = 0 0 4500 6140
export CORE_AREA = 20 20 4480 6120
export MACRO_PLACE_HALO = 40 100
export MACRO_PLACEMENT_TCL = $(SOURCE_ROOT)/syn/cell_buffer_macros.tcl
export IO_CONSTRAINTS = $(SOURCE_ROOT)/syn/cell_buffer_pins.tcl
export TAPCELL_TCL = $(SOURCE_ROOT)/syn/cell_buffer_rows.tcl
export PRE_CTS_TCL = $(SOURCE_ROOT)/syn/cell_buffer_cts.tcl
# The macros cover most of the die and block Metal1 to Metal4, so the congestion estimate of
# global placement never reaches its target and only costs time.
export GPL_ROUTABILITY_DRIVEN = 0
else
export DESIGN_NAME = mlw_$(VARIANT)
export VERILOG_TOP_PARAMS = $(SMALL_PARAMS)
endif

# Sources in file-list order, nested lists expanded
export VERILOG_FILES := $(shell cd $(SOURCE_ROOT) && flatten() { while read -r word path; do case "$$word" in (-f) flatten < "$$path" ;; (+*|//*|'') ;; (*) echo "$(SOURCE_ROOT)/$$word" ;; esac; done; }; flatten < $(FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(SOURCE_ROOT)/rtl
export VERILOG_DEFINES = -DMLW_SYNTHESIS
export SDC_FILE = $(SOURCE_ROOT)/syn/constraints.sdc

# SYNTHESIS
# The area script maps in minutes where the default five rounds of &if mapping take hours. Every
# module keeps its hierarchy, so the report can give cells per unit.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_AREA = 1
export SYNTH_HIERARCHICAL = 1
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TMPDIR = /tmp

# TIMING REPAIR
# Setup is repaired to 0.2 ns above zero, so that the step from estimated to extracted parasitics
# after routing does not leave a path that closed at a few picoseconds negative.
export SETUP_SLACK_MARGIN = 0.2

# SRAM MACROS
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# FLOORPLAN
ifeq ($(origin DIE_AREA),undefined)
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(SOURCE_ROOT)/syn/pdn.tcl

# ROUTING
export DETAILED_ROUTE_END_ITERATION = 30

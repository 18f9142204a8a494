VARIANT ?= v16
SOURCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(SOURCE_ROOT)/syn/macros.mk

# DESIGN
export PLATFORM = ihp-sg13g2
export DESIGN_NICKNAME = mlw_tm_$(VARIANT)

ifeq ($(VARIANT),small)
export DESIGN_NAME = mlw_tm
export VERILOG_TOP_PARAMS = NUM_PORTS 4 NUM_CLASSES 2 NUM_CELLS 32
FILE_LIST = rtl/mlw_tm_small.f
else
export DESIGN_NAME = mlw_tm_$(VARIANT)
FILE_LIST = rtl/mlw_tm_$(VARIANT).f
endif

# Sources in file-list order, nested lists expanded
export VERILOG_FILES := $(shell cd $(SOURCE_ROOT) && flatten() { while read -r word path; do case "$$word" in (-f) flatten < "$$path" ;; (+*|//*|'') ;; (*) echo "$(SOURCE_ROOT)/$$word" ;; esac; done; }; flatten < $(FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(SOURCE_ROOT)/rtl
export VERILOG_DEFINES = -DMLW_SYNTHESIS
export SDC_FILE = $(SOURCE_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TMPDIR = /tmp

# SRAM MACROS
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

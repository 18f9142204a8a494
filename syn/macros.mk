SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ohE 'RM_IHPSG13_[12]P_[0-9]+x[0-9]+_c[0-9]+(_bm_bist)?' $(SOURCE_ROOT)/rtl/*.sv))

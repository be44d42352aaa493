# =============================================================================
# config_slicedt.mk : layout of one slice with tags in DRAM
# =============================================================================

export DESIGN_NAME     = bdz_slice
export DESIGN_NICKNAME = slicedt

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros_slice.tcl

include $(dir $(DESIGN_CONFIG))config.mk

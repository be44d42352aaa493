# =============================================================================
# config_chan.mk : layout of one channel scheduler
# =============================================================================

export DESIGN_NAME     = bdz_chan_sched
export DESIGN_NICKNAME = chan

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros_chan.tcl

include $(dir $(DESIGN_CONFIG))config.mk

# =============================================================================
# synth.mk : synthesis and layout targets with gatesyn and laypnr
# =============================================================================

SYN_BUILD    ?= $(BUILD)/syn
PNR_BUILD    ?= $(BUILD)/pnr
SYN_THREADS  ?= $(JOBS)
SYN_PERIOD   ?= 2222
SYN_EFFORT   ?= medium
LAYPNR       ?= $(shell command -v laypnr)
ASAP7_DIR     = $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS    = $(ASAP7_DIR)/lib/NLDM

# slow-corner RVT cells first, since the first library sets the units
SYN_CELL_LIBS = AO_RVT_SS_nldm_211120.lib.gz \
                INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz \
                SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS    = fakeram7_2048x39 fakeram7_256x34 fakeregfile_128x64 fakeregfile_64x64
SYN_LIBS      = $(addprefix $(ASAP7_LIBS)/asap7sc7p5t_,$(SYN_CELL_LIBS)) \
                $(addprefix $(ASAP7_LIBS)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# synth_run(top, file list, parameters, output folder)
define synth_run
	@test -d "$(ASAP7_LIBS)" || { echo "ASAP7 libraries not found under FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@mkdir -p $(4)
	$(SYNTH) tools/synth.tcl top=$(1) list=$(2) sdc=syn/bdz.sdc out=$(4) \
	    "params=$(3)" defines=BDZ_ASAP7_MACROS reset=i_rst_n \
	    threads=$(SYN_THREADS) effort=$(SYN_EFFORT) \
	    "libs=$(SYN_LIBS)" "dont_use=$(SYN_DONT_USE)" \
	    > $(4)/synth.log 2>&1 || { tail -20 $(4)/synth.log; exit 1; }
	$(PYTHON) tools/synth_report.py $(4)/synth.log $(SYN_PERIOD) $(4)/summary.txt
endef

.PHONY: synth pnr pnr-slice pnr-chan synth-slice synth-chan

# =============================================================================
# Full design
# =============================================================================
synth:
	$(call synth_run,bdz_top,rtl/top.f,NUM_SETS=16384,$(SYN_BUILD)/top)

# =============================================================================
# Layout blocks
# =============================================================================
PNR_TOP_slice    = bdz_slice
PNR_LIST_slice   = rtl/slice.f
PNR_PARAMS_slice = NUM_SETS=256
PNR_TOP_chan     = bdz_chan_sched
PNR_LIST_chan    = rtl/chan.f
PNR_PARAMS_chan  =

pnr: pnr-chan pnr-slice

synth-slice synth-chan: synth-%:
	$(call synth_run,$(PNR_TOP_$*),$(PNR_LIST_$*),$(PNR_PARAMS_$*),$(abspath $(PNR_BUILD)/$*))

# The netlist from synth-% replaces the flow's own synthesis
pnr-slice pnr-chan: pnr-%: synth-%
	@test -x "$(LAYPNR)" || { echo "laypnr not found"; exit 1; }
	$(MAKE) -C $(PNR_BUILD)/$* -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config_$*.mk) \
	    WORK_HOME=$(abspath $(PNR_BUILD)/$*) \
	    OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) \
	    > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }

# =============================================================================
# synth.mk : synthesis, layout and netlist checks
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

# synth_run(top, file list, parameters, output folder, further words)
define synth_run
	@test -d "$(ASAP7_LIBS)" || { echo "ASAP7 libraries not found under FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@mkdir -p $(4)
	$(SYNTH) tools/synth.tcl top=$(1) list=$(2) sdc=syn/bdz.sdc out=$(4) \
	    "params=$(3)" defines=BDZ_ASAP7_MACROS reset=i_rst_n \
	    threads=$(SYN_THREADS) effort=$(SYN_EFFORT) \
	    "libs=$(SYN_LIBS)" "dont_use=$(SYN_DONT_USE)" $(5) \
	    > $(4)/synth.log 2>&1 || { tail -20 $(4)/synth.log; exit 1; }
	$(PYTHON) tools/synth_report.py $(4)/synth.log $(SYN_PERIOD) $(4)/summary.txt
endef

.PHONY: synth synth-4g synth-small pnr pnr-slice pnr-slicedt pnr-chan synth-slice synth-slicedt \
        synth-chan equiv-slice equiv-slicedt equiv-chan \
        gls gls-reset gls-smoke gls-rand

# =============================================================================
# Full design
# =============================================================================
synth:
	$(call synth_run,bdz_top,rtl/top.f,NUM_SETS=16384,$(SYN_BUILD)/top)

# 4 GiB build, tags in DRAM behind the 16384-line tag cache
synth-4g:
	$(call synth_run,bdz_top,rtl/top.f,NUM_SETS=262144 TAG_CACHE_SETS=16384,$(SYN_BUILD)/top_4g)

# The size of the top_small harness for a random test on gates. Its tag RAMs
# are flops, so the RAM wrapper keeps its ports for the tag probe, and the tag
# update buffer keeps its write port for the monitor of effects-stage writes.
SYN_KEEP_SMALL = bdz_ram_1p bdz_tag_ubuf

synth-small:
	$(call synth_run,bdz_top,rtl/top.f,NUM_SETS=32,$(SYN_BUILD)/top_small,"keep=$(SYN_KEEP_SMALL)")

# =============================================================================
# Layout blocks
# =============================================================================
PNR_TOP_slice    = bdz_slice
PNR_LIST_slice   = rtl/slice.f
PNR_PARAMS_slice = NUM_SETS=256
PNR_TOP_slicedt    = bdz_slice
PNR_LIST_slicedt   = rtl/slice.f
PNR_PARAMS_slicedt = NUM_SETS=4096 TAG_CACHE_SETS=256
PNR_TOP_chan     = bdz_chan_sched
PNR_LIST_chan    = rtl/chan.f
PNR_PARAMS_chan  =

PNR_BLOCKS       = chan slice slicedt
PNR_NETLIST      = $(abspath $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v)

# Figures and proofs are all taken before the target fails, so one run shows
# every miss.
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	@status=0; \
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_BLOCKS)) || status=1; \
	for block in $(PNR_BLOCKS); do \
	    $(MAKE) --no-print-directory equiv-$$block || status=1; \
	done; \
	exit $$status

# Inner stages of synthesis guide the equivalence check
synth-slice synth-slicedt synth-chan: synth-%:
	rm -rf $(abspath $(PNR_BUILD)/$*)/stages
	$(call synth_run,$(PNR_TOP_$*),$(PNR_LIST_$*),$(PNR_PARAMS_$*),$(abspath $(PNR_BUILD)/$*),stages=$(abspath $(PNR_BUILD)/$*)/stages)

# The tree is built to the skew that syn/bdz.sdc allows between this block's
# registers and a neighbour's, so the router may not spend skew on purpose.
PNR_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 50

# The netlist from synth-% replaces the flow's own synthesis
pnr-slice pnr-slicedt pnr-chan: pnr-%: synth-%
	@test -x "$(LAYPNR)" || { echo "laypnr not found"; exit 1; }
	$(MAKE) -C $(PNR_BUILD)/$* -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config_$*.mk) \
	    WORK_HOME=$(abspath $(PNR_BUILD)/$*) \
	    OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) "CTS_ARGS=$(PNR_CTS_ARGS)" \
	    > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }

# Routed netlist against the RTL
equiv-slice equiv-slicedt equiv-chan: equiv-%:
	tools/equiv.sh $(abspath $(PNR_BUILD)/$*/equiv) $(call PNR_NETLIST,$*) \
	    $(PNR_TOP_$*) $(PNR_LIST_$*) "$(PNR_PARAMS_$*)" BDZ_ASAP7_MACROS \
	    "$(SYN_LIBS)" $(abspath $(PNR_BUILD)/$*)/stages

# =============================================================================
# Netlist simulation
# =============================================================================
GLS_BUILD    ?= $(BUILD)/gls
GLS_NETLIST  ?= $(SYN_BUILD)/top/bdz_top.v
GLS_SMALL_NETLIST ?= $(SYN_BUILD)/top_small/bdz_top.v
GLS_RAND_TEST     ?= rand_small_mixed
GLS_CELLS     = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
                $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_MACROS    = $(addprefix dv/macros/,$(addsuffix .sv,$(SYN_MACROS)))
GLS_HARNESS   = $(wildcard dv/tb/*.cpp) dv/models/ref_model.cpp dv/models/dram_model.cpp
GLS_PROBES    = rtl/bdz_pkg.sv rtl/bdz_tag_pkg.sv dv/tb/tag_probe.sv dv/tb/tag_probe_macro.sv

# Every step runs, so one call shows every failure
gls:
	@status=0; \
	for step in gls-reset gls-smoke gls-rand; do \
	    $(MAKE) --no-print-directory $$step || status=1; \
	done; \
	exit $$status

gls-reset gls-smoke: $(GLS_NETLIST)

gls-rand: $(GLS_SMALL_NETLIST)

$(GLS_NETLIST):
	@echo "$@ is missing: run make synth first"; exit 1

$(GLS_SMALL_NETLIST):
	@echo "$@ is missing: run make synth-small first"; exit 1

# From X, with timing checks off, through reset, the initialization, register
# accesses and a few host transfers
gls-reset:
	@mkdir -p $(GLS_BUILD)
	$(SIM_SV) -nospecify --top tb_reset_x rtl/bdz_pkg.sv $(GLS_CELLS) $(GLS_MACROS) \
	    $(GLS_NETLIST) syn/gls/tb_reset_x.sv > $(GLS_BUILD)/reset_x.log 2>&1 \
	    || { tail -30 $(GLS_BUILD)/reset_x.log; exit 1; }
	@grep -q "TEST PASSED" $(GLS_BUILD)/reset_x.log || { tail -30 $(GLS_BUILD)/reset_x.log; exit 1; }
	@grep "TEST PASSED" $(GLS_BUILD)/reset_x.log

# gls_test(netlist, harness folder, test, further sources): the top-level
# harness on a netlist, with the tag probe bound to its tag macros or wrappers
define gls_test
	@mkdir -p $(GLS_BUILD)
	$(SIM_CXX) $(SIM_CXX_FLAGS) --build-jobs $(JOBS) --top-module bdz_top \
	    --Mdir $(GLS_BUILD)/$(2) -o sim -CFLAGS -I$(CURDIR)/dv --x-initial unique --x-assign unique \
	    $(GLS_CELLS) $(GLS_MACROS) $(1) $(GLS_PROBES) $(4) $(GLS_HARNESS) \
	    > $(GLS_BUILD)/build_$(2).log 2>&1 || { tail -30 $(GLS_BUILD)/build_$(2).log; exit 1; }
	$(GLS_BUILD)/$(2)/sim +seed=$(SEED) +netlist +test=$(3) > $(GLS_BUILD)/$(3).log 2>&1 \
	    || { tail -30 $(GLS_BUILD)/$(3).log; exit 1; }
	@grep -q -E "\b0 failed\b|TEST PASSED" $(GLS_BUILD)/$(3).log \
	    || { tail -30 $(GLS_BUILD)/$(3).log; exit 1; }
	@grep "skipped" $(GLS_BUILD)/$(3).log || true
	@tail -3 $(GLS_BUILD)/$(3).log
endef

# The full-size netlist, whose tag RAMs are macros
gls-smoke:
	$(call gls_test,$(GLS_NETLIST),harness,smoke_write_read)

# The reduced netlist keeps its RAM wrappers and tag update buffers as
# modules, and the binds of the probes are written from it. Every check of the
# RTL run must run there, so a skip of the residency checks fails the step.
gls-rand:
	@mkdir -p $(GLS_BUILD)
	@for module in bdz_ram_1p bdz_tag_ubuf; do \
	    grep -q "^module $$module" $(GLS_SMALL_NETLIST) \
	        || { echo "no $$module kept in $(GLS_SMALL_NETLIST)"; exit 1; }; \
	done
	awk -f syn/gls/probe_binds.awk $(GLS_SMALL_NETLIST) > $(GLS_BUILD)/probe_binds.sv
	$(call gls_test,$(GLS_SMALL_NETLIST),harness_small,$(GLS_RAND_TEST),$(GLS_BUILD)/probe_binds.sv)
	@! grep "skipped on this run" $(GLS_BUILD)/$(GLS_RAND_TEST).log \
	    || { echo "residency checks skipped on $(GLS_SMALL_NETLIST)"; exit 1; }

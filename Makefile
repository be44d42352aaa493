# =============================================================================
# Makefile : lint, test, elaboration and protocol-model targets
# =============================================================================

BUILD       ?= build
SEED        ?= 1
ONLY        ?=
ROWS        ?=
JOBS        ?= $(shell nproc)
SEEDS       ?= 1-25
REGRESS     ?= (^|_)rand(_|$$)
FORMAL_JOBS ?= $(JOBS)

include tools/tools.mk
include tools/synth.mk

# shipped builds: file list, top and parameters
BUILDS                 := top slice chan top_4gib top_small_cache
LIST_top               := rtl/top.f
TOP_top                := bdz_top
LIST_slice             := rtl/slice.f
TOP_slice              := bdz_slice
LIST_chan              := rtl/chan.f
TOP_chan               := bdz_chan_sched
LIST_top_4gib          := rtl/top.f
TOP_top_4gib           := bdz_top
PARAMS_top_4gib        := NUM_SETS=262144
LIST_top_small_cache   := rtl/top.f
TOP_top_small_cache    := bdz_top
PARAMS_top_small_cache := NUM_SETS=4096 TAG_CACHE_SETS=256

VERILATOR    ?= verilator
SLANG        ?= slang
PYTHON       ?= python3

export SIM_SV SIM_SV_FLAGS SIM_CXX SIM_CXX_FLAGS BUILD SEED JOBS

.PHONY: all lint test regress elab model mutants model-faults formal coverage clean \
        $(addprefix lint-,$(BUILDS))

all: lint test elab

# =============================================================================
# Lint
# =============================================================================

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(LIST_$*) --top-module $(TOP_$*) \
	    $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -q -f $(LIST_$*) --top $(TOP_$*) $(addprefix -G,$(PARAMS_$*))

# =============================================================================
# Tests
# =============================================================================

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test --seed $(SEED) --jobs $(JOBS) --only "$(ONLY)"

# Longer runs, mostly of the builds with tags in DRAM (outside CI)
test-dt:
	$(PYTHON) dv/run_tests.py --manifest dv/tests_dt.list --build $(BUILD)/test_dt --seed $(SEED) \
	    --jobs $(JOBS) --only "$(ONLY)"

# Every random test of the list on each seed of SEEDS (outside CI)
regress:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/regress --seeds $(SEEDS) --jobs $(JOBS) \
	    --only "$(REGRESS)"

# =============================================================================
# Elaboration by synthesis
# =============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB) $(ELAB_FLAGS) --top bdz_top -f rtl/top.f

# =============================================================================
# Mutants: deliberate test bugs applied to copies
# =============================================================================

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --seed $(SEED) --jobs $(JOBS) --only "$(ROWS)"

model-faults:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/model_faults.tsv --build $(BUILD)/model_faults \
	    --seed $(SEED) --jobs $(JOBS) --only "$(ROWS)"

# =============================================================================
# Line and branch coverage of the test list
# =============================================================================

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD)/coverage --seed $(SEED) --jobs $(JOBS) \
	    --only "$(ONLY)"

# =============================================================================
# Formal proofs at small sizes
# =============================================================================

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run_formal.sh $(BUILD)/formal

# =============================================================================
# Protocol models
# =============================================================================

model:
	bash dv/model/run_models.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

# =============================================================================
# unit.mk : build and run the DRAM channel model self-test
# =============================================================================

DRAM_MODEL_BUILD    := build/dram_model
DRAM_MODEL_SOURCES  := dv/models/dram_model.cpp dv/unit/dram_model/test_dram_model.cpp
DRAM_MODEL_HEADERS  := dv/models/dram_model.h
DRAM_MODEL_CXX      ?= g++
DRAM_MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror

$(DRAM_MODEL_BUILD)/test_dram_model: $(DRAM_MODEL_SOURCES) $(DRAM_MODEL_HEADERS)
	mkdir -p $(@D)
	$(DRAM_MODEL_CXX) $(DRAM_MODEL_CXXFLAGS) -Idv/models -o $@ $(DRAM_MODEL_SOURCES)

.PHONY: test-dram-model
test-dram-model: $(DRAM_MODEL_BUILD)/test_dram_model
	$<

# =============================================================================
# unit.mk : build and run the placement self-test
# =============================================================================

PLACEMENT_BUILD    := build/placement
PLACEMENT_SOURCES  := dv/unit/placement/test_placement.cpp dv/tb/tag_probe.cpp
PLACEMENT_HEADERS  := dv/models/placement.h dv/tb/tag_probe.h
PLACEMENT_CXX      ?= g++
PLACEMENT_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror

$(PLACEMENT_BUILD)/test_placement: $(PLACEMENT_SOURCES) $(PLACEMENT_HEADERS)
	mkdir -p $(@D)
	$(PLACEMENT_CXX) $(PLACEMENT_CXXFLAGS) -Idv -o $@ $(PLACEMENT_SOURCES)

.PHONY: test-placement
test-placement: $(PLACEMENT_BUILD)/test_placement
	$<

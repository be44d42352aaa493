# =============================================================================
# tools.mk : commands of the team's simulator, synthesis and checkers
# =============================================================================

# simulator: SystemVerilog testbenches, compiled and run in one step
SIM_SV       ?= poppy sim
SIM_SV_FLAGS ?= --check on

# simulator: C++ harnesses through its Verilator-compatible front end
SIM_CXX       ?= poppy verilate
SIM_CXX_FLAGS ?= --cc --exe --build --assert -O2 -Wno-fatal \
                 -CFLAGS -O1 -CFLAGS -std=c++17

# synthesis front end as the design-rule check of make elab
ELAB       ?= gatesyn lint
ELAB_FLAGS ?= --rules chip --no-latches --check-all

# synthesis of the full design and of the layout blocks
SYNTH      ?= gatesyn

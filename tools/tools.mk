# ============================================================================
# tools.mk : commands of the simulator and synthesis tools
# ============================================================================

# Simulator: compiles and runs in one call, exits non-zero on $error or a
# failed assertion. $(1) file lists, $(2) other sources, $(3) top, $(4) seed,
# $(5) parameters as NAME=VALUE, $(6) plusargs
SIM_BIN ?= poppy
sim_run = $(SIM_BIN) sim $(foreach f,$(1),-f $(f)) $(2) --top $(3) --seed $(4) \
          $(foreach p,$(5),-G $(p)) $(6)

# Random initial state of the design's two-state variables
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# Synthesis tool's structural lint: latches, loops, undriven and multiply
# driven nets. $(1) file list, $(2) top, $(3) parameters as NAME=VALUE
SYN_BIN ?= gatesyn
elab_run = $(SYN_BIN) lint --top $(2) --rules chip --no-latches -f $(1) \
           $(foreach p,$(3),-G $(p))

tools-check:
	@command -v $(SIM_BIN) >/dev/null || { echo "missing simulator: $(SIM_BIN)" >&2; exit 1; }
	@command -v $(SYN_BIN) >/dev/null || { echo "missing synthesis tool: $(SYN_BIN)" >&2; exit 1; }

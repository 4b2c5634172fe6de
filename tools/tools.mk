# ============================================================================
# tools.mk : commands of the simulator and synthesis tools
# ============================================================================

# Simulator: compiles and runs in one call, exits non-zero on $error or a
# failed assertion. $(1) file lists, $(2) other sources, $(3) top, $(4) seed,
# $(5) parameters as NAME=VALUE, $(6) plusargs
SIM_BIN ?= poppy
sim_run = $(SIM_BIN) sim --timescale 1ns/1ps $(foreach f,$(1),-f $(f)) $(2) --top $(3) --seed $(4) \
          $(foreach p,$(5),-G $(p)) $(6)

# Random initial state of the design's two-state variables
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# Synthesis tool's structural lint: latches, loops, undriven and multiply
# driven nets. The SRAM macro models are read as trusted sources. Any warning
# fails the step too. $(1) file list, $(2) top, $(3) parameters as NAME=VALUE,
# $(4) log file
SYN_BIN   ?= gatesyn
SRAM_VLOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_OURS := --ours $(SRAM_VLOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
             --ours $(SRAM_VLOG)/RM_IHPSG13_2P_256x32_c2_bm_bist.v \
             --ours $(SRAM_VLOG)/RM_IHPSG13_2P_core_behavioral_ideal.v \
             --ours $(SRAM_VLOG)/RM_IHPSG13_2P_64x32_c2.v
elab_run = $(SYN_BIN) lint --top $(2) --rules chip --no-latches $(SRAM_OURS) -f $(1) \
           $(foreach p,$(3),-G $(p)) > $(4) 2>&1 || { cat $(4); exit 1; }; \
           cat $(4); ! grep -q -E '^(Warning|ERROR)' $(4)

tools-check:
	@command -v $(SIM_BIN) >/dev/null || { echo "missing simulator: $(SIM_BIN)" >&2; exit 1; }
	@command -v $(SYN_BIN) >/dev/null || { echo "missing synthesis tool: $(SYN_BIN)" >&2; exit 1; }

# ============================================================================
# Synthesis
# ============================================================================
# One build at one corner with tools/synth.tcl. $(1) file list, $(2) top,
# $(3) parameters as NAME=VALUE, $(4) constraints, $(5) result folder,
# $(6) Liberty files, standard cells first, $(7) units as instance=module,
# $(8) expected macro count, $(9) folder of the inner stages for the
# equivalence check, or empty. The LEF files, barred cells and reset come
# from SYN_LEFS, SYN_DONT_USE and SYN_RESET. The run fails unless the
# estimate of the layout (FLOW-040) meets the clock.
SYN_THREADS ?= $(shell nproc)

synth_run = \
  test -n "$(PDK_ROOT)" || { echo "synthesis: PDK_ROOT is not set" >&2; exit 1; }; \
  rm -rf $(5)/reports $(5)/$(2).v $(5)/synth.log && mkdir -p $(5) && \
  $(SYN_BIN) tools/synth.tcl top $(2) filelist $(1) sdc $(4) out $(5) threads $(SYN_THREADS) \
    $(foreach f,$(6),lib $(f)) $(foreach f,$(SYN_LEFS),lef $(f)) \
    $(foreach p,$(3),param $(p)) $(foreach c,$(SYN_DONT_USE),dont_use $(c)) \
    $(foreach r,$(SYN_RESET),reset $(r)) $(foreach u,$(7),units $(u)) \
    $(if $(8),macros $(8)) $(if $(9),stages $(9)) \
    > $(5)/synth.log 2>&1 || { tail -n 20 $(5)/synth.log >&2; exit 1; }; \
  grep -h 'FLOW-04[02]' $(5)/synth.log; \
  cat $(5)/reports/units.txt; \
  grep -q 'FLOW-040.* is met ' $(5)/synth.log || \
    { echo "synthesis: the clock is missed in $(5)" >&2; exit 1; }

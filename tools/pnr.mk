# ============================================================================
# pnr.mk : layout by laypnr in the OpenROAD flow scripts
# ============================================================================
# The stock flow ($FLOW_HOME) runs every step on laypnr, from the netlist
# of synthesis, and redoes every stage on each call. $(1) netlist, $(2) flow
# configuration, $(3) work folder, where the flow keeps results/, reports/,
# logs/ and objects/, emptied first, and flow.log its whole output. NUM_CORES
# of the flow is PNR_CORES.
PNR_BIN   ?= $(shell command -v laypnr)
PNR_CORES ?= 4

pnr_run = \
  test -n "$(FLOW_HOME)" || { echo "layout: FLOW_HOME is not set" >&2; exit 1; }; \
  test -x "$(PNR_BIN)" || { echo "missing router: $(PNR_BIN)" >&2; exit 1; }; \
  test -f "$(1)" || { echo "layout: missing netlist $(1)" >&2; exit 1; }; \
  rm -rf $(3)/results $(3)/reports $(3)/logs $(3)/objects $(3)/flow.log && mkdir -p $(3) && \
  MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
    SYNTH_NETLIST_FILES=$(abspath $(1)) OPENROAD_EXE=$(PNR_BIN) NUM_CORES=$(PNR_CORES) \
    > $(3)/flow.log 2>&1 || { tail -n 30 $(3)/flow.log >&2; exit 1; }

# ============================================================================
# signoff.mk : equivalence check and netlist runs
# ============================================================================

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# eqcheck proves the netlist of synthesis against the reference that gatesyn
# writes from the RTL (eqcheck_job.yaml), guided by the inner stages of that
# synthesis, and a later netlist, such as the routed one, against the netlist
# of synthesis (eqcheck_netlist_job.yaml). Both claims are one way, each
# power-up of the candidate acting as one of the golden, so the two proofs
# together prove the later netlist against the RTL. A direct check of the
# routed netlist against the RTL pairs no registers after the flow renames
# them, and ends without an answer. Macros are compared at their pins.
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so each check runs in its real work folder with copies of its inputs
# in in/. Only exit 0 passes: 1 is a difference, 2 no answer within the
# budget, 3 to 5 a refused input or a failed run.
EQ_BIN      ?= eqcheck
EQ_THREADS  ?= 3
EQ_BUDGET_S ?= 3600

comma := ,
space := $() $()
quoted_list = $(subst $(space),$(comma)$(space),$(foreach word,$(1),'$(word)'))

# Job from template $(1) into folder $(2), with top $(3), Liberty files $(4),
# clock $(5) and dropped cells $(6), then the check itself
equiv_check = \
  sed -e 's|@TOP@|$(3)|' -e 's|@CLOCK@|$(5)|' -e 's|@THREADS@|$(EQ_THREADS)|' \
      -e 's|@BUDGET@|$(EQ_BUDGET_S)|' -e "s|@LIBERTY@|$(call quoted_list,$(4))|" \
      -e "s|@IGNORED@|$(if $(6),ignored_cells: [$(call quoted_list,$(6))])|" \
      $(1) > $(2)/job.yaml && \
  ( cd "$$(realpath $(2))" && $(EQ_BIN) --config job.yaml > eqcheck.out 2>&1; echo $$? > exit_code ); \
  grep -h 'Verdict' $(2)/eqcheck.out; \
  test "$$(cat $(2)/exit_code)" = 0 || { tail -n 12 $(2)/eqcheck.out >&2; \
    echo "equivalence: not proved in $(2), exit $$(cat $(2)/exit_code)" >&2; exit 1; }

# The RTL against the netlist of synthesis. $(1) RTL file list, $(2) top,
# $(3) parameters as NAME=VALUE, $(4) netlist, $(5) folder of the inner
# stages, $(6) work folder, $(7) Liberty files, $(8) clock
equiv_rtl_run = $(call equiv_rtl_steps,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip \
                  $(4)),$(strip $(5)),$(strip $(6)),$(strip $(7)),$(strip $(8)))

equiv_rtl_steps = \
  test -f "$(4)" || { echo "equivalence: missing netlist $(4)" >&2; exit 1; }; \
  test -f "$(5)/hints.lec" || { echo "equivalence: missing stages in $(5)" >&2; exit 1; }; \
  rm -rf $(6) && mkdir -p $(6)/in && \
  $(SYN_BIN) ref --top $(2) $(foreach f,$(7),--lib $(f)) $(foreach p,$(3),-G $(p)) -f $(1) \
    -o $(6)/in/reference.v --findings $(6)/reference.findings > $(6)/reference.log 2>&1 \
    || { cat $(6)/reference.log >&2; exit 1; }; \
  ! grep '^stop' $(6)/reference.findings || { echo "equivalence: no reference" >&2; exit 1; }; \
  cp $(4) $(6)/in/netlist.v && cp -r $(5) $(6)/in/stages && \
  $(call equiv_check,tools/eqcheck_job.yaml,$(6),$(2),$(7),$(8),)

# A netlist against the netlist of synthesis. $(1) netlist of synthesis,
# $(2) top, $(3) netlist, $(4) work folder, $(5) Liberty files, $(6) clock,
# $(7) cells dropped from the netlist, or empty
equiv_netlist_run = $(call equiv_netlist_steps,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip \
                      $(4)),$(strip $(5)),$(strip $(6)),$(strip $(7)))

equiv_netlist_steps = \
  test -f "$(1)" || { echo "equivalence: missing netlist $(1)" >&2; exit 1; }; \
  test -f "$(3)" || { echo "equivalence: missing netlist $(3)" >&2; exit 1; }; \
  rm -rf $(4) && mkdir -p $(4)/in && \
  cp $(1) $(4)/in/golden.v && cp $(3) $(4)/in/netlist.v && \
  $(call equiv_check,tools/eqcheck_netlist_job.yaml,$(4),$(2),$(5),$(6),$(7))

# ----------------------------------------------------------------------------
# Netlist runs
# ----------------------------------------------------------------------------
# The simulator runs a netlist with the kit's cell and macro models, without
# timing, from X. The result line must read PASS as well.
# $(1) file lists, $(2) other sources, $(3) top, $(4) seed, $(5) macros to
# define, $(6) plusargs, $(7) log file
GATE_THREADS ?= 2

gate_sim_run = \
  $(SIM_BIN) sim --timescale 1ns/1ps -nospecify --threads $(GATE_THREADS) $(foreach d,$(5),+define+$(d)) \
    $(foreach f,$(1),-f $(f)) $(2) --top $(3) --seed $(4) $(6) > $(7) 2>&1 \
    || { tail -n 30 $(7) >&2; echo "netlist run failed, see $(7)" >&2; exit 1; }; \
  test "$$(grep '^HDS_RESULT ' $(7))" = "HDS_RESULT PASS" \
    || { echo "netlist run: no single PASS line in $(7)" >&2; exit 1; }; \
  grep -h -E '^HDS_RESULT|checks' $(7)

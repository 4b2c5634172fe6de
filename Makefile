# ============================================================================
# Makefile : lint, elaboration and tests of Honeydew-SCS
# ============================================================================

BUILD_DIR ?= build
BUILD     ?= default
TEST      ?= smoke
SEED      ?= 1
BENCH     ?= top
RANDOM_STATE ?= 0

.DEFAULT_GOAL := all

include tools/tools.mk

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
PARAMS_default := CARTESIAN=1 CAL=1
PARAMS_phase   := CARTESIAN=0 CAL=0
BUILDS         := default phase

# Crest-factor reduction engine: both builds take the same file lists
CFR_BUILDS         := default single
CFR_PARAMS_default := STAGES=2 CPGS=8 HALF_LENGTH=32
CFR_PARAMS_single  := STAGES=1 CPGS=4 HALF_LENGTH=32
# Not shipped: three stages and a CPG count that is not a power of two, which
# the sum tree pads, run in the regression only
CFR_PARAMS_odd     := STAGES=3 CPGS=5 HALF_LENGTH=32
CFR_RTL_F := rtl/hds_cfr.f
CFR_SVA_F := rtl/cfr_sva.f
CFR_TB_F  := dv/cfr/tb.f
CFR_MODEL_C := dv/cfr/model/hds_cfr_model.c dv/cfr/model/hds_cfr_real.c
# The engine ahead of the separator's default build
CFR_CHAIN_F := dv/cfr/chain.f

RTL_F_default := rtl/hds.f
SVA_F_default := rtl/sva.f
RTL_F_phase   := rtl/hds_phase.f
SVA_F_phase   := rtl/sva_phase.f
TB_F    := dv/tb.f
MODEL_C := dv/model/hds_model.c dv/model/hds_real.c

# Adaptive predistorter: both builds take the same file lists
DPD_BUILDS         := default phase
DPD_PARAMS_default := CARTESIAN=1 ADAPT=1
DPD_PARAMS_phase   := CARTESIAN=0 ADAPT=0
DPD_RTL_F   := rtl/hds_dpd.f
DPD_SVA_F   := rtl/dpd_sva.f
DPD_TB_F    := dv/dpd/tb.f
DPD_MODEL_C := dv/dpd/model/hds_dpd_model.c dv/dpd/model/hds_dpd_real.c \
               dv/dpd/plant/hds_dpd_plant.c
# The engine, the separator's default build and the predistorter in a row
DPD_CHAIN_F := dv/dpd/chain.f

# A file list with the lists that it reads by -f and their sources, as
# prerequisites
list_inputs = $(1) $(call list_walk,$(file < $(1)))
list_walk   = $(if $(1),$(if $(filter -f,$(firstword $(1))),$(call list_inputs,$(word 2,$(1))) \
                $(call list_walk,$(wordlist 3,$(words $(1)),$(1))),$(filter %.sv %.v,$(firstword $(1))) \
                $(call list_walk,$(wordlist 2,$(words $(1)),$(1)))))

# Unit benches: name, file list and top
UNIT_arg  := dv/unit/hds_arg_tb.f hds_arg_tb
UNIT_asin := dv/unit/hds_asin_tb.f hds_asin_tb
UNIT_cal  := dv/unit/hds_cal_tb.f hds_cal_tb

# Unit benches of the predistorter, on its own file lists
DPD_UNIT_dpdaccum  := dv/dpd/unit/hds_dpd_accum_tb.f hds_dpd_accum_tb hds_dpd_accum
DPD_UNIT_dpdupdate := dv/dpd/unit/hds_dpd_update_tb.f hds_dpd_update_tb hds_dpd_update

.PHONY: all lint elab test sim verilate verilate-cfr verilate-dpd model-check-dpd mutants clean tools-check $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-cfr-,$(CFR_BUILDS)) \
      $(addprefix lint-dpd-,$(DPD_BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module hds_top -f $(RTL_F_$*) -f $(SVA_F_$*) \
	  $(foreach p,$(PARAMS_$*),-G$(p)) rtl/lint.vlt
	slang --top hds_top -f $(RTL_F_$*) -f $(SVA_F_$*) $(foreach p,$(PARAMS_$*),-G $(p)) \
	  -Weverything -Werror -q

$(addprefix lint-cfr-,$(CFR_BUILDS)): lint-cfr-%:
	verilator --lint-only -Wall --top-module hds_cfr_top -f $(CFR_RTL_F) -f $(CFR_SVA_F) \
	  $(foreach p,$(CFR_PARAMS_$*),-G$(p)) rtl/lint.vlt
	slang --top hds_cfr_top -f $(CFR_RTL_F) -f $(CFR_SVA_F) $(foreach p,$(CFR_PARAMS_$*),-G $(p)) \
	  -Weverything -Werror -q

$(addprefix lint-dpd-,$(DPD_BUILDS)): lint-dpd-%:
	verilator --lint-only -Wall --top-module hds_dpd_top -f $(DPD_RTL_F) -f $(DPD_SVA_F) \
	  $(foreach p,$(DPD_PARAMS_$*),-G$(p)) rtl/lint.vlt
	slang --top hds_dpd_top -f $(DPD_RTL_F) -f $(DPD_SVA_F) $(foreach p,$(DPD_PARAMS_$*),-G $(p)) \
	  -Weverything -Werror -q --suppress-warnings rtl/hds_pkg.sv,rtl/hds_dpd_pkg.sv

# ----------------------------------------------------------------------------
# Structural elaboration
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-cfr-,$(CFR_BUILDS)) \
      $(addprefix elab-dpd-,$(DPD_BUILDS))

$(addprefix elab-dpd-,$(DPD_BUILDS)): elab-dpd-%:
	mkdir -p $(BUILD_DIR)
	$(call elab_run,$(DPD_RTL_F),hds_dpd_top,$(DPD_PARAMS_$*),$(BUILD_DIR)/elab-dpd-$*.log)

$(addprefix elab-cfr-,$(CFR_BUILDS)): elab-cfr-%:
	mkdir -p $(BUILD_DIR)
	$(call elab_run,$(CFR_RTL_F),hds_cfr_top,$(CFR_PARAMS_$*),$(BUILD_DIR)/elab-cfr-$*.log)

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p $(BUILD_DIR)
	$(call elab_run,$(RTL_F_$*),hds_top,$(PARAMS_$*),$(BUILD_DIR)/elab-$*.log)

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# One run: BENCH=top|arg|asin|cal, BUILD, TEST, SEED, OUT (dump folder)
OUT ?= $(BUILD_DIR)/run/$(BENCH)-$(BUILD)-$(TEST)-$(SEED)

# The same top-level bench built by Verilator: BENCH=vtop runs the binary
# that `make verilate BUILD=...` leaves in VL_DIR
VL_DIR   = $(BUILD_DIR)/verilator-$(BUILD)
VL_FLAGS = --binary --timing --assert --timescale 1ns/1ps -O2 -j $(shell nproc) -Wno-fatal -Wno-lint -Wno-style \
           --x-assign unique --x-initial unique

# The engine's bench built by Verilator: BENCH=vcfr runs the binary that
# `make verilate-cfr BUILD=...` leaves in CFR_VL_DIR
CFR_VL_DIR = $(BUILD_DIR)/verilator-cfr-$(BUILD)

# The predistorter's bench built by Verilator: BENCH=vdpd runs the binary
# that `make verilate-dpd BUILD=...` leaves in DPD_VL_DIR
DPD_VL_DIR = $(BUILD_DIR)/verilator-dpd-$(BUILD)

verilate-dpd:
	mkdir -p $(BUILD_DIR)
	verilator $(VL_FLAGS) --top-module hds_dpd_tb $(foreach p,$(DPD_PARAMS_$(BUILD)),-G$(p)) \
	  -f $(DPD_RTL_F) -f $(DPD_SVA_F) -f $(DPD_TB_F) $(DPD_MODEL_C) rtl/lint.vlt \
	  dv/dpd/tb/hds_dpd_tb.vlt --Mdir $(DPD_VL_DIR) > $(BUILD_DIR)/verilate-dpd-$(BUILD).log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/verilate-dpd-$(BUILD).log; exit 1; }

verilate-cfr:
	mkdir -p $(BUILD_DIR)
	verilator $(VL_FLAGS) --top-module hds_cfr_tb $(foreach p,$(CFR_PARAMS_$(BUILD)),-G$(p)) \
	  -f $(CFR_RTL_F) -f $(CFR_SVA_F) -f $(CFR_TB_F) $(CFR_MODEL_C) rtl/lint.vlt \
	  dv/cfr/tb/hds_cfr_tb.vlt --Mdir $(CFR_VL_DIR) > $(BUILD_DIR)/verilate-cfr-$(BUILD).log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/verilate-cfr-$(BUILD).log; exit 1; }

verilate:
	verilator $(VL_FLAGS) --top-module hds_tb $(foreach p,$(PARAMS_$(BUILD)),-G$(p)) \
	  -f $(RTL_F_$(BUILD)) -f $(SVA_F_$(BUILD)) -f $(TB_F) $(MODEL_C) rtl/lint.vlt \
	  dv/tb/hds_tb.vlt --Mdir $(VL_DIR) > $(BUILD_DIR)/verilate-$(BUILD).log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/verilate-$(BUILD).log; exit 1; }

sim:
	mkdir -p $(OUT)
ifeq ($(BENCH),vdpd)
	$(DPD_VL_DIR)/Vhds_dpd_tb +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) +verilator+seed+$(SEED) \
	  +verilator+error+limit+1000000 $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),+verilator+rand+reset+2)
else ifeq ($(BENCH),dpd)
	$(call sim_run,$(DPD_RTL_F) $(DPD_SVA_F) $(DPD_TB_F),$(DPD_MODEL_C),hds_dpd_tb,$(SEED),\
	  $(DPD_PARAMS_$(BUILD)),\
	  +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),$(call sim_random_state,$(SEED),hds_dpd_top)))
else ifeq ($(BENCH),dpdchain)
	$(call sim_run,$(DPD_CHAIN_F),$(MODEL_C) $(CFR_MODEL_C) $(DPD_MODEL_C),hds_dpd_chain_tb,$(SEED),,\
	  +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS))
else ifneq ($(DPD_UNIT_$(BENCH)),)
	$(call sim_run,$(DPD_RTL_F) $(DPD_SVA_F) $(word 1,$(DPD_UNIT_$(BENCH))),$(DPD_MODEL_C),\
	  $(word 2,$(DPD_UNIT_$(BENCH))),$(SEED),,+HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),$(call sim_random_state,$(SEED),$(word 3,$(DPD_UNIT_$(BENCH))))))
else ifeq ($(BENCH),vcfr)
	$(CFR_VL_DIR)/Vhds_cfr_tb +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) +verilator+seed+$(SEED) \
	  +verilator+error+limit+1000000 $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),+verilator+rand+reset+2)
else ifeq ($(BENCH),chain)
	$(call sim_run,$(CFR_CHAIN_F),$(MODEL_C) $(CFR_MODEL_C),hds_cfr_chain_tb,$(SEED),,\
	  +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS))
else ifeq ($(BENCH),cfr)
	$(call sim_run,$(CFR_RTL_F) $(CFR_SVA_F) $(CFR_TB_F),$(CFR_MODEL_C),hds_cfr_tb,$(SEED),\
	  $(CFR_PARAMS_$(BUILD)),\
	  +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),$(call sim_random_state,$(SEED),hds_cfr_top)))
else ifeq ($(BENCH),vtop)
	$(VL_DIR)/Vhds_tb +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) +verilator+seed+$(SEED) \
	  +verilator+error+limit+1000000 $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),+verilator+rand+reset+2)
else ifeq ($(BENCH),top)
	$(call sim_run,$(RTL_F_$(BUILD)) $(SVA_F_$(BUILD)) $(TB_F),$(MODEL_C),hds_tb,$(SEED),\
	  $(PARAMS_$(BUILD)),\
	  +HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),$(call sim_random_state,$(SEED),hds_top)))
else
	$(call sim_run,$(RTL_F_default) $(SVA_F_default) $(word 1,$(UNIT_$(BENCH))),$(MODEL_C),\
	  $(word 2,$(UNIT_$(BENCH))),$(SEED),,+HDS_TEST=$(TEST) +HDS_OUT=$(OUT) $(PLUSARGS) \
	  $(if $(filter 1,$(RANDOM_STATE)),$(call sim_random_state,$(SEED),hds_$(BENCH))))
endif

# Self-test of the predistorter's bit-exact model, with its pass numbers
# checked in exact fractions
model-check-dpd:
	mkdir -p $(BUILD_DIR)
	$(CC) -O2 -Wall -Wextra -Werror -Idv/dpd/model -Idv/model dv/dpd/model/hds_dpd_model_test.c \
	  dv/dpd/model/hds_dpd_real.c dv/model/hds_model.c -lm -o $(BUILD_DIR)/hds_dpd_model_test
	$(BUILD_DIR)/hds_dpd_model_test
	python3 dv/dpd/scripts/check_pass_numbers.py $(BUILD_DIR)/hds_dpd_model_test 4000 7

test: model-check-dpd
	python3 dv/run_tests.py --list dv/tests.list --known dv/known_issues.list \
	  --build-dir $(BUILD_DIR)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Deliberate one-line faults applied to copies of rtl/, each run against its
# test. Units whose own tests pass take part. MUTANT_JOBS limits the runs
# in parallel, by default one per core.
MUTANT_UNITS ?= hds_in hds_polar hds_arg hds_asin hds_combine hds_cal hds_regs \
                hds_cfr_detect hds_cfr_cancel hds_cfr_stage hds_cfr_regs hds_cfr_top \
                hds_dpd_top hds_dpd_apply hds_dpd_capture hds_dpd_accum hds_dpd_update hds_dpd_regs
MUTANT_JOBS  ?=

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
	  --retests dv/mutants/retests.tsv --waivers dv/mutants/waivers.tsv \
	  --list dv/tests.list --units "$(MUTANT_UNITS)" --build-dir $(BUILD_DIR)/mutants \
	  $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
FORMAL_DIR  ?= $(BUILD_DIR)/formal
FORMAL_JOBS := hds_regs hds_in hds_cal_update hds_cal_count hds_cfr_regs hds_dpd_regs hds_dpd_accum

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	mkdir -p $(FORMAL_DIR)
	sby -f -j 2 --prefix $(FORMAL_DIR)/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1 \
	  || { grep -E 'DONE|failed|Unreached|ERROR' $(FORMAL_DIR)/$*.log; exit 1; }
	grep -E 'DONE' $(FORMAL_DIR)/$*.log

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Line, branch and cover point coverage from Verilator builds of the top-level
# bench (both builds) and the unit benches. Every line of the regression list
# runs, the top lines on the Verilator top-level build, and the data of the
# passing runs is merged, annotated and reported by unit. The engine's lines
# run on the Verilator build of its bench, one for each build with a
# parameter set, and its data is merged and reported apart, so the
# separator's figures stand alone.
COV_DIR      = $(BUILD_DIR)/coverage
COV_FLAGS    = $(VL_FLAGS) --coverage-line --coverage-user
COV_LIST    ?= dv/tests.list
COV_JOBS    ?=
COV_TOPS    := $(addprefix coverage-top-,$(BUILDS))
COV_UNITS   := coverage-unit-arg coverage-unit-asin coverage-unit-cal
COV_CFR     := $(addprefix coverage-cfr-,$(sort $(patsubst CFR_PARAMS_%,%,$(filter CFR_PARAMS_%,$(.VARIABLES)))))
COV_DPD     := $(addprefix coverage-dpd-,$(DPD_BUILDS))
COV_DPD_UNITS := coverage-dpdunit-dpdaccum coverage-dpdunit-dpdupdate

.PHONY: coverage $(COV_TOPS) $(COV_UNITS) $(COV_CFR) $(COV_DPD) $(COV_DPD_UNITS)

coverage: $(COV_TOPS) $(COV_UNITS) $(COV_CFR) $(COV_DPD) $(COV_DPD_UNITS)
	python3 dv/coverage/run_coverage.py --list $(COV_LIST) --known dv/known_issues.list \
	  --build-dir $(COV_DIR) --run-dir $(COV_DIR)/run --data-list $(COV_DIR)/data.list \
	  --cfr-data-list $(COV_DIR)/data-cfr.list --dpd-data-list $(COV_DIR)/data-dpd.list \
	  $(if $(COV_JOBS),--jobs $(COV_JOBS))
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/data.list)
	verilator_coverage --write $(COV_DIR)/merged-cfr.dat $$(cat $(COV_DIR)/data-cfr.list)
	verilator_coverage --write $(COV_DIR)/merged-dpd.dat $$(cat $(COV_DIR)/data-dpd.list)
	rm -rf $(COV_DIR)/annotated $(COV_DIR)/annotated-cfr $(COV_DIR)/annotated-dpd
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-all $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log
	verilator_coverage --annotate $(COV_DIR)/annotated-cfr --annotate-all \
	  $(COV_DIR)/merged-cfr.dat > $(COV_DIR)/annotate-cfr.log
	verilator_coverage --annotate $(COV_DIR)/annotated-dpd --annotate-all \
	  $(COV_DIR)/merged-dpd.dat > $(COV_DIR)/annotate-dpd.log
	python3 dv/coverage/coverage_report.py --data $(COV_DIR)/merged.dat \
	  --cfr-data $(COV_DIR)/merged-cfr.dat --dpd-data $(COV_DIR)/merged-dpd.dat \
	  --exclusions dv/coverage/exclusions.tsv --plan dv/coverage/cover_points.tsv \
	  --report $(COV_DIR)/report.txt

$(COV_TOPS): coverage-top-%:
	mkdir -p $(COV_DIR)
	verilator $(COV_FLAGS) --top-module hds_tb $(foreach p,$(PARAMS_$*),-G$(p)) \
	  -f $(RTL_F_$*) -f $(SVA_F_$*) -f $(TB_F) $(MODEL_C) rtl/lint.vlt dv/tb/hds_tb.vlt \
	  --Mdir $(COV_DIR)/top-$* > $(COV_DIR)/build-top-$*.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/build-top-$*.log; exit 1; }

$(COV_UNITS): coverage-unit-%:
	mkdir -p $(COV_DIR)
	verilator $(COV_FLAGS) --top-module $(word 2,$(UNIT_$*)) -f $(RTL_F_default) \
	  -f $(SVA_F_default) -f $(word 1,$(UNIT_$*)) $(MODEL_C) rtl/lint.vlt \
	  --Mdir $(COV_DIR)/$* > $(COV_DIR)/build-$*.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/build-$*.log; exit 1; }

$(COV_CFR): coverage-cfr-%:
	mkdir -p $(COV_DIR)
	verilator $(COV_FLAGS) --top-module hds_cfr_tb $(foreach p,$(CFR_PARAMS_$*),-G$(p)) \
	  -f $(CFR_RTL_F) -f $(CFR_SVA_F) -f $(CFR_TB_F) $(CFR_MODEL_C) rtl/lint.vlt \
	  dv/cfr/tb/hds_cfr_tb.vlt --Mdir $(COV_DIR)/cfr-$* > $(COV_DIR)/build-cfr-$*.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/build-cfr-$*.log; exit 1; }

$(COV_DPD): coverage-dpd-%:
	mkdir -p $(COV_DIR)
	verilator $(COV_FLAGS) --top-module hds_dpd_tb $(foreach p,$(DPD_PARAMS_$*),-G$(p)) \
	  -f $(DPD_RTL_F) -f $(DPD_SVA_F) -f $(DPD_TB_F) $(DPD_MODEL_C) rtl/lint.vlt \
	  dv/dpd/tb/hds_dpd_tb.vlt --Mdir $(COV_DIR)/dpd-$* > $(COV_DIR)/build-dpd-$*.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/build-dpd-$*.log; exit 1; }

$(COV_DPD_UNITS): coverage-dpdunit-%:
	mkdir -p $(COV_DIR)
	verilator $(COV_FLAGS) --top-module $(word 2,$(DPD_UNIT_$*)) -f $(DPD_RTL_F) \
	  -f $(DPD_SVA_F) -f $(word 1,$(DPD_UNIT_$*)) $(DPD_MODEL_C) rtl/lint.vlt \
	  --Mdir $(COV_DIR)/$* > $(COV_DIR)/build-$*.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/build-$*.log; exit 1; }

clean:
	rm -rf $(BUILD_DIR)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Both builds of the separator and both of the engine at the slow corner,
# each in its own folder. The default builds also keep their inner stages,
# which guide the equivalence check.
include syn/synth.mk

SYN_DIR_default ?= $(BUILD_DIR)/synth-default
SYN_DIR_phase   ?= $(BUILD_DIR)/synth-phase
SYN_STAGES_default = $(SYN_DIR_default)/stages

SYN_CFR_DIR_default ?= $(BUILD_DIR)/synth-cfr-default
SYN_CFR_DIR_single  ?= $(BUILD_DIR)/synth-cfr-single
SYN_CFR_STAGES_default = $(SYN_CFR_DIR_default)/stages

SYN_DPD_DIR_default ?= $(BUILD_DIR)/synth-dpd-default
SYN_DPD_DIR_phase   ?= $(BUILD_DIR)/synth-dpd-phase
SYN_DPD_STAGES_default = $(SYN_DPD_DIR_default)/stages

.PHONY: synth $(addprefix synth-,$(BUILDS)) $(addprefix synth-cfr-,$(CFR_BUILDS)) \
        $(addprefix synth-dpd-,$(DPD_BUILDS))

synth: $(addprefix synth-,$(BUILDS)) $(addprefix synth-cfr-,$(CFR_BUILDS)) $(addprefix synth-dpd-,$(DPD_BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	$(call synth_run,$(RTL_F_$*),$(SYN_TOP),$(PARAMS_$*),$(SYN_SDC),$(SYN_DIR_$*),$(SYN_LIBS_$*),$(SYN_UNITS_$*),$(SYN_MACROS_$*),$(SYN_STAGES_$*))

$(addprefix synth-dpd-,$(DPD_BUILDS)): synth-dpd-%:
	$(call synth_run,$(DPD_RTL_F),$(SYN_DPD_TOP),$(DPD_PARAMS_$*),$(SYN_DPD_SDC),$(SYN_DPD_DIR_$*),$(SYN_DPD_LIBS_$*),$(SYN_DPD_UNITS_$*),$(SYN_DPD_MACROS_$*),$(SYN_DPD_STAGES_$*))

$(addprefix synth-cfr-,$(CFR_BUILDS)): synth-cfr-%:
	$(call synth_run,$(CFR_RTL_F),$(SYN_CFR_TOP),$(CFR_PARAMS_$*),$(SYN_CFR_SDC),$(SYN_CFR_DIR_$*),$(SYN_CFR_LIBS_$*),$(SYN_CFR_UNITS_$*),$(SYN_CFR_MACROS_$*),$(SYN_CFR_STAGES_$*))

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The default builds of the separator, the engine and the predistorter
# placed and routed at the slow and fast corners, from their netlists of
# synthesis. The flow's folders go to PNR_DIR, PNR_CFR_DIR and PNR_DPD_DIR.
include tools/pnr.mk

PNR_DIR     ?= $(BUILD_DIR)/pnr
PNR_CFR_DIR ?= $(BUILD_DIR)/pnr-cfr
PNR_DPD_DIR ?= $(BUILD_DIR)/pnr-dpd

.PHONY: pnr pnr-cfr pnr-dpd

pnr: synth-default pnr-cfr pnr-dpd
	$(call pnr_run,$(SYN_DIR_default)/$(SYN_TOP).v,syn/pnr/config.mk,$(PNR_DIR))
	python3 syn/pnr/layout_report.py --work $(PNR_DIR)

pnr-cfr: synth-cfr-default
	$(call pnr_run,$(SYN_CFR_DIR_default)/$(SYN_CFR_TOP).v,syn/cfr/config.mk,$(PNR_CFR_DIR))
	python3 syn/pnr/layout_report.py --work $(PNR_CFR_DIR) --design $(SYN_CFR_TOP)

pnr-dpd: synth-dpd-default
	$(call pnr_run,$(SYN_DPD_DIR_default)/$(SYN_DPD_TOP).v,syn/dpd/config.mk,$(PNR_DPD_DIR))
	python3 syn/pnr/layout_report.py --work $(PNR_DPD_DIR) --design $(SYN_DPD_TOP)

# ----------------------------------------------------------------------------
# Equivalence and netlist runs
# ----------------------------------------------------------------------------
# The equivalence check proves the netlist of synthesis of the default build
# against its RTL, then EQUIV_NETLIST, by default the routed netlist of make
# pnr, against the netlist of synthesis. The netlist runs take the netlist of
# synthesis. It is synthesized first where it is missing or older than its
# sources. The bound checkers are left out of the netlist runs because they
# bind to RTL signals.
include tools/signoff.mk

SYN_NETLIST   = $(SYN_DIR_default)/$(SYN_TOP).v
EQUIV_NETLIST ?= $(PNR_DIR)/results/ihp-sg13g2/$(SYN_TOP)/base/6_final.v
EQUIV_DIR     ?= $(BUILD_DIR)/equiv
EQUIV_DROP    ?=
GATE_NETLIST  ?= $(SYN_NETLIST)
GATE_DIR      ?= $(BUILD_DIR)/gate
GATE_TEST     ?= phase_matched
GATE_SEED     ?= 1
GATE_OUT       = $(GATE_DIR)/top-$(GATE_TEST)-$(GATE_SEED)
GATE_CHECK     = $(word 5,$(shell awk '$$1 == "top" && $$2 == "default" && $$3 == "$(GATE_TEST)" && \
                   $$4 == "$(GATE_SEED)"' dv/tests.list))

.PHONY: equiv gate gate-test gate-reset

$(SYN_NETLIST): $(call list_inputs,$(RTL_F_default)) $(SYN_SDC) syn/synth.mk \
                tools/synth.tcl
	$(MAKE) --no-print-directory synth-default BUILD_DIR=$(BUILD_DIR)

equiv: $(SYN_NETLIST) equiv-cfr equiv-dpd
	test -f $(EQUIV_NETLIST) || { echo "equivalence: missing netlist $(EQUIV_NETLIST)" >&2; exit 1; }
	$(call equiv_rtl_run,$(RTL_F_default),$(SYN_TOP),$(PARAMS_default),$(SYN_NETLIST),\
	  $(SYN_STAGES_default),$(EQUIV_DIR)/synthesis,$(SYN_LIBS_default),$(SYN_CLOCK))
	$(if $(filter $(abspath $(SYN_NETLIST)),$(abspath $(EQUIV_NETLIST))),,\
	  $(call equiv_netlist_run,$(SYN_NETLIST),$(SYN_TOP),$(EQUIV_NETLIST),$(EQUIV_DIR)/netlist,\
	    $(SYN_LIBS_default),$(SYN_CLOCK),$(EQUIV_DROP)))

gate: gate-test gate-reset gate-cfr gate-dpd

gate-test: $(GATE_NETLIST)
	rm -rf $(GATE_OUT) && mkdir -p $(GATE_OUT)
	$(call gate_sim_run,$(TB_F),$(MODEL_C) $(GATE_NETLIST) $(SYN_CELL_MODELS),hds_tb,$(GATE_SEED),\
	  HDS_NETLIST $(SYN_MODEL_DEFINES),+HDS_TEST=$(GATE_TEST) +HDS_OUT=$(GATE_OUT),$(GATE_OUT)/sim.log)
	$(if $(GATE_CHECK),python3 $(GATE_CHECK) $(GATE_OUT))

gate-reset: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(call gate_sim_run,,dv/gate/hds_gate_reset_tb.sv $(GATE_NETLIST) $(SYN_CELL_MODELS),\
	  hds_gate_reset_tb,$(GATE_SEED),$(SYN_MODEL_DEFINES),,$(GATE_DIR)/reset.log)

# The engine's default build, in the same two checks and two runs. Its
# netlist run takes CFR_GATE_TEST, with the check script of its regression line.
CFR_SYN_NETLIST    = $(SYN_CFR_DIR_default)/$(SYN_CFR_TOP).v
CFR_EQUIV_NETLIST ?= $(PNR_CFR_DIR)/results/ihp-sg13g2/$(SYN_CFR_TOP)/base/6_final.v
CFR_EQUIV_DROP    ?=
CFR_GATE_NETLIST  ?= $(CFR_SYN_NETLIST)
CFR_GATE_TEST     ?= targets_7db
CFR_GATE_OUT       = $(GATE_DIR)/cfr-$(CFR_GATE_TEST)-$(GATE_SEED)
CFR_GATE_CHECK     = $(word 5,$(shell awk '$$1 == "cfr" && $$2 == "default" && \
                       $$3 == "$(CFR_GATE_TEST)" && $$4 == "$(GATE_SEED)"' dv/tests.list))

.PHONY: equiv-cfr gate-cfr gate-cfr-test gate-cfr-reset

$(CFR_SYN_NETLIST): $(call list_inputs,$(CFR_RTL_F)) $(SYN_CFR_SDC) \
                    syn/synth.mk tools/synth.tcl
	$(MAKE) --no-print-directory synth-cfr-default BUILD_DIR=$(BUILD_DIR)

equiv-cfr: $(CFR_SYN_NETLIST)
	test -f $(CFR_EQUIV_NETLIST) || { echo "equivalence: missing netlist $(CFR_EQUIV_NETLIST)" >&2; exit 1; }
	$(call equiv_rtl_run,$(CFR_RTL_F),$(SYN_CFR_TOP),$(CFR_PARAMS_default),$(CFR_SYN_NETLIST),\
	  $(SYN_CFR_STAGES_default),$(EQUIV_DIR)/cfr-synthesis,$(SYN_CFR_LIBS_default),$(SYN_CLOCK))
	$(if $(filter $(abspath $(CFR_SYN_NETLIST)),$(abspath $(CFR_EQUIV_NETLIST))),,\
	  $(call equiv_netlist_run,$(CFR_SYN_NETLIST),$(SYN_CFR_TOP),$(CFR_EQUIV_NETLIST),\
	    $(EQUIV_DIR)/cfr-netlist,$(SYN_CFR_LIBS_default),$(SYN_CLOCK),$(CFR_EQUIV_DROP)))

gate-cfr: gate-cfr-test gate-cfr-reset

gate-cfr-test: $(CFR_GATE_NETLIST)
	rm -rf $(CFR_GATE_OUT) && mkdir -p $(CFR_GATE_OUT)
	$(call gate_sim_run,$(CFR_TB_F),$(CFR_MODEL_C) $(CFR_GATE_NETLIST) $(SYN_CELL_MODELS),hds_cfr_tb,\
	  $(GATE_SEED),HDS_NETLIST $(SYN_MODEL_DEFINES),\
	  +HDS_TEST=$(CFR_GATE_TEST) +HDS_OUT=$(CFR_GATE_OUT),$(CFR_GATE_OUT)/sim.log)
	$(if $(CFR_GATE_CHECK),python3 $(CFR_GATE_CHECK) $(CFR_GATE_OUT))

gate-cfr-reset: $(CFR_GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(call gate_sim_run,,dv/gate/hds_cfr_gate_reset_tb.sv $(CFR_GATE_NETLIST) $(SYN_CELL_MODELS),\
	  hds_cfr_gate_reset_tb,$(GATE_SEED),$(SYN_MODEL_DEFINES),,$(GATE_DIR)/cfr-reset.log)

# The predistorter's default build, in the same two checks and two runs, with
# its eleven macros compared at their pins. Its netlist run takes
# DPD_GATE_TEST and adds the model of the 64-word macro.
DPD_SYN_NETLIST    = $(SYN_DPD_DIR_default)/$(SYN_DPD_TOP).v
DPD_EQUIV_NETLIST ?= $(PNR_DPD_DIR)/results/ihp-sg13g2/$(SYN_DPD_TOP)/base/6_final.v
DPD_EQUIV_DROP    ?=
DPD_GATE_NETLIST  ?= $(DPD_SYN_NETLIST)
DPD_GATE_TEST     ?= offsets
DPD_GATE_OUT       = $(GATE_DIR)/dpd-$(DPD_GATE_TEST)-$(GATE_SEED)
DPD_GATE_CHECK     = $(word 5,$(shell awk '$$1 == "dpd" && $$2 == "default" && \
                       $$3 == "$(DPD_GATE_TEST)" && $$4 == "$(GATE_SEED)"' dv/tests.list))

.PHONY: equiv-dpd gate-dpd gate-dpd-test gate-dpd-reset

$(DPD_SYN_NETLIST): $(call list_inputs,$(DPD_RTL_F)) $(SYN_DPD_SDC) \
                    syn/synth.mk tools/synth.tcl
	$(MAKE) --no-print-directory synth-dpd-default BUILD_DIR=$(BUILD_DIR)

equiv-dpd: $(DPD_SYN_NETLIST)
	test -f $(DPD_EQUIV_NETLIST) || { echo "equivalence: missing netlist $(DPD_EQUIV_NETLIST)" >&2; exit 1; }
	$(call equiv_rtl_run,$(DPD_RTL_F),$(SYN_DPD_TOP),$(DPD_PARAMS_default),$(DPD_SYN_NETLIST),\
	  $(SYN_DPD_STAGES_default),$(EQUIV_DIR)/dpd-synthesis,$(SYN_DPD_LIBS_default),$(SYN_CLOCK))
	$(if $(filter $(abspath $(DPD_SYN_NETLIST)),$(abspath $(DPD_EQUIV_NETLIST))),,\
	  $(call equiv_netlist_run,$(DPD_SYN_NETLIST),$(SYN_DPD_TOP),$(DPD_EQUIV_NETLIST),\
	    $(EQUIV_DIR)/dpd-netlist,$(SYN_DPD_LIBS_default),$(SYN_CLOCK),$(DPD_EQUIV_DROP)))

gate-dpd: gate-dpd-test gate-dpd-reset

gate-dpd-test: $(DPD_GATE_NETLIST)
	rm -rf $(DPD_GATE_OUT) && mkdir -p $(DPD_GATE_OUT)
	$(call gate_sim_run,$(DPD_TB_F),$(DPD_MODEL_C) $(DPD_GATE_NETLIST) $(SYN_DPD_CELL_MODELS),\
	  hds_dpd_tb,$(GATE_SEED),HDS_NETLIST $(SYN_MODEL_DEFINES),\
	  +HDS_TEST=$(DPD_GATE_TEST) +HDS_OUT=$(DPD_GATE_OUT),$(DPD_GATE_OUT)/sim.log)
	$(if $(DPD_GATE_CHECK),python3 $(DPD_GATE_CHECK) $(DPD_GATE_OUT))

gate-dpd-reset: $(DPD_GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(call gate_sim_run,,dv/gate/hds_dpd_gate_reset_tb.sv $(DPD_GATE_NETLIST) $(SYN_DPD_CELL_MODELS),\
	  hds_dpd_gate_reset_tb,$(GATE_SEED),$(SYN_MODEL_DEFINES),,$(GATE_DIR)/dpd-reset.log)

# Soissons-PTR build: lint, elaboration check and tests.

include tools/tools.mk

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD   ?= build
ONLY    ?=
JOBS    ?= $(shell nproc)
PYTHON  ?= python3

RTL_F      := rtl/sptr_gate.f
CHECKERS_F := dv/checkers/checkers.f
MODEL_C    := dv/model/sptr_model.c
MACROS_V   := syn/models/sptr_macros.v

TOP_FILES  := -f $(RTL_F) -f $(CHECKERS_F) -f dv/tb/sptr_tb.f $(MODEL_C)
DATE_FILES := -f dv/unit/date/tb_sptr_date.f $(MODEL_C)
ACCR_FILES := -f dv/unit/accr/tb_sptr_accr.f $(MODEL_C)
EXPO_FILES := -f dv/unit/expo/tb_sptr_expo.f $(MODEL_C)
OOT_FILES  := -f dv/unit/oot/tb_sptr_oot.f
OE_CTL_FILES := -f dv/oe/unit/ctl/tb_sptr_oe_ctl.f
GATEX_FILES := -f rtl/sptr_gate_x.f rtl/sptr_gate.v -f dv/checkers/checkers_x.f -f dv/tb/sptr_tb.f $(MODEL_C)
OE_FILES   := -f rtl/sptr_oe.f -f dv/checkers/checkers_oe.f -f dv/oe/tb/sptr_oe_tb.f -f dv/oe/model/sptr_oe_model.f

# The gate's suites, which coverage also runs, and the order-entry engine's.
GATE_SUITES := --suite "top|$(TOP_FILES)|sptr_tb|sptr_gate|dv/tb/tests.list" \
               --suite "date|$(DATE_FILES)|tb_sptr_date|sptr_date|dv/unit/date/tests.list" \
               --suite "accr|$(ACCR_FILES)|tb_sptr_accr|sptr_accr|dv/unit/accr/tests.list" \
               --suite "expo|$(EXPO_FILES)|tb_sptr_expo|sptr_expo|dv/unit/expo/tests.list" \
               --suite "oot|$(OOT_FILES)|tb_sptr_oot|sptr_oot|dv/unit/oot/tests.list" \
               --suite "gatex|$(GATEX_FILES)|sptr_tb|sptr_gate_x|dv/tb/tests_gatex.list"
OE_SUITES := --suite "oe_ctl|$(OE_CTL_FILES)|tb_sptr_oe_ctl|sptr_oe_ctl|dv/oe/unit/ctl/tests.list" \
             --suite "oe|$(OE_FILES)|sptr_oe_tb|sptr_oe|dv/oe/tb/tests.list"
SUITES := $(GATE_SUITES) $(OE_SUITES)


.PHONY: all ci formal formal-slow lint lint-verilator lint-slang elab test test-generated test-regs test-model test-sim test-sim-x coverage mutants synth synth-expo-sel synth-expo-rsv clean

all: lint elab test

# Everything CI runs.
ci: lint elab test coverage formal mutants

# LINT
# Both gate builds (sptr_gate and sptr_gate_x, over one core) and the order-entry engine.
BUILD_TOPS := sptr_gate sptr_gate_x sptr_oe

lint: lint-verilator lint-slang

lint-verilator:
	set -e; for top in $(BUILD_TOPS); do \
	  verilator --lint-only -Wall -f rtl/$$top.f --top-module $$top; done; \
	echo "lint-verilator: $(words $(BUILD_TOPS)) passed, 0 failed, 0 known failures"

# Waivers: every module includes the whole localparam files and uses a part of them, so
# warnings located in rtl/include are suppressed; outputs left open on purpose carry a
# Verilator waiver with its reason at the instance, so empty output connections are allowed.
lint-slang:
	set -e; for top in $(BUILD_TOPS); do \
	  slang --top $$top -f rtl/$$top.f --error-limit 20 -Weverything \
	    --suppress-warnings 'rtl/include/*' -Wno-empty-output-connection; done; \
	echo "lint-slang: $(words $(BUILD_TOPS)) passed, 0 failed, 0 known failures"

# ELABORATION
elab:
	set -e; $(foreach top,$(BUILD_TOPS),$(call ELAB_CMD,$(top),$(MACROS_V),rtl/$(top).f);) \
	echo "elab: $(words $(BUILD_TOPS)) passed, 0 failed, 0 known failures"

# TESTS
test: test-generated test-regs test-model test-sim test-sim-x test-oe-model

# The C register header must give every register its address in the register map.
test-regs:
	$(PYTHON) scripts/check_regs.py $(BUILD)/regs

# The reciprocal ROM must match its generator.
test-generated:
	mkdir -p $(BUILD)
	$(PYTHON) scripts/gen_recip_rom.py -o $(BUILD)/sptr_accr_recip_rom.v
	cmp $(BUILD)/sptr_accr_recip_rom.v rtl/sptr_accr_recip_rom.v
	@echo "generated: 1 passed, 0 failed, 0 known failures"

test-model:
	$(PYTHON) dv/model/selfcheck.py $(BUILD)/model

# Order-entry model: its frame codec against a Python codec, and its venue and reference model
# against a Python engine, clean and with planted engine faults.
.PHONY: test-oe-model
test-oe-model:
	$(PYTHON) dv/oe/model/selfcheck.py $(BUILD)/oe_model

test-sim:
	$(PYTHON) scripts/run_tests.py --sim-cmd '$(SIM_CMD)' --param-fmt='$(SIM_PARAM)' $(SUITES) \
	  --known dv/known_failures.list --build $(BUILD)/tests --jobs $(JOBS) --only '$(ONLY)'

# A few top-level runs that start from unknown values instead of a random two-state value.
test-sim-x:
	$(PYTHON) scripts/run_tests.py --sim-cmd '$(SIM_X_CMD)' --param-fmt='$(SIM_PARAM)' \
	  --suite "topx|$(TOP_FILES)|sptr_tb|sptr_gate|dv/tb/tests_x.list" \
	  --known dv/known_failures.list --build $(BUILD)/tests_x --jobs $(JOBS) --only '$(ONLY)' \
	  --label test-x

# COVERAGE
# Line and branch coverage of the gate's RTL in Verilator over the gate's test lists, with the
# test plan's cover points; fails below 90 % or on a cover point never hit. The order-entry
# engine is not measured yet.
COVER_F := dv/coverage/sptr_cover.f

coverage:
	$(PYTHON) scripts/coverage.py --rtl $(RTL_F) --rtl rtl/sptr_gate_x.f --exclusions dv/coverage/exclusions.txt \
	  --cover-f top=$(COVER_F) --cover-f gatex=dv/coverage/sptr_cover_x.f --known dv/known_failures.list --build $(BUILD)/coverage \
	  --jobs $(JOBS) $(GATE_SUITES)

# FORMAL
# SymbiYosys proofs at small sizes; each run is one task with its own folder, and a failed,
# undecided or timed-out proof fails the target.
FORMAL_RUNS := sptr_expo.prove sptr_expo.newest sptr_expo.cover sptr_expo.xprove sptr_expo.xnewest sptr_expo.xrsv sptr_expo.xcover \
               sptr_csr_tbl.prove sptr_csr_tbl.cover \
               sptr_tx.prove sptr_tx.cover sptr_rxtx.rx sptr_rxtx.due sptr_rxtx.frame \
               sptr_rxtx.cover sptr_oot.prove sptr_scheduler.prove sptr_scheduler.cover

# Covers that run outside CI: the open-order cover needs five orders in one trace and takes
# over 20 minutes of CPU.
FORMAL_SLOW_RUNS := sptr_oot.cover

formal:
	$(MAKE) -k -j$(JOBS) $(addprefix formal-,$(FORMAL_RUNS)) || true
	$(PYTHON) scripts/formal_summary.py $(BUILD)/formal $(FORMAL_RUNS)

formal-slow:
	$(MAKE) -k -j$(JOBS) $(addprefix formal-,$(FORMAL_SLOW_RUNS)) || true
	$(PYTHON) scripts/formal_summary.py $(BUILD)/formal $(FORMAL_SLOW_RUNS)

formal-%:
	mkdir -p $(BUILD)/formal
	rm -rf $(BUILD)/formal/$* $(BUILD)/formal/$*_$(subst .,,$(suffix $*))
	sby -f formal/$(basename $*).sby --prefix $(BUILD)/formal/$* $(subst .,,$(suffix $*))

# MODEL
# Murphi protocol models of the order-entry engine, run outside CI. Each checker is generated
# by rumur and compiled here; a checker that reports an error, fails to build or runs past
# MODEL_TIMEOUT seconds fails the target.
MODEL_RUNS    := oe_msg oe_pipe
MODEL_CFLAGS  := -std=c11 -O2 -mcx16
MODEL_TIMEOUT ?= 300

.PHONY: model

model:
	$(MAKE) -k $(addprefix model-,$(MODEL_RUNS))

model-%:
	mkdir -p $(BUILD)/model
	rumur --deadlock-detection stuck --output $(BUILD)/model/$*.c formal/murphi/$*.m
	$(CC) $(MODEL_CFLAGS) -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* 2>&1 | tee $(BUILD)/model/$*.log | grep -v '^[[:space:]]*thread'
	grep -q 'No error found' $(BUILD)/model/$*.log

# MUTANTS
# The deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy of rtl/ and run
# against its test; the units listed here have joined CI.
MUTANT_UNITS ?= rx,tx,tbl,csr,date,accr,expo,chk,xrx,oot,scheduler,oe_txin,oe_sbuf,oe_txsched,oe_txfrm,oe_rx,oe_rbuf,oe_rxdel,oe_ctl,oe_csr,oe_rtx,oe_hostrx,oe_hosttx

mutants:
	$(PYTHON) scripts/run_mutants.py --sim-cmd '$(SIM_CMD)' --param-fmt='$(SIM_PARAM)' $(SUITES) \
	  --ci-units $(MUTANT_UNITS) --build $(BUILD)/mutants --jobs $(JOBS)

# SYNTHESIS
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

MACRO_LIBS := $(foreach macro,fakeram7_2048x39 fakeram7_256x34 fakeram7_256x32 fakeram7_64x256 \
                fakeram7_128x64 fakeram7_256x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
                fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46,$(ASAP7_LIB)/$(macro).lib)

# Both builds and the order-entry engine at full size, macros last.
synth: synth-sptr_gate synth-sptr_gate_x synth-sptr_oe

synth-%:
	mkdir -p $(BUILD)/syn
	$(call SYNTH_CMD,$*,$(SLOW_LIBS) $(MACRO_LIBS),syn/sptr.sdc,$(JOBS),$(BUILD)/syn/$*.v,rtl/$*.f) \
	  2>&1 | tee $(BUILD)/syn/$*.log

# The exposure select stage alone, the one stated timing exception.
synth-expo-sel:
	mkdir -p $(BUILD)/syn
	printf '+incdir+rtl/include\nrtl/sptr_expo_sel.v\n' > $(BUILD)/syn/expo_sel.f
	$(call SYNTH_CMD,sptr_expo_sel,$(SLOW_LIBS),syn/sptr_expo_sel.sdc,4,$(BUILD)/syn/expo_sel.v,$(BUILD)/syn/expo_sel.f) \
	  2>&1 | tee $(BUILD)/syn/expo_sel.log

# The reservation select stage of Gate-X alone, the second stated timing exception.
synth-expo-rsv:
	mkdir -p $(BUILD)/syn
	printf '+incdir+rtl/include\nrtl/sptr_expo_rsv.v\n' > $(BUILD)/syn/expo_rsv.f
	$(call SYNTH_CMD,sptr_expo_rsv,$(SLOW_LIBS),syn/sptr_expo_rsv.sdc,4,$(BUILD)/syn/expo_rsv.v,$(BUILD)/syn/expo_rsv.f) \
	  2>&1 | tee $(BUILD)/syn/expo_rsv.log

clean:
	rm -rf $(BUILD)

# LAYOUT
# Outside CI. For each build, synthesis at the top parameters of syn/pnr/<build>/config.mk,
# place and route in the stock OpenROAD flow with that config and syn/pnr/<build>.sdc,
# equivalence of the routed netlist with the RTL, and two gate-level runs of the synthesized
# netlist: the top-level tests of dv/gate/<build>_tests.list and a reset from unknown values
# (dv/gate/<build>_reset_x.list). scripts/pnr_report.py prints the figures and fails on a miss
# or a missing report.
include tools/pnr.mk

PNR_BUILDS  ?= sptr_gate sptr_gate_x
PNR_THREADS ?= 4
PNR_EQ_WALL ?= 3600

pnr_dir    = $(BUILD)/pnr/$(1)
pnr_config = syn/pnr/$(1)/config.mk
pnr_var    = $(shell env MAKEFLAGS= MAKELEVEL= make -s -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(call pnr_config,$(1))) FLOW_HOME=$(FLOW_HOME) WORK_HOME=/nonexistent \
  print-$(2) | sed -n 's/^$(2): //p')
pnr_params = $(shell echo '$(call pnr_var,$(1),VERILOG_TOP_PARAMS)' | \
  awk '{ for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }')
pnr_reports = $(call pnr_dir,$(1))/flow/reports/$(call pnr_var,$(1),PLATFORM)/$(1)/base
pnr_results = $(call pnr_dir,$(1))/flow/results/$(call pnr_var,$(1),PLATFORM)/$(1)/base

# The step targets are pattern rules on the build name and never files, so they always run.
PNR_STEPS := pnr-synth pnr-flow pnr-eq pnr-gate
.PHONY: pnr

# Every step of every build runs, so that the report shows each miss.
pnr:
	-$(MAKE) -k $(foreach build,$(PNR_BUILDS),$(addsuffix -$(build),$(PNR_STEPS)))
	$(MAKE) $(addprefix pnr-report-,$(PNR_BUILDS))

pnr-report-%:
	$(PYTHON) scripts/pnr_report.py --build \
	  '$*|$(call pnr_dir,$*)|$(call pnr_var,$*,CORNERS)|$(call pnr_reports,$*)' \
	  | tee $(call pnr_dir,$*)/report.txt

pnr-synth-%:
	rm -rf $(call pnr_dir,$*)/syn
	mkdir -p $(call pnr_dir,$*)/syn
	$(call PNR_SYNTH_CMD,$*,$(call pnr_var,$*,WC_LIB_FILES),$(call pnr_var,$*,SDC_FILE),$(PNR_THREADS),$(call pnr_dir,$*)/syn/$*.v,rtl/$*.f,$(call pnr_params,$*),$(call pnr_dir,$*)/syn/stages) \
	  2>&1 | tee $(call pnr_dir,$*)/syn/synth.log

pnr-flow-%:
	rm -rf $(call pnr_dir,$*)/flow
	mkdir -p $(call pnr_dir,$*)/flow
	test -f $(call pnr_dir,$*)/syn/$*.v
	$(call PNR_FLOW_CMD,$(call pnr_config,$*),$(call pnr_dir,$*)/flow,$(call pnr_dir,$*)/syn/$*.v,$(PNR_THREADS)) \
	  > $(call pnr_dir,$*)/flow/flow.log 2>&1

pnr-eq-%:
	test -f $(call pnr_results,$*)/6_final.v
	$(call PNR_EQ_CMD,$*,$(call pnr_var,$*,WC_LIB_FILES),rtl/$*.f,$(call pnr_params,$*),$(call pnr_dir,$*)/syn/stages,$(call pnr_results,$*)/6_final.v,$(call pnr_dir,$*)/eq,$(PNR_EQ_WALL),$(PNR_THREADS))

# The netlist's top is renamed so that a parameterized shell of the build's name can wrap it.
pnr-gate-%:
	rm -rf $(call pnr_dir,$*)/gate
	mkdir -p $(call pnr_dir,$*)/gate
	sed 's/^module $*(/module $*_netlist(/' $(call pnr_dir,$*)/syn/$*.v > $(call pnr_dir,$*)/gate/$*_netlist.v
	grep -q '^module $*_netlist(' $(call pnr_dir,$*)/gate/$*_netlist.v
	$(PYTHON) scripts/run_tests.py --sim-cmd '$(PNR_GATE_SIM_CMD)' --param-fmt='$(SIM_PARAM)' \
	  --suite "gate|$(call PNR_GATE_FILES,$(call pnr_dir,$*)/gate/$*_netlist.v,$(call pnr_params,$*)) $(MACROS_V) dv/gate/$*_shell.sv -f dv/tb/sptr_tb.f $(MODEL_C)|sptr_tb|$*|dv/gate/$*_tests.list" \
	  --suite "reset|$(call PNR_GATE_FILES,$(call pnr_dir,$*)/gate/$*_netlist.v,$(call pnr_params,$*)) $(MACROS_V) dv/gate/$*_shell.sv dv/gate/$*_xcheck.sv|$*_xcheck|$*|dv/gate/$*_reset_x.list" \
	  --build $(call pnr_dir,$*)/gate --jobs 2 --label gate 2>&1 | tee $(call pnr_dir,$*)/gate/summary.txt

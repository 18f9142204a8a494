SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

SOURCE_ROOT := $(CURDIR)
BUILD := build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 300
export TMPDIR := /tmp

include syn/macros.mk

# BUILDS
BUILDS := v16 v8 small frer tas
v16_FILELIST := rtl/mlw_tm_v16.f
v16_TOP := mlw_tm_v16
v8_FILELIST := rtl/mlw_tm_v8.f
v8_TOP := mlw_tm_v8
small_FILELIST := rtl/mlw_tm_small.f
small_TOP := mlw_tm
small_PARAMS := -GNUM_PORTS=4 -GNUM_CLASSES=2 -GNUM_CELLS=32
frer_FILELIST := rtl/mlw_frer_v16.f
frer_TOP := mlw_frer_v16
tas_FILELIST := rtl/mlw_tas.f
tas_TOP := mlw_tas

LINT_CHECKS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b)) lint-format
ELAB_CHECKS := $(foreach b,$(BUILDS),elab-$(b)) elab-v16-macros elab-v8-macros
SRAM_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# Run a command into a log and print one line for it; on failure show the end of the log.
define check
@mkdir -p $(dir $(2))
@if $(1) > $(2) 2>&1; then \
  echo "PASS    $@"; \
else \
  echo "FAIL    $@ (see $(2))"; tail -n 25 $(2); exit 1; \
fi
endef

.PHONY: all lint elab test coverage mutants synth clean

all: lint elab test

# LINT
lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_CHECKS)

lint-verilator-%:
	$(call check,verilator --lint-only -Wall scripts/lint_waivers.vlt -f $($*_FILELIST) --top-module $($*_TOP) $($*_PARAMS),$(BUILD)/lint/verilator-$*.log)

# Every RTL file must already be in Verible's default format. A file that fails to parse fails too.
lint-format:
	$(call check,(status=0; for file in $(sort $(wildcard rtl/*.sv)); do \
	  verible-verilog-format --verify $$file || status=1; done; exit $$status),$(BUILD)/lint/format.log)

# Slang's default set, and the unassigned and undriven checks of its unused group.
lint-slang-%:
	$(call check,slang -f $($*_FILELIST) --top $($*_TOP) $($*_PARAMS) -Wunassigned-variable -Wundriven-net -Wundriven-port -Werror,$(BUILD)/lint/slang-$*.log)

# ELABORATION
elab:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(ELAB_CHECKS)

# The behavioral RAM models are simulation code, so their initial blocks are ignored here. The builds
# with the macros read every line and also check for x constants.
elab-%:
	$(call check,ELAB_TOP=$($*_TOP) ELAB_FILELIST=$($*_FILELIST) ELAB_ARGS="$($*_PARAMS) --ignore-initial" yosys -c scripts/elab.tcl,$(BUILD)/elab/$*.log)

# The macros are read as black boxes from their typical Liberty views.
elab-%-macros:
	@test -d "$(SRAM_DIR)" || { echo "FAIL    $@ (no SRAM macros at \$$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram)"; exit 1; }
	$(call check,ELAB_TOP=$($*_TOP) ELAB_FILELIST=$($*_FILELIST) ELAB_ARGS="$($*_PARAMS) -DMLW_SYNTHESIS" ELAB_LIBERTY="$(SRAM_TYP_LIBS)" ELAB_X_CHECK=1 yosys -c scripts/elab.tcl,$(BUILD)/elab/$*-macros.log)

# SIMULATION
test:
	@python3 scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build $(BUILD) \
	  $(if $(TEST),--test $(TEST)) $(foreach dir,$(DIR),--dir $(dir))

# COVERAGE
# One coverage build per test folder, whose runs also give the test results.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
LINE_TARGET := 90
BRANCH_TARGET := 90

coverage:
	@status=0; \
	python3 scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --coverage $(COVERAGE_DIR) || status=1; \
	python3 scripts/coverage_report.py --data $(COVERAGE_DIR)/data --logs $(COVERAGE_DIR)/logs \
	  --exclusions $(COVERAGE_EXCLUSIONS) \
	  --out $(COVERAGE_DIR) --line-target $(LINE_TARGET) --branch-target $(BRANCH_TARGET) || status=1; \
	exit $$status

# MUTANTS
mutants:
	@python3 scripts/run_mutants.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(MUTANT),--id $(MUTANT))

# FORMAL
# Proofs run in parallel, and one counts only when sby reports PASS within the time limit.
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_TIMEOUT ?= 540

.PHONY: formal

formal:
	@test -n "$(if $(PROOF),$(PROOF),$(FORMAL_PROOFS))" || { echo "FAIL    formal (no proofs in formal/)"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(if $(PROOF),$(PROOF),$(FORMAL_PROOFS)) | xargs -n 1 -P $(JOBS) bash -c ' \
	  proof=$$1; work=$(abspath $(BUILD))/formal/$$proof; started=$$SECONDS; \
	  (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$proof.sby) > $$work.log 2>&1; code=$$?; \
	  status=$$(cut -d " " -f 1 $$work/status 2>/dev/null); \
	  if [ $$code -eq 124 ]; then status=TIMEOUT; fi; \
	  if [ $$code -eq 0 ] && [ "$$status" = PASS ]; then \
	    echo "PASS    formal $$proof ($$((SECONDS - started)) s)"; \
	  else \
	    echo "FAIL    formal $$proof ($${status:-no status}, see $$work.log)"; exit 1; \
	  fi' _

# MODEL CHECKING
# Each Murphi model in dv/murphi is compiled by rumur and must explore its whole state space with no
# error within MODEL_TIMEOUT seconds. rumur fixes the verifier's thread count when it writes the C.
MODELS := $(basename $(notdir $(wildcard dv/murphi/*.m)))
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

.PHONY: model

model:
	@command -v rumur > /dev/null || apt-get install -y rumur > /dev/null 2>&1 || sudo apt-get install -y rumur > /dev/null 2>&1 \
	  || { echo "FAIL    model (rumur is not installed and apt-get could not install it)"; exit 1; }
	@test -n "$(MODELS)" || { echo "FAIL    model (no models in dv/murphi/)"; exit 1; }
	@mkdir -p $(BUILD)/murphi
	@status=0; for name in $(MODELS); do \
	  work=$(BUILD)/murphi/$$name; started=$$SECONDS; \
	  if ! rumur --threads $(MODEL_THREADS) --output $$work.c dv/murphi/$$name.m > $$work.log 2>&1 \
	    || ! cc -O2 -mcx16 -o $$work $$work.c -lpthread >> $$work.log 2>&1; then \
	    echo "FAIL    model $$name (does not build, see $$work.log)"; status=1; continue; \
	  fi; \
	  timeout $(MODEL_TIMEOUT) $$work > $$work.log 2>&1; code=$$?; \
	  states=$$(grep -o '^[[:space:]]*[0-9]* states, [0-9]* rules fired' $$work.log | tail -n 1 | sed 's/^[[:space:]]*//'); \
	  if [ $$code -eq 124 ]; then \
	    echo "FAIL    model $$name (not finished in $(MODEL_TIMEOUT) s, see $$work.log)"; status=1; \
	  elif [ $$code -ne 0 ] || ! grep -q 'No error found' $$work.log || [ -z "$$states" ]; then \
	    echo "FAIL    model $$name (see $$work.log)"; grep -A 3 'error trace for' $$work.log; status=1; \
	  else \
	    echo "PASS    model $$name ($$states, $$((SECONDS - started)) s)"; \
	  fi; \
	done; exit $$status

# SYNTHESIS
# Flow runs are long, so they run niced, each step under a time limit, on every core unless FLOW_CORES
# says otherwise. Every variant is run even after one fails, and the report then judges them all.
SYNTH_VARIANTS ?= v16 v8 frer tas
FLOW_CORES ?= $(JOBS)
SYNTH_TIMEOUT ?= 10800
FLOW_MAKE = nice $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SOURCE_ROOT)/syn/config.mk

.PHONY: flow-home synth-gates pnr gls gls-layout gls-frer gls-tas gls-frer-layout gls-tas-layout

flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FAIL    $@ (FLOW_HOME does not name OpenROAD-flow-scripts)"; exit 1; }

synth: flow-home
	@status=0; for variant in $(SYNTH_VARIANTS); do \
	  folder=$(BUILD)/syn/$$variant; mkdir -p $$folder; rm -f $$folder/timing.log; \
	  if ! timeout $(SYNTH_TIMEOUT) $(FLOW_MAKE) -C $$folder VARIANT=$$variant NUM_CORES=$(FLOW_CORES) synth > $$folder/flow.log 2>&1; then \
	    echo "FAIL    synth $$variant (see $$folder/flow.log)"; tail -n 25 $$folder/flow.log; status=1; continue; \
	  fi; \
	  if ! timeout 1800 $(FLOW_MAKE) -C $$folder VARIANT=$$variant NUM_CORES=$(FLOW_CORES) \
	    run RUN_SCRIPT=$(SOURCE_ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing > $$folder/timing.log 2>&1; then \
	    echo "FAIL    timing $$variant (see $$folder/timing.log)"; tail -n 25 $$folder/timing.log; status=1; \
	  fi; \
	done; \
	python3 scripts/synth_report.py $(addprefix $(BUILD)/syn/,$(SYNTH_VARIANTS)) || status=1; \
	exit $$status

# Generic gates and flops per unit, without technology mapping, to find a unit that blows up.
GATES_TIMEOUT ?= 3600

synth-gates: $(addprefix $(BUILD)/gates/,$(addsuffix .txt,$(SYNTH_VARIANTS)))
	@python3 scripts/synth_report.py --gates $^

$(BUILD)/gates/%.txt: $(wildcard rtl/*.sv) syn/unit_gates.tcl
	@mkdir -p $(dir $@)
	@GATES_TOP=$($*_TOP) GATES_FILELIST=$($*_FILELIST) GATES_ARGS="$($*_PARAMS)" GATES_LIBERTY="$(SRAM_TYP_LIBS)" \
	  GATES_REPORT=$@.tmp timeout $(GATES_TIMEOUT) nice yosys -c syn/unit_gates.tcl > $(BUILD)/gates/$*.log 2>&1 \
	  && mv $@.tmp $@ || { echo "FAIL    synth-gates $* (see $(BUILD)/gates/$*.log)"; tail -n 25 $(BUILD)/gates/$*.log; exit 1; }

# LAYOUT
# The traffic manager is far beyond what routes in an hour, so its units are laid out one by one, most
# at reduced size (see the variants in syn/config.mk). Every unit but the reset synchronizer is
# listed. The two further blocks follow, each whole at a reduced size. Each variant has its own time
# limit, every variant is run even after one fails, and the report then judges them all.
PNR_VARIANTS ?= queue_manager admission replicator egress ingress csr cell_buffer frer_reduced tas_reduced
PNR_BUILD ?= $(BUILD)/pnr
PNR_TIMEOUT ?= 7200

pnr: flow-home
	@status=0; for variant in $(PNR_VARIANTS); do \
	  folder=$(PNR_BUILD)/$$variant; mkdir -p $$folder; rm -f $$folder/timing.log; started=$$SECONDS; \
	  if ! timeout $(PNR_TIMEOUT) $(FLOW_MAKE) -C $$folder VARIANT=$$variant NUM_CORES=$(FLOW_CORES) finish > $$folder/flow.log 2>&1; then \
	    echo "FAIL    pnr $$variant (see $$folder/flow.log)"; tail -n 25 $$folder/flow.log; status=1; continue; \
	  fi; \
	  if ! timeout 1800 $(FLOW_MAKE) -C $$folder VARIANT=$$variant NUM_CORES=$(FLOW_CORES) \
	    run RUN_SCRIPT=$(SOURCE_ROOT)/syn/layout_timing.tcl RUN_LOG_NAME_STEM=layout_timing > $$folder/timing.log 2>&1; then \
	    echo "FAIL    layout timing $$variant (see $$folder/timing.log)"; tail -n 25 $$folder/timing.log; status=1; continue; \
	  fi; \
	  echo "layout $$variant took $$((SECONDS - started)) s on $(FLOW_CORES) cores"; \
	done; \
	python3 scripts/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_VARIANTS)) || status=1; \
	exit $$status

# GATE-LEVEL CHECK
# The block is laid out unit by unit. The five units that are laid out at the small build's size
# replace their modules in the synthesized small build with their routed netlists. The queue manager
# and the cell buffer are laid out at larger sizes, so they stay as synthesized. Every flop starts at
# X in Icarus, and the memories are flops at this size, so no macro model is needed.
GLS_FOLDER = $(BUILD)/syn/small
GLS_NETLIST = $(GLS_FOLDER)/results/ihp-sg13g2/mlw_small/base/1_2_yosys.v
GLS_UNITS := admission csr egress ingress replicator
GLS_LAYOUTS = $(foreach unit,$(GLS_UNITS),$(unit) $(PNR_BUILD)/$(unit)/results/ihp-sg13g2/mlw_$(unit)/base/6_final.v)
STDCELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
STDCELL_LIBERTY = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib

$(GLS_NETLIST): $(wildcard rtl/*.sv) syn/config.mk | flow-home
	$(call gls_synth,small)

# Icarus run of netlists $(1) from X under testbench $(2) of dv/gls, with the standard cell models and
# the iverilog options $(3)
define gls_run
@test -f $(STDCELL_VERILOG)/sg13g2_stdcell.v || { echo "FAIL    $@ (no standard cell models under $(STDCELL_VERILOG))"; exit 1; }
@iverilog -g2012 -gno-specify -Idv/gls $(3) -o $(BUILD)/gls/$@.vvp -s $(2) $(wildcard $(STDCELL_VERILOG)/*.v) $(1) \
  dv/gls/$(2).sv > $(BUILD)/gls/$@-compile.log 2>&1 \
  || { echo "FAIL    $@ (does not compile, see $(BUILD)/gls/$@-compile.log)"; tail -n 25 $(BUILD)/gls/$@-compile.log; exit 1; }
@timeout 3600 vvp -n $(BUILD)/gls/$@.vvp > $(BUILD)/gls/$@.log 2>&1; \
if grep -q '^PASS gate-level' $(BUILD)/gls/$@.log; then \
  echo "PASS    $@"; \
else \
  echo "FAIL    $@ (see $(BUILD)/gls/$@.log)"; tail -n 25 $(BUILD)/gls/$@.log; exit 1; \
fi
endef

# The synthesized small build alone
gls: $(GLS_NETLIST)
	@mkdir -p $(BUILD)/gls
	$(call gls_run,$(GLS_NETLIST),mlw_tm_gls_tb)

# The small build with the routed netlists of the units laid out at its size
gls-layout: $(GLS_NETLIST)
	@mkdir -p $(BUILD)/gls
	@for netlist in $(filter %.v,$(GLS_LAYOUTS)); do \
	  test -f $$netlist || { echo "FAIL    $@ (no routed netlist $$netlist, run make pnr first)"; exit 1; }; \
	done
	$(call check,GLS_LIBERTY=$(STDCELL_LIBERTY) GLS_NETLIST=$(GLS_NETLIST) GLS_LAYOUTS="$(GLS_LAYOUTS)" \
	  GLS_OUTPUT=$(BUILD)/gls/mlw_tm_layout.v yosys -c dv/gls/mlw_tm_gls_netlist.tcl,$(BUILD)/gls/netlist.log)
	$(call gls_run,$(BUILD)/gls/mlw_tm_layout.v,mlw_tm_gls_tb)

# The replication engine and the scheduled-traffic egress, synthesized whole at their shipped sizes,
# or routed at the sizes of their layout variants. Their SRAM macros run on X-pessimistic models.
GLS_SRAM_MODELS := dv/gls/mlw_gls_sram_models.sv
GLS_FRER_NETLIST = $(BUILD)/syn/frer/results/ihp-sg13g2/mlw_frer/base/1_2_yosys.v
GLS_TAS_NETLIST = $(BUILD)/syn/tas/results/ihp-sg13g2/mlw_tas/base/1_2_yosys.v
GLS_FRER_LAYOUT_VARIANT ?= frer_reduced
GLS_TAS_LAYOUT_VARIANT ?= tas_reduced
GLS_FRER_LAYOUT_OPTIONS ?= -DMLW_GLS_FRER_TOP=mlw_frer -Pmlw_frer_gls_tb.NUM_PORTS=2
GLS_TAS_LAYOUT_OPTIONS ?= -Pmlw_tas_gls_tb.NUM_CLASSES=2
GLS_FRER_LAYOUT = $(PNR_BUILD)/$(GLS_FRER_LAYOUT_VARIANT)/results/ihp-sg13g2/mlw_$(GLS_FRER_LAYOUT_VARIANT)/base/6_final.v
GLS_TAS_LAYOUT = $(PNR_BUILD)/$(GLS_TAS_LAYOUT_VARIANT)/results/ihp-sg13g2/mlw_$(GLS_TAS_LAYOUT_VARIANT)/base/6_final.v

# Flow synthesis of variant $(1) alone
define gls_synth
@mkdir -p $(BUILD)/syn/$(1)
@timeout $(SYNTH_TIMEOUT) $(FLOW_MAKE) -C $(BUILD)/syn/$(1) VARIANT=$(1) NUM_CORES=$(FLOW_CORES) synth \
  > $(BUILD)/syn/$(1)/flow.log 2>&1 || { echo "FAIL    synth $(1) (see $(BUILD)/syn/$(1)/flow.log)"; tail -n 25 $(BUILD)/syn/$(1)/flow.log; exit 1; }
endef

$(GLS_FRER_NETLIST): $(wildcard rtl/*.sv) syn/config.mk | flow-home
	$(call gls_synth,frer)

$(GLS_TAS_NETLIST): $(wildcard rtl/*.sv) syn/config.mk | flow-home
	$(call gls_synth,tas)

gls-frer: $(GLS_FRER_NETLIST)
	@mkdir -p $(BUILD)/gls
	$(call gls_run,$(GLS_FRER_NETLIST) $(GLS_SRAM_MODELS),mlw_frer_gls_tb)

gls-tas: $(GLS_TAS_NETLIST)
	@mkdir -p $(BUILD)/gls
	$(call gls_run,$(GLS_TAS_NETLIST) $(GLS_SRAM_MODELS),mlw_tas_gls_tb)

gls-frer-layout:
	@mkdir -p $(BUILD)/gls
	@test -f $(GLS_FRER_LAYOUT) || { echo "FAIL    $@ (no routed netlist $(GLS_FRER_LAYOUT), run make pnr first)"; exit 1; }
	$(call gls_run,$(GLS_FRER_LAYOUT) $(GLS_SRAM_MODELS),mlw_frer_gls_tb,$(GLS_FRER_LAYOUT_OPTIONS))

gls-tas-layout:
	@mkdir -p $(BUILD)/gls
	@test -f $(GLS_TAS_LAYOUT) || { echo "FAIL    $@ (no routed netlist $(GLS_TAS_LAYOUT), run make pnr first)"; exit 1; }
	$(call gls_run,$(GLS_TAS_LAYOUT) $(GLS_SRAM_MODELS),mlw_tas_gls_tb,$(GLS_TAS_LAYOUT_OPTIONS))

clean:
	rm -rf $(BUILD)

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
BUILDS := v16 v8 small
v16_FILELIST := rtl/mlw_tm_v16.f
v16_TOP := mlw_tm_v16
v8_FILELIST := rtl/mlw_tm_v8.f
v8_TOP := mlw_tm_v8
small_FILELIST := rtl/mlw_tm_small.f
small_TOP := mlw_tm
small_PARAMS := -GNUM_PORTS=4 -GNUM_CLASSES=2 -GNUM_CELLS=32

LINT_CHECKS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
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
	  $(if $(TEST),--test $(TEST)) $(if $(DIR),--dir $(DIR))

# COVERAGE
# One coverage build per test folder, whose runs also give the test results.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
LINE_TARGET := 90
BRANCH_TARGET := 90

coverage:
	@status=0; \
	python3 scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --coverage $(COVERAGE_DIR) || status=1; \
	python3 scripts/coverage_report.py --data $(COVERAGE_DIR)/data --exclusions $(COVERAGE_EXCLUSIONS) \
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

# SYNTHESIS
SYNTH_VARIANTS ?= v16 v8

synth:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FAIL    synth (FLOW_HOME does not name OpenROAD-flow-scripts)"; exit 1; }
	@for variant in $(SYNTH_VARIANTS); do \
	  mkdir -p $(BUILD)/syn/$$variant && \
	  $(MAKE) --no-print-directory -C $(BUILD)/syn/$$variant -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(SOURCE_ROOT)/syn/config.mk VARIANT=$$variant NUM_CORES=$(JOBS) synth \
	    > $(BUILD)/syn/$$variant/flow.log 2>&1 || { echo "FAIL    synth $$variant (see $(BUILD)/syn/$$variant/flow.log)"; tail -n 25 $(BUILD)/syn/$$variant/flow.log; exit 1; }; \
	  $(MAKE) --no-print-directory -C $(BUILD)/syn/$$variant -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(SOURCE_ROOT)/syn/config.mk VARIANT=$$variant \
	    run RUN_SCRIPT=$(SOURCE_ROOT)/syn/timing.tcl \
	    > $(BUILD)/syn/$$variant/timing.log 2>&1 || { echo "FAIL    timing $$variant (see $(BUILD)/syn/$$variant/timing.log)"; tail -n 25 $(BUILD)/syn/$$variant/timing.log; exit 1; }; \
	done
	@python3 scripts/synth_report.py $(addprefix $(BUILD)/syn/,$(SYNTH_VARIANTS))

clean:
	rm -rf $(BUILD)

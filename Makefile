# Naturalist-HN build and check targets
#
# The commands of the tools stand in tools/tools.mk.

SHELL := /bin/bash

include tools/tools.mk

TOP := nhn_top
FILE_LIST := rtl/nhn.f
BUILD := build
SDC := syn/nhn.sdc

# Shipped configurations and the macros that select them
CONFIGS := default layout
DEFINES_default :=
DEFINES_layout := NHN_LAYOUT
DEFINES_macros := NHN_ASAP7_MACROS

LINT_WAIVERS := rtl/common/lint_waivers.vlt
MACRO_MODELS := $(addprefix rtl/macros/,$(shell cat rtl/macros/macros.f))
TB_DIR := dv/tb
TB_TOP := tb_top
SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

# Run a step with its output in a log, and show the log if the step fails
define run_step
	@mkdir -p $(dir $(3))
	@start=$$(date +%s); echo "$(1) ..."; \
	if $(2) > $(3) 2>&1; then \
	  echo "$(1): passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  cat $(3); echo "$(1): FAILED, log in $(3)"; exit 1; \
	fi
endef

.PHONY: ci lint test elab model formal synth synth-layout pnr pnr-synth gate coverage coverage-build mutants parse-check fmt fmt-check faults

# Run every step, then fail if any failed
ci:
	@rm -f $(BUILD)/test/summary.txt
	@failed=""; \
	$(MAKE) --no-print-directory -k lint || failed="$$failed lint"; \
	$(MAKE) --no-print-directory test || failed="$$failed test"; \
	$(MAKE) --no-print-directory -k elab || failed="$$failed elab"; \
	$(MAKE) --no-print-directory mutants || failed="$$failed mutants"; \
	$(MAKE) --no-print-directory formal || failed="$$failed formal"; \
	$(MAKE) --no-print-directory coverage || failed="$$failed coverage"; \
	echo "ci: $${failed:+failed:}$${failed:-lint, test, elab, mutants, formal and coverage passed}"; \
	cat $(BUILD)/test/summary.txt 2>/dev/null || echo "test: no summary"; \
	test -z "$$failed"

# Lint
LINT_STEPS := $(foreach c,$(CONFIGS),lint-verilator-$(c) lint-resets-$(c) lint-slang-$(c))

lint: $(LINT_STEPS)

lint-verilator-%:
	$(call run_step,lint: Verilator -Wall ($*),$(call LINT_VERILATOR,$(DEFINES_$*),$(FILE_LIST),$(TOP),$(LINT_WAIVERS)),$(BUILD)/lint/verilator-$*.log)

lint-resets-%:
	$(call run_step,lint: resets without assertions ($*),$(call LINT_RESETS,$(DEFINES_$*),$(FILE_LIST),$(TOP)),$(BUILD)/lint/resets-$*.log)

lint-slang-%:
	$(call run_step,lint: slang ($*),$(call LINT_SLANG,$(DEFINES_$*),$(FILE_LIST),$(TOP)),$(BUILD)/lint/slang-$*.log)

# Unit and top-level tests
test:
	@mkdir -p $(BUILD)/test
	@TEST_OUT=$(CURDIR)/$(BUILD)/test $(TEST_RUNNER) | tee $(BUILD)/test/run.txt; \
	status=$${PIPESTATUS[0]}; tail -n 1 $(BUILD)/test/run.txt > $(BUILD)/test/summary.txt; \
	exit $$status

# Fault campaign: every shard of dv/fault/campaign.list side by side, then the sum of the shards,
# which fails below the target or when a shard's counts are missing
FAULT_LIST := dv/fault/campaign.list
FAULT_TIME_LIMIT := 3600

faults:
	@mkdir -p $(BUILD)/faults
	@start=$$(date +%s); \
	TEST_OUT=$(CURDIR)/$(BUILD)/faults TEST_LISTS=$(FAULT_LIST) TEST_TIME_LIMIT=$(FAULT_TIME_LIMIT) \
	  $(TEST_RUNNER) | tee $(BUILD)/faults/run.txt; \
	python3 dv/fault/summary.py --list $(FAULT_LIST) --logs $(BUILD)/faults --min-faults 2000 \
	  | tee $(BUILD)/faults/summary.txt; \
	status=$${PIPESTATUS[0]}; \
	echo "faults: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Synthesis lint of the shipped configurations and of the macro mapping
ELAB_STEPS := $(foreach c,$(CONFIGS) macros,elab-$(c))

elab: $(ELAB_STEPS)

elab-%:
	$(call run_step,elab: synthesis lint ($*),$(call ELAB,$(DEFINES_$*),$(FILE_LIST),$(TOP),$(if $(filter macros,$*),$(MACRO_MODELS))),$(BUILD)/elab/$*.log)

# Protocol and pipeline models
model:
	$(MAKE) -C dv/model

# Formal proofs of the tracker supply, the transaction unit and the error unit
formal:
	$(MAKE) -C dv/formal BUILD=$(CURDIR)/$(BUILD)/formal

# Full-size synthesis with RAM macros, timed at the slow corner
synth:
	@mkdir -p $(BUILD)/synth
	@start=$$(date +%s); \
	if $(call SYNTH,$(DEFINES_macros),$(FILE_LIST),$(TOP),$(SDC),$(BUILD)/synth,timing) > $(BUILD)/synth/synth.log 2>&1; then \
	  cat $(BUILD)/synth/summary.rpt; \
	  echo "synth: passed in $$(( $$(date +%s) - start )) s, reports in $(BUILD)/synth"; \
	else \
	  tail -n 40 $(BUILD)/synth/synth.log; \
	  echo "synth: FAILED, log in $(BUILD)/synth/synth.log"; exit 1; \
	fi

# Deliberate one-line test bugs, each run on a copy of the tree against its test
mutants:
	@python3 dv/mutants/run.py

# Parse and elaborate the design, for mutants that may not build
parse-check:
	@$(call PARSE_CHECK,,$(FILE_LIST),$(TOP))

# Layout at the reduced size with RAM macros, of the whole block or of one
# unit named by PNR_TOP, each from the same configuration and SDC
PNR_TOP ?= $(TOP)
PNR_DIR = $(BUILD)/pnr/$(PNR_TOP)
PNR_CORES ?= 8
DEFINES_pnr := NHN_LAYOUT NHN_ASAP7_MACROS
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(PNR_TOP)/base

pnr-synth:
	@rm -rf $(PNR_DIR)
	$(call run_step,pnr: synthesis of $(PNR_TOP) at the layout size,$(call SYNTH,$(DEFINES_pnr),$(FILE_LIST),$(PNR_TOP),$(SDC),$(PNR_DIR)/synth,layout),$(PNR_DIR)/synth/synth.log)
	@cat $(PNR_DIR)/synth/summary.rpt

pnr: pnr-synth
	$(call run_step,pnr: place and route of $(PNR_TOP),$(call PNR_FLOW,,,$(PNR_TOP),$(PNR_DIR)/synth/$(PNR_TOP).v,$(SDC),syn/pnr/config.mk,$(PNR_DIR)/flow),$(PNR_DIR)/flow.log)
	$(call run_step,pnr: equivalence of the routed $(PNR_TOP) with its RTL,$(call PROVE,$(DEFINES_pnr),$(FILE_LIST),$(PNR_TOP),$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/synth/stages,$(PNR_DIR)/prove),$(PNR_DIR)/prove.log)
	@python3 syn/pnr/report.py $(PNR_DIR)/flow $(PNR_TOP) | tee $(PNR_DIR)/summary.rpt; exit $${PIPESTATUS[0]}

# Whole block at the layout size, synthesized for its cell count and the
# gate-level test
LAYOUT_SYNTH_DIR := $(BUILD)/synth-layout

synth-layout:
	$(call run_step,synth: $(TOP) at the layout size,$(call SYNTH,$(DEFINES_pnr),$(FILE_LIST),$(TOP),$(SDC),$(LAYOUT_SYNTH_DIR),netlist),$(LAYOUT_SYNTH_DIR)/synth.log)
	@cat $(LAYOUT_SYNTH_DIR)/summary.rpt

# Top-level smoke test on that netlist, from unknown register values, outside
# CI because it is slow. The netlist's module is renamed so that the stand-in
# in dv/gate can take its place under the testbench.
GATE_DIR := $(BUILD)/gate
GATE_NETLIST := $(LAYOUT_SYNTH_DIR)/$(TOP).v
GATE_TEST ?= smoke

gate:
	@[ -f $(GATE_NETLIST) ] || $(MAKE) --no-print-directory synth-layout
	@mkdir -p $(GATE_DIR)
	@sed 's/^module $(TOP)\b/module $(TOP)_netlist/' $(GATE_NETLIST) > $(GATE_DIR)/$(TOP)_netlist.v
	@grep -q '^module $(TOP)_netlist\b' $(GATE_DIR)/$(TOP)_netlist.v || { echo "gate: no module $(TOP) in $(GATE_NETLIST)"; exit 1; }
	$(call run_step,gate: $(GATE_TEST) on the netlist,$(call GATE_SIM,$(DEFINES_layout),dv/gate/files.f,$(TB_TOP),$(GATE_DIR)/$(TOP)_netlist.v,$(GATE_TEST)),$(GATE_DIR)/$(GATE_TEST).log)
	@grep -qx 'TEST PASSED' $(GATE_DIR)/$(GATE_TEST).log || { echo "gate: no TEST PASSED in $(GATE_DIR)/$(GATE_TEST).log"; exit 1; }
	@grep 'control outputs known' $(GATE_DIR)/$(GATE_TEST).log

# Line and branch coverage of the RTL and the test plan's cover points, over
# the top-level tests of every top-level list, gated. One build of the
# default configuration serves every test, and doc/coverage.rst says what is
# left out. The testbench is compiled from a copy that keeps each task out of
# line, because inlined tasks make one function too large to compile.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_LISTS := dv/tb dv/cex dv/err dv/fence dv/mpord dv/rcv dv/reenc dv/to dv/meet dv/edge dv/state dv/poison dv/fault dv/formal
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_GATE := 90
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_BUILD_JOBS ?= $(shell nproc)
COVERAGE_TIME_LIMIT ?= 1800

coverage: coverage-build
	@status=0; \
	dv/coverage/run.sh $(COVERAGE_DIR)/default/sim $(COVERAGE_DIR)/runs $(COVERAGE_JOBS) \
	  $(COVERAGE_TIME_LIMIT) $(COVERAGE_LISTS) || status=1; \
	ls $(COVERAGE_DIR)/runs/*.dat > /dev/null 2>&1 || { echo "coverage: FAILED, no coverage data"; exit 1; }; \
	removals=$$(awk '$$1 == "file" {print $$2}' $(COVERAGE_EXCLUSIONS)); \
	if ! { $(call COVERAGE_MERGE,$(COVERAGE_DIR)/merged.dat,$(COVERAGE_DIR)/runs/*.dat) && \
	       $(call COVERAGE_INFO,$(COVERAGE_DIR)/all.info,$(COVERAGE_DIR)/runs/*.dat,$(COVERAGE_DIR)/rtl.info,$$removals) && \
	       $(call COVERAGE_SUMMARY,$(COVERAGE_DIR)/rtl.info); } > $(COVERAGE_DIR)/summary.log 2>&1; then \
	  cat $(COVERAGE_DIR)/summary.log; echo "coverage: FAILED, the summary did not run"; exit 1; \
	fi; \
	grep -E '^ *(lines|branches)' $(COVERAGE_DIR)/summary.log; \
	for kind in lines branches; do \
	  rate=$$(awk -v k="$$kind" '$$1 ~ "^"k"\\." {sub(/%/, "", $$2); print $$2}' $(COVERAGE_DIR)/summary.log); \
	  if [ -z "$$rate" ] || ! awk -v r="$$rate" -v g=$(COVERAGE_GATE) 'BEGIN {exit !(r + 0 >= g)}'; then \
	    echo "coverage: FAILED, $$kind at $${rate:-no figure}%, the gate is $(COVERAGE_GATE)%"; status=1; \
	  fi; \
	done; \
	python3 dv/coverage/cover_report.py $(COVERAGE_DIR)/merged.dat $(COVERAGE_EXCLUSIONS) || status=1; \
	if [ $$status -eq 0 ]; then echo "coverage: passed"; else echo "coverage: FAILED"; fi; \
	exit $$status

coverage-build:
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)/tb $(COVERAGE_DIR)/default
	@for f in $$(grep -v '^[-+#]' $(TB_DIR)/files.f); do \
	  awk -f dv/coverage/outline.awk $(TB_DIR)/$$f $(TB_DIR)/$$f > $(COVERAGE_DIR)/tb/$$f || exit 1; \
	done; cp $(TB_DIR)/files.f $(COVERAGE_DIR)/tb/files.f
	$(call run_step,coverage: build $(TB_TOP),$(call COVERAGE_BUILD,$(DEFINES_default),$(FILE_LIST),$(TB_TOP),$(COVERAGE_DIR)/tb/files.f,$(COVERAGE_DIR)/default,$(COVERAGE_BUILD_JOBS)),$(COVERAGE_DIR)/default/build.log)

# Formatting
fmt:
	$(FORMAT) $(SV_FILES)

fmt-check:
	@$(FORMAT_CHECK) $(SV_FILES) || { echo "fmt-check: the files above differ from their formatted text"; exit 1; }

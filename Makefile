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

.PHONY: ci lint test elab model formal synth synth-layout pnr pnr-synth gate coverage mutants parse-check fmt fmt-check

# Run every step, then fail if any failed
ci:
	@rm -f $(BUILD)/test/summary.txt
	@failed=""; \
	$(MAKE) --no-print-directory -k lint || failed="$$failed lint"; \
	$(MAKE) --no-print-directory test || failed="$$failed test"; \
	$(MAKE) --no-print-directory -k elab || failed="$$failed elab"; \
	$(MAKE) --no-print-directory mutants || failed="$$failed mutants"; \
	echo "ci: $${failed:+failed:}$${failed:-lint, test, elab and mutants passed}"; \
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

# Line and branch coverage of the top-level testbench, reported and not gated.
# Each shipped configuration has its own build, and a test runs on the build
# whose macros match the +define+ words of its line.
COVERAGE_DIR := $(BUILD)/coverage

coverage:
	@if [ ! -f $(TB_DIR)/files.f ] || [ ! -f $(TB_DIR)/tests.list ]; then \
	  echo "coverage: $(TB_DIR)/files.f and $(TB_DIR)/tests.list are needed, and the top-level testbench is not there yet"; \
	  exit 1; \
	fi
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory $(foreach c,$(CONFIGS),coverage-build-$(c))
	@passed=0; failed=0; known=0; \
	while read -r name top seed expect extra; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  [ "$$top" = "$(TB_TOP)" ] || continue; \
	  defines=$$(printf '%s\n' $$extra | sed -n 's/^+define+//p' | LC_ALL=C sort | xargs); \
	  config=""; \
	  $(foreach c,$(CONFIGS),[ "$$defines" = "$(sort $(DEFINES_$(c)))" ] && config=$(c);) \
	  log=$(COVERAGE_DIR)/$$name.log; \
	  if [ -z "$$config" ]; then \
	    echo "coverage: $$name FAILED, no build defines '$$defines'"; failed=$$((failed + 1)); continue; \
	  fi; \
	  if $(call COVERAGE_RUN,,,,,$(COVERAGE_DIR)/$$config,$$seed,$$extra,$(COVERAGE_DIR)/$$name.dat) > $$log 2>&1 \
	     && grep -qx 'TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; then \
	    result=passed; \
	  else \
	    result=failed; \
	  fi; \
	  case "$$expect/$$result" in \
	    pass/passed) echo "coverage: $$name passed ($$config)"; passed=$$((passed + 1)) ;; \
	    known-fail/failed) echo "coverage: $$name failed as listed, a known failure ($$config)"; known=$$((known + 1)) ;; \
	    known-fail/passed) echo "coverage: $$name passed, though listed as a known failure ($$config)"; passed=$$((passed + 1)) ;; \
	    *) echo "coverage: $$name FAILED ($$config), log in $$log"; failed=$$((failed + 1)) ;; \
	  esac; \
	done < $(TB_DIR)/tests.list; \
	echo "coverage: $$passed passed, $$failed failed, $$known known failures"; \
	ls $(COVERAGE_DIR)/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data"; exit 1; }; \
	$(call COVERAGE_SUMMARY,,,,,$(COVERAGE_DIR),,,,$(COVERAGE_DIR)/*.dat) || exit 1; \
	[ $$failed -eq 0 ]

coverage-build-%:
	$(call run_step,coverage: build $(TB_TOP) ($*),$(call COVERAGE_BUILD,$(DEFINES_$*),$(FILE_LIST),$(TB_TOP),$(TB_DIR)/files.f,$(COVERAGE_DIR)/$*),$(COVERAGE_DIR)/$*/build.log)

# Formatting
fmt:
	$(FORMAT) $(SV_FILES)

fmt-check:
	@$(FORMAT_CHECK) $(SV_FILES) || { echo "fmt-check: the files above differ from their formatted text"; exit 1; }

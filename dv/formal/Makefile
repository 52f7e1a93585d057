# Formal proofs
#
# make -C dv/formal BUILD=<dir> runs every proof below and fails unless each
# one passes. A proof is a .sby file and one of its tasks.

FORMAL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(FORMAL_DIR)/../../build/formal
OUT := $(abspath $(BUILD))

# Wall-clock limit of one proof, in seconds
PROOF_TIME_LIMIT ?= 900

# Proofs run side by side, the longest first
FORMAL_JOBS ?= $(shell nproc)
MAKEFLAGS += -j$(FORMAL_JOBS)

PROOFS := \
  nhn_ctr_ser.order \
  nhn_ctr_ser.reach \
  nhn_err_unit.account \
  nhn_txn.lines \
  nhn_trk_supply.pool \
  nhn_trk_grant.bound \
  nhn_trk_supply.order \
  nhn_txn.reach \
  nhn_err_unit.unique \
  nhn_trk_grant.reach \
  nhn_credit.slots \
  nhn_credit.reach \
  nhn_trk_supply.reach \
  nhn_err_unit.reach

RESULTS := $(addprefix $(OUT)/,$(addsuffix .result,$(PROOFS)))

.PHONY: all clean FORCE
.DELETE_ON_ERROR:

all: $(RESULTS)
	@echo "Formal proofs:"
	@cat $(RESULTS)
	@if grep -qv ' PASS ' $(RESULTS); then \
	  echo "formal: FAILED, logs in $(OUT)"; exit 1; \
	fi
	@echo "formal: $(words $(PROOFS)) proofs passed"

# Run one task, then note its result, kind of proof and time. A proof that
# fails, stays undecided or runs out of time is written as FAIL.
$(OUT)/%.result: FORCE
	@mkdir -p $(OUT)
	@file=$(basename $*); task=$(subst .,,$(suffix $*)); \
	work=$(OUT)/$${file}_$${task}; \
	echo "formal: $$file $$task ..."; \
	start=$$(date +%s); \
	timeout $(PROOF_TIME_LIMIT) sby -f -d $$work $(FORMAL_DIR)/$$file.sby $$task \
	  > $(OUT)/$*.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^mode *//p' $$work/config.sby 2>/dev/null | head -n 1); \
	depth=$$(sed -n 's/^depth *//p' $$work/config.sby 2>/dev/null | head -n 1); \
	case $$mode in \
	  bmc) kind="bounded, depth $$depth" ;; \
	  prove) kind="unbounded, k-induction from depth $$depth" ;; \
	  cover) kind="cover, reached within depth $$depth" ;; \
	  *) kind="$$mode" ;; \
	esac; \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(OUT)/$*.log; then verdict=PASS; \
	else verdict=FAIL; fi; \
	printf '  %-28s %s %4d s  %s\n' "$$file $$task" "$$verdict" $$seconds "$$kind" \
	  > $@; \
	cat $@; \
	if [ $$verdict = FAIL ]; then tail -n 20 $(OUT)/$*.log; fi

clean:
	rm -rf $(OUT)

FORCE:

# Protocol and pipeline models

BUILD ?= ../../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LDLIBS ?= -lpthread
THREADS ?= 2

# Each run is a model with some constants set over the defaults in its file.
# A second start state lets two small runs share one checker, because the
# compiler takes longer over a checker than most searches do. Make builds
# every checker and then starts the searches in this order, longest first
RUNS := coherence-three coherence-recovery coherence-timeout-init coherence-late pipeline-four pipeline-deep

coherence-three.model := coherence
coherence-three.set := MaxRequests=4
coherence-timeout-init.model := coherence
coherence-timeout-init.set := NumCores=2 MaxTimeouts=2 MaxRequests=3 CoverTimeouts=true \
  SecondRequests=2 SecondInits=1 SecondMutes=1 CoverInit=true
coherence-recovery.model := coherence
coherence-recovery.set := NumCores=2 Recovery=true LostEntries=true MaxTimeouts=1 MaxRequests=3 \
  CoverRecovery=true
coherence-late.model := coherence
coherence-late.set := NumCores=1 MaxTimeouts=1 MaxRequests=5 CoverLate=true
pipeline-four.model := pipeline
pipeline-four.set :=
pipeline-deep.model := pipeline
pipeline-deep.set := NumTrackers=3 MaxRequests=5

.PHONY: all clean $(RUNS)
.SECONDARY:
.SECONDEXPANSION:

# Build and search THREADS runs at a time, each on one thread. The liveness
# check at the end of a search runs on one thread whatever the count, so
# runs side by side keep every thread busy where one run at a time on all
# threads would leave the others idle
all:
	@$(MAKE) --no-print-directory -j $(THREADS) -k $(RUNS)
	@echo "model: every run passed"

# Set the run's constants, and fail if one of them is not in the model
$(BUILD)/%.m: $$($$*.model).m Makefile
	@mkdir -p $(BUILD)
	@cp $< $@.tmp
	@for pair in $($*.set); do \
	  name=$${pair%%=*}; value=$${pair#*=}; \
	  sed -i "s/^  $$name: .*;/  $$name: $$value;/" $@.tmp; \
	  grep -q "^  $$name: $$value;" $@.tmp || { echo "$*: no constant $$name"; exit 1; }; \
	done
	@mv $@.tmp $@

# Leave the states unpacked, which searched about a tenth faster for a few
# tens of megabytes more
$(BUILD)/%: $(BUILD)/%.m
	@echo "$*: building the checker ..."
	@$(RUMUR) --quiet --colour off --pack-state off --threads 1 --output $@.c $<
	@$(CC) $(CFLAGS) -o $@ $@.c $(LDLIBS)

# Run the verifier, and pass only a search that finished without an error
$(RUNS): %: $(BUILD)/%
	@echo "$*: checking with $(or $($*.set),the constants in $($*.model).m) ..."
	@start=$$(date +%s); \
	if $(abspath $<) > $<.log 2>&1 && grep -q "No error found" $<.log && \
	   grep -qE "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired" $<.log; then \
	  echo "$*: passed, $$(grep -oE '[0-9]+ states' $<.log | tail -1) in $$(( $$(date +%s) - start )) s"; \
	else \
	  grep -A2 "error trace for" $<.log; \
	  echo "$*: FAILED, log in $<.log"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)

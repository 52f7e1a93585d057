# Tool commands of the make targets
#
# Each command is a make function. Its arguments are, where used: $(1) the
# macros to define, $(2) the file list, $(3) the top module.

# Lint, and the reset rule again with assertions left out. $(4) is the
# Verilator waiver file.
LINT_VERILATOR = verilator --lint-only -Wall --top-module $(3) \
  $(addprefix +define+,$(1)) $(4) -F $(2)
LINT_RESETS = verilator --lint-only -Wall -Wno-lint -Wno-style \
  -Wwarn-SYNCASYNCNET --top-module $(3) $(addprefix +define+,$(1) NHN_NO_ASSERT) -F $(2)
LINT_SLANG = slang -Werror --top $(3) $(addprefix -D,$(1)) -F $(2)
PARSE_CHECK = slang -q --top $(3) $(addprefix -D,$(1)) -F $(2)

# Synthesis lint. It refuses latches, loops, undriven and multiply driven nets
# and what it would have to guess, such as an empty module. $(4) lists the
# macro models, which are read as trusted library cells.
ELAB = gatesyn --no-guess lint --rules chip --no-latches --top $(3) \
  $(addprefix -D,$(1)) $(addprefix --ours ,$(4)) -F $(2)

# Unit and top-level tests
TEST_RUNNER = tools/run_tests.sh

# Synthesis: $(4) the SDC, $(5) the output folder, $(6) the purpose (timing
# or layout, see synth.tcl)
SYNTH_THREADS ?= $(shell nproc)
SYNTH = SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl $(3) $(2) $(4) $(5) $(6) $(1)

# Layout by the OpenROAD flow scripts with laypnr in OpenROAD's place: $(3)
# the top, $(4) its netlist, $(5) the SDC, $(6) the flow's configuration and
# $(7) its work folder. The netlist and SDC names must be absolute.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(6)) WORK_HOME=$(abspath $(7)) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) \
  PNR_TOP=$(3) PNR_NETLIST=$(abspath $(4)) PNR_SDC=$(abspath $(5))

# Equivalence of a routed netlist with the RTL, both at the layout size: $(4)
# the netlist, $(5) the folder of the synthesis stages, $(6) the work folder
PROVE = tools/prove.sh $(3) $(2) $(4) $(5) $(6) $(1)

# Line, branch and covergroup coverage: build the testbench files $(4) into
# folder $(5) with $(6) compile jobs. IMPURE is turned off because the
# testbench's tasks, kept out of line, reach the testbench's clock and agents
# by hierarchical names. The C++ is split into small functions and files so
# that each compiles in bounded time and memory, without optimization.
COVERAGE_BUILD = verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE -CFLAGS -O0 --output-split 20000 \
  --output-split-cfuncs 2000 --top-module $(3) $(addprefix +define+,$(1)) -j $(6) \
  -F $(2) -F $(4) -Mdir $(5) -o sim

# Merge the data files $(2) into $(1)
COVERAGE_MERGE = verilator_coverage --write $(1) $(2)

# Write the data files $(2) as $(1) and keep the RTL files, less the patterns
# $(4), in $(3)
COVERAGE_INFO = verilator_coverage --write-info $(1) $(2) && \
  lcov --quiet --rc branch_coverage=1 --ignore-errors unused \
    --extract $(1) 'rtl/*' '*/rtl/*' --output-file $(3) && \
  { [ -z "$(strip $(4))" ] || lcov --quiet --rc branch_coverage=1 --ignore-errors unused \
      --remove $(3) $(4) --output-file $(3); }

COVERAGE_SUMMARY = lcov --rc branch_coverage=1 --summary $(1)

# Formatting
FORMAT = verible-verilog-format --inplace
FORMAT_CHECK = verible-verilog-format --verify --inplace

# Gate-level simulation of a netlist $(4) with the ASAP7 cell models and no
# timing, from unknown register values, running test $(5) of the testbench
# files $(2) with top $(3)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = poppy sim --timescale 1ns/1ps -nospecify $(addprefix +define+,$(1)) -F $(2) $(GATE_CELLS) $(4) \
  --top $(3) --seed 1 +test=$(5)

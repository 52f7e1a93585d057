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

# Synthesis and timing: $(4) the SDC, $(5) the output folder
SYNTH = gatesyn tools/synth.tcl $(3) $(2) $(4) $(5) $(1)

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

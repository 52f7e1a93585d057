#!/usr/bin/env bash
# Equivalence of a routed netlist with the RTL
#
# Arguments: top module, file list, netlist, folder of the synthesis stages,
# work folder, then the macros to define. eqcheck refuses inputs in its
# working folder and paths through symbolic links, so the inputs are copied
# into a folder below the real work folder.

set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
shift 5
defines=("$@")

if [ -z "${FLOW_HOME:-}" ]; then
  echo "ERROR: FLOW_HOME must name the OpenROAD flow folder that holds platforms/asap7"
  exit 2
fi
for path in "$file_list" "$netlist" "$stages"; do
  if [ ! -e "$path" ]; then
    echo "ERROR: $path is missing"
    exit 2
  fi
done

# Slow-corner cells and the RAM macros, the same as synthesis reads
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
macro_list=$(dirname "$0")/../rtl/macros/macros.f
if [ ! -f "$macro_list" ]; then
  echo "ERROR: $macro_list is missing"
  exit 2
fi
for macro in $(grep -o '^fake[a-z0-9_]*' "$macro_list"); do
  libs+=("$lib_dir/$macro.lib")
done

# Copy the inputs below the work folder
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$(realpath "$stages")" "$work/in/stages"

# Write the reference from the RTL
echo "prove: writing the reference of $top"
gatesyn ref --top "$top" $(printf -- '--lib %s ' "${libs[@]}") \
  $(printf -- '-D %s ' "${defines[@]}") --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" -F "$file_list"

# Prove the netlist against it
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 3600
JOB
echo "prove: checking the netlist of $top against the reference"
cd "$work"
status=0
eqcheck --config job.yaml || status=$?
case $status in
  0) echo "prove: $top is equivalent to its RTL" ;;
  1) echo "prove: FAILED, $top differs from its RTL (see $work/report.json)" ;;
  2) echo "prove: FAILED, no answer for $top within the budget" ;;
  *) echo "prove: FAILED, eqcheck ended with $status" ;;
esac
exit $status

#!/usr/bin/env bash
# Run the top-level tests on the coverage build
#
# Usage: run.sh SIM OUT_DIR JOBS TIME_LIMIT LIST_DIR...
# Each tests.list line whose top is tb_top and that defines no macro runs
# once on SIM with its seed and plusargs and writes OUT_DIR/NAME.dat. Lines
# that define a macro need a build of their own and are listed as not run.
# COVERAGE_ONLY, a regular expression, keeps only the tests it matches.

set -u -o pipefail

sim=$1
out=$2
jobs=$3
time_limit=$4
shift 4

mkdir -p "$out"
rm -f "$out"/*.dat "$out"/*.log "$out"/*.result

lines=()
skipped=()
for dir in "$@"; do
  while read -r name top seed expect extra; do
    [[ -z ${name:-} || $name == '#'* ]] && continue
    [[ $top == tb_top ]] || continue
    if [[ " $extra " == *" +define+"* ]]; then
      skipped+=("$name")
      continue
    fi
    if [[ -n ${COVERAGE_ONLY:-} && ! $name =~ ${COVERAGE_ONLY} ]]; then
      skipped+=("$name")
      continue
    fi
    lines+=("$name|$seed|$expect|$extra")
  done < "$dir/tests.list"
done
echo "coverage: running ${#lines[@]} tests on $jobs jobs, ${#skipped[@]} not run: ${skipped[*]}"

# One test: the simulator's random state and a cycle watchdog stand in for the
# simulator's own two-state start, which the random-state word asks for
run_one() {
  local name=$1 seed=$2 expect=$3 extra=$4 words=() word status verdict start
  for word in $extra; do
    case $word in
      random-state:*) ;;
      *) words+=("$word") ;;
    esac
  done
  start=$(date +%s)
  timeout "$time_limit" "$sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/$name.dat" "${words[@]}" > "$out/$name.log" 2>&1
  status=$?
  if ((status == 0)) && grep -qx 'TEST PASSED' "$out/$name.log" &&
    ! grep -q 'TEST FAILED' "$out/$name.log"; then
    verdict=passed
  else
    verdict=failed
    rm -f "$out/$name.dat"
  fi
  case $expect/$verdict in
    pass/passed) label=PASS ;;
    pass/failed) label=FAIL ;;
    known-fail/failed) label=KNOWN-FAIL ;;
    known-fail/passed) label=FIXED ;;
  esac
  echo "$label" > "$out/$name.result"
  printf 'coverage: %-10s %-32s %5d s\n' "$label" "$name" $(($(date +%s) - start))
}
export -f run_one
export sim out time_limit

printf '%s\n' "${lines[@]}" | tr '|' '\t' |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d <<< "{}"; run_one "$a" "$b" "$c" "$d"'

failed=$(grep -lx FAIL "$out"/*.result 2> /dev/null | wc -l)
known=$(grep -lx KNOWN-FAIL "$out"/*.result 2> /dev/null | wc -l)
data=$(ls "$out"/*.dat 2> /dev/null | wc -l)
echo "coverage: ${#lines[@]} tests, $failed failed, $known known failures, $data with coverage data"
((data > 0)) || { echo "coverage: no coverage data"; exit 1; }
((failed == 0))

#!/usr/bin/env bash
# Run every line of every dv/**/tests.list with the simulator
#
# A line reads: <name> <top module> <seed> <pass|known-fail> [words ...]
# The extra words go to the simulator's command line (plusargs, or +define+
# for a build of its own), except random-state:MODULE, which starts that
# module's flops from random values drawn from the test's seed. A test passes
# when the simulator exits 0 and its log holds the line TEST PASSED and no
# TEST FAILED.

set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${TEST_OUT:-$root/build/test}
jobs=${TEST_JOBS:-$(nproc)}
time_limit=${TEST_TIME_LIMIT:-300}
cache=$out/cache
cache_option="--cache $cache"
[[ ${TEST_CACHE:-1} == 0 ]] && cache_option=

cd "$root" || exit 2
mkdir -p "$out" "$cache"
rm -f "$out"/*.log "$out"/*.result

# Gather and check every line before running any
problems=0
lines=()
declare -A seen
# TEST_LISTS names other lists to run instead of every dv/**/tests.list
if [[ -n ${TEST_LISTS:-} ]]; then
  read -r -a lists <<< "$TEST_LISTS"
else
  mapfile -t lists < <(find dv -name tests.list | sort)
fi
for list in "${lists[@]}"; do
  dir=$(dirname "$list")
  if [[ ! -f $dir/files.f ]]; then
    echo "ERROR: $list has no $dir/files.f"
    problems=$((problems + 1))
    continue
  fi
  while read -r file; do
    case $file in '' | '#'* | -* | +*) continue ;; esac
    if [[ ! -f $dir/$file ]]; then
      echo "ERROR: $dir/files.f names $file, which does not exist"
      problems=$((problems + 1))
    fi
  done < "$dir/files.f"
  number=0
  while read -r name top seed expect extra; do
    number=$((number + 1))
    [[ -z ${name:-} || $name == '#'* ]] && continue
    if [[ -z ${top:-} || ! ${seed:-} =~ ^[0-9]+$ || ! ${expect:-} =~ ^(pass|known-fail)$ ]]; then
      echo "ERROR: $list:$number: cannot read '$name $top $seed $expect'"
      problems=$((problems + 1))
      continue
    fi
    if [[ -n ${seen[$name]:-} ]]; then
      echo "ERROR: $list:$number: test name $name also in ${seen[$name]}"
      problems=$((problems + 1))
      continue
    fi
    seen[$name]=$list
    [[ -n ${TEST_ONLY:-} && ! $name =~ ${TEST_ONLY} ]] && continue
    lines+=("$name|$dir|$top|$seed|$expect|$extra")
  done < "$list"
done
if ((${#lines[@]} == 0)); then
  echo "ERROR: no tests found under dv/"
  problems=$((problems + 1))
fi
total=${#lines[@]}
echo "Running $total tests on $jobs jobs, logs in ${out#"$root"/}"

# One test: simulate, judge the log, print a progress line
run_one() {
  local name=$1 dir=$2 top=$3 seed=$4 expect=$5 extra=$6
  local log=$out/$name.log start end status verdict
  start=$(date +%s.%N)
  # A word random-state:MODULE starts MODULE's flops from random values
  local words=() word
  for word in $extra; do
    case $word in
      random-state:*) words+=("--two-state=random:$seed" "--two-state-module" "${word#random-state:}") ;;
      *) words+=("$word") ;;
    esac
  done
  extra=${words[*]}
  # shellcheck disable=SC2086
  timeout "$time_limit" poppy sim $cache_option --threads 1 --build-threads "${TEST_BUILD_THREADS:-2}" --timescale 1ns/1ps \
    -F rtl/nhn.f -F "$dir/files.f" --top "$top" --seed "$seed" $extra > "$log" 2>&1
  status=$?
  end=$(date +%s.%N)
  if ((status == 0)) && grep -qx 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    verdict=pass
  elif ((status == 124)); then
    verdict=fail
    echo "TEST FAILED: wall-clock limit of $time_limit s" >> "$log"
  else
    verdict=fail
  fi
  case $expect/$verdict in
    pass/pass) label=PASS ;;
    pass/fail) label=FAIL ;;
    known-fail/fail) label=KNOWN-FAIL ;;
    known-fail/pass) label=FIXED ;;
  esac
  echo "$label" > "$out/$name.result"
  printf '%-10s %-32s %6.1f s  exit %d\n' "$label" "$name" \
    "$(awk "BEGIN { print $end - $start }")" "$status"
}
export -f run_one
export out cache_option time_limit

printf '%s\n' "${lines[@]}" | tr '|' '\t' |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d e f <<< "{}"; run_one "$a" "$b" "$c" "$d" "$e" "$f"'

# Summary
passed=0
failed=0
known=0
missing=0
failures=()
known_list=()
for line in "${lines[@]}"; do
  name=${line%%|*}
  result=$(cat "$out/$name.result" 2>/dev/null || echo MISSING)
  case $result in
    PASS | FIXED) passed=$((passed + 1)) ;;
    KNOWN-FAIL) known=$((known + 1)); known_list+=("$name") ;;
    FAIL) failed=$((failed + 1)); failures+=("$name") ;;
    *) missing=$((missing + 1)); failed=$((failed + 1)); failures+=("$name (no result)") ;;
  esac
done
((known > 0)) && echo "Known failures ($known): ${known_list[*]}"
((failed > 0)) && echo "Failed: ${failures[*]}"
((problems > 0)) && echo "Test lists have $problems problems"
echo "$passed passed, $failed failed"
((failed == 0 && problems == 0))

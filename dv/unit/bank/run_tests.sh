#!/usr/bin/env bash
# Runs the bank unit tests and fails on any failure not listed as a known issue
set -u

build_dir=$1
builds=$2
directed_tests=$3
directed_seeds=$4
random_tests=$5
random_seeds=$6
known_issues=$7
jobs=$8

runs=()
for build in $builds; do
  for test in $directed_tests; do
    for seed in $directed_seeds; do runs+=("$build $test $seed"); done
  done
  for test in $random_tests; do
    for seed in $random_seeds; do runs+=("$build $test $seed"); done
  done
done

run_one() {
  local build=$1 test=$2 seed=$3
  local log="$build_dir/$build/logs/${test}_${seed}.log"
  local coverage=()
  mkdir -p "$build_dir/$build/logs"
  # Coverage runs name their data file, the coverage report checks it is there
  if [ -n "${COVERAGE_DIR:-}" ]; then
    coverage=("+verilator+coverage+file+$COVERAGE_DIR/bank.$build.$test.$seed.dat")
    echo "bank-$build $test $seed $COVERAGE_DIR/bank.$build.$test.$seed.dat" \
      >> "$COVERAGE_DIR/runs-bank.txt"
  fi
  timeout 900 "$build_dir/$build/Vfl2_tb_bank" "+test=$test" "+seed=$seed" \
    "+verilator+seed+$seed" "+verilator+rand+reset+2" "${coverage[@]}" > "$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED $test seed=$seed" "$log"; then
    echo "PASS $build $test $seed"
  else
    echo "FAIL $build $test $seed"
  fi
}
export -f run_one
export build_dir COVERAGE_DIR

results=$(printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}')

# A known issue is a line "<test> <build or all> <reason>"
unexpected=0
declare -A known_failed
while read -r verdict build test seed; do
  known=$(grep -E "^${test}[[:space:]]+(${build}|all)[[:space:]]" "$known_issues" 2>/dev/null | head -1)
  if [ "$verdict" = PASS ]; then
    echo "PASS  $build $test seed $seed"
  elif [ -n "$known" ]; then
    echo "KNOWN $build $test seed $seed"
    known_failed["$build $test"]=1
  else
    echo "FAIL  $build $test seed $seed, see $build_dir/$build/logs/${test}_${seed}.log"
    unexpected=1
  fi
done < <(printf '%s\n' "$results" | sort -k2,2 -k3,3 -k4,4n)

# Listed tests that passed on every seed
for build in $builds; do
  for test in $directed_tests $random_tests; do
    if grep -qE "^${test}[[:space:]]+(${build}|all)[[:space:]]" "$known_issues" 2>/dev/null &&
      [ -z "${known_failed["$build $test"]:-}" ]; then
      echo "NOTE  $build $test passes on every seed but is listed in $known_issues"
    fi
  done
done

for build in $builds; do
  grep -h "^MEASURE" "$build_dir/$build"/logs/*.log 2>/dev/null | sort | uniq -c |
    sed "s/^ *\([0-9]*\) \(.*\)/  $build \2 (\1 runs)/"
done
exit $unexpected

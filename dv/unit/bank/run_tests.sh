#!/usr/bin/env bash
# Runs one bank unit test, or reports on the runs and fails on any failure not listed as a
# known issue
set -u

# run <build dir> <build> <test>.<seed> <time-out> <coverage 0 or 1>
run_one() {
  local build_dir=$1 build=$2 name=$3 timeout=$4 coverage=$5
  local test=${name%.*} seed=${name##*.}
  local log="$build_dir/$build/logs/$name.log"
  local result="$build_dir/$build/results/$name"
  local plusargs=()
  mkdir -p "$build_dir/$build/logs" "$build_dir/$build/results"
  if [ "$coverage" = 1 ]; then
    mkdir -p "$build_dir/$build/coverage"
    rm -f "$build_dir/$build/coverage/$name.dat"
    plusargs=("+verilator+coverage+file+$build_dir/$build/coverage/$name.dat")
  fi
  local TIMEFORMAT="%R %U %S" status seconds
  seconds=$( { time timeout "$timeout" "$build_dir/$build/Vfl2_tb_bank" "+test=$test" \
    "+seed=$seed" "+verilator+seed+$seed" "+verilator+rand+reset+2" "${plusargs[@]}" \
    > "$log" 2>&1; } 2>&1 )
  status=$?
  echo "$seconds" > "$result.time"
  if [ $status -eq 0 ] && grep -q "^TEST PASSED $test seed=$seed" "$log"; then
    echo PASS > "$result"
  elif [ $status -eq 124 ]; then
    echo "TIMEOUT after $timeout s" > "$result"
  else
    echo FAIL > "$result"
  fi
}

# report <build dir> <known issues> <build>/<test>.<seed> ...
report() {
  local build_dir=$1 known_issues=$2
  shift 2
  local unexpected=0 run build name test seed verdict known
  declare -A known_failed
  for run in "$@"; do
    build=${run%%/*} name=${run#*/}
    test=${name%.*} seed=${name##*.}
    verdict=$(cat "$build_dir/$build/results/$name" 2>/dev/null || echo "NO RESULT")
    known=$(grep -E "^${test}[[:space:]]+(${build}|all)[[:space:]]" "$known_issues" 2>/dev/null | head -1)
    if [ "$verdict" = PASS ]; then
      echo "PASS  $build $test seed $seed"
    elif [ -n "$known" ]; then
      echo "KNOWN $build $test seed $seed"
      known_failed["$build $test"]=1
    else
      echo "FAIL  $build $test seed $seed ($verdict), see $build_dir/$build/logs/$name.log"
      unexpected=1
    fi
  done

  # Listed tests that passed on every seed
  for run in "$@"; do
    build=${run%%/*} name=${run#*/}
    test=${name%.*}
    if grep -qE "^${test}[[:space:]]+(${build}|all)[[:space:]]" "$known_issues" 2>/dev/null &&
      [ -z "${known_failed["$build $test"]:-}" ]; then
      echo "NOTE  $build $test passes on every seed but is listed in $known_issues"
      known_failed["$build $test"]=1
    fi
  done

  for build in $(printf '%s\n' "$@" | cut -d/ -f1 | sort -u); do
    for run in "$@"; do
      [ "${run%%/*}" = "$build" ] && cat "$build_dir/$build/logs/${run#*/}.log" 2>/dev/null
    done | grep "^MEASURE" | sort | uniq -c |
      sed "s/^ *\([0-9]*\) \(.*\)/  $build \2 (\1 runs)/"
  done
  local cpu
  cpu=$(for run in "$@"; do cat "$build_dir/${run%%/*}/results/${run#*/}.time" 2>/dev/null; done |
    awk '{total += $2 + $3} END {printf "%.1f", total / 60}')
  echo "$# runs, $cpu min of simulator CPU time"
  return $unexpected
}

case "${1:-}" in
  run) shift; run_one "$@" ;;
  report) shift; report "$@" ;;
  *) echo "usage: $0 run|report ..." >&2; exit 2 ;;
esac

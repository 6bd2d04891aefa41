#!/usr/bin/env bash
set -u

usage() {
  echo "usage: $0 [VAR=value ...] SIMULATOR TEST_LIST LOG_DIR [KNOWN_FAIL_LIST] [-- ...]" >&2
  exit 2
}

# SUITES
# Each group of arguments up to a -- is one list on one simulator. COVERAGE_DIR and
# TEST_TIME_LIMIT in front of a group set them for that list alone, over the environment.
sims=()
lists=()
logs=()
knowns=()
coverages=()
limits=()
jobs=${TEST_JOBS:-$(nproc)}
while [ $# -gt 0 ]; do
  coverage_dir=${COVERAGE_DIR:-}
  time_limit=${TEST_TIME_LIMIT:-300}
  while [[ "${1:-}" == *=* ]]; do
    case "$1" in
      COVERAGE_DIR=*) coverage_dir=${1#*=} ;;
      TEST_TIME_LIMIT=*) time_limit=${1#*=} ;;
      *) usage ;;
    esac
    shift
  done
  [ $# -ge 3 ] || usage
  known=
  [ $# -ge 4 ] && [ "$4" != -- ] && known=$4
  if [ ! -x "$1" ]; then
    echo "simulator $1 not found" >&2
    exit 2
  fi
  if [ ! -f "$2" ]; then
    echo "test list $2 not found" >&2
    exit 2
  fi
  mkdir -p "$3"
  [ -z "$coverage_dir" ] || mkdir -p "$coverage_dir"
  sims+=("$1")
  lists+=("$2")
  logs+=("$3")
  knowns+=("$known")
  coverages+=("$coverage_dir")
  limits+=("$time_limit")
  shift 3
  [ -n "$known" ] && shift
  if [ $# -gt 0 ]; then
    [ "$1" = -- ] || usage
    shift
  fi
done
[ ${#sims[@]} -gt 0 ] || usage

is_known() {
  local known=$1
  [ -n "$known" ] && [ -f "$known" ] || return 1
  grep -v '^[[:space:]]*#' "$known" | awk -v n="$2" -v s="$3" \
    '($1 == n && (NF == 1 || $2 == s)) { found = 1 } END { exit !found }'
}

# One test: its log, then one verdict line in a result file beside it.
run_one() {
  local suite=$1 name=$2 seed=$3 extra=$4
  local sim=${sims[$suite]} log_dir=${logs[$suite]} known=${knowns[$suite]}
  local coverage_dir=${coverages[$suite]} time_limit=${limits[$suite]}
  local log="$log_dir/${name}_${seed}.log"
  local start status seconds verdict reason coverage=
  # one data file per test, because tests run side by side
  if [ -n "$coverage_dir" ]; then
    coverage="+verilator+coverage+file+$coverage_dir/${name}_${seed}.dat"
    rm -f "$coverage_dir/${name}_${seed}.dat"
  fi
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$time_limit" "$sim" +TEST="$name" +SEED="$seed" $extra $coverage > "$log" 2>&1 < /dev/null
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q "^PASS $name seed $seed\$" "$log" && ! grep -q "^FAIL" "$log"; then
    verdict=PASS
    is_known "$known" "$name" "$seed" && verdict="PASS (listed as known failure)"
  else
    reason=$(grep -m1 -E "ERROR|^FAIL|%Error|Assertion" "$log" | cut -c1-150)
    [ $status -eq 124 ] && reason="time limit of $time_limit s"
    [ -z "$reason" ] && reason="exit status $status, no PASS line"
    if is_known "$known" "$name" "$seed"; then
      verdict="FAIL (known): $reason"
    else
      verdict="FAIL: $reason"
    fi
  fi
  printf '%-20s %6s %4ss  %s\n' "$name" "$seed" "$seconds" "$verdict" > "$log_dir/${name}_${seed}.result"
  echo "$verdict" > "$log_dir/${name}_${seed}.verdict"
}

# RUN
# Every list runs from one pool of jobs, and the verdicts are printed list by list in list
# order. Tests named in TEST_FIRST start before the rest, in the order named, because a
# long test started last leaves the other jobs idle at the end.
entries=()
for suite in "${!sims[@]}"; do
  while read -r name seed extra; do
    case "$name" in
      '' | \#*) continue ;;
    esac
    rm -f "${logs[$suite]}/${name}_${seed}.result" "${logs[$suite]}/${name}_${seed}.verdict"
    entries+=("$suite $name $seed $extra")
  done < "${lists[$suite]}"
done

order=()
for first in ${TEST_FIRST:-}; do
  for entry in "${entries[@]}"; do
    read -r suite name seed extra <<< "$entry"
    [ "$name" = "$first" ] && order+=("$entry")
  done
done
for entry in "${entries[@]}"; do
  read -r suite name seed extra <<< "$entry"
  [[ " ${TEST_FIRST:-} " == *" $name "* ]] || order+=("$entry")
done

for entry in "${order[@]}"; do
  read -r suite name seed extra <<< "$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$suite" "$name" "$seed" "$extra" &
done
wait

# REPORT
passed=0
failed=0
unexpected=0
for suite in "${!sims[@]}"; do
  [ ${#sims[@]} -eq 1 ] || echo "${sims[$suite]} ${lists[$suite]}"
  for entry in "${entries[@]}"; do
    read -r entry_suite name seed extra <<< "$entry"
    [ "$entry_suite" = "$suite" ] || continue
    result="${logs[$suite]}/${name}_${seed}.result"
    if [ ! -f "$result" ]; then
      printf '%-27s FAIL: no result\n' "${name}_${seed}"
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
      continue
    fi
    cat "$result"
    case "$(cat "${logs[$suite]}/${name}_${seed}.verdict")" in
      PASS*) passed=$((passed + 1)) ;;
      "FAIL (known)"*) failed=$((failed + 1)) ;;
      *)
        failed=$((failed + 1))
        unexpected=$((unexpected + 1))
        ;;
    esac
  done
done

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]

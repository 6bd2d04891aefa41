#!/usr/bin/env bash
set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 SIMULATOR TEST_LIST LOG_DIR [KNOWN_FAIL_LIST]" >&2
  exit 2
fi

sim=$1
list=$2
log_dir=$3
known=${4:-}
time_limit=${TEST_TIME_LIMIT:-300}
jobs=${TEST_JOBS:-$(nproc)}
coverage_dir=${COVERAGE_DIR:-}

if [ ! -x "$sim" ]; then
  echo "simulator $sim not found" >&2
  exit 2
fi
if [ ! -f "$list" ]; then
  echo "test list $list not found" >&2
  exit 2
fi
mkdir -p "$log_dir"
[ -z "$coverage_dir" ] || mkdir -p "$coverage_dir"

is_known() {
  [ -n "$known" ] && [ -f "$known" ] || return 1
  grep -v '^[[:space:]]*#' "$known" | awk -v n="$1" -v s="$2" \
    '($1 == n && (NF == 1 || $2 == s)) { found = 1 } END { exit !found }'
}

# One test: its log, then one verdict line in a result file beside it.
run_one() {
  local name=$1 seed=$2 extra=$3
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
  seconds=$(( $(date +%s) - start ))
  if [ $status -eq 0 ] && grep -q "^PASS $name seed $seed\$" "$log" && ! grep -q "^FAIL" "$log"; then
    verdict=PASS
    is_known "$name" "$seed" && verdict="PASS (listed as known failure)"
  else
    reason=$(grep -m1 -E "ERROR|^FAIL|%Error|Assertion" "$log" | cut -c1-150)
    [ $status -eq 124 ] && reason="time limit of $time_limit s"
    [ -z "$reason" ] && reason="exit status $status, no PASS line"
    if is_known "$name" "$seed"; then
      verdict="FAIL (known): $reason"
    else
      verdict="FAIL: $reason"
    fi
  fi
  printf '%-20s %6s %4ss  %s\n' "$name" "$seed" "$seconds" "$verdict" > "$log_dir/${name}_${seed}.result"
  echo "$verdict" > "$log_dir/${name}_${seed}.verdict"
}

# RUN
# Tests run side by side, and the verdicts are printed in list order. Tests named in
# TEST_FIRST start before the rest, because a long test started last leaves the other jobs
# idle at the end of the list.
first=" ${TEST_FIRST:-} "
order=()
entries=()
while read -r name seed extra; do
  case "$name" in
    '' | \#*) continue ;;
  esac
  rm -f "$log_dir/${name}_${seed}.result" "$log_dir/${name}_${seed}.verdict"
  order+=("${name}_${seed}")
  entries+=("$name $seed $extra")
done < "$list"

for pass in first rest; do
  for entry in "${entries[@]}"; do
    read -r name seed extra <<< "$entry"
    if [[ "$first" == *" $name "* ]]; then [ $pass = first ] || continue; else [ $pass = rest ] || continue; fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_one "$name" "$seed" "$extra" &
  done
done
wait

passed=0
failed=0
unexpected=0
for test in "${order[@]}"; do
  result="$log_dir/$test.result"
  if [ ! -f "$result" ]; then
    printf '%-27s FAIL: no result\n' "$test"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  cat "$result"
  case "$(cat "$log_dir/$test.verdict")" in
    PASS*) passed=$((passed + 1)) ;;
    "FAIL (known)"*) failed=$((failed + 1)) ;;
    *)
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
      ;;
  esac
done

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]

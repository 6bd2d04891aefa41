#!/bin/sh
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

if [ ! -x "$sim" ]; then
  echo "simulator $sim not found" >&2
  exit 2
fi
if [ ! -f "$list" ]; then
  echo "test list $list not found" >&2
  exit 2
fi
mkdir -p "$log_dir"

is_known() {
  [ -n "$known" ] && [ -f "$known" ] || return 1
  grep -v '^[[:space:]]*#' "$known" | awk -v n="$1" -v s="$2" \
    '($1 == n && (NF == 1 || $2 == s)) { found = 1 } END { exit !found }'
}

passed=0
failed=0
unexpected=0

while read -r name seed extra; do
  case "$name" in
    '' | \#*) continue ;;
  esac
  log="$log_dir/${name}_${seed}.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$time_limit" "$sim" +TEST="$name" +SEED="$seed" $extra > "$log" 2>&1 < /dev/null
  status=$?
  seconds=$(( $(date +%s) - start ))
  if [ $status -eq 0 ] && grep -q "^PASS $name seed $seed\$" "$log" && ! grep -q "^FAIL" "$log"; then
    passed=$((passed + 1))
    verdict=PASS
    is_known "$name" "$seed" && verdict="PASS (listed as known failure)"
  else
    failed=$((failed + 1))
    reason=$(grep -m1 -E "ERROR|^FAIL|%Error|Assertion" "$log" | cut -c1-150)
    [ $status -eq 124 ] && reason="time limit of $time_limit s"
    [ -z "$reason" ] && reason="exit status $status, no PASS line"
    if is_known "$name" "$seed"; then
      verdict="FAIL (known): $reason"
    else
      verdict="FAIL: $reason"
      unexpected=$((unexpected + 1))
    fi
  fi
  printf '%-20s %6s %4ss  %s\n' "$name" "$seed" "$seconds" "$verdict"
done < "$list"

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]

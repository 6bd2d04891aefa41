#!/usr/bin/env bash
# Applies mutants from the table to copies of rtl/ and runs the test named for each.
set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
out=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
time_limit=${MUTANT_TIME_LIMIT:-600}
verilator=${VERILATOR:-verilator}
tb_flags=${TB_FLAGS:?TB_FLAGS must come from the Makefile}
units=${*:-all}

mkdir -p "$out"

# One mutant: copy, apply, build, run, and a verdict line in its own folder.
run_one() {
  local id=$1 unit=$2 file=$4 line=$5 old=$6 new=$7 test=$8
  local dir="$out/$id" kind name seed now verdict status
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # APPLY
  now=$(sed -n "${line}p" "$dir/$file")
  if [ "$now" != "$old" ]; then
    line=$(grep -n -x -F -- "$old" "$dir/$file" | cut -d: -f1)
    if [ "$(echo "$line" | grep -c .)" != 1 ]; then
      echo "LINE GONE" > "$dir/verdict"
      return
    fi
  fi
  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/$file"

  # BUILD
  read -r kind name seed <<< "$test"
  local top tb_f params
  case "$kind" in
    lane) top=tb_sdl_lane tb_f=dv/unit/lane/lane_tb.f params= ;;
    dll_small) top=tb_sdl_dll tb_f=dv/unit/dll/dll_tb.f params=-GLARGE=0 ;;
    dll_large) top=tb_sdl_dll tb_f=dv/unit/dll/dll_tb.f params=-GLARGE=1 ;;
    top_small) top=sdl_tb_top tb_f=dv/tb.f params=-GBUILD_SMALL=1 ;;
    top_large) top=sdl_tb_top tb_f=dv/tb.f params=-GBUILD_SMALL=0 ;;
    *)
      echo "UNKNOWN TEST $kind" > "$dir/verdict"
      return
      ;;
  esac
  # shellcheck disable=SC2086
  if ! "$verilator" $tb_flags -j 1 -Mdir "$dir/obj" -F "$dir/rtl/sdl.f" -F "$tb_f" $params \
    --top-module "$top" -o Vsim > "$dir/build.log" 2>&1; then
    echo "NOT BUILT" > "$dir/verdict"
    return
  fi

  # RUN
  if [ "$kind" = lane ]; then
    timeout "$time_limit" "$dir/obj/Vsim" +SEED=1 > "$dir/run.log" 2>&1 < /dev/null
  else
    timeout "$time_limit" "$dir/obj/Vsim" +TEST="$name" +SEED="$seed" > "$dir/run.log" 2>&1 < /dev/null
  fi
  status=$?
  if [ $status -eq 124 ]; then
    verdict="TIME LIMIT"
  elif [ "$kind" = lane ] && [ $status -eq 0 ] && grep -q ", 0 failed" "$dir/run.log"; then
    verdict=SURVIVED
  elif [ "$kind" != lane ] && [ $status -eq 0 ] && grep -q "^PASS $name seed $seed\$" "$dir/run.log" &&
    ! grep -q "^FAIL" "$dir/run.log"; then
    verdict=SURVIVED
  elif grep -q "Assertion failed" "$dir/run.log"; then
    verdict="KILLED by an assertion"
  else
    verdict="KILLED by a test check"
  fi
  echo "$verdict" > "$dir/verdict"
}

# RUN THE SELECTED ROWS SIDE BY SIDE
ids=()
while IFS=$'\t' read -r id unit class file line old new test; do
  case "$id" in '#'* | id | '') continue ;; esac
  if [ "$units" != all ] && ! echo " $units " | grep -q " $unit "; then continue; fi
  ids+=("$id")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" &
done < "$table"
wait

# REPORT
bad=0
killed=0
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id/verdict" 2> /dev/null || echo "NO RESULT")
  row=$(awk -F'\t' -v i="$id" '$1 == i { print $2 "\t" $4 ":" $5 "\t" $8 }' "$table")
  note=""
  if [[ "$verdict" == KILLED* ]]; then
    killed=$((killed + 1))
  elif [ -f "$waived" ] && awk -F'\t' -v i="$id" '$1 == i { f = 1 } END { exit !f }' "$waived"; then
    note=" (waived, see $waived)"
  else
    bad=$((bad + 1))
  fi
  printf '%s\t%s\t%s%s\n' "$id" "$row" "$verdict" "$note"
done
echo "${#ids[@]} mutants, $killed killed, $bad neither killed nor waived"
[ ${#ids[@]} -gt 0 ] && [ $bad -eq 0 ]

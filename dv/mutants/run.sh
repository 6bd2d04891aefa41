#!/usr/bin/env bash
# Applies mutants from the table to copies of rtl/ and runs the test named for each.
set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
out=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
time_limit=${MUTANT_TIME_LIMIT:-600}
verilator=${VERILATOR:-verilator}
tb_flags=${TB_FLAGS:?TB_FLAGS must come from the Makefile}
units=${*:-all}

mkdir -p "$out"
out=$(cd "$out" && pwd)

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
    # The line has moved: the nearest copy of its text is taken.
    line=$(grep -n -x -F -- "$old" "$dir/$file" | cut -d: -f1 |
      awk -v n="$line" '{ d = $1 - n; if (d < 0) d = -d; if (best == "" || d < best) { best = d; at = $1 } }
        END { print at }')
    if [ -z "$line" ]; then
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
    mac_small) top=tb_sdl_mac tb_f=dv/unit/mac/mac_tb.f params=-GLARGE=0 ;;
    mac_large) top=tb_sdl_mac tb_f=dv/unit/mac/mac_tb.f params=-GLARGE=1 ;;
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
  if [ "$verdict" = SURVIVED ] && [ -f "$equivalent" ]; then
    local module
    module=$(awk -F'\t' -v i="$id" '$1 == i { print $2 }' "$equivalent")
    [ -n "$module" ] && verdict=$(prove_equivalent "$dir" "$module")
  fi
  echo "$verdict" > "$dir/verdict"
}

# A survivor listed as equivalent is compared with the original module by eqy.
prove_equivalent() {
  local dir=$1 module=$2
  cat > "$dir/equiv.eqy" << END
[gold]
read_slang -F $PWD/rtl/sdl.f --top $module
prep -top $module

[gate]
read_slang -F $dir/rtl/sdl.f --top $module
prep -top $module

[strategy sat]
use sat
depth 1
END
  if (cd "$dir" && timeout "$time_limit" eqy -f equiv.eqy > equiv.log 2>&1) &&
    grep -q "DONE (PASS" "$dir/equiv/logfile.txt" 2> /dev/null; then
    echo "EQUIVALENT (eqy)"
  else
    echo "SURVIVED (eqy found no equivalence)"
  fi
}

# RUN THE SELECTED ROWS SIDE BY SIDE
ids=()
while IFS=$'\t' read -r id unit class file line old new test; do
  case "$id" in '#'* | id | '') continue ;; esac
  if [ "$units" != all ] && ! echo " $units " | grep -q " $unit \| $id "; then continue; fi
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
  if [[ "$verdict" == KILLED* ]] || [[ "$verdict" == EQUIVALENT* ]]; then
    killed=$((killed + 1))
  elif [ -f "$waived" ] && awk -F'\t' -v i="$id" '$1 == i { f = 1 } END { exit !f }' "$waived"; then
    note=" (waived, see $waived)"
  else
    bad=$((bad + 1))
  fi
  printf '%s\t%s\t%s%s\n' "$id" "$row" "$verdict" "$note"
done
echo "${#ids[@]} mutants, $killed killed or shown equivalent, $bad neither killed, equivalent nor waived"
[ ${#ids[@]} -gt 0 ] && [ $bad -eq 0 ]

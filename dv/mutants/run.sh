#!/usr/bin/env bash
# Applies mutants from the table to copies of rtl/ and runs the test named for each.
set -u
cd "$(dirname "$0")/../.."
root=$PWD

table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
out=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
time_limit=${MUTANT_TIME_LIMIT:-1800}
verilator=${VERILATOR:-verilator}
tb_flags=${TB_FLAGS:?TB_FLAGS must come from the Makefile}
units=${*:-all}
tb_build=${TB_BUILD:-}
cc_flags=${TB_CC_FLAGS:-}

mkdir -p "$out"
out=$(cd "$out" && pwd)

# OBJECT CACHE
# Two copies differ in one line, so most of the C++ that Verilator writes for them is the
# same. Each copy is verilated from inside its folder with relative source paths, so that
# the generated files carry no folder name, and ccache keeps the objects under the output
# folder. The base build of each testbench fills the cache before its mutants start.
# Verilator would otherwise join its files into one unit per build job, and one changed
# line would then recompile half of the testbench, so each file is compiled on its own.
# The cache is not used when the copies start from the CI build (below).
reuse=0
[ -n "$tb_build" ] && [ -n "$cc_flags" ] && reuse=1
if [ $reuse = 1 ]; then
  caching=0
  output_groups=
elif [ "${MUTANT_CACHE:-1}" = 1 ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="$out/ccache"
  export CCACHE_BASEDIR="$out"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}
  ccache --zero-stats > /dev/null
  caching=1
  output_groups="--output-groups 0"
else
  [ "${MUTANT_CACHE:-1}" = 1 ] && echo "ccache not found, so every mutant is compiled in full"
  caching=0
  output_groups=
fi

# The testbench is copied once, so that every build of the run sees the same files.
rm -rf "$out/dv"
cp -r dv "$out/dv"

# TESTBENCHES
# Sets top, tb_f and params for a test kind, or fails for an unknown one.
testbench() {
  case "$1" in
    lane) top=tb_sdl_lane tb_f=dv/unit/lane/lane_tb.f params= ;;
    mlane_rx) top=tb_sdl_mlane_rx tb_f=dv/unit/lane/mlane_rx_tb.f params= ;;
    dll_small) top=tb_sdl_dll tb_f=dv/unit/dll/dll_tb.f params=-GLARGE=0 ;;
    dll_large) top=tb_sdl_dll tb_f=dv/unit/dll/dll_tb.f params=-GLARGE=1 ;;
    mac_small) top=tb_sdl_mac tb_f=dv/unit/mac/mac_tb.f params=-GLARGE=0 ;;
    mac_large) top=tb_sdl_mac tb_f=dv/unit/mac/mac_tb.f params=-GLARGE=1 ;;
    top_small) top=sdl_tb_top tb_f=dv/tb.f params=-GBUILD_SMALL=1 ;;
    top_large) top=sdl_tb_top tb_f=dv/tb.f params=-GBUILD_SMALL=0 ;;
    *) return 1 ;;
  esac
}

# The CI binary of a test kind under TB_BUILD, built by make tbs from the same rtl/.
ci_binary() {
  case "$1" in
    lane) echo "$tb_build/tb_lane/Vtb_sdl_lane" ;;
    mlane_rx) echo "$tb_build/tb_mlane_rx/Vtb_sdl_mlane_rx" ;;
    dll_small | dll_large | mac_small | mac_large) echo "$tb_build/tb_$1/Vtb_sdl_${1%_*}" ;;
    top_small) echo "$tb_build/tb_small/Vsdl_tb_top" ;;
    top_large) echo "$tb_build/tb_large/Vsdl_tb_top" ;;
  esac
}

# The list that make test runs on the CI binary of a test kind.
ci_list() {
  case "$1" in
    dll_small | dll_large) echo dv/unit/dll/dll.list ;;
    mac_small | mac_large) echo dv/unit/mac/mac.list ;;
    top_small) echo dv/tests/cases/small.list ;;
    top_large) echo dv/tests/cases/large.list ;;
    *) return 1 ;;
  esac
}

# A test that make test passed on the CI binary after it was built, from a list line
# without plusargs, is the base run already, so it is not run again.
passed_in_ci() {
  local kind=$1 name=$2 seed=$3 binary=$4 list verdict
  list=$(ci_list "$kind") || return 1
  verdict="$(dirname "$binary")/${name}_${seed}.verdict"
  [ "$verdict" -nt "$binary" ] && [ "$verdict" -nt "$list" ] && [[ "$(cat "$verdict")" == PASS* ]] &&
    awk -v n="$name" -v s="$seed" '$1 == n && $2 == s && NF == 2 { f = 1 } END { exit !f }' "$list"
}

# Unit testbenches without a test name run every case and count failures.
runs_all_cases() {
  [ "$1" = lane ] || [ "$1" = mlane_rx ]
}

# Builds the copy of rtl/ in a folder against the testbench of a test kind.
build_copy() {
  local dir=$1 kind=$2 build_jobs=${3:-1} top tb_f params
  testbench "$kind" || return 2
  # shellcheck disable=SC2086
  (cd "$dir" && "$verilator" $tb_flags -j "$build_jobs" $output_groups -Mdir obj -F rtl/sdl.f \
    -F "$out/$tb_f" $params --top-module "$top" -o Vsim) > "$dir/build.log" 2>&1
}

# CI BUILD REUSE
# With TB_BUILD and TB_CC_FLAGS set, a copy is verilated with the flags of make tbs into a
# folder of the same relative name as its CI build, so every generated file that the fault
# leaves alone is identical to the CI one. Those files take the time stamps of the CI files,
# the CI objects are copied beside them, and make compiles only the files that changed, at
# -O0. The test then runs on the -O1 objects of make tbs for the rest of the model. A fault
# that changes a header, like a patch that adds registers, recompiles every file at -O0.
build_from_ci() {
  local dir=$1 kind=$2 build_jobs=${3:-1} top tb_f params binary mdir copy model file name
  local header=0 changed=()
  testbench "$kind" || return 2
  binary=$(ci_binary "$kind")
  mdir=$(dirname "$binary")
  model=$(basename "$binary")
  # A CI folder given as an absolute path goes below the copy too, never onto itself.
  copy="$dir/${mdir#/}"
  if [ ! -x "$binary" ]; then
    echo "no CI binary $binary" > "$dir/build.log"
    return 1
  fi
  ln -sfn "$out/dv" "$dir/dv"
  mkdir -p "$copy"
  # shellcheck disable=SC2086
  (cd "$dir" && "$verilator" $cc_flags -Mdir "${mdir#/}" -F rtl/sdl.f -F "$tb_f" $params \
    --top-module "$top" -o "$model") > "$dir/build.log" 2>&1 || return 1

  # UNCHANGED FILES
  for file in "$copy"/*; do
    name=${file##*/}
    case "$name" in *__ver.d | *__verFiles.dat) continue ;; esac
    if cmp -s "$file" "$mdir/$name"; then
      touch -r "$mdir/$name" "$file"
    else
      changed+=("$name")
      [[ "$name" == *.h ]] && header=1
    fi
  done
  for file in "$mdir"/*.o "$mdir"/*.d "$mdir"/*.gch; do
    case "$file" in *__ver.d) continue ;; esac
    [ -f "$file" ] && cp -p "$file" "$copy/"
  done

  # COMPILE
  {
    echo "${changed[*]}" | tr ' ' '\n' | grep '\.cpp$' | sed 's/\.cpp$/.o/' | while read -r name; do
      printf '%s: override private OPT_FAST := -O0\n%s: override private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n%s: $(VK_PCH_H).slow.gch\n' \
        "$name" "$name" "$name"
    done
  } > "$copy/changed.mk"
  if [ $header = 1 ]; then
    : > "$copy/changed.mk"
    set -- OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
  else
    set -- OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
  fi
  echo "changed: ${changed[*]}" >> "$dir/build.log"
  (cd "$copy" && make --no-print-directory -j "$build_jobs" -f "$model.mk" -f changed.mk \
    OBJCACHE= "$@" "$model") >> "$dir/build.log" 2>&1 || return 1
  mkdir -p "$dir/obj"
  ln -sf "$(cd "$copy" && pwd)/$model" "$dir/obj/Vsim"
}

# Runs the test of a row in a folder and prints PASS, FAIL, ASSERT or TIME LIMIT.
run_copy() {
  local dir=$1 kind=$2 name=$3 seed=$4 extra=${5:-} status
  # shellcheck disable=SC2086
  if runs_all_cases "$kind"; then
    timeout "$time_limit" "$dir/obj/Vsim" +SEED=1 $extra > "$dir/run.log" 2>&1 < /dev/null
  else
    timeout "$time_limit" "$dir/obj/Vsim" +TEST="$name" +SEED="$seed" $extra > "$dir/run.log" 2>&1 < /dev/null
  fi
  status=$?
  if [ $status -eq 124 ]; then
    echo "TIME LIMIT"
  elif runs_all_cases "$kind" && [ $status -eq 0 ] && grep -q ", 0 failed" "$dir/run.log"; then
    echo PASS
  elif ! runs_all_cases "$kind" && [ $status -eq 0 ] &&
    grep -q "^PASS $name seed $seed\$" "$dir/run.log" && ! grep -q "^FAIL" "$dir/run.log"; then
    echo PASS
  elif grep -q "Assertion failed" "$dir/run.log"; then
    echo ASSERT
  else
    echo FAIL
  fi
}

# BASE RUNS
# Each testbench is built once from the unmodified rtl/, which fills the cache, and every
# test named by a selected row runs once on the unmodified rtl/. A kill counts only against
# a test that passes there. With TB_BUILD set, that run uses the CI binary of make tbs
# (C++ at -O1, with coverage), which runs the top-level tests about four times faster than
# the copy at -O0, and its coverage data stays in the base folder.
base_build() {
  local kind=$1 dir="$out/base/$1" start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! testbench "$kind"; then
    echo "UNKNOWN TEST $kind" > "$dir/built"
  elif [ $reuse = 1 ]; then
    if [ -x "$(ci_binary "$kind")" ]; then echo BUILT > "$dir/built"; else echo "NOT BUILT" > "$dir/built"; fi
  elif ! build_copy "$dir" "$kind" "$base_jobs"; then
    echo "NOT BUILT" > "$dir/built"
  else
    echo BUILT > "$dir/built"
  fi
  echo $((SECONDS - start)) > "$dir/seconds"
}

base_run() {
  local test=$1 kind name seed built dir result binary start=$SECONDS
  read -r kind name seed <<< "$test"
  dir="$out/base/$kind/$(echo "${name:-all} ${seed:-1}" | tr ' ' '_')"
  mkdir -p "$dir"
  built=$(cat "$out/base/$kind/built" 2> /dev/null || echo "NOT BUILT")
  if [ -n "$tb_build" ]; then
    binary=$(ci_binary "$kind")
    if [ -x "$binary" ] && passed_in_ci "$kind" "$name" "$seed" "$binary"; then
      result=PASS
      echo "make test" > "$dir/origin"
    elif [ -x "$binary" ]; then
      mkdir -p "$dir/obj"
      ln -sf "$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary")" "$dir/obj/Vsim"
      result=$(run_copy "$dir" "$kind" "$name" "$seed" "+verilator+coverage+file+$dir/coverage.dat")
    else
      result="NO CI BINARY $binary"
    fi
  elif [ "$built" != BUILT ]; then
    result=$built
  else
    mkdir -p "$dir/obj"
    ln -sf "$out/base/$kind/obj/Vsim" "$dir/obj/Vsim"
    result=$(run_copy "$dir" "$kind" "$name" "$seed")
  fi
  echo "$result" > "$dir/result"
  echo $((SECONDS - start)) > "$dir/seconds"
}

base_result() {
  local kind name seed
  read -r kind name seed <<< "$1"
  cat "$out/base/$kind/$(echo "${name:-all} ${seed:-1}" | tr ' ' '_')/$2" 2> /dev/null || echo "NO RESULT"
}

# MUTANT RUNS
# One mutant: copy, apply, build, run, and a verdict line in its own folder.
run_one() {
  local id=$1 file=$4 line=$5 old=$6 new=$7 test=$8
  local dir="$out/$id" kind name seed now verdict start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  read -r kind name seed <<< "$test"
  cp -r rtl "$dir/rtl"

  # APPLY
  # A fault that spans several lines is a patch beside the table, named in place of a file.
  if [[ "$file" == *.patch ]]; then
    if ! patch -s -p1 -d "$dir" < "$root/$file" > "$dir/patch.log" 2>&1; then
      echo "PATCH FAILED" > "$dir/verdict"
      echo $((SECONDS - start)) > "$dir/seconds"
      return
    fi
  else
    now=$(sed -n "${line}p" "$dir/$file")
    if [ "$now" != "$old" ]; then
      # The line has moved: the nearest copy of its text is taken.
      line=$(grep -n -x -F -- "$old" "$dir/$file" | cut -d: -f1 |
        awk -v n="$line" '{ d = $1 - n; if (d < 0) d = -d; if (best == "" || d < best) { best = d; at = $1 } }
          END { print at }')
      if [ -z "$line" ]; then
        echo "LINE GONE" > "$dir/verdict"
        echo $((SECONDS - start)) > "$dir/seconds"
        return
      fi
    fi
    echo "$line" > "$dir/line"
    NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
      "$dir/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/$file"
  fi

  # EQUIVALENCE FIRST
  # A row listed as equivalent is compared with the original module before anything is
  # built, because no test can kill it if eqy shows it unchanged. Otherwise it is built and
  # run like every other row.
  local module= proof=
  [ -f "$equivalent" ] && module=$(awk -F'\t' -v i="$id" '$1 == i && $3 == "runner" { print $2 }' "$equivalent")
  if [ -n "$module" ]; then
    proof=$(prove_equivalent "$dir" "$module")
    if [[ "$proof" == EQUIVALENT* ]]; then
      echo "$proof" > "$dir/verdict"
      echo $((SECONDS - start)) > "$dir/seconds"
      return
    fi
  fi

  # BUILD AND RUN
  local built=0 extra=
  if [ $reuse = 1 ]; then
    build_from_ci "$dir" "$kind" && built=1
    extra="+verilator+coverage+file+$dir/coverage.dat"
  else
    build_copy "$dir" "$kind" && built=1
  fi
  if [ $built = 0 ]; then
    verdict="NOT BUILT"
  else
    case $(run_copy "$dir" "$kind" "$name" "$seed" "$extra") in
      PASS) verdict=SURVIVED ;;
      ASSERT) verdict="KILLED by an assertion" ;;
      FAIL) verdict="KILLED by a test check" ;;
      *) verdict="TIME LIMIT" ;;
    esac
  fi
  [ "$verdict" = SURVIVED ] && [ -n "$proof" ] && verdict=$proof
  echo "$verdict" > "$dir/verdict"
  echo $((SECONDS - start)) > "$dir/seconds"
}

# A survivor listed as equivalent is compared with the original module by eqy.
prove_equivalent() {
  local dir=$1 module=$2
  cat > "$dir/equiv.eqy" << END
[gold]
read_slang -F $root/rtl/sdl.f --top $module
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

# Rows whose equivalence proof runs outside the runner, by the script named in its row.
proof_elsewhere() {
  [ -f "$equivalent" ] &&
    awk -F'\t' -v i="$1" '$1 == i && $3 != "runner" { print $3; f = 1 } END { exit !f }' "$equivalent"
}

# SELECTED ROWS
ids=()
elsewhere=()
rows=()
tests=()
kinds=()
declare -A seen_test=()
declare -A seen_kind=()
while IFS=$'\t' read -r id unit class file line old new test; do
  case "$id" in '#'* | id | '') continue ;; esac
  if [ "$units" != all ] && ! echo " $units " | grep -q " $unit \| $id "; then continue; fi
  if proof_elsewhere "$id" > /dev/null; then
    elsewhere+=("$id")
    continue
  fi
  ids+=("$id")
  rows+=("$id"$'\t'"$unit"$'\t'"$class"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
  if [ -z "${seen_test[$test]-}" ]; then
    seen_test[$test]=1
    tests+=("$test")
  fi
  if [ -z "${seen_kind[${test%% *}]-}" ]; then
    seen_kind[${test%% *}]=1
    kinds+=("${test%% *}")
  fi
done < "$table"

# BASE BUILDS FIRST, THEN BASE RUNS AND MUTANTS SIDE BY SIDE
# Each base build takes every job, because its C++ files compile in parallel and the cache
# must be full before its mutants start. The top-level testbenches build first, and their
# rows run first, because they take longest. Rows applied as patches go ahead of those,
# because a patch that adds registers changes the model header, so every generated file
# misses the cache and the row compiles the whole testbench.
base_jobs=$jobs
for pass in top other; do
  for kind in "${kinds[@]}"; do
    if [[ "$kind" == top_* ]]; then [ $pass = top ] || continue; else [ $pass = other ] || continue; fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    base_build "$kind" &
  done
done
wait

for test in "${tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  base_run "$test" &
done
for pass in patch top other; do
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id unit class file line old new test <<< "$row"
    if [[ "$file" == *.patch ]]; then
      [ $pass = patch ] || continue
    elif [[ "$test" == top_* ]]; then
      [ $pass = top ] || continue
    else
      [ $pass = other ] || continue
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" &
  done
done
wait

# REPORT
for kind in "${kinds[@]}"; do
  printf 'base\t%s\t%s\t%ss\n' "$kind build" "$(cat "$out/base/$kind/built" 2> /dev/null || echo "NOT BUILT")" \
    "$(cat "$out/base/$kind/seconds" 2> /dev/null || echo "?")"
done
for test in "${tests[@]}"; do
  if [ "$(base_result "$test" origin)" = "make test" ]; then
    printf 'base\t%s\t%s\tin make test\n' "$test" "$(base_result "$test" result)"
  else
    printf 'base\t%s\t%s\t%ss\n' "$test" "$(base_result "$test" result)" "$(base_result "$test" seconds)"
  fi
done
bad=0
killed=0
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id/verdict" 2> /dev/null || echo "NO RESULT")
  test=$(awk -F'\t' -v i="$id" '$1 == i { print $8 }' "$table")
  base=$(base_result "$test" result)
  [ "$base" != PASS ] && verdict="NO BASE ($test on the unmodified RTL: $base)"
  row=$(awk -F'\t' -v i="$id" '$1 == i { print $2 "\t" $4 ":" $5 "\t" $8 }' "$table")
  note=""
  if [[ "$verdict" == KILLED* ]] || [[ "$verdict" == EQUIVALENT* ]]; then
    killed=$((killed + 1))
  elif [ -f "$waived" ] && awk -F'\t' -v i="$id" '$1 == i { f = 1 } END { exit !f }' "$waived"; then
    note=" (waived, see $waived)"
  else
    bad=$((bad + 1))
  fi
  printf '%s\t%s\t%s%s\t%ss\n' "$id" "$row" "$verdict" "$note" "$(cat "$out/$id/seconds" 2> /dev/null || echo "?")"
done
if [ $caching = 1 ]; then
  ccache --print-stats | awk '$1 ~ /_cache_hit$/ { hits += $2 } $1 == "cache_miss" { misses += $2 }
    END { printf "ccache: %d objects from the cache, %d compiled\n", hits, misses }'
fi
for id in "${elsewhere[@]}"; do
  printf '%s\tnot run, equivalence proof outside this runner: bash %s %s\n' "$id" \
    "$(proof_elsewhere "$id")" "$id"
done
echo "${#ids[@]} mutants, $killed killed or shown equivalent, $bad neither killed, equivalent nor waived"
[ ${#elsewhere[@]} -eq 0 ] || echo "${#elsewhere[@]} more with their equivalence proof outside this runner"
[ ${#ids[@]} -gt 0 ] && [ $bad -eq 0 ]

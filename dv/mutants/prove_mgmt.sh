#!/usr/bin/env bash
# Compares mutated sdl_mgmt rows with the original by eqy, in the configuration of each build.
# Usage: dv/mutants/prove_mgmt.sh ID... (rows of dv/mutants/mutants.tsv)
set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=${MUTANT_DIR:-build/mutants}/eqy_mgmt
time_limit=${MUTANT_TIME_LIMIT:-1200}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$out"
out=$(cd "$out" && pwd)

# The RAM wrappers instantiate memory macros under SYNTHESIS, so their views are read first.
libs=""
for lib in "$flow_home"/platforms/asap7/lib/NLDM/fakeram*.lib "$flow_home"/platforms/asap7/lib/NLDM/fakeregfile*.lib; do
  [ -f "$lib" ] && libs="$libs read_liberty -lib $lib;"
done
if [ -z "$libs" ]; then
  echo "no memory macro Liberty files under $flow_home"
  exit 1
fi

# The register block is taken from each build top with its hierarchy kept, so that it has
# the parameters of that build, and is flattened below itself.
design_script() {
  local rtl=$1 build=$2
  cat << END
$libs
read_slang --keep-hierarchy -F $rtl/sdl.f --top sdl_codec_$build
hierarchy -top sdl_mgmt\$sdl_codec_$build.u_codec.u_mgmt
rename sdl_mgmt\$sdl_codec_$build.u_codec.u_mgmt sdl_mgmt_$build
hierarchy -top sdl_mgmt_$build
flatten
prep -top sdl_mgmt_$build
END
}

status=0
for id in "$@"; do
  row=$(awk -F'\t' -v i="$id" '$1 == i' "$table")
  if [ -z "$row" ]; then
    echo "$id: no such row"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ unit _ file line old new _ <<< "$row"
  if [ "$unit" != mgmt ]; then
    echo "$id: not a row of sdl_mgmt"
    status=1
    continue
  fi

  # APPLY, as run.sh does
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    # The line has moved: the nearest copy of its text is taken.
    line=$(grep -n -x -F -- "$old" "$dir/$file" | cut -d: -f1 |
      awk -v n="$line" '{ d = $1 - n; if (d < 0) d = -d; if (best == "" || d < best) { best = d; at = $1 } }
        END { print at }')
    if [ -z "$line" ]; then
      echo "$id: the old text is no longer in $file"
      status=1
      continue
    fi
  fi
  echo "$id: line $line of $file"
  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/$file"

  # PROVE
  for build in ${PROVE_BUILDS:-small large}; do
    work="$dir/$build"
    mkdir -p "$work"
    {
      echo "[gold]"
      design_script "$PWD/rtl" "$build"
      echo
      echo "[gate]"
      design_script "$dir/rtl" "$build"
      echo
      echo "[strategy sat]"
      echo "use sat"
      echo "depth 1"
    } > "$work/equiv.eqy"
    if (cd "$work" && timeout "$time_limit" eqy -j "${EQY_JOBS:-1}" -f equiv.eqy > equiv.log 2>&1) &&
      grep -q "DONE (PASS" "$work/equiv/logfile.txt" 2> /dev/null; then
      echo "$id $build: EQUIVALENT (eqy)"
    else
      echo "$id $build: NOT SHOWN EQUIVALENT (see $work/equiv.log)"
      status=1
    fi
  done
done
exit $status

#!/usr/bin/env bash
# Draws mutant lines with shuf and appends them to the mutant table.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
usage="usage: draw.sh SEED (first draw) or draw.sh SEED UNIT ROWS (rows added later)"
seed=${1:?$usage}
add_unit=${2:-}
add_rows=${3:-}

# UNITS
# unit, file pattern, rows per class (control, data)
units=(
  "lane rtl/sdl_lane*.sv rtl/sdl_enc8b10b.sv rtl/sdl_dec8b10b.sv"
  "mlane rtl/sdl_mlane*.sv"
  "rtx rtl/sdl_rtx*.sv"
  "rrx rtl/sdl_rrx*.sv"
  "vcb rtl/sdl_vcb*.sv"
  "mac rtl/sdl_mac*.sv"
  "mgmt rtl/sdl_mgmt*.sv"
)
declare -A quota=([lane]=2 [mlane]=2 [rtx]=3 [rrx]=2 [vcb]=2 [mac]=2 [mgmt]=2)

# OPERATORS
# Tried in a random order per line; the first one found in the line's code is applied once.
operators=(
  " == # != "
  " != # == "
  " && # || "
  " || # && "
  " < # <= "
  " > # >= "
  " >= # > "
  " + # - "
  " - # + "
  "(!#("
  " ~# "
  "1'b1#1'b0"
  "1'b0#1'b1"
  " & # | "
  " | # & "
)

random_source() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# Lines of logic: above the simulation-only assertion block, not a comment, declaration,
# port, reset branch or generate check, with at least one operator. Control lines steer
# state, handshakes or flags.
candidates() {
  awk '
    FNR == 1 { stop = 0 }
    /^`ifndef SYNTHESIS/ { stop = 1 }
    stop { next }
    {
      code = $0
      sub(/\/\/.*/, "", code)
      if (code ~ /^[ \t]*$/) next
      if (code ~ /^[ \t]*(input|output|inout|parameter|localparam|typedef|module|import|logic|wire|genvar|`)/) next
      if (code ~ /rst_n|begin[ \t]*:/) next
      if (code !~ /( == | != | && | \|\| | < | > | >= | \+ | - |\(!| ~|1.b1|1.b0| & | \| )/) next
      control = (code ~ /(if \(|case \(|\?|state|valid|ready|_en\b|start|flag|busy|pending|abort|grant|full|empty|active|error|nack|ack_|flip|polarity)/)
      printf "%s\t%d\t%s\n", (control ? "control" : "data"), FNR, FILENAME
    }' "$@"
}

pick_test() {
  local unit=$1 text=$2
  case "$unit" in
    lane) echo "lane" ;;
    rtx | rrx)
      case "$text" in
        *nack* | *polarity* | *crc* | *resend* | *abort* | *error* | *err*) echo "dll_small positions_data 2" ;;
        *bc* | *broadcast*) echo "dll_small bc_burst 10" ;;
        *fct* | *credit*) echo "dll_small positions_fct 4" ;;
        *idle* | *sif*) echo "dll_small positions_idle 5" ;;
        *) echo "dll_small second_error 8" ;;
      esac
      ;;
    mlane) echo "top_large flips 16" ;;
    vcb) echo "top_large traffic 4" ;;
    mac) echo "top_large traffic 4" ;;
    mgmt) echo "top_small reset_access 15" ;;
  esac
}

# Ids are never reused, also those of rows that have left the table and are named in its
# comments.
next_id() {
  { grep -o 'm[0-9][0-9]*' "$table" || true; } | tr -d m |
    awk '$1 + 0 > last { last = $1 + 0 } END { printf "m%02d", last + 1 }'
}

# A line is in the table when a row names it or its text in the same file, because the
# runner finds a row's line by its text once the file has moved.
in_table() {
  awk -F'\t' -v f="$1" -v n="$2" -v t="$3" '$4 == f && ($5 == n || $6 == t) { found = 1 }
    END { exit !found }' "$table"
}

# Draws COUNT rows of one unit and class with shuf, from candidate lines not yet in the table.
draw_rows() {
  local unit=$1 class=$2 count=$3 patterns=$4 files file line text code pair old_op new_op
  local new_code new_text added=0
  # shellcheck disable=SC2086
  files=$(ls $patterns)
  # shellcheck disable=SC2086
  while IFS=$'\t' read -r file line; do
    text=$(sed -n "${line}p" "$file")
    code=${text%%//*}
    for pair in $(printf '%s\n' "${!operators[@]}" |
      shuf --random-source=<(random_source "$seed-$file-$line")); do
      old_op=${operators[$pair]%%#*}
      new_op=${operators[$pair]#*#}
      if [[ "$code" == *"$old_op"* ]]; then
        new_code=${code/"$old_op"/"$new_op"}
        new_text="${new_code}${text:${#code}}"
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(next_id)" "$unit" "$class" "$file" "$line" \
          "$text" "$new_text" "$(pick_test "$unit" "$text")" >> "$table"
        added=$((added + 1))
        break
      fi
    done
  done < <(candidates $files | awk -v c="$class" '$1 == c' |
    while IFS=$'\t' read -r _ line file; do
      in_table "$file" "$line" "$(sed -n "${line}p" "$file")" || printf '%s\t%s\n' "$file" "$line"
    done |
    shuf -n "$count" --random-source=<(random_source "$seed-$unit-$class"))
  [ "$added" -eq "$count" ] || echo "only $added of $count $class rows found for $unit" >&2
}

rows_in_table() {
  awk -F'\t' -v c="$1" '$1 ~ /^m[0-9]/ && (c == "" || $3 == c)' "$table" | wc -l
}

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is a one-line fault applied to a copy of rtl/ by"
    echo "# dv/mutants/run.sh, never to the product. Rows are drawn by dv/mutants/draw.sh and"
    echo "# later draws only add rows."
    printf "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"
  } > "$table"
fi

# FIRST DRAW
if [ -z "$add_unit" ]; then
  if [ "$(rows_in_table "")" -ne 0 ]; then
    echo "the table is drawn already, so a later draw names a unit and a row count" >&2
    exit 1
  fi
  for entry in "${units[@]}"; do
    read -r unit patterns <<< "$entry"
    for class in control data; do
      draw_rows "$unit" "$class" "${quota[$unit]}" "$patterns"
    done
  done
  rows_in_table ""
  exit 0
fi

# LATER DRAW
# Each added row takes the class that has fewer rows in the table, control on a tie, so
# the table stays half in control logic.
patterns=""
for entry in "${units[@]}"; do
  read -r unit unit_patterns <<< "$entry"
  [ "$unit" = "$add_unit" ] && patterns=$unit_patterns
done
[ -n "$patterns" ] || { echo "unknown unit $add_unit" >&2; exit 1; }
[[ "$add_rows" =~ ^[1-9][0-9]*$ ]] || { echo "$usage" >&2; exit 1; }
control=$(rows_in_table control)
data=$(rows_in_table data)
add_control=0
add_data=0
for ((k = 0; k < add_rows; k++)); do
  if [ $((control + add_control)) -le $((data + add_data)) ]; then
    add_control=$((add_control + 1))
  else
    add_data=$((add_data + 1))
  fi
done
[ $add_control -gt 0 ] && draw_rows "$add_unit" control $add_control "$patterns"
[ $add_data -gt 0 ] && draw_rows "$add_unit" data $add_data "$patterns"
rows_in_table ""

#!/usr/bin/env bash
# Draws mutant lines with shuf and appends them to the mutant table.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=${1:?usage: draw.sh SEED [ROWS_PER_UNIT_AND_CLASS]}
quota_default=${2:-}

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

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is a one-line fault applied to a copy of rtl/ by"
    echo "# dv/mutants/run.sh, never to the product. Rows are drawn by dv/mutants/draw.sh and"
    echo "# later draws only add rows."
    printf "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"
  } > "$table"
fi

for entry in "${units[@]}"; do
  read -r unit patterns <<< "$entry"
  # shellcheck disable=SC2086
  files=$(ls $patterns)
  for class in control data; do
    count=${quota_default:-${quota[$unit]}}
    # shellcheck disable=SC2086
    candidates $files | awk -v c="$class" '$1 == c' |
      while IFS=$'\t' read -r _ line file; do
        grep -q -P "\t$file\t$line\t" "$table" || printf '%s\t%s\n' "$file" "$line"
      done |
      shuf -n "$count" --random-source=<(random_source "$seed-$unit-$class") |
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
            next_id=$(($(grep -c -v '^#\|^id' "$table" || true) + 1))
            printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
              "$text" "$new_text" "$(pick_test "$unit" "$text")" >> "$table"
            break
          fi
        done
      done
  done
done
grep -c -v "^#\|^id" "$table" || true

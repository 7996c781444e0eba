#!/usr/bin/env bash
# Draw mutant lines: half from control logic, half from datapaths
#
# Run once; later draws only append rows. Each drawn line gets the first
# operator of the fixed list that applies to its right-hand side.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
count_each=${1:-15}
seed_name=${2:-mutant-draw-first}

control_files="rtl/core/czf_core_ctrl.sv rtl/core/czf_core_sched.sv rtl/rx/czf_rx_framer.sv
  rtl/rx/czf_dispatch.sv rtl/out/czf_output.sv rtl/regs/czf_regs.sv rtl/regs/czf_profile.sv
  rtl/regs/czf_switch.sv rtl/regs/czf_validator.sv rtl/regs/czf_stats.sv rtl/tx/czf_tx_framer.sv"
datapath_files="rtl/core/czf_core_dp.sv rtl/core/czf_cnu.sv rtl/core/czf_qsn.sv
  rtl/core/czf_core_unload.sv rtl/tx/czf_encoder.sv rtl/tx/czf_tx_gearbox.sv rtl/rx/czf_hunt.sv
  rtl/rx/czf_rx_align.sv rtl/rx/czf_rx_funnel.sv"

# Candidate lines: logic statements outside assertion blocks, with an operator to change
candidates() {
  for file in $1; do
    awk -v file="$file" '
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/ { skip = 0; next }
      skip { next }
      /^[[:space:]]*\/\// { next }
      /(==|!=|&&|\|\||<|>| \+ | - |~|1'\''b[01])/ && /(assign |<=| = |if \()/ && !/localparam|parameter|typedef|logic |input |output |for \(/ {
        printf "%s\t%d\n", file, NR
      }' "$file"
  done
}

pick_operator() {
  local text=$1
  local prefix=""
  local body=$text
  if [[ "$text" == *"<="* ]]; then
    prefix="${text%%<=*}<="
    body=${text#*<=}
  elif [[ "$text" == *" = "* ]]; then
    prefix="${text%%" = "*} = "
    body=${text#*" = "}
  fi
  local -a patterns=('==' '!=' '&&' '||' '>=' ' + ' ' - ' "1'b1" "1'b0" '~')
  local -a replacements=('!=' '==' '||' '&&' '>' ' - ' ' + ' "1'b0" "1'b1" '')
  for index in "${!patterns[@]}"; do
    local pattern=${patterns[$index]}
    if [[ "$body" == *"$pattern"* ]]; then
      printf '%s%s%s%s' "$prefix" "${body%%"$pattern"*}" "${replacements[$index]}" "${body#*"$pattern"}"
      return 0
    fi
  done
  return 1
}

test_for() {
  case "$1" in
    rtl/core/*) echo test-core ;;
    rtl/tx/*) echo test-tx ;;
    rtl/rx/czf_rx_framer.sv | rtl/rx/czf_hunt.sv | rtl/rx/czf_rx_align.sv | rtl/rx/czf_rx_funnel.sv) echo test-framer ;;
    *) echo test-top ;;
  esac
}

draw() {
  local taken=0

  # Only the first characters of the seed name steer the shuffle, so a new name must differ early
  while IFS=$'\t' read -r file line; do
    [ "$taken" -ge "$count_each" ] && break
    old=$(sed -n "${line}p" "$file")
    new=$(pick_operator "$old") || continue
    if OLD="$old" FILE="$file" awk -F '\t' '$2 == ENVIRON["FILE"] && $4 == ENVIRON["OLD"] { found = 1 } END { exit !found }' "$table"; then
      echo "draw: warning: m$(printf %02d "$next") repeats a line the table holds, draw again with the next seed name" >&2
    fi
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$old" "$new" "$(test_for "$file")" >> "$table"
    echo "draw: m$(printf %02d "$next") ($2) $file:$line"
    next=$((next + 1))
    taken=$((taken + 1))
  done < <(candidates "$1" | shuf --random-source=<(yes "$seed_name-$2"))
}

[ -f "$table" ] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"
next=$(grep -o '^m[0-9]*' "$table" | tr -d m | sort -n | tail -1)
next=$((10#${next:-0} + 1))
for group in ${3:-control datapath}; do
  if [ "$group" = control ]; then
    draw "$control_files" control
  else
    draw "$datapath_files" datapath
  fi
done

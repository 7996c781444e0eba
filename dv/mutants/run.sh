#!/usr/bin/env bash
# Apply each mutant to a copy of the tree and run the test that must catch it
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=${MUTANT_BUILD:-build/mutants}
only=${1:-}
jobs=${MUTANT_JOBS:-2}
mkdir -p "$work"

# Test binaries, so that a build error is told apart from a failing test
binary_for() {
  case "$1" in
    test-core) echo build/core_tb/Vcore_tb ;;
    test-tx) echo build/tx/full/Vtx_tb ;;
    test-framer) echo build/framer_tb/Vframer_tb ;;
    test-top) echo build/top_tb/full/Vtop ;;
    *) return 1 ;;
  esac
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy"

  # Apply the fault to the drawn line, found again by its text if lines moved
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    local matches
    matches=$(OLD="$old" awk '$0 == ENVIRON["OLD"] { print NR }' "$copy/$file")
    if [ -z "$matches" ]; then
      echo "mutant $id: GONE ($file no longer holds the drawn text)"
      return 0
    fi
    line=$(printf '%s\n' $matches | awk -v want="$line" \
      '{ d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) { best = d; pick = $1 } } END { print pick }')
  fi
  NEW="$new" awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutated" && mv "$copy/$file.mutated" "$copy/$file"

  local binary
  binary=$(binary_for "$target") || { echo "mutant $id: ERROR (no binary known for $target)"; return 0; }
  timeout "${MUTANT_TIMEOUT:-1800}" make -C "$copy" "$target" > "$copy/mutant.log" 2>&1
  local status=$?
  if [ "$status" -eq 124 ]; then
    echo "mutant $id: TIMEOUT ($file:$line, wall clock, not a kill)"
  elif [ ! -x "$copy/$binary" ]; then
    echo "mutant $id: BUILD-ERROR ($file:$line, not a kill)"
  elif [ "$status" -ne 0 ]; then
    echo "mutant $id: KILLED by $target ($file:$line)"
  else
    echo "mutant $id: SURVIVED $target ($file:$line)"
  fi
  rm -rf "$copy/build/"*/obj_dir 2>/dev/null || true
}

export -f run_one binary_for
export work

grep -v -e "^#" -e "^id	" "$table" | while IFS=$'\t' read -r id file line old new target; do
  if [ -n "$only" ] && [ "$only" != "$id" ] && [ "$only" != "$target" ]; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$target"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/results-${only:-all}.txt"

killed=$(grep -c ': KILLED' "$work/results-${only:-all}.txt" || true)
survived=$(grep -c ': SURVIVED' "$work/results-${only:-all}.txt" || true)
other=$(grep -vc -e ': KILLED' -e ': SURVIVED' "$work/results-${only:-all}.txt" || true)
echo "mutants: $killed killed, $survived survived, $other not run"
if grep -q ': ERROR' "$work/results-${only:-all}.txt"; then
  exit 1
fi

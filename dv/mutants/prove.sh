#!/usr/bin/env bash
# Mutant equivalence proofs
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=$root/${MUTANT_BUILD:-build/mutants}/equivalence
jobs=${MUTANT_PROVE_JOBS:-2}
mkdir -p "$work"

if ! command -v eqy > /dev/null 2>&1; then
  echo "prove: eqy is not installed, no proof can run" >&2
  exit 1
fi

# Take the rows that have a proof script, or the ones named
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  for script in dv/mutants/equivalence/*.eqy; do
    [ -e "$script" ] || continue
    ids+=("$(basename "$script" .eqy)")
  done
fi
if [ "${#ids[@]}" -eq 0 ]; then
  echo "prove: no proof script in dv/mutants/equivalence" >&2
  exit 1
fi

failed=0
for id in "${ids[@]}"; do
  script=dv/mutants/equivalence/$id.eqy
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  if [ ! -f "$script" ] || [ -z "$row" ]; then
    echo "prove $id: ERROR (no table row or no proof script)"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ file line old new _ <<< "$row"

  # Copy the RTL and plant the fault, finding the drawn line by its text if it moved
  gate=$work/$id/gate
  rm -rf "${work:?}/$id"
  mkdir -p "$gate"
  cp -r rtl "$gate/rtl"
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    line=$(OLD="$old" awk '$0 == ENVIRON["OLD"] { print NR }' "$file" | awk -v want="$line" \
      '{ d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) { best = d; pick = $1 } } END { print pick }')
  fi
  if [ -z "$line" ]; then
    echo "prove $id: ERROR ($file no longer holds the drawn text)"
    failed=$((failed + 1))
    continue
  fi
  NEW="$new" awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' "$file" > "$gate/$file"
  if cmp -s "$file" "$gate/$file"; then
    echo "prove $id: ERROR (the fault did not change $file)"
    failed=$((failed + 1))
    continue
  fi

  # Run eqy on the module, the original as gold and the mutant as gate
  sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$gate|g" "$script" > "$work/$id/$id.eqy"
  echo "prove $id: eqy on $file:$line"
  started=$SECONDS
  (cd "$work/$id" && timeout "${MUTANT_PROVE_TIMEOUT:-1800}" eqy -j "$jobs" -f "$id.eqy" > eqy.log 2>&1)
  status=$?
  if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' "$work/$id/eqy.log"; then
    echo "prove $id: EQUIVALENT, $((SECONDS - started)) s"
  else
    echo "prove $id: NOT PROVED (eqy status $status, log $work/$id/eqy.log), $((SECONDS - started)) s"
    grep -E 'Failed to prove|ERROR' "$work/$id/eqy.log" | head -5
    failed=$((failed + 1))
  fi
done
[ "$failed" -eq 0 ]

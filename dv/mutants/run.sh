#!/usr/bin/env bash
# Mutant runner
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
known=${MUTANT_KNOWN:-dv/mutants/known.tsv}
work=$root/${MUTANT_BUILD:-build/mutants}
selection=("$@")
jobs=${MUTANT_JOBS:-auto}
name=$(IFS=-; echo "${selection[*]:-all}")
results=$work/results-$name.txt
mkdir -p "$work/logs"

# Share one compiler cache between the copies, with paths taken relative to each copy
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=$root
export CCACHE_NOHASHDIR=1
export MUTANT_BUILD_JOBS=${MUTANT_BUILD_JOBS:-1}
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-3600}

# Verilate the copies with one compile per generated file. A copy then recompiles only the
# files its fault changed and takes the rest from the cache, and no single compile grows
# past what one build job can do in reasonable time. The model is the same as in make test.
export MUTANT_VERILATOR=${MUTANT_VERILATOR:-verilator --output-groups 0}

# Compile the unit testbenches of the copies at -O1. The largest evaluation file of the framer
# and of the transmit layout build takes gcc five to six minutes at -O2 and under one at -O1,
# and both suites run as fast. The top-level build is at -O1 already.
export MUTANT_OPT=${MUTANT_OPT:-OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0}

# Fit the pool to the machine, one row per core and at most one per 3 GB of memory
# beside the reserve that other jobs of the run hold
if [ "$jobs" = auto ]; then
  memory=$(awk '/^MemTotal:/ { printf "%d", $2 / 1048576 }' /proc/meminfo)
  jobs=$(( (memory - ${MUTANT_RESERVE_GB:-0}) / 3 ))
  [ "$jobs" -gt "$(nproc)" ] && jobs=$(nproc)
  [ "$jobs" -lt 1 ] && jobs=1
fi

# Run the top-level suite on the two-core layout build, which builds in minutes
target_for() {
  case "$1" in
    test-top) echo "${MUTANT_TOP_TARGET:-test-top-layout}" ;;
    *) echo "$1" ;;
  esac
}

# First test binary each target builds, so that a build error is told apart from a failing test.
# The transmit target builds and runs the layout configuration first and stops there on a failure.
binary_for() {
  case "$1" in
    test-core) echo build/core_tb/Vcore_tb ;;
    test-tx | test-tx-layout) echo build/tx/layout/Vtx_tb ;;
    test-framer) echo build/framer_tb/Vframer_tb ;;
    test-top-layout) echo build/top_tb/layout/Vtop ;;
    test-top) echo build/top_tb/full/Vtop ;;
    *) return 1 ;;
  esac
}

# Sort one finished run into a result from make's status and the test log. Only a
# failed case, an RTL assertion or the cycle watchdog is a kill. A testbench that
# dies by a signal is listed as a crash, because a segfault says nothing reliable
# about whether the test saw the fault.
classify() {
  local status=$1 log=$2 binary=$3
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "TIMEOUT (wall clock after ${MUTANT_TIMEOUT} s, not a kill)"
  elif [ ! -x "$binary" ] && grep -q 'Killed signal terminated program' "$log"; then
    echo "BUILD-KILLED (the compiler was killed, most likely out of memory, not a kill)"
  elif [ ! -x "$binary" ]; then
    echo "BUILD-ERROR (not a kill, a row that does not build leaves the table)"
  elif [ "$status" -eq 0 ]; then
    echo "SURVIVED"
  elif grep -Eq 'make: \*\*\* .*(Segmentation fault|Bus error|Illegal instruction|Floating point exception|Aborted|Killed|Error 1[3-9][0-9])' "$log"; then
    echo "CRASH ($(grep -Eo '(Segmentation fault|Bus error|Illegal instruction|Floating point exception|Aborted|Killed|Error 1[3-9][0-9])' "$log" | tail -1), not a kill)"
  elif ! grep -Eq '^[a-z_]+: [0-9]+ passed, [1-9][0-9]* failed' "$log"; then
    echo "UNCLEAR (test exited with status $status and no failed count, not a kill)"
  elif grep -Eqi 'assertion failed|%Error: [^ ]*\.sv:[0-9]+' "$log"; then
    echo "KILLED (assertion)"
  elif grep -qi 'watchdog' "$log"; then
    echo "KILLED (watchdog)"
  else
    echo "KILLED (failing test)"
  fi
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  if [ -z "$id" ] || [ -z "$file" ]; then
    echo "mutant ?: ERROR (row without an id or a file)"
    return 0
  fi

  # Hold a row until its target has passed without a fault. That run also fills the
  # compiler cache, so the row recompiles only the files its fault changed.
  local verdict=$work/baseline-$target.result
  if [ "$file" != - ] && [ "${MUTANT_BASELINE:-1}" != 0 ]; then
    until [ -s "$verdict" ]; do sleep 5; done
    if [ "$(cat "$verdict")" != PASSED ]; then
      echo "mutant $id: NOT RUN ($target does not pass without a fault)"
      return 0
    fi
  fi

  local copy=$work/$id
  local log=$work/logs/$id.log
  local started=$SECONDS
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy"

  # Find the drawn line again by its text if lines have moved
  if [ "$file" = - ]; then
    :
  elif [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    local matches
    matches=$(OLD="$old" awk '$0 == ENVIRON["OLD"] { print NR }' "$copy/$file")
    if [ -z "$matches" ]; then
      echo "mutant $id: GONE ($file no longer holds the drawn text, the row must leave the table)"
      rm -rf "$copy"
      return 0
    fi
    line=$(printf '%s\n' $matches | awk -v want="$line" \
      '{ d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) { best = d; pick = $1 } } END { print pick }')
  fi

  # Plant the fault
  if [ "$file" != - ]; then
    NEW="$new" awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' \
      "$copy/$file" > "$copy/$file.mutated" && mv "$copy/$file.mutated" "$copy/$file"
  fi

  # Build and run the target, asking the framer, transmit and top-level testbenches to end at their first failed case
  local make_target binary
  make_target=$(target_for "$target")
  local problem=
  if ! binary=$(binary_for "$make_target"); then
    problem="no binary known for $make_target"
  elif ! make -C "$copy" -n "$make_target" > /dev/null 2>&1; then
    problem="this tree has no make target $make_target"
  fi
  if [ -n "$problem" ]; then
    if [ "$file" = - ]; then
      echo "baseline $target: ERROR ($problem)"
      echo ERROR > "$verdict"
    else
      echo "mutant $id: ERROR ($problem)"
    fi
    rm -rf "$copy"
    return 0
  fi
  FRAMER_TB_STOP_FIRST=1 TOP_TB_STOP_FIRST=1 TX_TB_STOP_FIRST=1 timeout -k 60 "$MUTANT_TIMEOUT" \
    make -C "$copy" JOBS="$MUTANT_BUILD_JOBS" VERILATOR="$MUTANT_VERILATOR" OPT_TB="$MUTANT_OPT" \
    "$make_target" > "$log" 2>&1 &

  # End the build and test too if the runner is stopped, since timeout gives them a process group of their own
  local runner=$!
  trap 'kill -- -'"$runner"' 2>/dev/null; exit 130' INT TERM
  wait "$runner"
  local status=$?
  trap - INT TERM

  # Report the wall time and the processor time of the copy, build and test
  local cpu
  times > "$log.times"
  cpu=$(tail -1 "$log.times" | awk '{ split($1, u, /[ms]/); split($2, k, /[ms]/); printf "%d", u[1] * 60 + u[2] + k[1] * 60 + k[2] }')
  rm -f "$log.times"
  local result
  result=$(classify "$status" "$log" "$copy/$binary")
  if [ "$file" = - ]; then
    result=${result/#SURVIVED/PASSED}
    result=${result/#KILLED/FAILED}
    echo "baseline $target: $result, $make_target, $((SECONDS - started)) s, cpu $cpu s"
    echo "${result%% *}" > "$verdict.new" && mv "$verdict.new" "$verdict"
  else
    echo "mutant $id: $result $make_target $file:$line, $((SECONDS - started)) s, cpu $cpu s"
  fi
  rm -rf "$copy"
}

export -f run_one target_for binary_for classify
export work

# Pick the rows named by id or test target, or every row
selected() {
  [ "${#selection[@]}" -eq 0 ] && return 0
  local item
  for item in "${selection[@]}"; do
    [ "$item" = "$1" ] || [ "$item" = "$2" ] && return 0
  done
  return 1
}

echo "mutants: ${selection[*]:-every row}, $jobs at a time on $(nproc) cores, $MUTANT_BUILD_JOBS build jobs each, time limit $MUTANT_TIMEOUT s"
rows=$(grep -v -e "^#" -e "^id	" "$table" | while IFS=$'\t' read -r id file line old new target; do
  selected "$id" "$target" && printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$target"
done)

# Run each selected target once without a fault ahead of its rows, since a fault in a
# failing test proves nothing. MUTANT_BASELINE=0 skips these runs when the caller has
# just passed the same targets, at the cost of a cold compiler cache.
baselines=
rm -f "$work"/baseline-*.result
if [ "${MUTANT_BASELINE:-1}" != 0 ]; then
  baselines=$(printf '%s\n' "$rows" | awk -F '\t' 'NF == 6 { print $6 }' | sort -u | awk '{
    rank = ($1 == "test-top") ? 0 : ($1 == "test-framer") ? 1 : 2
    printf "%d\tbase-%s\t-\t0\t-\t-\t%s\n", rank, $1, $1 }' | sort -s -k1,1n | cut -f2-)
fi

# Queue the rows whose baselines end first ahead of the others: transmit and core, then the
# framer rows with their long watchdog runs, then the top level with its slow Verilator step
rows=$(printf '%s\n' "$rows" | awk -F '\t' 'NF == 6 { rank = ($6 == "test-top") ? 3 : ($6 == "test-framer") ? 2 : ($6 == "test-core") ? 1 : 0; print rank "\t" $0 }' | sort -s -k1,1n | cut -f2-)

# Run the baselines and rows in one pool
printf '%s\n' "$baselines" "$rows" | while IFS=$'\t' read -r id file line old new target; do
  [ -n "$id" ] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$target"
done | xargs -0 -r -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$results"
failing=$(awk '$1 == "baseline" && $3 != "PASSED," { sub(/:$/, "", $2); print $2 }' "$results")
for target in $failing; do
  echo "mutants: $target does not pass without a fault, so its mutants are not run"
done

# Compare with the listed survivors and crashes
unexpected=0
while read -r _ id result _; do
  id=${id%:}
  listed=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$known")
  if [ "$result" = KILLED ]; then
    [ -n "$listed" ] && echo "mutants: note: $id is listed as $listed in $known but was killed"
  elif [ "$result" != "$listed" ]; then
    echo "mutants: $id: $result is not listed in $known"
    unexpected=$((unexpected + 1))
  fi
done < <(grep '^mutant ' "$results")

killed=$(grep -c ': KILLED' "$results" || true)
total=$(grep -c '^mutant ' "$results" || true)
echo "mutants: $total run, $killed killed, $((total - killed)) not killed, $unexpected unexpected"
if [ -z "$rows" ]; then
  echo "mutants: no row matched '${selection[*]}'" >&2
  exit 1
fi
[ "$unexpected" -eq 0 ] && [ -z "$failing" ]

#!/usr/bin/env bash
# Formal job runner
#
# Usage: run.sh OUT_DIR UNIT:TASK...
# Runs each SymbiYosys task of dv/formal/UNIT.sby into OUT_DIR/UNIT_TASK and
# prints one line per job. Anything but PASS (a failed, undecided or timed-out
# proof, or a tool error) fails the run.
set -u

out_dir=$1
shift
limit=${FORMAL_TIMEOUT:-600}
failed=0

for job in "$@"; do
  unit=${job%%:*}
  task=${job#*:}
  sby_file=dv/formal/$unit.sby
  work=$out_dir/${unit}_$task
  log=$out_dir/${unit}_$task.log

  # Read the engine and the mode of this task from its job file
  engine=$(awk -v task="$task" '
    /^\[/ { section = $0; next }
    section == "[engines]" && ($0 ~ "^" task ":" || $0 !~ /:/) && NF {
      sub("^" task ": *", ""); print; exit }' "$sby_file")
  mode=$(awk -v task="$task" '
    /^\[/ { section = $0; next }
    section == "[options]" && ($0 ~ "^" task ": *mode" || $0 ~ /^mode/) {
      sub("^" task ": *", ""); print $2; exit }' "$sby_file")
  depth=$(awk -v task="$task" '
    /^\[/ { section = $0; next }
    section == "[options]" && ($0 ~ "^" task ": *depth" || $0 ~ /^depth/) {
      sub("^" task ": *", ""); print $2; exit }' "$sby_file")

  # Run the job
  start=$(date +%s)
  timeout "$limit" sby -f -d "$work" "$sby_file" "$task" > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  result=$(awk '{print $1; exit}' "$work/status" 2>/dev/null)
  if [ "$code" -eq 124 ]; then
    result="TIMEOUT"
  elif [ -z "$result" ]; then
    result="ERROR"
  fi

  case "$mode" in
    prove) kind="unbounded, induction depth ${depth:-20}" ;;
    bmc) kind="bounded, depth ${depth:-20}" ;;
    cover) kind="cover, depth ${depth:-20}" ;;
    *) kind="mode ${mode:-unknown}" ;;
  esac
  if [ "$mode" = "prove" ] && [ "${engine%% *}" = "abc" ]; then
    kind="unbounded"
  fi

  printf 'formal: %-24s %-7s %-16s %-34s %4d s\n' "$unit.$task" "$result" "$engine" "$kind" "$seconds"
  if [ "$result" != "PASS" ]; then
    failed=1
    echo "formal: $unit.$task did not pass, see $log"
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: all jobs passed"

#!/usr/bin/env bash
# Formal job runner
set -u

out_dir=$1
shift
limit=${FORMAL_TIMEOUT:-600}
failed=0
mkdir -p "$out_dir"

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

  # Run the job, and count anything but PASS as a failure
  rm -rf "$work"
  start=$(date +%s)
  timeout "$limit" sby -f -d "$work" "$sby_file" "$task" > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  result=$(awk '{print $1; exit}' "$work/status" 2>/dev/null)
  if [ "$code" -eq 124 ]; then
    result="TIMEOUT"
  elif [ -z "$result" ] || { [ "$result" = "PASS" ] && [ "$code" -ne 0 ]; }; then
    result="ERROR"
  fi

  # A progress job starts from every state that meets the invariants proved by the other jobs
  free_start=$(grep -c "^$task: .*CHECK_PROGRESS=1" "$sby_file")
  case "$mode" in
    prove) kind="unbounded, induction depth ${depth:-20}" ;;
    bmc)
      if [ "$free_start" -ne 0 ]; then
        kind="depth ${depth:-20} from invariant states"
      else
        kind="bounded, depth ${depth:-20}"
      fi
      ;;
    cover) kind="cover, depth ${depth:-20}" ;;
    *) kind="mode ${mode:-unknown}" ;;
  esac
  if [ "$mode" = "prove" ] && [ "${engine%% *}" = "abc" ]; then
    kind="unbounded"
  fi

  printf 'formal: %-22s %-7s %-16s %-36s %4d s\n' "$unit.$task" "$result" "$engine" "$kind" "$seconds"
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

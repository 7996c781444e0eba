#!/usr/bin/env bash
# Formal job runner
set -u

out_dir=$1
shift
limit=${FORMAL_TIMEOUT:-1800}
parallel=${FORMAL_PARALLEL:-2}
mkdir -p "$out_dir"

# Read one option of a task from its job file
task_option() {
  awk -v task="$2" -v key="$3" '
    /^\[/ { section = $0; next }
    section == "[options]" && ($0 ~ "^" task ": *" key || $0 ~ "^" key) {
      sub("^" task ": *", ""); print $2; exit }' "$1"
}

run_job() {
  local job=$1
  local unit=${job%%:*}
  local task=${job#*:}
  local sby_file=dv/formal/$unit.sby
  local work=$out_dir/${unit}_$task
  local log=$out_dir/${unit}_$task.log
  local engine mode depth start code seconds result free_start kind

  # Read the engine and the mode of this task from its job file
  engine=$(awk -v task="$task" '
    /^\[/ { section = $0; next }
    section == "[engines]" && ($0 ~ "^" task ":" || $0 !~ /:/) && NF {
      sub("^" task ": *", ""); print; exit }' "$sby_file")
  mode=$(task_option "$sby_file" "$task" mode)
  depth=$(task_option "$sby_file" "$task" depth)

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
  free_start=$(grep -c "^$task: .*CHECK_PROGRESS=1 .*--top czf_output_formal" "$sby_file")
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

  printf 'formal: %-26s %-7s %-16s %-36s %4d s\n' "$unit.$task" "$result" "$engine" "$kind" "$seconds"
  echo "$result" > "$out_dir/${unit}_$task.result"
  if [ "$result" != "PASS" ]; then
    echo "formal: $unit.$task did not pass, see $log"
  fi
}

# Run the jobs, a few at a time
begin=$(date +%s)
echo "formal: $# jobs, $parallel at a time"
for job in "$@"; do
  rm -f "$out_dir/${job%%:*}_${job#*:}.result"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  run_job "$job" &
done
wait

# Count every job without a PASS, including one that left no result
failed=0
for job in "$@"; do
  result=$(cat "$out_dir/${job%%:*}_${job#*:}.result" 2>/dev/null)
  if [ "$result" != "PASS" ]; then
    failed=1
  fi
done

echo "formal: $(( $(date +%s) - begin )) s in all"
if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: all jobs passed"

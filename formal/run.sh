#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/.."
ROOT=$PWD
OUT=$ROOT/build/formal
JOBS=${FORMAL_JOBS:-$(nproc)}

# Each task's own time limit is the timeout option of its .sby file, and a task past it ends in
# TIMEOUT and fails. This outer limit only stops a hung tool.
HANG_LIMIT=${FORMAL_HANG_LIMIT:-3600}

# Every suite folder of every block, formal/<suite>/<suite>.sby
if [ -n "${FORMAL_SUITES:-}" ]; then
  SUITES=($FORMAL_SUITES)
else
  SUITES=()
  for folder in formal/*/; do
    SUITES+=("$(basename "$folder")")
  done
fi

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR=/tmp

for tool in sby yosys yosys-abc timeout; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
mkdir -p "$OUT/logs"

# TASK LIST

# Tasks start longest first by the time of the last run, so the pool drains evenly.
entries=()
for suite in "${SUITES[@]}"; do
  file=formal/$suite/$suite.sby
  [ -f "$file" ] || { echo "formal: $file not found"; exit 1; }
  names=$(awk '/^\[/ { section = $1; next } section == "[tasks]" && NF { print $1 }' "$file")
  [ -n "$names" ] || { echo "formal: no tasks in $file"; exit 1; }
  for task in $names; do
    last=$(awk '{ print $3 }' "$OUT/${suite}_$task/status" 2>/dev/null)
    entries+=("${last:-0} $suite $task")
  done
done
mapfile -t entries < <(printf '%s\n' "${entries[@]}" | sort -k1,1nr)

# RUN

rm -f "$OUT"/logs/*.rc

run_task() {
  local suite=$1 task=$2
  (cd "formal/$suite" && timeout "$HANG_LIMIT" sby -f -d "$OUT/${suite}_$task" "$suite.sby" "$task") \
    >"$OUT/logs/${suite}_$task.log" 2>&1
  echo $? >"$OUT/logs/${suite}_$task.rc"
}

start=$(date +%s)
for entry in "${entries[@]}"; do
  while (($(jobs -rp | wc -l) >= JOBS)); do wait -n; done
  run_task ${entry#* } &
done
wait
wall=$(($(date +%s) - start))

# REPORT

# sby leaves PASS, FAIL, UNKNOWN, ERROR or TIMEOUT in the task's status file. A task killed by
# the outer limit leaves none, a task without a time limit of its own is not accepted, and
# anything but PASS fails the run.
failed=0
printf '%-9s %-14s %-8s %-34s %-7s %s\n' suite task status bound limit seconds
for suite in "${SUITES[@]}"; do
  for task in $(awk '/^\[/ { section = $1; next } section == "[tasks]" && NF { print $1 }' \
    "formal/$suite/$suite.sby"); do
    dir=$OUT/${suite}_$task
    rc=$(cat "$OUT/logs/${suite}_$task.rc" 2>/dev/null || echo none)
    status=$(awk '{ print $1 }' "$dir/status" 2>/dev/null)
    [ "$rc" = 124 ] && status=TIMEOUT
    [ -n "$status" ] || status=NONE

    # Mode, depth, engine and time limit of the task as sby resolved them
    read -r mode depth engine limit < <(awk '
      /^\[/ { section = $1; next }
      section == "[options]" && $1 == "mode" { mode = $2 }
      section == "[options]" && $1 == "depth" { depth = $2 }
      section == "[options]" && $1 == "timeout" { limit = $2 }
      section == "[engines]" && NF && !engine { engine = $1 "_" $2 }
      END { print mode, (depth ? depth : 20), engine, (limit ? limit : "none") }' \
      "$dir/config.sby" 2>/dev/null)
    [ "${limit:-none}" != none ] || status="$status,NOLIMIT"
    [ "$status" = PASS ] && [ "$rc" = 0 ] || failed=$((failed + 1))
    case "${mode:-}" in
      bmc) bound="bounded, depth $depth" ;;
      cover) bound="cover, depth $depth" ;;
      prove) [ "$engine" = abc_pdr ] && bound="unbounded (abc pdr)" ||
        bound="unbounded (k-induction, k = $depth)" ;;
      *) bound=unknown ;;
    esac
    seconds=$(grep -ho 'Elapsed clock time.*(\([0-9]*\))' "$dir/logfile.txt" 2>/dev/null |
      sed 's/.*(\([0-9]*\))/\1/')
    printf '%-9s %-14s %-8s %-34s %-7s %s\n' "$suite" "$task" "$status" "$bound" "${limit:-none}" \
      "${seconds:--}"
  done
done
echo "formal: wall time ${wall} s on $JOBS jobs"

if ((failed)); then
  echo "formal: $failed task(s) did not pass (logs in build/formal/logs)"
  exit 1
fi
echo "formal: every task passed"

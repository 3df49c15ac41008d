#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_proofs.sh : runs every proof and summarizes the results
# ----------------------------------------------------------------------------
set -u -o pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

out_dir=${FORMAL_DIR:-build/formal}
timeout_s=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-$(nproc)}
pattern=${PROOFS:-}

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp

for tool in sby yosys yosys-abc yices-smt2 timeout /usr/bin/time; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool is not on PATH" >&2
    exit 1
  fi
done

shopt -s nullglob
files=(formal/*.sby)
shopt -u nullglob
if [ ${#files[@]} -eq 0 ]; then
  echo "formal: no proof files in formal/" >&2
  exit 1
fi
mkdir -p "$out_dir"

# ============================================================================
# Runs
# ============================================================================

tasks=()
for file in "${files[@]}"; do
  name=$(basename "$file" .sby)
  if ! file_tasks=$(sby --dumptasks "$file" 2>&1) || [ -z "$file_tasks" ]; then
    echo "formal: $file gives no task list: $file_tasks" >&2
    exit 1
  fi
  for task in $file_tasks; do
    if [ -n "$pattern" ] && ! [[ "${name}_$task" =~ $pattern ]]; then
      continue
    fi
    tasks+=("$file:$task")
  done
done
if [ ${#tasks[@]} -eq 0 ]; then
  echo "formal: no proof matches '$pattern'" >&2
  exit 1
fi

# Each task runs as a process of its own, in a work folder of its own, so
# the job count bounds the processes. Files named in FORMAL_FIRST start
# first, because the others fit beside them.
run_task() {
  local entry=$1
  local file=${entry%%:*}
  local task=${entry#*:}
  local work
  work="$out_dir/$(basename "$file" .sby)_$task"
  rm -rf "$work"
  /usr/bin/time -f '%U %S' -o "$work.cpu" timeout "$timeout_s" \
    sby -f -d "$work" "$file" "$task" >"$work.log" 2>&1
  echo $? >"$work.rc"
}

ordered=()
for first in ${FORMAL_FIRST:-}; do
  for entry in "${tasks[@]}"; do
    if [ "$(basename "${entry%%:*}" .sby)" = "$first" ]; then
      ordered+=("$entry")
    fi
  done
done
for entry in "${tasks[@]}"; do
  if [[ " ${ordered[*]} " != *" $entry "* ]]; then
    ordered+=("$entry")
  fi
done

start=$SECONDS
running=0
for entry in "${ordered[@]}"; do
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_task "$entry" &
  running=$((running + 1))
done
wait

# ============================================================================
# Summary
# ============================================================================

failed=0
cpu_total=0
printf '%-34s %-16s %-8s %-18s %7s %7s\n' proof engine result depth seconds cpu
for entry in "${tasks[@]}"; do
  file=${entry%%:*}
  task=${entry#*:}
  name=$(basename "$file" .sby)
  work="$out_dir/${name}_$task"
  config=$(sby --dumpcfg "$file" "$task" 2>/dev/null)
  mode=$(awk '$1 == "mode" {print $2}' <<<"$config")
  depth=$(awk '$1 == "depth" {print $2}' <<<"$config")
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' <<<"$config")

  result=MISSING
  seconds=-
  if [ "$(cat "$work.rc" 2>/dev/null)" = 124 ]; then
    result=TIMEOUT
    seconds=$timeout_s
  elif [ -f "$work/status" ]; then
    read -r result _ seconds <"$work/status"
  fi

  case "$mode" in
    prove) bound=unbounded ;;
    bmc) bound="depth ${depth:-20}" ;;
    cover) bound="covers to ${depth:-20}" ;;
    *) bound="mode ${mode:-unknown}" ;;
  esac

  # Only a pass counts; an unknown, error or missing status fails
  if [ "$result" != PASS ]; then
    failed=1
    step=$(sed -n 's/.*failed assertion .* step \([0-9]*\)$/\1/p' "$work/logfile.txt" 2>/dev/null | head -1)
    if [ -n "$step" ]; then
      bound="fails at step $step"
    fi
  fi
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {printf "%d", $1 + $2 + 0.5}' "$work.cpu" 2>/dev/null)
  cpu_total=$((cpu_total + ${cpu:-0}))
  printf '%-34s %-16s %-8s %-18s %7s %7s\n' "${name}_$task" "$engine" "$result" "$bound" "$seconds" "${cpu:--}"
done

echo "formal: ${#tasks[@]} tasks in $((SECONDS - start)) s, $cpu_total s of processor time, $jobs at a time"
if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED (logs in $out_dir)"
  exit 1
fi
echo "formal: every proof passed"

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

for tool in sby yosys yosys-abc yices-smt2; do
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

# Tasks of one file run in one process, two at a time, because they share a
# status database
run_file() {
  local file=$1
  local name
  name=$(basename "$file" .sby)
  local selected=()
  local entry
  for entry in "${tasks[@]}"; do
    if [ "${entry%%:*}" = "$file" ]; then
      selected+=("${entry#*:}")
      rm -rf "$out_dir/${name}_${entry#*:}"
    fi
  done
  if [ ${#selected[@]} -eq 0 ]; then
    return 0
  fi
  rm -rf "$out_dir/$name"
  timeout "$timeout_s" sby -f -j 2 --prefix "$out_dir/$name" "$file" "${selected[@]}" \
    >"$out_dir/$name.log" 2>&1
  echo $? >"$out_dir/$name.rc"
}

# Files run in parallel up to the job count
start=$SECONDS
running=0
for file in "${files[@]}"; do
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_file "$file" &
  running=$((running + 1))
done
wait

# ============================================================================
# Summary
# ============================================================================

failed=0
printf '%-34s %-16s %-8s %-18s %s\n' proof engine result depth seconds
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
  if [ "$(cat "$out_dir/$name.rc" 2>/dev/null)" = 124 ]; then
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
  printf '%-34s %-16s %-8s %-18s %s\n' "${name}_$task" "$engine" "$result" "$bound" "$seconds"
done

echo "formal: ${#tasks[@]} tasks in $((SECONDS - start)) s"
if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED (logs in $out_dir)"
  exit 1
fi
echo "formal: every proof passed"

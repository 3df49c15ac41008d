#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_tests.sh : parallel runner for the rows of the test tables
# ----------------------------------------------------------------------------
set -u -o pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

table=${TEST_TABLE:-dv/tests.tsv}
shopt -s nullglob
unit_tables=(dv/unit/*/tests.tsv dv/top/tests.ts[v])
shopt -u nullglob
log_dir=${TEST_LOG_DIR:-build/test}
jobs=${TEST_JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-600}
pattern=${TESTS:-}

# Simulator settings from make
for name in SIM SIM_FILELIST SIM_TOP SIM_SEED SIM_PARAM SIM_RANDOM_STATE SIM_STATUS SIM_BUILD_ERROR; do
  if [ -z "${!name:-}" ]; then
    echo "run_tests.sh: $name is not set; run the tests through make test" >&2
    exit 2
  fi
done
read -ra sim_command <<<"$SIM ${SIM_FLAGS:-}"

if [ ! -f "$table" ]; then
  echo "run_tests.sh: $table is missing" >&2
  exit 2
fi
mkdir -p "$log_dir"
log_dir=$(cd "$log_dir" && pwd)

# ============================================================================
# Table
# ============================================================================

names=()
declare -A row_list row_top row_seed row_expect row_args row_flags
line_number=0
separator=$'\x1f'
while IFS= read -r line || [ -n "$line" ]; do
  line_number=$((line_number + 1))
  IFS=$separator read -r name list top seed expect args flags <<<"${line//$'\t'/$separator}"
  if [ -z "$name" ] || [[ $name == \#* ]] || [ "$name" = name ]; then
    continue
  fi
  if [ -z "$list" ] || [ -z "$top" ] || ! [[ $seed =~ ^[0-9]+$ ]] ||
    { [ "$expect" != pass ] && [ "$expect" != known-fail ]; }; then
    echo "run_tests.sh: $table line $line_number is malformed" >&2
    exit 2
  fi
  if [ -n "${row_top[$name]:-}" ]; then
    echo "run_tests.sh: $table line $line_number repeats the name $name" >&2
    exit 2
  fi
  if [ -n "$pattern" ] && ! [[ $name =~ $pattern ]]; then
    continue
  fi
  names+=("$name")
  row_list[$name]=$list
  row_top[$name]=$top
  row_seed[$name]=$seed
  row_expect[$name]=$expect
  row_args[$name]=${args:-}
  row_flags[$name]=${flags:-}
done < <(if [ -z "${TEST_TABLE:-}" ]; then awk 1 "$table" "${unit_tables[@]}"; else awk 1 "$table"; fi)

if [ ${#names[@]} -eq 0 ]; then
  echo "run_tests.sh: no test in $table matches '${pattern}'" >&2
  exit 1
fi

# ============================================================================
# One test
# ============================================================================

# Writes PASS, FAIL, TIMEOUT or BUILD-ERROR and the seconds to NAME.result.
# A run that leaves no status file never reached simulation. Each run starts
# in a folder of its own, NAME.work, so that the simulator's work files stay
# there. The folder links to the top-level entries of the tree, because the
# file lists and C sources are named relative to the top.
run_one() {
  local name=$1
  local log="$log_dir/$name.log"
  local status_file="$log_dir/$name.status"
  local result_file="$log_dir/$name.result"
  local work="$log_dir/$name.work"
  local start=$SECONDS
  local command=("${sim_command[@]}")
  local extra=()
  local entry flag module verdict exit_code

  rm -f "$status_file" "$result_file"
  rm -rf "$work"
  mkdir -p "$work"
  for entry in "$root"/*; do
    if [ "$entry" != "$root/build" ]; then
      ln -s "$entry" "$work/$(basename "$entry")"
    fi
  done
  if [ ! -f "${row_list[$name]}" ]; then
    echo "missing file list: ${row_list[$name]}" >"$log"
    printf 'BUILD-ERROR\t0\n' >"$result_file"
    return
  fi

  command+=($SIM_FILELIST "${row_list[$name]}" $SIM_TOP "${row_top[$name]}")
  command+=($SIM_SEED "${row_seed[$name]}")
  command+=(${SIM_STATUS//\{status\}/$status_file})
  # param:NAME=VALUE overrides a parameter of the testbench top
  read -ra extra <<<"${row_args[$name]}"
  for word in "${extra[@]}"; do
    if [[ $word == param:* ]]; then
      command+=("$SIM_PARAM${word#param:}")
    else
      command+=("$word")
    fi
  done

  # Random start state of the DUT: random-state=MODULE, or random-state for
  # the module kg_X of a testbench tb_X
  for flag in ${row_flags[$name]}; do
    case $flag in
      random-state | random-state=*)
        module=${flag#random-state}
        module=${module#=}
        if [ -z "$module" ]; then
          module=kg_${row_top[$name]#tb_}
        fi
        local random=${SIM_RANDOM_STATE//\{seed\}/${row_seed[$name]}}
        command+=(${random//\{module\}/$module})
        ;;
      *)
        echo "unknown flag: $flag" >"$log"
        printf 'BUILD-ERROR\t0\n' >"$result_file"
        return
        ;;
    esac
  done

  {
    printf '%q ' "${command[@]}"
    printf '\n\n'
  } >"$log"
  (cd "$work" && exec timeout --kill-after=10 "$timeout_s" "${command[@]}") >>"$log" 2>&1 </dev/null
  exit_code=$?

  if [ $exit_code -eq 124 ] || [ $exit_code -eq 137 ]; then
    verdict=TIMEOUT
    echo "wall-clock time-out after $timeout_s s" >>"$log"
  elif [ ! -s "$status_file" ] || grep -q "^$SIM_BUILD_ERROR" "$status_file"; then
    verdict=BUILD-ERROR
  elif [ $exit_code -eq 0 ]; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  printf '%s\t%d\n' "$verdict" $((SECONDS - start)) >"$result_file"
}

# ============================================================================
# Parallel run
# ============================================================================

running=0
for name in "${names[@]}"; do
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" &
  running=$((running + 1))
done
wait

# ============================================================================
# Summary
# ============================================================================

failed=0
passed=0
known=0
printf '%-17s %6s  %s\n' result time test
for name in "${names[@]}"; do
  result_file="$log_dir/$name.result"
  if [ -f "$result_file" ]; then
    IFS=$'\t' read -r verdict seconds <"$result_file"
  else
    verdict=NO-RESULT
    seconds=0
  fi

  if [ "${row_expect[$name]}" = known-fail ]; then
    if [ "$verdict" = PASS ]; then
      shown="KNOWN-PASSED"
    else
      shown="KNOWN-$verdict"
      known=$((known + 1))
    fi
  else
    shown=$verdict
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  fi
  printf '%-17s %5ds  %s  (%s)\n' "$shown" "$seconds" "$name" "$log_dir/$name.log"
done

echo "tests: ${#names[@]} run, $passed passed, $failed failed, $known known failures"
if [ $failed -ne 0 ]; then
  exit 1
fi
exit 0

#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run.sh : run the joined mutants of mutants.tsv on copies
# ----------------------------------------------------------------------------
set -u -o pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
work=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
selected=${MUTANTS:-}

if [ ! -f "$table" ]; then
  echo "run.sh: $table is missing" >&2
  exit 2
fi
rm -rf "$work"
mkdir -p "$work"

separator=$'\x1f'
ids=()
declare -A row_file row_line row_old row_new row_test row_result
while IFS= read -r line || [ -n "$line" ]; do
  [[ -z $line || $line == \#* ]] && continue
  IFS=$separator read -r id unit file number class old new test joined result <<<"${line//$'\t'/$separator}"
  [ "$id" = id ] && continue
  [ "$joined" = yes ] || continue
  if [ -n "$selected" ] && ! [[ $id =~ $selected ]]; then
    continue
  fi
  ids+=("$id")
  row_file[$id]=$file
  row_line[$id]=$number
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_result[$id]=$result
done <"$table"

if [ ${#ids[@]} -eq 0 ]; then
  echo "run.sh: no joined mutant in $table" >&2
  exit 1
fi

# ============================================================================
# Baseline
# ============================================================================

# Each named test must pass on the product tree, or its kills mean nothing.
declare -A baseline
tests=$(printf '%s\n' "${row_test[@]}" | sort -u)
for test in $tests; do
  if TESTS="^$test\$" TEST_LOG_DIR="$work/baseline" TEST_JOBS=1 dv/run_tests.sh >/dev/null 2>&1 &&
    grep -q "^PASS" "$work/baseline/$test.result"; then
    baseline[$test]=pass
  else
    baseline[$test]=fail
    echo "baseline: $test does not pass on the product tree (see $work/baseline/$test.log)"
  fi
done

# ============================================================================
# One mutant
# ============================================================================

# Writes killed, survived, build-error, timeout, line-gone or baseline-fails.
run_one() {
  local id=$1
  local copy="$work/$id"
  local test=${row_test[$id]}
  local file=${row_file[$id]}
  local outcome verdict

  if [ "${baseline[$test]}" != pass ]; then
    echo baseline-fails >"$work/$id.outcome"
    return
  fi

  mkdir -p "$copy"
  cp -a rtl dv "$copy/"

  # The line must hold the old text, else the row is stale.
  if ! OLD="${row_old[$id]}" NEW="${row_new[$id]}" LINE="${row_line[$id]}" awk '
      NR == ENVIRON["LINE"] {
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text != ENVIRON["OLD"]) exit 1
        match($0, /^[ \t]*/)
        $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
        found = 1
      }
      { print }
      END { if (!found) exit 1 }
    ' "$file" >"$copy/$file.mutant"; then
    echo line-gone >"$work/$id.outcome"
    return
  fi
  mv "$copy/$file.mutant" "$copy/$file"

  TESTS="^$test\$" TEST_JOBS=1 "$copy/dv/run_tests.sh" >"$work/$id.log" 2>&1
  verdict=$(cut -f1 "$copy/build/test/$test.result" 2>/dev/null || echo NO-RESULT)
  case $verdict in
    PASS) outcome=survived ;;
    FAIL) outcome=killed ;;
    TIMEOUT) outcome=timeout ;;
    BUILD-ERROR) outcome=build-error ;;
    *) outcome=no-result ;;
  esac
  echo "$outcome" >"$work/$id.outcome"
}

# ============================================================================
# Parallel run and summary
# ============================================================================

running=0
for id in "${ids[@]}"; do
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$id" &
  running=$((running + 1))
done
wait

# A survivor whose recorded result begins with "waived" or "equivalent" keeps
# its reason in the table and does not fail the run.
failed=0
killed=0
printf 'id\toutcome\ttest\tfile:line\n' >"$work/results.tsv"
for id in "${ids[@]}"; do
  outcome=$(cat "$work/$id.outcome" 2>/dev/null || echo no-result)
  printf '%s\t%s\t%s\t%s:%s\n' "$id" "$outcome" "${row_test[$id]}" \
    "${row_file[$id]}" "${row_line[$id]}" >>"$work/results.tsv"
  note=""
  if [ "$outcome" = killed ]; then
    killed=$((killed + 1))
  elif [ "$outcome" = survived ] && [[ ${row_result[$id]} == waived* || ${row_result[$id]} == equivalent* ]]; then
    note=" (${row_result[$id]})"
  else
    failed=$((failed + 1))
  fi
  printf '%-6s %-14s %s  %s:%s%s\n' "$id" "$outcome" "${row_test[$id]}" \
    "${row_file[$id]}" "${row_line[$id]}" "$note"
done

echo "mutants: ${#ids[@]} run, $killed killed, $failed not killed (results in $work/results.tsv)"
[ $failed -eq 0 ]

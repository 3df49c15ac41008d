#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# coverage.sh : line and branch coverage of the RTL under Verilator
# ----------------------------------------------------------------------------
set -u -o pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

out=${COVERAGE_DIR:-build/coverage}
jobs=${COVERAGE_JOBS:-$(nproc)}
target=${COVERAGE_TARGET:-90}
exclusions=${COVERAGE_EXCLUSIONS:-dv/coverage_exclusions.txt}
plan=${COVERAGE_PLAN:-doc/verification.rst}
read -ra build_flags <<<"${COVERAGE_FLAGS:---binary --timing --assert --coverage-line --coverage-user -Wno-fatal -MAKEFLAGS OPT_FAST=-O0}"
read -ra extra_lists <<<"${COVERAGE_EXTRA_LISTS:-}"
read -ra one_build_tops <<<"${COVERAGE_ONE_BUILD:-}"
read -ra all_build_tops <<<"${COVERAGE_ALL_BUILDS:-}"
read -ra skipped_tops <<<"${COVERAGE_SKIP_TOPS:-}"
read -ra split_tops <<<"${COVERAGE_SPLIT_TOPS:-}"
read -ra split_flags <<<"${COVERAGE_SPLIT_FLAGS:-}"
read -ra unoptimized_tops <<<"${COVERAGE_UNOPTIMIZED_TOPS:-}"
read -ra unoptimized_flags <<<"${COVERAGE_UNOPTIMIZED_FLAGS:-}"
top_rows=${COVERAGE_TOP_ROWS:-}
timeout_s=${TEST_TIMEOUT:-600}
build_timeout_s=${COVERAGE_BUILD_TIMEOUT:-3600}
pattern=${TESTS:-}

for tool in verilator verilator_coverage python3 cc timeout md5sum /usr/bin/time; do
  if ! command -v "$tool" >/dev/null; then
    echo "coverage: $tool is not on PATH" >&2
    exit 1
  fi
done
for file in "$exclusions" "$plan" "${extra_lists[@]}"; do
  if [ ! -f "$file" ]; then
    echo "coverage: $file is missing" >&2
    exit 1
  fi
done

dpi_include="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"

shopt -s nullglob
tables=(dv/tests.tsv dv/unit/*/tests.tsv dv/top/tests.ts[v])
shopt -u nullglob
mkdir -p "$out/obj" "$out/run"

# Every model compiles the same Verilator runtime, so a compiler cache saves
# some 20 s of processor time per model.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  CCACHE_DIR="$(cd "$out" && pwd)/ccache"
  export CCACHE_DIR
fi

# ============================================================================
# Rows
# ============================================================================

# Each row becomes a run (plusargs and seed) of a model
# built from its file list, top and parameters. A model links the C files of
# every row of its testbench, because Verilator resolves every DPI import at
# link time where the simulator resolves only those called.
names=()
known_fail=()
other_builds=()
outside=()
unselected=()
declare -A row_build row_plusargs build_top build_list build_args build_sources seen_name first_build
line_number=0
while IFS=$'\x1f' read -r name list top seed expect args flags; do
  line_number=$((line_number + 1))
  if [ -z "$name" ] || [[ $name == \#* ]] || [ "$name" = name ]; then
    continue
  fi
  if [ -z "$list" ] || [ -z "$top" ] || ! [[ $seed =~ ^[0-9]+$ ]] ||
    { [ "$expect" != pass ] && [ "$expect" != known-fail ]; }; then
    echo "coverage.sh: test table line $line_number is malformed" >&2
    exit 2
  fi
  if [ -n "${seen_name[$name]:-}" ]; then
    echo "coverage.sh: the test name $name is used twice" >&2
    exit 2
  fi
  seen_name[$name]=1

  compile=()
  sources=()
  plusargs=("+verilator+seed+$seed")
  for word in ${args:-}; do
    case $word in
      param:*) compile+=("-G${word#param:}") ;;
      +*) plusargs+=("$word") ;;
      *.c | *.cc | *.cpp) sources+=("$word") ;;
      *) compile+=("$word") ;;
    esac
  done

  for source in "${sources[@]}"; do
    if [[ " ${build_sources[$list:$top]:-} " != *" $source "* ]]; then
      build_sources[$list:$top]="${build_sources[$list:$top]:-} $source"
    fi
  done

  if [ -n "$pattern" ] && ! [[ $name =~ $pattern ]]; then
    continue
  fi

  # A failing run writes no coverage data, so known failures are not run
  if [ "$expect" = known-fail ]; then
    known_fail+=("$name")
    continue
  fi

  # Rows of the tops in COVERAGE_SKIP_TOPS are not run. A top in
  # COVERAGE_ONE_BUILD (every top with "all") runs the parameter set of its
  # first row only.
  if [[ " ${skipped_tops[*]} " == *" $top "* ]]; then
    outside+=("$name")
    continue
  fi

  # Rows of a split top run only where COVERAGE_TOP_ROWS selects them
  if [[ " ${split_tops[*]} " == *" $top "* ]] && [ -n "$top_rows" ] && ! [[ $name =~ $top_rows ]]; then
    unselected+=("$name")
    continue
  fi
  key="$top-$(printf '%s\n' "$list" "$top" "${compile[@]}" | md5sum | cut -c1-8)"
  if [[ " ${one_build_tops[*]} " =~ \ ($top|all)\  ]] && [[ " ${all_build_tops[*]} " != *" $top "* ]]; then
    first_build[$list:$top]=${first_build[$list:$top]:-$key}
    if [ "${first_build[$list:$top]}" != "$key" ]; then
      other_builds+=("$name")
      continue
    fi
  fi

  # Verilator can randomize the start state of the whole model only, and
  # with the testbench randomized too, rows fail that pass in the simulator.
  # Such a row therefore starts from zeros here, and make test runs it from
  # a random start.
  for flag in ${flags:-}; do
    case $flag in
      random-state | random-state=*) ;;
      *)
        echo "coverage.sh: $name has the unknown flag $flag" >&2
        exit 2
        ;;
    esac
  done

  build_top[$key]=$top
  build_list[$key]=$list
  build_args[$key]="${compile[*]}"
  names+=("$name")
  row_build[$name]=$key
  row_plusargs[$name]="${plusargs[*]}"
done < <(awk 1 "${tables[@]}" | tr '\t' '\037')

if [ ${#names[@]} -eq 0 ]; then
  echo "coverage.sh: no test matches '$pattern'" >&2
  exit 1
fi

# ============================================================================
# Builds
# ============================================================================

# Files a list names, through nested -f lists
list_files() {
  local list=$1
  local word
  while read -r word _; do
    case $word in
      -f) ;;
      "" | //* | +* | -*) ;;
      *) echo "$word" ;;
    esac
  done <"$list"
  sed -n 's/^[[:space:]]*-f[[:space:]]\+\([^[:space:]]*\).*/\1/p' "$list" | while read -r nested; do
    echo "$nested"
    [ -f "$nested" ] && list_files "$nested"
  done
}

# CPU seconds, user and system, of a run timed by /usr/bin/time
cpu_seconds() {
  awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {cpu = $1 + $2} END {printf "%d", cpu + 0.5}' "$1" 2>/dev/null || echo 0
}

# An unchanged model is not rebuilt, because Verilator skips identical
# sources and make finds the objects current.
build_one() {
  local key=$1
  local folder="$out/obj/$key"
  local start=$SECONDS
  local -a extra
  local source object list file exit_code verdict files
  read -ra extra <<<"${build_args[$key]}"
  rm -f "$folder.result"
  : >"$folder.log"
  if [ ! -f "${build_list[$key]}" ]; then
    echo "missing file list: ${build_list[$key]}" >"$folder.log"
    echo FAIL >"$folder.result"
    return
  fi

  # Bound cover and property modules join every model of the block's
  # package, file by file where the model does not list them already,
  # because a bind to an absent module is ignored.
  files=$(list_files "${build_list[$key]}")
  if grep -qxF rtl/common/kg_pkg.sv <<<"$files"; then
    for list in "${extra_lists[@]}"; do
      for file in $(list_files "$list"); do
        if [[ $file == *.sv ]] && ! grep -qxF "$file" <<<"$files"; then
          extra+=("$file")
        fi
      done
    done
  fi

  # A split top keeps its tasks and functions as functions of their own and
  # compiles with every job, because inlined into one process it is too
  # large to compile
  local build_jobs=1
  if [[ " ${split_tops[*]} " == *" ${build_top[$key]} "* ]]; then
    extra+=("${split_flags[@]}")
    build_jobs=$jobs
  fi
  if [[ " ${unoptimized_tops[*]} " == *" ${build_top[$key]} "* ]]; then
    extra+=("${unoptimized_flags[@]}")
  fi

  # C harnesses are compiled as C, as the simulator does. Verilator would
  # compile them as C++, and a file without extern "C" then links no import.
  mkdir -p "$folder.c"
  for source in ${build_sources[${build_list[$key]}:${build_top[$key]}]:-}; do
    if [[ $source != *.c ]]; then
      extra+=("$source")
      continue
    fi
    object="$folder.c/$(basename "${source%.c}").o"
    if ! cc -O2 -I"$dpi_include" -c "$source" -o "$object.new" >>"$folder.log" 2>&1; then
      echo FAIL >"$folder.result"
      return
    fi
    if cmp -s "$object.new" "$object"; then
      rm -f "$object.new"
    else
      mv -f "$object.new" "$object"
    fi
    extra+=("$root/$object")
  done

  /usr/bin/time -f '%U %S' -o "$folder.cpu" timeout --kill-after=10 "$build_timeout_s" \
    verilator "${build_flags[@]}" --top-module "${build_top[$key]}" -f "${build_list[$key]}" \
    "${extra[@]}" -Mdir "$folder" -o sim --build-jobs "$build_jobs" >>"$folder.log" 2>&1
  exit_code=$?
  if [ $exit_code -eq 0 ]; then
    verdict=PASS
  elif [ $exit_code -eq 124 ] || [ $exit_code -eq 137 ]; then
    echo "build time-out after $build_timeout_s s" >>"$folder.log"
    verdict=TIMEOUT
  else
    verdict=FAIL
  fi
  echo "$verdict $((SECONDS - start)) $(cpu_seconds "$folder.cpu")" >"$folder.result"
}

run_one() {
  local name=$1
  local folder="$out/run/$name"
  local binary="$out/obj/${row_build[$name]}/sim"
  local start=$SECONDS
  local verdict exit_code
  local -a plusargs
  read -ra plusargs <<<"${row_plusargs[$name]}"
  rm -rf "$folder" && mkdir -p "$folder"
  if ! grep -qs '^PASS' "$out/obj/${row_build[$name]}.result"; then
    printf 'BUILD-ERROR\t0\n' >"$folder/result"
    return
  fi
  /usr/bin/time -f '%U %S' -o "$folder/cpu" timeout --kill-after=10 "$timeout_s" \
    "$binary" "${plusargs[@]}" "+verilator+coverage+file+$folder/coverage.dat" \
    >"$folder/log" 2>&1 </dev/null
  exit_code=$?
  if [ $exit_code -eq 124 ] || [ $exit_code -eq 137 ]; then
    verdict=TIMEOUT
  elif [ $exit_code -ne 0 ] || grep -q '%Error' "$folder/log"; then
    verdict=FAIL
  elif [ ! -s "$folder/coverage.dat" ]; then
    verdict=NO-DATA
  else
    verdict=PASS
  fi
  printf '%s\t%d\t%s\n' "$verdict" $((SECONDS - start)) "$(cpu_seconds "$folder/cpu")" >"$folder/result"
}

parallel() {
  local function=$1
  shift
  local running=0
  for item in "$@"; do
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
    "$function" "$item" &
    running=$((running + 1))
  done
  wait
}

started=$SECONDS
# A split top compiles with every job, so it is built alone and first
keys=$(printf '%s\n' "${row_build[@]}" | sort -u)
first_keys=""
for top in "${split_tops[@]}"; do
  first_keys+=" $(grep "^$top-" <<<"$keys" | tr '\n' ' ')"
done
other_keys=$(grep -vxF -f <(printf '%s\n' $first_keys) <<<"$keys" | tr '\n' ' ')
keys="$first_keys $other_keys"
echo "coverage: ${#names[@]} tests on $(wc -w <<<"$keys") models, $jobs at a time"
for key in $first_keys; do
  build_one "$key"
done
parallel build_one $other_keys
built=$SECONDS
parallel run_one "${names[@]}"

# ============================================================================
# Results
# ============================================================================

failed=0
data=()
build_cpu=0
run_cpu=0
printf '%-12s %7s %7s  %s\n' result wall cpu model
for key in $keys; do
  read -r verdict seconds cpu <"$out/obj/$key.result" 2>/dev/null || verdict=NO-RESULT
  build_cpu=$((build_cpu + ${cpu:-0}))
  printf '%-12s %6ss %6ss  %s  (%s)\n' "$verdict" "${seconds:-0}" "${cpu:-0}" "$key" "$out/obj/$key.log"
done
printf '%-12s %7s %7s  %s\n' result wall cpu test
for name in "${names[@]}"; do
  IFS=$'\t' read -r verdict seconds cpu <"$out/run/$name/result" || verdict=NO-RESULT
  run_cpu=$((run_cpu + ${cpu:-0}))
  if [ "$verdict" = PASS ]; then
    data+=("$out/run/$name/coverage.dat")
  else
    failed=$((failed + 1))
  fi
  if [ "$verdict" = BUILD-ERROR ]; then
    printf '%-12s %6ss %6ss  %s  (%s)\n' "$verdict" 0 0 "$name" "$out/obj/${row_build[$name]}.log"
  else
    printf '%-12s %6ss %6ss  %s  (%s)\n' "$verdict" "${seconds:-0}" "${cpu:-0}" "$name" "$out/run/$name/log"
  fi
done
echo "coverage runs: ${#names[@]} run, $failed failed, models built in $((built - started)) s" \
  "($build_cpu CPU s), tests run in $((SECONDS - built)) s ($run_cpu CPU s)"
if [ ${#known_fail[@]} -ne 0 ]; then
  echo "not run, expected to fail: ${known_fail[*]}"
fi
if [ ${#other_builds[@]} -ne 0 ]; then
  echo "not run, ${#other_builds[@]} rows of further parameter sets: ${other_builds[*]}"
fi
if [ ${#outside[@]} -ne 0 ]; then
  echo "not run, ${#outside[@]} rows of ${skipped_tops[*]}: ${outside[*]}"
fi
if [ ${#unselected[@]} -ne 0 ]; then
  echo "not run, ${#unselected[@]} rows of ${split_tops[*]} outside COVERAGE_TOP_ROWS: ${unselected[*]}"
fi

# Merge into one data file, an LCOV file and annotated sources
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no run produced coverage data"
  echo "coverage: FAILED"
  exit 1
fi
rm -rf "$out/annotated"
verilator_coverage --write "$out/merged.dat" "${data[@]}" >/dev/null &&
  verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null &&
  verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >/dev/null ||
  { echo "coverage: merging the coverage data failed"; echo "coverage: FAILED"; exit 1; }

python3 - "$out/merged.dat" "$exclusions" "$plan" "$target" <<'EOF' | tee "$out/report.txt"
import glob, os, re, sys
from collections import defaultdict

data_file, exclusion_file, plan_file, target = sys.argv[1:4] + [float(sys.argv[4])]
NOT_RTL = re.compile(r"^rtl/common/(checkers|macros)/|_(checker|bind|binds)\.sv$")
problems = []

def unit_of(path):
    return path.split("/")[1]

def is_rtl(path):
    return path.startswith("rtl/") and path.count("/") == 2 and not NOT_RTL.search(path)

# ============================================================================
# Exclusions: file, lines (N, N-M, "function NAME" or "all") and a reason
# ============================================================================

def function_lines(path, name):
    source = open(path).read().split("\n")
    for number, text in enumerate(source, 1):
        if re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
            last = next(end for end in range(number, len(source) + 1) if "endfunction" in source[end - 1])
            return number, last
    sys.exit(f"{exclusion_file}: no function {name} in {path}")

excluded = []
for number, text in enumerate(open(exclusion_file), 1):
    if not text.strip() or text.startswith("#"):
        continue
    fields = [field for field in text.rstrip("\n").split("\t") if field]
    if len(fields) < 3 or not os.path.isfile(fields[0]):
        sys.exit(f"{exclusion_file}:{number}: needs an RTL file, lines and a reason")
    span = re.fullmatch(r"(\d+)(?:-(\d+))?|function (\w+)|all", fields[1])
    if not span:
        sys.exit(f"{exclusion_file}:{number}: lines must be N, N-M, function NAME or all")
    if fields[1] == "all":
        first, last = 1, 1 << 30
    elif span.group(3):
        first, last = function_lines(fields[0], span.group(3))
    else:
        first, last = int(span.group(1)), int(span.group(2) or span.group(1))
    excluded.append([fields[0], first, last, 0])

def is_excluded(path, line):
    for entry in excluded:
        if entry[0] == path and entry[1] <= line <= entry[2]:
            entry[3] += 1
            return True
    return False

# ============================================================================
# Cover points of the test plan (section "Cover points", first column)
# ============================================================================

# Each row of the first table gives the name, the module that holds it in
# its third cell, and its state (exists or unmet) in its fourth. An unmet
# point must have a row in the second table, which gives the reason.
plan_points = []
unmet_reasons = {}
section = re.search(r"^\d+\.\d+ Cover points\n-+\n(.*?)(?=^\d+(\.\d+)? [A-Z][^\n]*\n[-=]+\n)",
                    open(plan_file).read(), re.S | re.M)
tables = re.split(r"^\.\. list-table::", section.group(1), flags=re.M)[1:] if section else []
for index, table in enumerate(tables[:2]):
    table = re.split(r"\n(?=\S)", table)[0]
    for row in re.split(r"^\s+\* - ", table, flags=re.M)[1:]:
        cells = [" ".join(cell.split()) for cell in re.split(r"\n\s+- ", row.strip())]
        name = re.fullmatch(r"``(c[g]?_\w+)``", cells[0])
        if not name:
            continue
        if index == 1:
            if len(cells) < 2 or not cells[1]:
                sys.exit(f"{plan_file}: unmet cover point {name.group(1)} has no reason")
            unmet_reasons[name.group(1)] = cells[1]
            continue
        module = re.fullmatch(r"``(\w+)``", cells[2]) if len(cells) > 2 else None
        state = cells[3].lower() if len(cells) > 3 else ""
        if state not in ("exists", "unmet"):
            sys.exit(f"{plan_file}: cover point {name.group(1)} has the state '{state}'")
        plan_points.append((name.group(1), module.group(1) if module else "", state))
if not plan_points:
    sys.exit(f"{plan_file}: no cover point table found")
for name, _, state in plan_points:
    if state == "unmet" and name not in unmet_reasons:
        sys.exit(f"{plan_file}: unmet cover point {name} is missing from the table of reasons")

# ============================================================================
# Coverage data, summed over instances, parameter sets and tests
# ============================================================================

lines = defaultdict(int)
branches = defaultdict(int)
covers = defaultdict(int)
groups = defaultdict(int)
for number, text in enumerate(open(data_file, encoding="latin-1"), 1):
    text = text.rstrip("\n")
    if not text or text.startswith("# SystemC::Coverage"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", text)
    if not match:
        sys.exit(f"{data_file}:{number}: line not understood")
    try:
        point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:])
    except ValueError:
        sys.exit(f"{data_file}:{number}: point not understood")
    path, kind, count = point.get("f", ""), point.get("t", ""), int(match.group(2))
    if kind == "user":
        scope = []
        for part in reversed(point.get("h", "").split(".")[:-1]):
            if "[" not in part:
                break
            scope.insert(0, part)
        covers[point.get("o", ""), os.path.basename(path)[:-3], ".".join(scope)] += count
        continue
    if kind == "covergroup":
        groups[point.get("page", "").split("/")[-1], os.path.basename(path)[:-3], point.get("h", "")] += count
        continue
    if kind not in ("line", "branch", "toggle", "expr"):
        sys.exit(f"{data_file}:{number}: unknown point type '{kind}'")
    if not is_rtl(path) or kind not in ("line", "branch"):
        continue
    spans = point.get("S", point["l"] if kind == "line" else "")
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        for line in range(int(first), int(last or first) + 1):
            lines[path, line] = max(lines[path, line], count)
    if kind == "branch":
        branches[path, int(point["l"]), point["n"], point["o"]] += count

# ============================================================================
# Figures per unit folder
# ============================================================================

units = defaultdict(lambda: {"lines": [0, 0, 0], "branches": [0, 0, 0], "missed": defaultdict(list)})
for (path, line), count in lines.items():
    figure = units[unit_of(path)]["lines"]
    if is_excluded(path, line):
        figure[2] += 1
        continue
    figure[0] += count > 0
    figure[1] += 1
    if count == 0:
        units[unit_of(path)]["missed"][path].append(str(line))
for (path, line, column, arm), count in sorted(branches.items(), key=lambda item: (item[0][0], item[0][1], int(item[0][2]))):
    figure = units[unit_of(path)]["branches"]
    if is_excluded(path, line):
        figure[2] += 1
        continue
    figure[0] += count > 0
    figure[1] += 1
    if count == 0:
        units[unit_of(path)]["missed"][path].append(f"{line}:{arm}")

# RTL files with logic that no test elaborated
unseen = defaultdict(list)
seen = {path for path, _ in lines}
for path in sorted(glob.glob("rtl/*/*.sv")):
    if is_rtl(path) and path not in seen and re.search(r"\balways(_ff|_comb|_latch)?\b", open(path).read()):
        if not is_excluded(path, 1):
            unseen[unit_of(path)].append(path)

def percent(figure):
    return 100.0 * figure[0] / figure[1] if figure[1] else 0.0

folders = sorted({unit_of(path) for path in glob.glob("rtl/*/*.sv") if is_rtl(path)})
below = []
print(f"\n{'unit':<10} {'lines':>19} {'branches':>19}  {'target':>6}  {'excluded':>8}  result")
for unit in folders:
    entry = units.get(unit)
    if entry is None:
        print(f"{unit:<10} {'no data':>19} {'no data':>19}  {target:>5.0f}%  {'':>8}  BELOW TARGET")
        below.append(f"{unit} (no data)")
        continue
    line_figure, branch_figure = entry["lines"], entry["branches"]
    ok = percent(line_figure) >= target and percent(branch_figure) >= target and not unseen[unit]
    if not ok:
        below.append(f"{unit} (lines {percent(line_figure):.1f}%, branches {percent(branch_figure):.1f}%"
                     f"{', files not elaborated' if unseen[unit] else ''})")
    print(f"{unit:<10} {line_figure[0]:>6}/{line_figure[1]:<5} {percent(line_figure):5.1f}%"
          f" {branch_figure[0]:>6}/{branch_figure[1]:<5} {percent(branch_figure):5.1f}%"
          f"  {target:>5.0f}%  {line_figure[2] + branch_figure[2]:>8}  {'met' if ok else 'BELOW TARGET'}")

totals = [sum(units[unit][kind][index] for unit in units) for kind in ("lines", "branches") for index in (0, 1)]
print(f"{'all':<10} {totals[0]:>6}/{totals[1]:<5} {percent(totals[0:2]):5.1f}%"
      f" {totals[2]:>6}/{totals[3]:<5} {percent(totals[2:4]):5.1f}%")

print("\nMissed lines and branches (line or line:arm)")
for unit in folders:
    for path in unseen.get(unit, []):
        print(f"  {path}: not elaborated by any test")
    for path, misses in sorted(units[unit]["missed"].items()) if unit in units else []:
        print(f"  {path}: {' '.join(misses)}")

# ============================================================================
# Cover points
# ============================================================================

# A cover property inside a generate loop must be hit in every iteration,
# and a covergroup in every bin.
missed_points = []
unmet_points = []
print(f"\n{'cover point':<28} {'hit':>9}  result")
for name, module, plan_state in plan_points:
    found = groups if name.startswith("cg_") else covers
    bins = [count for (point, where, _), count in found.items()
            if point == name and module in ("", where)]
    hit = sum(count > 0 for count in bins)
    if not bins:
        state = "NOT PRESENT"
    elif hit < len(bins):
        state = "NOT HIT"
    else:
        state = "hit"
    if state != "hit" and plan_state == "unmet":
        unmet_points.append(name)
        state += ", UNMET BY PLAN"
    elif state != "hit":
        missed_points.append(name)
    print(f"{name:<28} {hit:>4}/{len(bins):<4}  {state}")
others = sorted({point for point, _, _ in covers} - {name for name, _, _ in plan_points})
if others:
    print(f"cover points not in the test plan (not part of the result): {' '.join(others)}")

for path, first, last, hits in excluded:
    if hits == 0:
        problems.append(f"exclusion {path} lines {first}-{last} matches no coverage point")

# ============================================================================
# Summary
# ============================================================================

# A unit below the target and a missed cover point fail, as does a report
# that cannot be made complete. A point that the plan lists as unmet, with
# its reason, is printed and does not fail.
print()
for text in below:
    problems.append(f"BELOW TARGET {target:.0f}%: {text}")
if missed_points:
    problems.append(f"COVER POINTS MISSED: {len(missed_points)} of {len(plan_points)}: {' '.join(missed_points)}")
if unmet_points:
    print(f"coverage: {len(unmet_points)} cover points unmet, as the plan lists:")
    for name in unmet_points:
        print(f"  {name}: {unmet_reasons[name]}")
hit_points = len(plan_points) - len(missed_points) - len(unmet_points)
print(f"coverage: {len(folders) - len(below)} of {len(folders)} units at or above {target:.0f}%,"
      f" {hit_points} of {len(plan_points)} cover points hit")
for text in problems:
    print(f"coverage: {text}")
sys.exit(1 if problems else 0)
EOF
if [ "${PIPESTATUS[0]}" -ne 0 ]; then
  failed=$((failed + 1))
fi
if ! grep -q '^coverage: [0-9]* of [0-9]* units at or above' "$out/report.txt" 2>/dev/null; then
  echo "coverage: the report in $out/report.txt is incomplete"
  failed=$((failed + 1))
fi

echo "annotated sources in $out/annotated, LCOV data in $out/merged.info"
if [ $failed -ne 0 ]; then
  echo "coverage: FAILED"
  exit 1
fi
echo "coverage: every run passed and the report is complete"
exit 0

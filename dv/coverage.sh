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
read -ra build_flags <<<"${COVERAGE_FLAGS:---binary --timing --assert --coverage-line --coverage-user -Wno-fatal -MAKEFLAGS OPT_FAST=-O0}"
timeout_s=${TEST_TIMEOUT:-600}
pattern=${TESTS:-}

dpi_include="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"

shopt -s nullglob
tables=(dv/tests.tsv dv/unit/*/tests.tsv dv/top/tests.ts[v])
shopt -u nullglob
mkdir -p "$out/obj" "$out/run"

# ============================================================================
# Rows
# ============================================================================

# Each row becomes a run (plusargs, seed and random start state) of a model
# built from its file list, top and parameters. A model links the C files of
# every row of its testbench, because Verilator resolves every DPI import at
# link time where the simulator resolves only those called.
names=()
skipped=()
declare -A row_build row_plusargs build_top build_list build_args build_sources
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
  if [ -n "$pattern" ] && ! [[ $name =~ $pattern ]]; then
    continue
  fi

  # A failing run writes no coverage data, so known failures are not run
  if [ "$expect" = known-fail ]; then
    skipped+=("$name")
    continue
  fi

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

  # Verilator randomizes the start state of the whole model, not of one module
  for flag in ${flags:-}; do
    case $flag in
      random-state | random-state=*) plusargs+=(+verilator+rand+reset+2) ;;
      *)
        echo "coverage.sh: $name has the unknown flag $flag" >&2
        exit 2
        ;;
    esac
  done

  key="$top-$(printf '%s\n' "$list" "$top" "${compile[@]}" | md5sum | cut -c1-8)"
  build_top[$key]=$top
  build_list[$key]=$list
  build_args[$key]="${compile[*]}"
  for source in "${sources[@]}"; do
    if [[ " ${build_sources[$list:$top]:-} " != *" $source "* ]]; then
      build_sources[$list:$top]="${build_sources[$list:$top]:-} $source"
    fi
  done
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

# An unchanged model is not rebuilt, because Verilator skips identical
# sources and make finds the objects current.
build_one() {
  local key=$1
  local folder="$out/obj/$key"
  local start=$SECONDS
  local -a extra
  local source object
  read -ra extra <<<"${build_args[$key]}"
  rm -f "$folder.result"
  : >"$folder.log"
  if [ ! -f "${build_list[$key]}" ]; then
    echo "missing file list: ${build_list[$key]}" >"$folder.log"
    echo FAIL >"$folder.result"
    return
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

  if verilator "${build_flags[@]}" --top-module "${build_top[$key]}" \
    -f "${build_list[$key]}" "${extra[@]}" -Mdir "$folder" -o sim --build-jobs 1 \
    >>"$folder.log" 2>&1; then
    echo "PASS $((SECONDS - start))" >"$folder.result"
  else
    echo "FAIL $((SECONDS - start))" >"$folder.result"
  fi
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
  timeout --kill-after=10 "$timeout_s" "$binary" "${plusargs[@]}" \
    "+verilator+coverage+file+$folder/coverage.dat" >"$folder/log" 2>&1 </dev/null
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
  printf '%s\t%d\n' "$verdict" $((SECONDS - start)) >"$folder/result"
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

keys=$(printf '%s\n' "${row_build[@]}" | sort -u)
echo "coverage: ${#names[@]} tests on $(echo "$keys" | wc -l) models, $jobs at a time"
parallel build_one $keys
parallel run_one "${names[@]}"

# ============================================================================
# Results
# ============================================================================

failed=0
data=()
printf '%-12s %6s  %s\n' result time test
for name in "${names[@]}"; do
  IFS=$'\t' read -r verdict seconds <"$out/run/$name/result" || verdict=NO-RESULT
  if [ "$verdict" = PASS ]; then
    data+=("$out/run/$name/coverage.dat")
  else
    failed=$((failed + 1))
  fi
  if [ "$verdict" = BUILD-ERROR ]; then
    printf '%-12s %5ss  %s  (%s)\n' "$verdict" 0 "$name" "$out/obj/${row_build[$name]}.log"
  else
    printf '%-12s %5ss  %s  (%s)\n' "$verdict" "${seconds:-0}" "$name" "$out/run/$name/log"
  fi
done
echo "coverage runs: ${#names[@]} run, $failed failed"
if [ ${#skipped[@]} -ne 0 ]; then
  echo "not run, expected to fail: ${skipped[*]}"
fi

# Merge into one data file, an LCOV file and annotated sources
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no run produced coverage data"
  exit 1
fi
rm -rf "$out/annotated"
verilator_coverage --write "$out/merged.dat" "${data[@]}" >/dev/null &&
  verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null &&
  verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >/dev/null ||
  { echo "coverage: merging the coverage data failed"; exit 1; }

python3 - "$out/merged.dat" "$exclusions" "$target" <<'EOF' || failed=$((failed + 1))
import glob, os, re, sys
from collections import defaultdict

data_file, exclusion_file, target = sys.argv[1], sys.argv[2], float(sys.argv[3])
NOT_RTL = re.compile(r"^rtl/common/(checkers|macros)/|_(checker|bind|binds)\.sv$")

def unit_of(path):
    return path.split("/")[1]

def is_rtl(path):
    return path.startswith("rtl/") and path.count("/") == 2 and not NOT_RTL.search(path)

# Exclusions: file, lines (N, N-M, "function NAME" or "all") and a reason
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

# Points summed over instances, parameter sets and tests
lines = defaultdict(int)
branches = defaultdict(int)
covers = defaultdict(int)
for text in open(data_file, encoding="latin-1"):
    match = re.match(r"C '(.*)' (\d+)$", text.strip())
    if not match:
        continue
    point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:])
    path, kind, count = point.get("f", ""), point.get("t", ""), int(match.group(2))
    if kind == "user" and path.startswith("rtl/"):
        covers[path, int(point["l"]), point.get("o", "")] += count
    if not is_rtl(path) or kind not in ("line", "branch"):
        continue
    spans = point.get("S", point["l"] if kind == "line" else "")
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        for line in range(int(first), int(last or first) + 1):
            lines[path, line] = max(lines[path, line], count)
    if kind == "branch":
        branches[path, int(point["l"]), point["n"], point["o"]] += count

# Figures per unit folder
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

folders = sorted({unit_of(path) for path in glob.glob("rtl/*/*.sv") if is_rtl(path)})
failing = 0
print(f"\n{'unit':<10} {'lines':>15} {'branches':>15}  {'target':>6}  {'excluded':>8}  result")
def percent(figure):
    return 100.0 * figure[0] / figure[1] if figure[1] else 0.0
for unit in folders:
    entry = units.get(unit)
    if entry is None:
        print(f"{unit:<10} {'no data':>15} {'no data':>15}  {target:>5.0f}%  {'':>8}  FAIL")
        failing += 1
        continue
    line_figure, branch_figure = entry["lines"], entry["branches"]
    ok = percent(line_figure) >= target and percent(branch_figure) >= target and not unseen[unit]
    failing += not ok
    print(f"{unit:<10} {line_figure[0]:>5}/{line_figure[1]:<4} {percent(line_figure):5.1f}%"
          f" {branch_figure[0]:>5}/{branch_figure[1]:<4} {percent(branch_figure):5.1f}%"
          f"  {target:>5.0f}%  {line_figure[2] + branch_figure[2]:>8}  {'pass' if ok else 'FAIL'}")

print("\nMissed lines and branches (line or line:arm)")
for unit in folders:
    for path in unseen.get(unit, []):
        print(f"  {path}: not elaborated by any test")
    for path, misses in sorted(units[unit]["missed"].items()) if unit in units else []:
        print(f"  {path}: {' '.join(misses)}")

# Cover points of the checkers are listed but do not decide the result
missed_covers = [f"{path}:{line} {name}" for (path, line, name), count in sorted(covers.items()) if count == 0]
print(f"\nCover points in rtl/: {len(covers) - len(missed_covers)} of {len(covers)} hit (not part of the result)")
for text in missed_covers:
    print(f"  not hit: {text}")

for path, first, last, hits in excluded:
    if hits == 0:
        print(f"exclusion {path} lines {first}-{last} matches no coverage point")
        failing += 1

print(f"\ncoverage: {failing} of {len(folders)} units below {target:.0f}% or without data")
sys.exit(1 if failing else 0)
EOF

echo "annotated sources in $out/annotated, LCOV data in $out/merged.info"
if [ $failed -ne 0 ]; then
  echo "coverage: FAILED"
  exit 1
fi
exit 0

#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# draw.sh : draw one-line RTL faults of a unit into mutants.tsv
# ----------------------------------------------------------------------------
set -euo pipefail

# A bare & in a replacement must stay a literal ampersand.
shopt -u patsub_replacement 2>/dev/null || true

if [ $# -ne 3 ]; then
  echo "usage: dv/mutants/draw.sh UNIT COUNT CONTROL_COUNT" >&2
  exit 2
fi
unit=$1
count=$2
control_count=$3
if ! [[ $count =~ ^[0-9]+$ && $control_count =~ ^[0-9]+$ ]] || [ "$control_count" -gt "$count" ]; then
  echo "draw.sh: COUNT and CONTROL_COUNT must be numbers, CONTROL_COUNT <= COUNT" >&2
  exit 2
fi

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
seed="kg-mutants-$unit"

shopt -s nullglob
sources=()
for source in rtl/"$unit"/*.sv; do
  case $source in
    *_checker.sv | *_bind.sv | *_binds.sv) ;;
    *) sources+=("$source") ;;
  esac
done
if [ ${#sources[@]} -eq 0 ]; then
  echo "draw.sh: no source in rtl/$unit" >&2
  exit 1
fi
if [ ! -f "$table" ]; then
  echo "draw.sh: $table is missing" >&2
  exit 1
fi

# Repeatable byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# ============================================================================
# Candidate lines
# ============================================================================

# Prints file, line, class and text of every line that an operator can change.
candidates() {
  awk '
    function strip(text) {
      sub(/\/\/.*$/, "", text)
      return text
    }
    function mutable(code) {
      return index(code, "==") || index(code, "!=") || index(code, " < ") ||
        index(code, " > ") || index(code, " + ") || index(code, " - ") ||
        index(code, "&&") || index(code, "||") || index(code, " & ") ||
        index(code, " | ") || index(code, "1'"'"'b1") || index(code, "1'"'"'b0") ||
        index(code, "~") || index(code, "!") || code ~ /'"'"'d[0-9]+/ ||
        code ~ /\[[0-9]+\]/
    }
    FNR == 1 { in_comment = 0; in_always = 0; depth = 0 }
    {
      code = $0
      if (in_comment) {
        if (index(code, "*/") == 0) next
        code = substr(code, index(code, "*/") + 2)
        in_comment = 0
      }
      if (index(code, "/*")) {
        if (index(code, "*/") == 0) in_comment = 1
        code = substr(code, 1, index(code, "/*") - 1)
      }
      code = strip(code)
      trimmed = code
      gsub(/^[ \t]+|[ \t]+$/, "", trimmed)

      starts = 0
      if (trimmed ~ /^always(_ff|_comb|_latch)?([ \t@(]|$)/) {
        in_always = 1
        depth = 0
        starts = 1
      }
      opened = gsub(/(^|[^A-Za-z0-9_])begin([^A-Za-z0-9_]|$)/, "&", code)
      closed = gsub(/(^|[^A-Za-z0-9_])end([^A-Za-z0-9_]|$)/, "&", code)
      block = in_always
      depth += opened - closed
      if (in_always && depth <= 0 && (closed > 0 || (!starts && trimmed ~ /;$/)))
        in_always = 0
      if (starts && opened == 0 && trimmed ~ /;$/)
        in_always = 0

      if (trimmed == "") next
      if (trimmed ~ /^(module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|parameter|localparam|typedef|import|export|function|endfunction|task|endtask|generate|endgenerate|interface|endinterface|modport|package|endpackage|struct|enum|assert|assume|cover|property|endproperty|sequence|endsequence|default|endcase|else|begin|end)([^A-Za-z0-9_]|$)/) next
      if (trimmed ~ /^[`.)($]/) next
      if (trimmed ~ /^[A-Za-z_][A-Za-z0-9_]*_t[ \t]/) next
      if (trimmed ~ /^[A-Z][A-Z0-9_]*[ \t]*=[^=].*,?$/) next
      if (!mutable(trimmed)) next

      class = "data"
      if (block && trimmed ~ /(^|[^A-Za-z0-9_])(if|case|casez|unique|priority)([^A-Za-z0-9_]|$)|state|enable|(^|_)en([^A-Za-z0-9]|$)|valid|ready/)
        class = "control"
      printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, class, trimmed
    }
  ' "$@"
}

# ============================================================================
# Operators
# ============================================================================

# Prints the names of the operators that apply to a line.
operators() {
  local text=$1
  [[ $text == *"=="* ]] && echo eq
  [[ $text == *"!="* ]] && echo ne
  [[ $text == *" < "* ]] && echo lt
  [[ $text == *" > "* ]] && echo gt
  [[ $text == *" + "* ]] && echo add
  [[ $text == *" - "* ]] && echo sub
  [[ $text == *"&&"* ]] && echo land
  [[ $text == *"||"* ]] && echo lor
  [[ $text == *" & "* ]] && echo and
  [[ $text == *" | "* ]] && echo or
  [[ $text == *"1'b1"* ]] && echo one
  [[ $text == *"1'b0"* ]] && echo zero
  [[ $text =~ ~[^^\&|] ]] && echo invert
  [[ $text =~ \![^=] ]] && echo not
  [[ $text =~ \'d[0-9]+ ]] && echo constant
  [[ $text =~ \[[0-9]+\] ]] && echo index
  return 0
}

# Applies one operator to the first place it fits.
mutate() {
  local text=$1 operator=$2 match number
  case $operator in
    eq) echo "${text/==/!=}" ;;
    ne) echo "${text/!=/==}" ;;
    lt) echo "${text/ < / <= }" ;;
    gt) echo "${text/ > / >= }" ;;
    add) echo "${text/ + / - }" ;;
    sub) echo "${text/ - / + }" ;;
    land) echo "${text/&&/||}" ;;
    lor) echo "${text/||/&&}" ;;
    and) echo "${text/ & / | }" ;;
    or) echo "${text/ | / & }" ;;
    one) echo "${text/1\'b1/1\'b0}" ;;
    zero) echo "${text/1\'b0/1\'b1}" ;;
    invert)
      [[ $text =~ ~[^^\&|] ]]
      match=${BASH_REMATCH[0]}
      echo "${text/"$match"/${match:1}}"
      ;;
    not)
      [[ $text =~ \![^=] ]]
      match=${BASH_REMATCH[0]}
      echo "${text/"$match"/${match:1}}"
      ;;
    constant)
      [[ $text =~ \'d([0-9]+) ]]
      match=${BASH_REMATCH[0]}
      number=${BASH_REMATCH[1]}
      echo "${text/"$match"/\'d$((10#$number + 1))}"
      ;;
    index)
      [[ $text =~ \[([0-9]+)\] ]]
      match=${BASH_REMATCH[0]}
      number=$((10#${BASH_REMATCH[1]}))
      if [ $number -eq 0 ]; then number=1; else number=$((number - 1)); fi
      echo "${text/"$match"/[$number]}"
      ;;
  esac
}

# ============================================================================
# Draw
# ============================================================================

# Rows already drawn are passed over, so a second draw only adds rows.
drawn=$(awk -F'\t' '
  /^# removed / { split($0, word, " "); split(word[4], place, ":"); print place[1] "\t" place[2]; next }
  !/^#/ && $1 != "id" { print $3 "\t" $4 }' "$table")
last_id=$(awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
test_name=$(awk -F'\t' -v prefix="${unit}_" '!/^#/ && index($1, prefix) == 1 { print $1; exit }' \
  dv/tests.tsv dv/unit/*/tests.tsv 2>/dev/null || true)

pool=$(candidates "${sources[@]}" | shuf --random-source=<(random_source "$seed"))
rows=()
need_control=$control_count
need_data=$((count - control_count))
while IFS=$'\t' read -r file line class text; do
  [ -n "$file" ] || continue
  if grep -qxF "$file"$'\t'"$line" <<<"$drawn"; then
    continue
  fi
  if [ "$class" = control ]; then
    [ $need_control -gt 0 ] || continue
    need_control=$((need_control - 1))
  else
    [ $need_data -gt 0 ] || continue
    need_data=$((need_data - 1))
  fi
  operator=$(operators "$text" | shuf -n 1 --random-source=<(random_source "$seed:$file:$line"))
  mutated=$(mutate "$text" "$operator")
  last_id=$((last_id + 1))
  rows+=("$(printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tno\t-' \
    "$last_id" "$unit" "$file" "$line" "$class" "$text" "$mutated" "${test_name:--}")")
  if [ $need_control -eq 0 ] && [ $need_data -eq 0 ]; then
    break
  fi
done <<<"$pool"

if [ $need_control -gt 0 ] || [ $need_data -gt 0 ]; then
  echo "draw.sh: rtl/$unit has too few lines left ($need_control control, $need_data data short)" >&2
  exit 1
fi
printf '%s\n' "${rows[@]}" >>"$table"
printf '%s\n' "${rows[@]}"

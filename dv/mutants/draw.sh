#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
seed=riverbank
since=
match=

while [[ $# -gt 0 && $1 == --* ]]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --since) since=$2; shift 2 ;;
    --match) match=$2; shift 2 ;;
    *) echo "draw.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
if [[ $# -ne 3 ]]; then
  echo "usage: draw.sh [--table FILE] [--seed WORD] [--since COMMIT] [--match PATTERN] UNIT COUNT TEST" >&2
  exit 2
fi
unit=$1
count=$2
test_name=$3

cd "$root"
files=()
for file in rtl/rb_"$unit".sv rtl/rb_"$unit"_*.sv; do
  if [[ -f $file ]]; then
    files+=("$file")
  fi
done
if [[ ${#files[@]} -eq 0 ]]; then
  echo "draw.sh: no RTL for unit $unit" >&2
  exit 1
fi

# OPERATORS
# Name, then the sed expression that plants the fault at its first match.
operators=(
  "eq|s/([^=!<>])==([^=])/\\1!=\\2/"
  "ne|s/!=([^=])/==\\1/"
  "and|s/&&/||/"
  "or|s/\\|\\|/\\&\\&/"
  "plus_one|s/ \\+ 1([^0-9]|\$)/ - 1\\1/"
  "minus_one|s/ - 1([^0-9]|\$)/ + 1\\1/"
  "lt|s/ < / <= /"
  "gt|s/ > / >= /"
  "ge|s/ >= / > /"
  "bit_zero|s/1'b0/1'b1/"
  "bit_one|s/1'b1/1'b0/"
  "negate|s/^([[:space:]]*(end )?(else )?if )\\((.*)\\)( begin)?[[:space:]]*\$/\\1(!(\\4))\\5/"
)

random_source() {
  yes "$seed-$1"
}

# CANDIDATE LINES
# A control line is an if, case or ?: condition inside an always_ff or
# always_comb block, and every other line is data. Half of the draw, rounded
# up, comes from control lines. Comments, declarations, macro lines and loop
# headers are never drawn, and neither is a line already in the table. A loop
# bound that runs one past the end only touches indexes that the simulator
# ignores, so such faults are nearly always equivalent.
classify() {
  awk -v file="$1" '
    function count(text, word,   n) {
      n = 0
      while (match(text, "(^|[^A-Za-z0-9_])" word "([^A-Za-z0-9_]|$)")) {
        n++
        text = substr(text, RSTART + RLENGTH - 1)
      }
      return n
    }
    {
      code = $0
      sub(/\/\/.*/, "", code)
      starts = 0
      if (!inside && count(code, "always(_ff|_comb)")) {
        inside = 1; depth = 0; opened = 0; starts = 1
      }
      skip = (code ~ /^[[:space:]]*$/ || code ~ /^[[:space:]]*`/ ||
              code ~ /^[[:space:]]*(logic|bit|input|output|localparam|parameter|typedef|import|module|genvar|int|for)([^A-Za-z0-9_]|$)/)
      control = inside && !starts &&
                (code ~ /(^|[^A-Za-z0-9_])(if|case)[[:space:]]*\(/ || code ~ /\?/)
      if (!skip) print file "\t" NR "\t" (control ? "control" : "data")
      if (inside) {
        b = count(code, "begin"); e = count(code, "end")
        depth += b - e
        if (b > 0) opened = 1
        if ((opened && depth <= 0) || (!opened && code ~ /;/)) inside = 0
      }
    }' "$1"
}

applicable_operators() {
  local text=$1 entry name expr
  for entry in "${operators[@]}"; do
    name=${entry%%|*}
    expr=${entry#*|}
    if [[ $(printf '%s\n' "$text" | sed -E "$expr") != "$text" ]]; then
      echo "$name"
    fi
  done
}

operator_expr() {
  local entry
  for entry in "${operators[@]}"; do
    if [[ ${entry%%|*} == "$1" ]]; then
      echo "${entry#*|}"
    fi
  done
}

# TABLE
if [[ ! -f $table ]]; then
  printf '# Deliberate bugs, each planted alone in a copy of the RTL to show that its test catches it.\n' > "$table"
  printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >> "$table"
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

for file in "${files[@]}"; do
  classify "$file"
done > "$work/lines"

# With --since, only lines added or changed after that commit are drawn.
if [[ -n $since ]]; then
  git rev-parse --verify --quiet "$since^{commit}" > /dev/null ||
    { echo "draw.sh: no commit $since" >&2; exit 1; }
  for file in "${files[@]}"; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" '
      /^@@/ {
        split($3, range, ",")
        first = substr(range[1], 2) + 0
        n = (2 in range) ? range[2] + 0 : 1
        for (k = 0; k < n; k++) print file "\t" first + k
      }'
  done > "$work/changed"
  awk -F '\t' 'NR == FNR { changed[$1 "\t" $2] = 1; next } ($1 "\t" $2) in changed' \
    "$work/changed" "$work/lines" > "$work/lines.changed"
  mv "$work/lines.changed" "$work/lines"
fi

# With --match, only lines whose text matches that extended regular
# expression are drawn.
if [[ -n $match ]]; then
  while IFS=$'\t' read -r file line class; do
    text=$(sed -n "${line}p" "$file")
    if [[ $text =~ $match ]]; then
      printf '%s\t%s\t%s\n' "$file" "$line" "$class"
    fi
  done < "$work/lines" > "$work/lines.matched"
  mv "$work/lines.matched" "$work/lines"
fi

# Keep lines that are not in the table yet and that some operator changes.
: > "$work/candidates"
while IFS=$'\t' read -r file line class; do
  if awk -F '\t' -v f="$file" -v l="$line" '$3 == f && $4 == l { found = 1 } END { exit !found }' "$table"; then
    continue
  fi
  text=$(sed -n "${line}p" "$file")
  if [[ -n $(applicable_operators "$text") ]]; then
    printf '%s\t%s\t%s\n' "$file" "$line" "$class" >> "$work/candidates"
  fi
done < "$work/lines"

control_wanted=$(((count + 1) / 2))
awk -F '\t' '$3 == "control"' "$work/candidates" | shuf --random-source=<(random_source control) > "$work/control" || true
awk -F '\t' '$3 == "data"' "$work/candidates" | shuf --random-source=<(random_source data) > "$work/data" || true
control_count=$(wc -l < "$work/control")
data_count=$(wc -l < "$work/data")
if ((control_wanted > control_count)); then
  control_wanted=$control_count
fi
data_wanted=$((count - control_wanted))
if ((data_wanted > data_count)); then
  data_wanted=$data_count
  control_wanted=$((count - data_wanted < control_count ? count - data_wanted : control_count))
fi
{
  head -n "$control_wanted" "$work/control"
  head -n "$data_wanted" "$work/data"
} > "$work/drawn"

# FAULTS
last_id=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
drawn=0
while IFS=$'\t' read -r file line class; do
  text=$(sed -n "${line}p" "$file")
  operator=$(applicable_operators "$text" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  mutated=$(printf '%s\n' "$text" | sed -E "$(operator_expr "$operator")")
  last_id=$((last_id + 1))
  printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last_id" "$unit" "$file" "$line" "$text" "$mutated" "$test_name" >> "$table"
  printf 'm%03d %s:%s %s %s\n' "$last_id" "$file" "$line" "$class" "$operator"
  drawn=$((drawn + 1))
done < "$work/drawn"

if ((drawn < count)); then
  echo "draw.sh: only $drawn of $count lines could be drawn for $unit" >&2
  exit 1
fi

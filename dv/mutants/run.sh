#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
waivers=$root/dv/mutants/waived.tsv
jobs=${MUTANT_JOBS:-$(nproc)}

while [[ $# -gt 0 && $1 == --* ]]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    *) echo "run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
wanted=" $* "

if [[ ! -f $table ]]; then
  echo "FAIL mutants: no table at $table" >&2
  exit 1
fi

cd "$root"

# ONE ROW
# Prints one line and leaves its first word in build/mutants/ID/outcome.
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test_name=$6
  local copy=build/mutants/$id
  local outcome message moved result

  # COPY AND PLANT
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -c --exclude=./build --exclude=./.git --exclude=./obj_dir . | tar -x -C "$copy"
  # Edits above a row move its line; the row follows its text to the nearest
  # line that still holds it.
  if [[ -f $copy/$file && $(sed -n "${line}p" "$copy/$file") != "$old" ]]; then
    moved=$(OLD_TEXT=$old awk -v was="$line" '
      $0 == ENVIRON["OLD_TEXT"] {
        d = NR - was; if (d < 0) d = -d
        if (best == "" || d < dist) { best = NR; dist = d }
      }
      END { print best }' "$copy/$file")
    if [[ -n $moved ]]; then
      echo "MOVED $id $file:$line to line $moved"
      line=$moved
    fi
  fi

  if [[ ! -f $copy/$file || $(sed -n "${line}p" "$copy/$file") != "$old" ]]; then
    outcome=STALE
    message="STALE $id $file:$line no longer holds the old text"
  else
    NEW_TEXT=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$copy/$file" > "$copy/$file.new"
    mv "$copy/$file.new" "$copy/$file"

    # BUILD, THEN TEST
    # A copy that does not compile kills nothing.
    if ! make -C "$copy" --no-print-directory NPROC=1 "compile-unit/$test_name" \
      > "$copy/compile.log" 2>&1; then
      outcome=NOT_BUILT
      message="NOT BUILT $id $file:$line (log in $copy/compile.log)"
    else
      make -C "$copy" --no-print-directory NPROC=1 "test-unit/$test_name" \
        > "$copy/test.log" 2>&1 || true
      result=$(cat "$copy/build/test/unit/$test_name/result" 2>/dev/null || echo MISSING)
      case $result in
        FAIL)
          outcome=KILLED
          message="KILLED $id $file:$line by $test_name"
          ;;
        PASS)
          outcome=SURVIVED
          message="SURVIVED $id $file:$line against $test_name"
          ;;
        TIMEOUT)
          outcome=NOT_RUN
          message="NOT RUN $id $file:$line: $test_name stopped by the wall-clock limit (log in $copy/test.log)"
          ;;
        *)
          outcome=NOT_RUN
          message="NOT RUN $id $file:$line (log in $copy/test.log)"
          ;;
      esac
    fi
  fi
  echo "$outcome" > "$copy/outcome"
  echo "$message"

  # Only the logs are kept, since a hundred built copies fill the disk.
  if [[ -d $copy/build ]]; then
    find "$copy/build" -type f ! -name '*.log' ! -name result -delete
  fi
}

# ALL ROWS
# Rows run side by side, each in its own copy.
ids=()
while IFS=$'\t' read -r id unit file line old new test_name; do
  if [[ ! $id =~ ^m[0-9]+$ ]]; then
    continue
  fi
  if [[ $wanted != "  " && $wanted != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  rm -f "build/mutants/$id/outcome"
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n || true
  done
  run_row "$id" "$file" "$line" "$old" "$new" "$test_name" &
done < "$table"
wait

# SUMMARY
# A row without an outcome file counts as not run. A survivor listed in the
# waiver file counts as waived, and the file may list two rows at most.
waived_ids=" "
if [[ -f $waivers ]]; then
  waived_ids+=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ && $2 != "" { printf "%s ", $1 }' "$waivers")
fi
if [[ $(wc -w <<< "$waived_ids") -gt 2 ]]; then
  echo "FAIL mutants: more than two rows waived in $waivers" >&2
  exit 1
fi
killed=0
survived=0
waived=0
broken=0
for id in "${ids[@]}"; do
  outcome=$(cat "build/mutants/$id/outcome" 2>/dev/null || echo MISSING)
  case $outcome in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      if [[ $waived_ids == *" $id "* ]]; then
        echo "WAIVED $id: $(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$waivers")"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *)
      [[ $outcome == MISSING ]] && echo "NOT RUN $id: no outcome"
      broken=$((broken + 1))
      ;;
  esac
done

echo "$killed killed, $waived waived, $survived survived, $broken not run"
[[ ${#ids[@]} -gt 0 && $survived -eq 0 && $broken -eq 0 ]]

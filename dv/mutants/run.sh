#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv

while [[ $# -gt 0 && $1 == --* ]]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    *) echo "run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
wanted=" $* "

if [[ ! -f $table ]]; then
  echo "FAIL mutants: no table at $table" >&2
  exit 1
fi

cd "$root"
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id unit file line old new test_name; do
  if [[ ! $id =~ ^m[0-9]+$ ]]; then
    continue
  fi
  if [[ $wanted != "  " && $wanted != *" $id "* ]]; then
    continue
  fi

  # COPY AND PLANT
  copy=build/mutants/$id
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
    echo "STALE $id $file:$line no longer holds the old text"
    broken=$((broken + 1))
    continue
  fi
  NEW_TEXT=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$copy/$file" > "$copy/$file.new"
  mv "$copy/$file.new" "$copy/$file"

  # BUILD, THEN TEST
  # A copy that does not compile kills nothing.
  if ! make -C "$copy" --no-print-directory "compile-unit/$test_name" > "$copy/compile.log" 2>&1; then
    echo "NOT BUILT $id $file:$line (log in $copy/compile.log)"
    broken=$((broken + 1))
    continue
  fi
  make -C "$copy" --no-print-directory "test-unit/$test_name" > "$copy/test.log" 2>&1 || true
  result=$(cat "$copy/build/test/unit/$test_name/result" 2>/dev/null || echo MISSING)
  case $result in
    FAIL)
      echo "KILLED $id $unit $file:$line by $test_name"
      killed=$((killed + 1))
      ;;
    PASS)
      echo "SURVIVED $id $unit $file:$line against $test_name"
      survived=$((survived + 1))
      ;;
    *)
      echo "NOT RUN $id $file:$line (log in $copy/test.log)"
      broken=$((broken + 1))
      ;;
  esac
done < "$table"

echo "$killed killed, $survived survived, $broken not run"
[[ $survived -eq 0 && $broken -eq 0 ]]

#!/usr/bin/env bash
# Runs one proof, dv/formal/DIR/NAME.sby, in its own folder build/formal/NAME.d
# and prints one PASS or FAIL line with its run time. Jobs run side by side,
# so a job removes nothing outside its own folder (line_cam must not remove
# line_cam_cover's files).
set -uo pipefail

job=${1:-}
limit=${2:-600}
name=$(basename "$job" .sby)
root=$(cd "$(dirname "$0")/../.." && pwd)
work=build/formal/$name.d

cd "$root"
start=$(date +%s)

fail() {
  echo "FAIL formal/$name ($(($(date +%s) - start)) s): $*"
  exit 1
}

[[ -n $job && -f $job ]] || fail "no proof file $job"

# TOOLS AND ENGINES
# Every program the job needs must be on PATH, or the proof fails here rather
# than in the prover.
needed="sby yosys yosys-smtbmc"
engines=$(awk '/^\[/ { section = $0; next } section == "[engines]" && NF { print }' "$job")
[[ -n $engines ]] || fail "$job names no engine"
while read -r engine options; do
  # A line of one task starts with the task's name and a colon.
  if [[ $engine == *: ]]; then
    read -r engine options <<< "$options"
  fi
  case $engine in
    smtbmc)
      solver=yices
      for word in $options; do
        case $word in
          yices | boolector | bitwuzla | z3) solver=$word ;;
        esac
      done
      case $solver in
        yices) needed+=" yices-smt2" ;;
        *) needed+=" $solver" ;;
      esac
      ;;
    abc) needed+=" yosys-abc" ;;
    btor) needed+=" btormc" ;;
    *) fail "unknown engine $engine" ;;
  esac
done <<< "$engines"
for program in $needed; do
  command -v "$program" > /dev/null 2>&1 || fail "$program is not on PATH"
done

# RUN
# The prover's ABC stalls with a long TMPDIR, so a short one is set.
mkdir -p build/formal
tasks=$(awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$job")
rm -rf "$work"
mkdir -p "$work"
if [[ -z $tasks ]]; then
  TMPDIR=/tmp timeout -k 30 "$limit" sby -f -d "$work/job" "$job" > "build/formal/$name.log" 2>&1
else
  TMPDIR=/tmp timeout -k 30 "$limit" sby -f --prefix "$work/job" "$job" > "build/formal/$name.log" 2>&1
fi
status=$?
seconds=$(($(date +%s) - start))
if [[ $status -eq 124 || $status -eq 137 ]]; then
  fail "stopped after $limit s (log in build/formal/$name.log)"
fi

# Every task of a job must pass, each in its own folder.
folders=$work/job
[[ -z $tasks ]] || folders=$(printf "${work}/job_%s " $tasks)
for folder in $folders; do
  result=$(awk '{ print $1; exit }' "$folder/status" 2>/dev/null)
  if [[ $status -ne 0 || $result != PASS ]]; then
    fail "${result:-no result} in $folder, exit status $status (log in build/formal/$name.log)"
  fi
done
echo "PASS formal/$name ($seconds s)"

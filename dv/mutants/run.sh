#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test there.
# Usage: run.sh [UNIT...]   (default: every unit in the table)
set -uo pipefail
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=${OUT:-build/mutants}
jobs=${JOBS:-$(nproc)}

run_mutant() {
  local id=$1 unit=$2 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools syn Makefile "$copy"/
  local current matches
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    # Edits above the line move it; the line is the same while its text is found exactly once
    matches=$(OLD="$old" awk '{ text = $0; sub(/^ */, "", text) } text == ENVIRON["OLD"] { print FNR }' \
      "$copy/$file")
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "GONE $id $unit $file:$line"
      return
    fi
    line=$matches
  fi
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^ ].*//')
  NEW="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutated" && mv "$copy/$file.mutated" "$copy/$file"
  printf '%s\n' "$test" > "$copy/mutant.list"
  (cd "$copy" && OUT=run JOBS=1 dv/run_tests.sh mutant.list > run.log 2>&1)
  if grep -q '^PASS' "$copy/run/summary.txt" 2>/dev/null; then
    echo "SURVIVED $id $unit $file:$line"
  elif grep -qE '^[0-9]+ passed, [1-9][0-9]* failed$|FATAL|[Aa]ssertion' "$copy/run/"*_*.log 2>/dev/null; then
    echo "KILLED $id $unit $file:$line"
  else
    # A build error or a wall-clock time-out is not a kill
    echo "NORUN $id $unit $file:$line"
  fi
}
# One row of the table, as a job of dv/jobs.mk
if [ "${1:-}" = --one ]; then
  row=$(awk -F '\t' -v id="$2" 'NR > 1 && $1 == id' "$table")
  IFS=$'\t' read -r id unit class file line old new test <<< "$row"
  run_mutant "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test"
  exit 0
fi

mkdir -p "$out"
units=" $* "
tail -n +2 "$table" | awk -F '\t' -v units="$units" 'units == "  " || index(units, " " $2 " ") { print $1 }' \
  > "$out/jobs.txt"
count=$(grep -c . "$out/jobs.txt")

# Under a parent make the job count comes from its job slots
job_flags=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && job_flags=()
make -s --no-print-directory "${job_flags[@]}" -f dv/jobs.mk JOB_LIST="$out/jobs.txt" \
  JOB_COMMAND="dv/mutants/run.sh --one" OUT="$out" | sort | tee "$out/summary.txt"

killed=$(grep -c '^KILLED' "$out/summary.txt")
gone=$(grep -c '^GONE\|^NORUN' "$out/summary.txt")
survivors=$(grep '^SURVIVED' "$out/summary.txt" | awk '{print $2}')
unwaived=0
for id in $survivors; do
  grep -q "^$id"$'\t' "$waivers" 2>/dev/null || unwaived=$((unwaived + 1))
done
waived=$(( $(echo "$survivors" | grep -c . ) - unwaived ))
missing=$(( count - $(grep -c . "$out/summary.txt") ))
[ "$missing" -eq 0 ] || echo "$missing mutants gave no result"
echo "$killed killed, $waived survivors waived, $gone gone or not run"
echo "$killed passed, $((unwaived + gone + missing)) failed"
[ "$unwaived" -eq 0 ] && [ "$gone" -eq 0 ] && [ "$missing" -eq 0 ] \
  && [ "$(tail -n +2 "$waivers" 2>/dev/null | grep -c .)" -le 2 ]

#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test there, or proves the rows
# of the proof list equal to the unchanged RTL.
# Usage: run.sh [UNIT...]        tests of the units' rows (default: every unit in the table)
#        run.sh --proofs [ID...] proofs of the rows named (default: every row of the proof list)
set -uo pipefail
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
proofs=dv/mutants/proofs.tsv
out=${OUT:-build/mutants}
jobs=${JOBS:-$(nproc)}
TIMEFORMAT='%U %S'

row_of() {
  awk -F '\t' -v id="$1" 'NR > 1 && $1 == id' "$table"
}

# Copies the tree to $2 and puts the new text of row $1 on its line. Prints the line, or nothing
# when the old text is not found.
apply_mutant() {
  local id=$1 copy=$2 unit class file line old new test
  IFS=$'\t' read -r id unit class file line old new test <<< "$(row_of "$id")"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools syn Makefile "$copy"/
  local current matches
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    # Edits above the line move it; the line is the same while its text is found exactly once
    matches=$(OLD="$old" awk '{ text = $0; sub(/^ */, "", text) } text == ENVIRON["OLD"] { print FNR }' \
      "$copy/$file")
    [ "$(echo "$matches" | grep -c .)" -eq 1 ] || return 0
    line=$matches
  fi
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^ ].*//')
  NEW="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutated" && mv "$copy/$file.mutated" "$copy/$file"
  echo "$line"
}

# CPU seconds of a run, from the user and system times that bash's time keyword wrote
cpu_seconds() {
  awk '{ printf "%d", $1 + $2 + 0.5 }' "$1" 2>/dev/null || echo 0
}

# The test stops at the first failure that a testbench reports, because each of these lines counts
# as a failed check and the test cannot pass after it. The rest of such a run only costs time.
failure_reports='CHECK FAILED: |\] FAILED: |\] SCOREBOARD: |\[cal_ref\] mismatch: '
unknown_test='no test named |unknown test '

run_watched() {
  local copy=$1 pid
  # A session of its own, so that its processes can be told from those of other runs
  (cd "$copy" && OUT=run JOBS=1 exec setsid -w dv/run_tests.sh mutant.list > run.log 2>&1) &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if grep -qE "$failure_reports" "$copy"/run/*_*.log 2>/dev/null; then
      grep -hE -m1 "$failure_reports" "$copy"/run/*_*.log > "$copy/stopped"
      # Only the simulator's time-out wrapper is stopped, which stops the simulator. The rest of
      # the run then ends as usual, so the CPU time of the whole run is still counted.
      kill $(pgrep -s "$pid" -x timeout) 2>/dev/null
      break
    fi
    sleep 1
  done
  wait "$pid"
}

run_mutant() {
  local id=$1 unit class file line old new test
  IFS=$'\t' read -r id unit class file line old new test <<< "$(row_of "$id")"
  local copy="$out/$id"
  line=$(apply_mutant "$id" "$copy")
  if [ -z "$line" ]; then
    echo "GONE $id $unit $file 0"
    return
  fi
  printf '%s\n' "$test" > "$copy/mutant.list"
  { time run_watched "$copy"; } 2> "$copy/cpu.txt"
  local cpu
  cpu=$(cpu_seconds "$copy/cpu.txt")
  if grep -qE "$unknown_test" "$copy/run/"*_*.log 2>/dev/null; then
    # The bench does not know the row's test, so nothing was checked
    echo "NORUN $id $unit $file:$line $cpu"
  elif [ -f "$copy/stopped" ]; then
    echo "KILLED $id $unit $file:$line $cpu"
  elif grep -q '^PASS' "$copy/run/summary.txt" 2>/dev/null; then
    echo "SURVIVED $id $unit $file:$line $cpu"
  elif grep -qE '^[0-9]+ passed, [1-9][0-9]* failed$|FATAL|[Aa]ssertion|^ERROR: ' \
      "$copy/run/"*_*.log 2>/dev/null; then
    echo "KILLED $id $unit $file:$line $cpu"
  else
    # A build error or a wall-clock time-out is not a kill
    echo "NORUN $id $unit $file:$line $cpu"
  fi
}

# Equivalence of the mutated unit to the unchanged one, on a copy of its own
prove_mutant() {
  local id=$1 top files mode log claim
  IFS=$'\t' read -r id top files mode log claim < <(awk -F '\t' -v id="$id" 'NR > 1 && $1 == id' "$proofs")
  local work="$out/$id"
  local line
  line=$(apply_mutant "$id" "$work/tree")
  if [ -z "$line" ]; then
    echo "PROOF GONE $id $top - 0"
    return
  fi
  : "${MUTANT_PROOF_RUN:?MUTANT_PROOF_RUN is not set, run through make}"
  local status=0
  # shellcheck disable=SC2086
  { time $MUTANT_PROOF_RUN "$top" "$files" "$PWD" "$work/tree" "$mode" "$work/check" 1 \
      $MUTANT_PROOF_LIBS > "$work/proof.log" 2>&1 || status=$?; } 2> "$work/cpu.txt"
  local cpu
  cpu=$(cpu_seconds "$work/cpu.txt")
  if [ "$status" -eq 0 ]; then
    echo "PROOF PASS $id $top $mode $cpu"
  else
    echo "PROOF FAIL $id $top $mode $cpu exit $status, see $work/check"
  fi
}

# One job of dv/jobs.mk: a row's test, or its proof
if [ "${1:-}" = --test ]; then
  run_mutant "$2"
  exit 0
fi
if [ "${1:-}" = --proof ]; then
  prove_mutant "$2"
  exit 0
fi

# Under a parent make the job count comes from its job slots
job_flags=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && job_flags=()
mkdir -p "$out"

# Proofs
if [ "${1:-}" = --proofs ]; then
  shift
  ids=" $* "
  tail -n +2 "$proofs" | awk -F '\t' -v ids="$ids" 'ids == "  " || index(ids, " " $1 " ") { print "--proof " $1 }' \
    > "$out/jobs.txt"
  count=$(grep -c . "$out/jobs.txt")
  make -s --no-print-directory "${job_flags[@]}" -f dv/jobs.mk JOB_LIST="$out/jobs.txt" \
    JOB_COMMAND="dv/mutants/run.sh" OUT="$out" | sort | tee "$out/summary.txt"
  passed=$(grep -c '^PROOF PASS' "$out/summary.txt")
  awk '{ cpu += $6 } END { printf "CPU seconds: %d\n", cpu }' "$out/summary.txt"
  echo "$passed passed, $((count - passed)) failed"
  [ "$passed" -eq "$count" ] && [ "$count" -gt 0 ]
  exit
fi

units=" $* "
tail -n +2 "$table" | awk -F '\t' -v units="$units" 'units == "  " || index(units, " " $2 " ") { print $1 }' \
  > "$out/rows.txt"
count=$(grep -c . "$out/rows.txt")
sed 's/^/--test /' "$out/rows.txt" > "$out/jobs.txt"
make -s --no-print-directory "${job_flags[@]}" -f dv/jobs.mk JOB_LIST="$out/jobs.txt" \
  JOB_COMMAND="dv/mutants/run.sh" OUT="$out" | sort | tee "$out/summary.txt"

# Each row's result. A survivor of the proof list counts as proved by make mutant-proofs.
killed=0 proved=0 waived=0 survived=0 gone=0
: > "$out/results.txt"
for id in $(cat "$out/rows.txt"); do
  result=$(awk -v id="$id" '$2 == id { print $1 }' "$out/summary.txt")
  case $result in
    KILLED) result=killed; killed=$((killed + 1)) ;;
    SURVIVED)
      if tail -n +2 "$proofs" | cut -f1 | grep -qx "$id"; then
        result=proved; proved=$((proved + 1))
      elif grep -q "^$id"$'\t' "$waivers"; then
        result=waived; waived=$((waived + 1))
      else
        result=survived; survived=$((survived + 1))
      fi ;;
    GONE | NORUN) result=$(echo "$result" | tr 'A-Z' 'a-z'); gone=$((gone + 1)) ;;
    *) result=missing ;;
  esac
  echo "$id $result" >> "$out/results.txt"
done
missing=$(grep -c ' missing$' "$out/results.txt")
[ "$missing" -eq 0 ] || echo "$missing mutants gave no result"

# At most two waivers in each block, the planner and the polar decoder
over=0
for block in planner polar; do
  waiver_count=$(tail -n +2 "$waivers" | cut -f1 | while read -r id; do
    row_of "$id" | cut -f2; done | awk -v block="$block" '($1 ~ /^polar\//) == (block == "polar")' | grep -c .)
  [ "$waiver_count" -le 2 ] || { echo "$waiver_count waivers in the $block's rows"; over=$((over + 1)); }
done

awk '$3 ~ /^polar\// { polar += $NF } $3 !~ /^polar\// { planner += $NF }
     END { printf "CPU seconds: %d planner rows, %d polar decoder rows\n", planner, polar }' "$out/summary.txt"
echo "$killed killed, $proved proved equivalent by make mutant-proofs, $waived waived, $survived survived," \
  "$gone gone or not run"
echo "$((killed + proved)) passed, $((survived + gone + missing + over)) failed"
[ "$survived" -eq 0 ] && [ "$gone" -eq 0 ] && [ "$missing" -eq 0 ] && [ "$over" -eq 0 ]

#!/usr/bin/env bash
# Runs the bounded proofs and the random simulation of the same properties, one line each
set -u
out=$(realpath -m "${OUT:-build/formal}")
cd "$(dirname "$0")"
jobs=${JOBS:-$(nproc)}
seeds=${FORMAL_SEEDS:-8}
cycles=${FORMAL_CYCLES:-50000}
# The unbounded attempts (prove_*) time out, so they run only when named in FORMAL_TASKS
tasks=${FORMAL_TASKS:-$(sed -n '/^\[tasks\]/,/^$/p' admission.sby | awk 'NR > 1 && NF && $1 !~ /^prove_/ {print $1}')}
mkdir -p "$out"
: "${SIM_RUN:?SIM_RUN is not set, run through make}"

# A task passes only when SymbiYosys reports PASS; FAIL, UNKNOWN, ERROR and TIMEOUT all fail.
prove() {
  local task=$1 start status
  start=$(date +%s)
  rm -rf "$out/$task"
  sby -f admission.sby -d "$out/$task" "$task" >"$out/$task.log" 2>&1
  status=$(awk '{print $1}' "$out/$task/status" 2>/dev/null || echo ERROR)
  echo "$status $task $(( $(date +%s) - start ))s ($out/$task.log)"
}

simulate() {
  local seed=$1 start log start_state
  start=$(date +%s)
  log="$out/sim_$seed.log"
  start_state=${SIM_RANDOM_START//SEED/$seed}
  # shellcheck disable=SC2086
  if (cd ../.. && timeout 1200 $SIM_RUN -f dv/formal/formal.f dv/formal/tb_formal.sv --top tb_formal \
        ${start_state//MODULE/cal_formal_harness} $SIM_SEED "$seed" +CYCLES="$cycles") >"$log" 2>&1 \
     && grep -Eq '^1 passed, 0 failed$' "$log"; then
    echo "PASS sim_seed_$seed $(( $(date +%s) - start ))s ($log)"
  else
    echo "FAIL sim_seed_$seed $(( $(date +%s) - start ))s ($log)"
  fi
}
# One task or seed, as a job of dv/jobs.mk
if [ "${1:-}" = --one ]; then
  shift
  "$@"
  exit 0
fi

{
  printf 'prove %s\n' $tasks
  seq 1 "$seeds" | sed 's/^/simulate /'
} > "$out/jobs.txt"
count=$(grep -c . "$out/jobs.txt")

# Under a parent make the job count comes from its job slots
job_flags=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && job_flags=()
make -s --no-print-directory "${job_flags[@]}" -f ../jobs.mk JOB_LIST="$out/jobs.txt" \
  JOB_COMMAND="./run_formal.sh --one" OUT="$out" FORMAL_CYCLES="$cycles" | tee "$out/summary.txt"

passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$(( count - passed ))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

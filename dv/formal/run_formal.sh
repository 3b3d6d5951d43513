#!/usr/bin/env bash
# Runs the bounded proofs and the random simulation of the same properties, one line each
set -u
out=$(realpath -m "${OUT:-build/formal}")
cd "$(dirname "$0")"
jobs=${JOBS:-$(nproc)}
seeds=${FORMAL_SEEDS:-8}
cycles=${FORMAL_CYCLES:-50000}
polar_seeds=${FORMAL_POLAR_SEEDS:-3}
polar_cycles=${FORMAL_POLAR_CYCLES:-20000}
sby_files="admission.sby polar/polar_core.sby polar/polar_flow.sby"

# Task names of a .sby file. The unbounded attempts (prove_*) time out, so they run only when
# named in FORMAL_TASKS.
tasks_of() {
  sed -n '/^\[tasks\]/,/^$/p' "$1" | awk 'NR > 1 && NF && $1 !~ /^prove_/ {print $1}'
}

if [ -n "${FORMAL_TASKS:-}" ]; then
  tasks=$FORMAL_TASKS
else
  tasks=$(for file in $sby_files; do tasks_of "$file"; done)
fi
mkdir -p "$out"
: "${SIM_RUN:?SIM_RUN is not set, run through make}"
# ABC can hang under a long temporary folder name
export TMPDIR=/tmp

# Runs a command and keeps its user and system time in a file, where GNU time is installed
timed() {
  local file=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f '%U %S' -o "$file" "$@"
  else
    "$@"
  fi
}

# A task passes only when SymbiYosys reports PASS; FAIL, UNKNOWN, ERROR and TIMEOUT all fail. A
# reach task expects a failure and passes only when SymbiYosys finds it, which it reports with a
# zero exit status. The processor time of each task is kept beside its log.
prove() {
  local task=$1 file start status code
  file=$(for candidate in $sby_files; do
    tasks_of "$candidate" | grep -qx "$task" && echo "$candidate"
  done | head -n 1)
  [ -n "$file" ] || file=admission.sby
  start=$(date +%s)
  rm -rf "${out:?}/$task"
  (cd "$(dirname "$file")" && timed "$out/$task.cpu" \
    sby -f "$(basename "$file")" -d "$out/$task" "$task") >"$out/$task.log" 2>&1
  code=$?
  status=$(awk '{print $1}' "$out/$task/status" 2>/dev/null || echo ERROR)
  if [[ $task == reach_* ]]; then
    if [ "$code" -eq 0 ] && [ "$status" = FAIL ]; then status=PASS; else status="FAIL(${status})"; fi
  fi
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

# The decoder's benches: core_n8, core_n16 or flow, then the seed
simulate_polar() {
  local bench=$1 seed=$2 start log start_state top list options
  start=$(date +%s)
  log="$out/sim_polar_${bench}_$seed.log"
  start_state=${SIM_RANDOM_START//SEED/$seed}
  case $bench in
    core_n8)
      top=tb_polar_formal_core list=polar_core.f
      options="${start_state//MODULE/cal_polar_core}"
      ;;
    core_n16)
      top=tb_polar_formal_core list=polar_core.f
      options="${SIM_DEFINE}CAL_POLAR_FORMAL_N16 ${start_state//MODULE/cal_polar_core}"
      ;;
    *)
      top=tb_polar_formal_flow list=polar_flow.f
      options="${start_state//MODULE/cal_polar_search}"
      ;;
  esac
  # shellcheck disable=SC2086
  if (cd ../.. && timed "$log.cpu" timeout 600 $SIM_RUN \
        -f dv/formal/polar/$list dv/formal/polar/$top.sv --top $top $options \
        $SIM_SEED "$seed" +CYCLES="$polar_cycles") >"$log" 2>&1 \
     && grep -Eq '^1 passed, 0 failed$' "$log"; then
    echo "PASS sim_polar_${bench}_$seed $(( $(date +%s) - start ))s ($log)"
  else
    echo "FAIL sim_polar_${bench}_$seed $(( $(date +%s) - start ))s ($log)"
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
  for seed in $(seq 1 "$polar_seeds"); do
    printf 'simulate_polar %s %s\n' core_n8 "$seed" core_n16 "$seed" flow "$seed"
  done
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

#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL under Verilator
set -u
here=dv/coverage
out=${OUT:-build/coverage}
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-600}
start=$(date +%s)

# The verilated model is compiled by a make of its own, not by verilator --build, so that the
# compile takes the job slots of the parent make instead of adding a pool of its own.
verilate() {
  local build=$1 files=$2 top=$3 defines=$4 log=$5
  # shellcheck disable=SC2086
  verilator --main --exe --timing --assert --coverage-line --coverage-user \
    --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style $defines $files \
    --top-module "$top" --prefix Vsim -Mdir "$out/build/$build" >"$log" 2>&1 || return 1
  use_runtime "$build"
  local lock="$out/build/huge_object.lock"
  [[ $lock == /* ]] || lock="$PWD/$lock"
  make --no-print-directory -C "$out/build/$build" -f Vsim.mk -f "$PWD/$here/build.mk" \
    OPT_FAST=-O1 OPT_GLOBAL=-O1 HUGE_OBJECT_LOCK="$lock" \
    large-objects default >>"$log" 2>&1 \
  && [ -x "$out/build/$build/Vsim" ]
}

# Verilator's runtime library (23 to 27 CPU seconds in make coverage) is compiled once, for an
# empty top with the options of every build, and copied into each build after its verilation. The
# copies are newer than the build's makefile, so its make takes them as they are. A build whose
# copy is missing compiles the library itself.
runtime_one() {
  local began=$SECONDS dir="$out/build/runtime" cpu="$out/log/build_runtime.cpu"
  mkdir -p "$dir"
  printf 'module tb_runtime;\n  initial #1 $finish;\nendmodule\n' > "$dir/tb_runtime.sv"
  if cpu_seconds "$cpu" verilate runtime "$dir/tb_runtime.sv" tb_runtime "" \
       "$out/log/build_runtime.log"; then
    touch "$out/build/runtime.done"
    echo "BUILD runtime ($(( SECONDS - began )) s, $(cat "$cpu") cpu s)"
  else
    touch "$out/build/runtime.failed"
    echo "BUILD-FAIL runtime ($(( SECONDS - began )) s, $(cat "$cpu") cpu s, $out/log/build_runtime.log)"
  fi
}

use_runtime() {
  [ "$1" = runtime ] && return
  while [ ! -f "$out/build/runtime.done" ] && [ ! -f "$out/build/runtime.failed" ]; do
    sleep 1
  done
  [ -f "$out/build/runtime.done" ] && cp "$out/build/runtime/"verilated*.o "$out/build/$1/"
}

# CPU seconds (user and system) of a step and its children, the step's output going to its log
cpu_seconds() {
  local TIMEFORMAT='%3U %3S' file=$1
  shift
  { time "$@" 2>&3 3>&-; } 3>&2 2>"$file"
  local status=$?
  awk '{ printf "%.1f\n", $1 + $2 }' "$file" > "$file.sum"
  mv "$file.sum" "$file"
  return "$status"
}

build_one() {
  local build=$1 began=$SECONDS
  local files="-f rtl/${build}.f -f dv/tb.f" top=tb_top defines="" log="$out/log/build_${build}.log"
  local cpu="$out/log/build_${build}.cpu"
  if [ "$build" = reduced ]; then defines="+define+CAL_REDUCED"; fi
  if [ -f "dv/unit/${build}.f" ]; then files="-f dv/unit/${build}.f"; top="tb_${build}"; fi
  if [ -f "dv/polar/${build}.f" ]; then files="-f dv/polar/${build}.f"; top="tb_${build}"; fi
  touch "$out/build/$build.started"
  if [ ! -f "rtl/${build}.f" ] && [ ! -f "dv/unit/${build}.f" ] && [ ! -f "dv/polar/${build}.f" ]; then
    echo "BUILD-FAIL $build (no file list)"
    return
  fi
  if cpu_seconds "$cpu" verilate "$build" "$files" "$top" "$defines" "$log"; then
    touch "$out/build/$build.done"
    echo "BUILD $build ($(( SECONDS - began )) s, $(cat "$cpu") cpu s)"
  else
    echo "BUILD-FAIL $build ($(( SECONDS - began )) s, $(cat "$cpu") cpu s, $log)"
  fi
}

# Plusargs of the override list come first, so they win over those of the test list
run_one() {
  local build=$1 test=$2 seed=$3
  shift 3
  local name="${build}_${test}_${seed}"
  local log="$out/log/$name.log" data="$out/data/$name.dat"
  local extra
  extra=$(awk -v b="$build" -v t="$test" '!/^\s*(#|$)/ && $1 == b && $2 == t { $1 = $2 = ""; print }' \
    "$here/plusargs.list")
  if [ ! -f "$out/build/$build.done" ]; then
    echo "FAIL $build $test $seed (no build)"
    return
  fi
  # Verilator draws a fresh seed for +verilator+seed+0, so seed 0 runs as 1 to stay repeatable
  local sim_seed=$seed
  [ "$seed" = 0 ] && sim_seed=1
  local began=$SECONDS cpu="$out/log/$name.cpu"
  # shellcheck disable=SC2086
  if cpu_seconds "$cpu" timeout "$timeout_s" stdbuf -oL "$out/build/$build/Vsim" +TEST="$test" $extra "$@" \
       +verilator+seed+"$sim_seed" +verilator+coverage+file+"$data" >"$log" 2>&1 \
     && grep -Eq '^[0-9]+ passed, 0 failed$' "$log" && [ -f "$data" ]; then
    echo "PASS $build $test $seed ($(( SECONDS - began )) s, $(cat "$cpu") cpu s)"
  elif grep -Eq "^$build +$test +$seed\b" dv/known_failures.list 2>/dev/null; then
    echo "KNOWN $build $test $seed ($(( SECONDS - began )) s, $(cat "$cpu") cpu s, $log)"
  else
    echo "FAIL $build $test $seed ($(( SECONDS - began )) s, $(cat "$cpu") cpu s, $log)"
  fi
}

# One build or run, as a job of dv/jobs.mk
if [ "${1:-}" = --one ]; then
  step=$2
  shift 2
  "${step}_one" "$@"
  exit 0
fi

for tool in verilator verilator_coverage python3 timeout stdbuf xargs make flock; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; echo "0 passed, 1 failed"; exit 1; }
done

for file in build.mk plusargs.list exclusions.txt cover_points.list report.py; do
  [ -f "$here/$file" ] || { echo "missing file: $here/$file"; echo "0 passed, 1 failed"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out/build" "$out/log" "$out/data"

# Test selection
lists="dv/tests.list dv/unit_tests.list dv/polar/tests.list dv/polar/unit_tests.list"
for list in $lists; do
  if [ ! -f "$list" ]; then
    echo "missing test list: $list"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
# shellcheck disable=SC2086
grep -hEv '^\s*(#|$)' $lists > "$out/tests.list"

# Lines of skip.list (build, test, seed and a reason) are left out of the coverage run
if [ -f "$here/skip.list" ]; then
  awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) skip[$1 " " $2 " " $3] = 1; next }
       !(($1 " " $2 " " $3) in skip)' "$here/skip.list" "$out/tests.list" > "$out/tests.kept"
  mv "$out/tests.kept" "$out/tests.list"
fi

# Jobs: the shared runtime library, a build of every bench that the lists name, then the runs,
# each run after its own build. The planner's unit benches build first, because the budget bench
# makes the largest generated code and its build is the longest job of make ci. The decoder's top
# bench, which makes the second largest, follows them.
benches=$(awk '{ print $1 }' "$out/tests.list" | sort -u)
{
  echo "runtime shared"
  for bench in $benches; do
    if [ -f "dv/polar/${bench}.f" ]; then echo "$bench polar"; else echo "$bench planner"; fi
  done
} > "$out/benches.txt"
{
  echo "runtime"
  for bench in $benches; do
    [ -f "dv/unit/${bench}.f" ] && echo "build $bench"
  done
  for bench in $benches; do
    [ "$bench" = polar_decoder ] && echo "build $bench"
  done
  for bench in $benches; do
    [ -f "dv/unit/${bench}.f" ] || [ "$bench" = polar_decoder ] || echo "build $bench"
  done
  # Runs with the most slots first, after the plusargs overrides
  awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) for (i = 3; i <= NF; i++)
                     if ($i ~ /^\+SLOTS=/) short[$1 " " $2] = substr($i, 8); next }
       { slots = 0; for (i = 4; i <= NF; i++) if ($i ~ /^\+SLOTS=/) slots = substr($i, 8)
         if (($1 " " $2) in short) slots = short[$1 " " $2]
         printf "%d\t%d\trun %s\n", slots, FNR, $0 }' "$here/plusargs.list" "$out/tests.list" \
    | sort -t $'\t' -k1,1nr -k2,2n | cut -f 3-
} > "$out/jobs.txt"
awk '$1 == "build" { job[$2] = NR } $1 == "run" { print "job" NR ": job" job[$2] }' \
  "$out/jobs.txt" > "$out/jobs_order.mk"
count=$(grep -c . "$out/jobs.txt")

# Under a parent make the job count comes from its job slots
job_flags=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && job_flags=()
make -s --no-print-directory "${job_flags[@]}" -f dv/jobs.mk JOB_LIST="$out/jobs.txt" \
  JOB_ORDER="$out/jobs_order.mk" JOB_COMMAND="$here/run.sh --one" OUT="$out" TEST_TIMEOUT="$timeout_s" \
  | tee "$out/jobs.log"
grep '^BUILD' "$out/jobs.log" > "$out/builds.txt"
grep -v '^BUILD' "$out/jobs.log" > "$out/runs.txt"
echo "builds and runs done after $(( $(date +%s) - start )) s"
missing=$(( count - $(grep -c . "$out/jobs.log") ))
if [ "$missing" -ne 0 ]; then
  echo "$missing builds or runs gave no result"
  echo "0 passed, 1 failed"
  exit 1
fi

# Merge of the passing runs only, one file per block
data_args=()
: > "$out/log/merge.log"
for block in planner polar; do
  mapfile -t passed < <(awk -v block="$block" -v data="$out/data/" \
    'NR == FNR { of[$1] = $2; next } $1 == "PASS" && of[$2] == block { print data $2 "_" $3 "_" $4 ".dat" }' \
    "$out/benches.txt" "$out/runs.txt")
  if [ "${#passed[@]}" -eq 0 ]; then
    echo "no passing run of the $block to merge"
    continue
  fi
  verilator_coverage --write "$out/$block.dat" "${passed[@]}" >>"$out/log/merge.log" 2>&1 \
    || { cat "$out/log/merge.log"; echo "0 passed, 1 failed"; exit 1; }
  verilator_coverage --annotate "$out/annotated/$block" --annotate-min 1 "$out/$block.dat" \
    >>"$out/log/merge.log" 2>&1
  data_args+=(--data "$block=$out/$block.dat")
done

echo "merge done after $(( $(date +%s) - start )) s"

python3 "$here/report.py" "${data_args[@]}" --benches "$out/benches.txt" \
  --exclusions "$here/exclusions.txt" --runs "$out/runs.txt" --builds "$out/builds.txt" \
  --report "$out/report.txt" --plan "$here/cover_points.list" --tests "$out/tests.list" \
  --run-data "$out/data"
status=$?
if [ "$status" -gt 1 ]; then
  echo "coverage report did not complete"
  echo "0 passed, 1 failed"
fi
exit "$status"

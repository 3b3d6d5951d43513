#!/usr/bin/env bash
# Runs every line of a test list in parallel and prints one closing line
set -u
list=$1
known=${2:-/dev/null}
jobs=${JOBS:-$(nproc)}
out=${OUT:-build/test}
mkdir -p "$out"

run_one() {
  local build=$1 test=$2 seed=$3
  shift 3
  local log="$out/${build}_${test}_${seed}.log"
  local defines="" files="-f rtl/${build}.f -f dv/tb.f" top=tb_top dut=cal_top
  if [ "$build" = reduced ]; then defines="${SIM_DEFINE}CAL_REDUCED"; fi
  if [ -f "dv/unit/${build}.f" ]; then files="-f dv/unit/${build}.f"; top="tb_${build}"; dut="cal_${build}"; fi
  local start=${SIM_RANDOM_START//SEED/$seed}
  # shellcheck disable=SC2086
  if timeout "${TEST_TIMEOUT:-1200}" $SIM_RUN $defines $files --top "$top" \
       ${start//MODULE/$dut} $SIM_SEED "$seed" +TEST="$test" "$@" >"$log" 2>&1 \
     && grep -Eq '^[0-9]+ passed, 0 failed$' "$log"; then
    echo "PASS $build $test $seed"
  elif grep -Eq "^$build +$test +$seed\b" "$known"; then
    echo "KNOWN $build $test $seed ($log)"
  else
    echo "FAIL $build $test $seed ($log)"
  fi
}
export -f run_one
export out known

grep -Ev '^\s*(#|$)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$out/summary.txt"
passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$(grep -c '^FAIL' "$out/summary.txt")
listed=$(grep -c '^KNOWN' "$out/summary.txt")
echo "$listed failing tests are listed known issues"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

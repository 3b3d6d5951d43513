#!/usr/bin/env bash
# Runs every line of a test list in parallel and prints one closing line
set -u

run_one() {
  local build=$1 test=$2 seed=$3
  shift 3
  local log="$out/${build}_${test}_${seed}.log"
  local defines="" files="-f rtl/${build}.f -f dv/tb.f" top=tb_top dut=cal_top
  if [ "$build" = reduced ]; then defines="${SIM_DEFINE}CAL_REDUCED"; fi
  if [ -f "dv/unit/${build}.f" ]; then files="-f dv/unit/${build}.f"; top="tb_${build}"; dut="cal_${build}"; fi
  if [ -f "dv/polar/${build}.f" ]; then files="-f dv/polar/${build}.f"; top="tb_${build}"; dut="cal_${build}"; fi
  local start=${SIM_RANDOM_START//SEED/$seed} began=$SECONDS
  # shellcheck disable=SC2086
  if timeout "${TEST_TIMEOUT:-1200}" $SIM_RUN $defines $files --top "$top" \
       ${start//MODULE/$dut} $SIM_SEED "$seed" +TEST="$test" "$@" >"$log" 2>&1 \
     && grep -Eq '^[0-9]+ passed, 0 failed$' "$log"; then
    echo "PASS $build $test $seed ($(( SECONDS - began )) s)"
  elif grep -Eq "^$build +$test +$seed\b" "$known"; then
    echo "KNOWN $build $test $seed ($(( SECONDS - began )) s, $log)"
  else
    echo "FAIL $build $test $seed ($(( SECONDS - began )) s, $log)"
  fi
}

# One line of the list, as a job of the generated makefile
if [ "${1:-}" = --one ]; then
  shift
  out=${OUT:-build/test}
  known=${KNOWN:-/dev/null}
  run_one "$@"
  exit 0
fi

# One or more test lists joined by commas, then the known failures
list=$1
known=${2:-/dev/null}
jobs=${JOBS:-$(nproc)}
out=${OUT:-build/test}
mkdir -p "$out"
: "${SIM_RUN:?SIM_RUN is not set, run through make}"

# Longest first: lines with a slot count, most slots first, then the rest in list order
tr ',' '\n' <<< "$list" | xargs cat | grep -Ev '^\s*(#|$)' \
  | awk '{ slots = 0; for (i = 4; i <= NF; i++) if ($i ~ /^\+SLOTS=/) slots = substr($i, 8)
           printf "%d\t%d\t%s\n", slots, NR, $0 }' \
  | sort -t $'\t' -k1,1nr -k2,2n | cut -f 3- > "$out/jobs.txt"
count=$(grep -c . "$out/jobs.txt")

# Under a parent make the job count comes from its job slots
job_flags=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && job_flags=()
make -s --no-print-directory "${job_flags[@]}" -f dv/jobs.mk JOB_LIST="$out/jobs.txt" \
  JOB_COMMAND="dv/run_tests.sh --one" OUT="$out" KNOWN="$known" | tee "$out/summary.txt"

passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$(grep -c '^FAIL' "$out/summary.txt")
listed=$(grep -c '^KNOWN' "$out/summary.txt")
missing=$(( count - passed - failed - listed ))
[ "$missing" -eq 0 ] || echo "$missing lines of $list gave no result"
echo "$listed failing tests are listed known issues"
echo "$passed passed, $(( failed + missing )) failed"
[ "$failed" -eq 0 ] && [ "$missing" -eq 0 ] && [ "$passed" -gt 0 ]

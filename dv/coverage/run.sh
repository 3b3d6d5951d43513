#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL under Verilator
set -u
here=dv/coverage
out=${OUT:-build/coverage}
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-600}
start=$(date +%s)

for tool in verilator verilator_coverage python3 timeout stdbuf xargs; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; echo "0 passed, 1 failed"; exit 1; }
done

for file in build.mk plusargs.list exclusions.txt cover_points.list report.py; do
  [ -f "$here/$file" ] || { echo "missing file: $here/$file"; echo "0 passed, 1 failed"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out/build" "$out/log" "$out/data"

# Test selection
top_list=dv/tests.list
unit_list=dv/unit_tests.list
for list in "$top_list" "$unit_list"; do
  if [ ! -f "$list" ]; then
    echo "missing test list: $list"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
grep -hEv '^\s*(#|$)' "$top_list" "$unit_list" > "$out/tests.list"

# Lines of skip.list (build, test, seed and a reason) are left out of the coverage run
if [ -f "$here/skip.list" ]; then
  awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) skip[$1 " " $2 " " $3] = 1; next }
       !(($1 " " $2 " " $3) in skip)' "$here/skip.list" "$out/tests.list" > "$out/tests.kept"
  mv "$out/tests.kept" "$out/tests.list"
fi

# Builds: both tops, and every unit bench that the unit list names
benches=$(awk '{ print $1 }' "$out/tests.list" | sort -u)

build_one() {
  local build=$1
  local files="-f rtl/${build}.f -f dv/tb.f" top=tb_top defines=""
  if [ "$build" = reduced ]; then defines="+define+CAL_REDUCED"; fi
  if [ -f "dv/unit/${build}.f" ]; then files="-f dv/unit/${build}.f"; top="tb_${build}"; fi
  if [ ! -f "rtl/${build}.f" ] && [ ! -f "dv/unit/${build}.f" ]; then
    echo "BUILD-FAIL $build (no file list)"
    return
  fi
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert --coverage-line --coverage-user \
       --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style $defines $files \
       --top-module "$top" --prefix Vsim -Mdir "$out/build/$build" -j "$BUILD_JOBS" \
       -MAKEFLAGS "-f $PWD/$here/build.mk OPT_FAST=-O1 OPT_GLOBAL=-O1" \
       >"$out/log/build_${build}.log" 2>&1 && [ -x "$out/build/$build/Vsim" ]; then
    echo "BUILD $build"
  else
    echo "BUILD-FAIL $build ($out/log/build_${build}.log)"
  fi
}
export -f build_one
export out here
count=$(echo "$benches" | wc -w)
export BUILD_JOBS=$(( (jobs + count - 1) / count ))
echo "$benches" | xargs -P "$jobs" -n 1 bash -c 'build_one "$1"' _ | tee "$out/builds.txt"
echo "builds done after $(( $(date +%s) - start )) s"

# Runs. Plusargs of the override list come first, so they win over those of the test list.
run_one() {
  local build=$1 test=$2 seed=$3
  shift 3
  local name="${build}_${test}_${seed}"
  local log="$out/log/$name.log" data="$out/data/$name.dat"
  local extra
  extra=$(awk -v b="$build" -v t="$test" '!/^\s*(#|$)/ && $1 == b && $2 == t { $1 = $2 = ""; print }' \
    "$here/plusargs.list")
  if ! grep -q "^BUILD $build\$" "$out/builds.txt"; then
    echo "FAIL $build $test $seed (no build)"
    return
  fi
  # Verilator draws a fresh seed for +verilator+seed+0, so seed 0 runs as 1 to stay repeatable
  local sim_seed=$seed
  [ "$seed" = 0 ] && sim_seed=1
  local began=$SECONDS
  # shellcheck disable=SC2086
  if timeout "$timeout_s" stdbuf -oL "$out/build/$build/Vsim" +TEST="$test" $extra "$@" \
       +verilator+seed+"$sim_seed" +verilator+coverage+file+"$data" >"$log" 2>&1 \
     && grep -Eq '^[0-9]+ passed, 0 failed$' "$log" && [ -f "$data" ]; then
    echo "PASS $build $test $seed ($(( SECONDS - began )) s)"
  elif grep -Eq "^$build +$test +$seed\b" dv/known_failures.list 2>/dev/null; then
    echo "KNOWN $build $test $seed ($(( SECONDS - began )) s, $log)"
  else
    echo "FAIL $build $test $seed ($(( SECONDS - began )) s, $log)"
  fi
}
export -f run_one
export timeout_s

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/tests.list" | tee "$out/runs.txt"
echo "runs done after $(( $(date +%s) - start )) s"

# Merge of the passing runs only
mapfile -t passed < <(awk '$1 == "PASS" { print "'"$out"'/data/" $2 "_" $3 "_" $4 ".dat" }' "$out/runs.txt")
if [ "${#passed[@]}" -eq 0 ]; then
  echo "no passing run to merge"
  echo "0 passed, 1 failed"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${passed[@]}" >"$out/log/merge.log" 2>&1 \
  || { cat "$out/log/merge.log"; echo "0 passed, 1 failed"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >>"$out/log/merge.log" 2>&1

echo "merge done after $(( $(date +%s) - start )) s"

python3 "$here/report.py" --data "$out/merged.dat" --exclusions "$here/exclusions.txt" \
  --runs "$out/runs.txt" --builds "$out/builds.txt" --report "$out/report.txt" \
  --plan "$here/cover_points.list" --tests "$out/tests.list" --run-data "$out/data"
status=$?
if [ "$status" -gt 1 ]; then
  echo "coverage report did not complete"
  echo "0 passed, 1 failed"
fi
exit "$status"

#!/usr/bin/env bash
# Runs the fixed-point loss and early-stop sweep, one code per process, and writes results.txt
set -euo pipefail

out=${OUT:-build/polar_sweep}
results=${RESULTS:-$out/results.txt}
mkdir -p "$out"
: "${SIM_RUN:?SIM_RUN is not set, run through make}"

# The two codes run side by side, each on one core
codes=(0 1)
pids=()
began=$SECONDS
for code in "${codes[@]}"; do
  # shellcheck disable=SC2086
  $SIM_RUN -f dv/polar/sweep/polar_sweep.f --top tb_polar_sweep ${SIM_SEED:---seed} 1 \
    +CODE="$code" +OUT="$out/code$code.txt" >"$out/code$code.log" 2>&1 &
  pids+=($!)
done
status=0
for index in "${!pids[@]}"; do
  if ! wait "${pids[$index]}"; then
    echo "sweep of code ${codes[$index]} failed, see $out/code${codes[$index]}.log"
    status=1
  fi
done
for code in "${codes[@]}"; do
  if ! grep -q '^chosen ' "$out/code$code.txt" 2>/dev/null; then
    echo "sweep of code $code wrote no result, see $out/code$code.log"
    status=1
  fi
done
[ "$status" -eq 0 ] || exit 1

# Summary first, then the curves
{
  echo "# Fixed-point loss and early-stop sweep of the polar decoder's reference model"
  echo "# Written by dv/polar/sweep/run_sweep.sh (make polar-sweep) in $(( SECONDS - began )) s."
  echo "# Settings and the meaning of each line are in doc/polar/test_plan.rst."
  for code in "${codes[@]}"; do grep -E '^(result|chosen|noise) ' "$out/code$code.txt"; done
  echo
  for code in "${codes[@]}"; do grep -E '^point ' "$out/code$code.txt"; done
  echo
  for code in "${codes[@]}"; do grep -E '^limit ' "$out/code$code.txt"; done
} >"$results"
sed -n '1,12p' "$results"
if grep -Eq '^(result|chosen) .*MISSED' "$results"; then
  echo "the sweep missed a target, see $results"
  exit 1
fi

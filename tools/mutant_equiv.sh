#!/usr/bin/env bash
# Proves a mutant's unit equal to the same unit of the unchanged RTL:
# mutant_equiv.sh unit files original mutant mode out threads libs..
#
# The reference is written from the original tree, and the mutant's copy is synthesized. Both trees
# hold the same file list. Only exit 0 passes.
set -eu
unit=$1 files=$2 original=$3 mutant=$4 mode=$5 out=$6 threads=$7
shift 7
libs=("$@")
lib_flags=()
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "mutant_equiv.sh: no library $lib" >&2; exit 5; }
  lib_flags+=(--lib "$lib")
done

# The checker refuses inputs in its own folder and paths through links
out=$(realpath -m "$out")
rm -rf "$out"
mkdir -p "$out/in"

# Reference of the original
(cd "$original" && gatesyn ref --top "$unit" -D CAL_ASAP7_MACROS -D CAL_ASAP7_CELLS \
  --ignore-assertions "${lib_flags[@]}" --findings "$out/in/findings.txt" \
  -o "$out/in/ref.v" -f "$files") > "$out/ref.log" 2>&1

# Netlist of the mutant, built for the proof rather than for timing
(cd "$mutant" && gatesyn --top "$unit" "${lib_flags[@]}" --period 2353 --same-polarity --provable \
  -D CAL_ASAP7_MACROS -D CAL_ASAP7_CELLS --ignore-assertions --dont-use '*x1p*_ASAP7*' \
  --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --stages "$out/in/stages" --threads "$threads" \
  -o "$out/in/net.v" -f "$files") > "$out/synth.log" 2>&1

# An x of the reference may take any value in the netlist only where the RTL leaves a value open
golden_x=free
if grep -Eq '^(x|z|undriven|full_case|parallel_case) ' "$out/in/findings.txt"; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: $mode
reset: {rst_n: 0}
reset_cycles: 2
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: 'report.json'
JOB

cd "$out"
eqcheck --config job.yaml > equiv.log 2>&1

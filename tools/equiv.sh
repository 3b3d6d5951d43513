#!/usr/bin/env bash
# Proves a routed unit netlist equal to the unit's RTL: equiv.sh unit files parameters netlist
# stages out threads libs.. (parameters is Name=Value, or empty for the unit's defaults)
set -eu
unit=$1 files=$2 parameters=$3 netlist=$4 stages=$5 out=$6 threads=$7
shift 7
libs=("$@")
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# The checker refuses inputs in its own folder and paths through links
out=$(realpath -m "$out")
rm -rf "$out"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

parameter_flags=()
[ -n "$parameters" ] && parameter_flags=(-G "$parameters")

gatesyn ref --top "$unit" "${parameter_flags[@]}" -D CAL_ASAP7_MACROS -D CAL_ASAP7_CELLS \
  --ignore-assertions "${lib_flags[@]}" --findings "$out/in/findings.txt" \
  -o "$out/in/ref.v" -f "$files" > "$out/ref.log" 2>&1

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 1800
report_json: 'report.json'
JOB

cd "$out"
eqcheck --config job.yaml > equiv.log 2>&1

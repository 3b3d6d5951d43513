#!/usr/bin/env bash
# Proves a routed netlist equal to its RTL, and register by register equal to the netlist it was
# laid out from:
# equiv.sh top|unit name files parameters synthesized routed stages out threads libs..
# (parameters is Name=Value, or empty for the defaults). Only exit 0 passes.
set -eu
scope=$1 name=$2 files=$3 parameters=$4 synthesized=$5 routed=$6 stages=$7 out=$8 threads=$9
shift 9
libs=("$@")
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done
case $scope in
  top | unit) ;;
  *) echo "equiv.sh: scope must be top or unit, not $scope" >&2; exit 5 ;;
esac

# The checker refuses inputs in its own folder and paths through links
out=$(realpath -m "$out")
rm -rf "$out"
mkdir -p "$out/in"
cp "$synthesized" "$out/in/synthesized.v"
cp "$routed" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

parameter_flags=()
[ -n "$parameters" ] && parameter_flags=(-G "$parameters")

gatesyn ref --top "$name" "${parameter_flags[@]}" -D CAL_ASAP7_MACROS -D CAL_ASAP7_CELLS \
  --ignore-assertions "${lib_flags[@]}" --findings "$out/in/findings.txt" \
  -o "$out/in/ref.v" -f "$files" > "$out/ref.log" 2>&1

lib_list=$(printf "'%s', " "${libs[@]}")

# A top starts from its reset, because its synthesis drops registers that are constant from reset
# on. With the control rule on, no proof of a top against its RTL came to an answer (the decoder and
# the reduced build stop at the reset synchronizer's last stage with a control-hazard). The rule is
# therefore off here, and the layout is checked with it on against the synthesized netlist below.
top_keys=
budget=1800
if [ "$scope" = top ]; then
  top_keys="reset: {rst_n: 0}
reset_cycles: 4
control_rule: off"
  budget=7200
fi

cat > "$out/rtl.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$name'
verilog_design2_top: '$name'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'rtl.json'
$top_keys
JOB

# The layout keeps the registers of the synthesized netlist and their names, so the second proof
# pairs them one to one with the control rule on
cat > "$out/layout.yaml" <<JOB
input_paths:
  - ['in/synthesized.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$name'
verilog_design2_top: '$name'
liberty_files: [${lib_list%, }]
registers: paired
clock: ['clk']
threads: $threads
budget_wall_s: $budget
report_json: 'layout.json'
JOB

cd "$out"
status=0
eqcheck --config rtl.yaml > rtl.log 2>&1 || status=1
eqcheck --config layout.yaml > layout.log 2>&1 || status=1
exit $status

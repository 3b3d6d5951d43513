#!/usr/bin/env bash
# Synthesis, layout and routed-netlist equivalence of each whole top, or of the units named, and the
# gate-level tests of each top. Called by make pnr, which sets the commands and the lists below.
set -u
# A step's result is the status of its command, not of the tee that logs it
set -o pipefail
: "${PNR_DIR:?}" "${BUILDS:?}" "${PNR_SYNTH_RUN:?}" "${PNR_FLOW_RUN:?}"
: "${PNR_EQUIV_RUN:?}" "${PNR_EQUIV_LIBS:?}" "${SYNTH_LOG_STOP:?}" "${PNR_JOBS:?}"
PNR_UNITS=${PNR_UNITS-}
PNR_POLAR_UNITS=${PNR_POLAR_UNITS-}
PNR_PARAMETERS=${PNR_PARAMETERS-}
PNR_GATE=${PNR_GATE:-1}

home=$(pwd)
out=$(realpath -m "$PNR_DIR")
rm -rf "$out"
mkdir -p "$out"
summary=$out/summary.txt
status=0

# Designers edit the tree while this runs, so every step reads one copy of it, taken from the
# work tree or from the commit PNR_REV
src=$out/src
mkdir -p "$src"
if [ -n "${PNR_REV:-}" ]; then
  git archive "$PNR_REV" rtl dv | tar -x -C "$src"
else
  cp -r rtl dv "$src/"
fi

# The flow's make must not see the options of the make that called us
unset MAKEFLAGS MFLAGS MAKELEVEL

elapsed() {
  echo $(($(date +%s) - $1))
}

synthesize() {
  local top=$1 build=$2 dir=$3
  shift 3
  mkdir -p "$dir"
  (cd "$src" && eval "$PNR_SYNTH_RUN top $top files rtl/$build.f out $dir $*") \
    > "$dir/synth.log" 2>&1 || return 1
  # Findings of the log fail the run, but the netlist is still laid out and tested
  if grep -E "$SYNTH_LOG_STOP" "$dir/synth.log" > "$dir/log_findings.txt"; then
    echo "FAIL synth $top of $build: log findings" | tee -a "$summary"
    sed 's/^/  /' "$dir/log_findings.txt" | tee -a "$summary"
    status=1
  fi
}

layout() {
  local build=$1 unit=$2 dir=$3
  local results=$dir/flow/results/asap7/${build}_${unit}/base
  mkdir -p "$results"
  cp "$dir/synth/$unit.v" "$results/1_2_yosys.v"
  cp "$home/syn/cal.sdc" "$results/1_2_yosys.sdc"
  local utilization
  utilization=$("$home/pnr/utilization.py" "$dir/synth/$unit.v" "$unit" "$dir/synth/summary.txt") \
    || return 1
  echo "utilization $build $unit: $utilization%" | tee -a "$summary"
  # shellcheck disable=SC2086
  $PNR_FLOW_RUN DESIGN_CONFIG="$home/pnr/config.mk" WORK_HOME="$dir/flow" PNR_HOME="$home" \
    PNR_BUILD="$build" PNR_UNIT="$unit" PNR_NETLIST="$results/1_2_yosys.v" \
    PNR_UTILIZATION="$utilization" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$dir/flow.log" 2>&1
}

# Gate-level tests of a whole build, from its synthesized netlist
gate_tests() {
  local build=$1 dir=$2
  local start
  start=$(date +%s)
  (cd "$src" && "$home/dv/gate/run.sh" "$build" "$dir/cal_$build.v" "$out/$build/gate") \
    | tee -a "$summary" || status=1
  echo "gate $build: $(elapsed "$start") s" | tee -a "$summary"
}

# Synthesis parameters of a unit laid out alone: the build's configuration for the planner, and for
# the decoder the shipped defaults or an override from PNR_PARAMETERS (unit=Name=Value). A whole
# top takes none.
unit_parameters() {
  local build=$1 unit=$2 entry
  if [ "$unit" = "cal_$build" ]; then
    return
  fi
  if [ "$build" != polar_decoder ]; then
    echo "Cfg=cal_pkg::Cfg${build^}"
    return
  fi
  for entry in $PNR_PARAMETERS; do
    if [ "${entry%%=*}" = "$unit" ]; then
      echo "${entry#*=}"
    fi
  done
}

for build in $BUILDS; do
  units=$PNR_UNITS
  [ "$build" = polar_decoder ] && units=$PNR_POLAR_UNITS
  units=${units:-cal_$build}

  for unit in $units; do
    dir=$out/$build/$unit
    mkdir -p "$dir"
    parameters=$(unit_parameters "$build" "$unit")
    synth_parameters=()
    [ -n "$parameters" ] && synth_parameters=(parameters "$parameters")

    start=$(date +%s)
    if ! synthesize "$unit" "$build" "$dir/synth" "${synth_parameters[@]}" \
        stages "$dir/synth/stages"; then
      echo "FAIL synth $build $unit, see $dir/synth" | tee -a "$summary"
      status=1
      continue
    fi
    echo "synth $build $unit${parameters:+ ($parameters)}: $(elapsed "$start") s" \
      | tee -a "$summary"

    # A flow that stops late still leaves its DRC report and routed netlist, which are checked
    start=$(date +%s)
    if layout "$build" "$unit" "$dir"; then
      echo "layout $build $unit: $(elapsed "$start") s" | tee -a "$summary"
    else
      echo "FAIL layout $build $unit: $(elapsed "$start") s, see $dir/flow.log" | tee -a "$summary"
      status=1
    fi

    reports=$dir/flow/reports/asap7/${build}_${unit}/base
    if "$home/pnr/check_layout.py" "$reports" > "$dir/layout.txt" 2>&1; then
      echo "PASS layout $build $unit" | tee -a "$summary"
    else
      echo "FAIL layout $build $unit, see $dir/layout.txt" | tee -a "$summary"
      grep -E '^(MISS|PATH)' "$dir/layout.txt" | head -20 | sed 's/^/  /' | tee -a "$summary"
      status=1
    fi

    start=$(date +%s)
    netlist=$dir/flow/results/asap7/${build}_${unit}/base/6_final.v
    if [ ! -f "$netlist" ]; then
      echo "FAIL equiv $build $unit: no routed netlist" | tee -a "$summary"
      status=1
      continue
    fi
    # shellcheck disable=SC2086
    scope=unit
    [ "$unit" = "cal_$build" ] && scope=top
    if (cd "$src" && "$PNR_EQUIV_RUN" "$scope" "$unit" "rtl/$build.f" "$parameters" \
        "$dir/synth/$unit.v" "$netlist" "$dir/synth/stages" "$dir/equiv" "$PNR_JOBS" \
        $PNR_EQUIV_LIBS); then
      echo "PASS equiv $build $unit: $(elapsed "$start") s" | tee -a "$summary"
    else
      echo "FAIL equiv $build $unit: $(elapsed "$start") s, see $dir/equiv" | tee -a "$summary"
      status=1
    fi
  done

  # Gate-level tests on the netlist of the whole top, synthesized here when only units were laid out
  if [ "$PNR_GATE" = 0 ]; then
    echo "NOT RUN gate $build (PNR_GATE=0)" | tee -a "$summary"
    continue
  fi
  dir=$out/$build/cal_$build/synth
  if [ ! -f "$dir/cal_$build.v" ]; then
    dir=$out/$build/synth
    start=$(date +%s)
    if ! synthesize "cal_$build" "$build" "$dir"; then
      echo "FAIL synth $build, see $dir" | tee -a "$summary"
      status=1
      continue
    fi
    echo "synth $build: $(elapsed "$start") s" | tee -a "$summary"
  fi
  gate_tests "$build" "$dir"
done

"$home/pnr/figures.py" "$out" | tee "$out/figures.txt" || status=1
exit $status

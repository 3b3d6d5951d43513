#!/usr/bin/env bash
# Synthesis, layout and routed-netlist equivalence of every unit of every build, and the gate-level
# tests of each whole build. Called by make pnr, which sets the commands and the lists below.
set -u
: "${PNR_DIR:?}" "${BUILDS:?}" "${PNR_UNITS:?}" "${PNR_SYNTH_RUN:?}" "${PNR_FLOW_RUN:?}"
: "${PNR_EQUIV_RUN:?}" "${PNR_EQUIV_LIBS:?}" "${SYNTH_LOG_STOP:?}" "${PNR_JOBS:?}"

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
  # shellcheck disable=SC2086
  $PNR_FLOW_RUN DESIGN_CONFIG="$home/pnr/config.mk" WORK_HOME="$dir/flow" PNR_HOME="$home" \
    PNR_BUILD="$build" PNR_UNIT="$unit" PNR_NETLIST="$results/1_2_yosys.v" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$dir/flow.log" 2>&1
}

for build in $BUILDS; do
  config=Cfg${build^}

  # Whole build: synthesis and the gate-level tests
  dir=$out/$build/synth
  start=$(date +%s)
  if synthesize "cal_$build" "$build" "$dir"; then
    echo "synth $build: $(elapsed "$start") s" | tee -a "$summary"
    start=$(date +%s)
    (cd "$src" && "$home/dv/gate/run.sh" "$build" "$dir/cal_$build.v" "$out/$build/gate") \
      | tee -a "$summary" || status=1
    echo "gate $build: $(elapsed "$start") s" | tee -a "$summary"
  else
    echo "FAIL synth $build, see $dir" | tee -a "$summary"
    status=1
  fi

  for unit in $PNR_UNITS; do
    dir=$out/$build/$unit
    mkdir -p "$dir"

    start=$(date +%s)
    if ! synthesize "$unit" "$build" "$dir/synth" parameters "Cfg=cal_pkg::$config" \
        stages "$dir/synth/stages"; then
      echo "FAIL synth $build $unit, see $dir/synth" | tee -a "$summary"
      status=1
      continue
    fi
    echo "synth $build $unit: $(elapsed "$start") s" | tee -a "$summary"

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
    if (cd "$src" && "$PNR_EQUIV_RUN" "$unit" "rtl/$build.f" "$config" "$netlist" \
        "$dir/synth/stages" "$dir/equiv" "$PNR_JOBS" $PNR_EQUIV_LIBS); then
      echo "PASS equiv $build $unit: $(elapsed "$start") s" | tee -a "$summary"
    else
      echo "FAIL equiv $build $unit: $(elapsed "$start") s, see $dir/equiv" | tee -a "$summary"
      status=1
    fi
  done
done

"$home/pnr/figures.py" "$out" | tee "$out/figures.txt"
exit $status

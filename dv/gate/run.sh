#!/usr/bin/env bash
# Gate-level tests of one synthesized top: run.sh build netlist out
#
# Runs from the root of a source tree, which gives the packages and the testbench. GATE_SIM_RUN is
# the simulator command and ASAP7_CELL_MODELS the cell models, both set by the Makefile. The
# netlist starts from unknown values, with no random start state, so that both tests see what the
# cells do from power-up.
set -u
build=$1 netlist=$2 out=$3
here=$(dirname "$(realpath "$0")")
mkdir -p "$out"

# Packages that the testbench imports, with their include folders
packages() {
  grep -E '(_pkg\.sv|^\+incdir\+.*)$' "$1"
}

# The decoder runs a short random test against its model, 100 jobs, which is enough to draw request
# and LLR errors and a discarded packet. clean_set, with its 589 codewords, had not ended after 17
# minutes on the netlist. The planner builds run smoke_one_cell.
defines="${SIM_DEFINE:--D}CAL_GATE_LEVEL"
case $build in
  polar_decoder)
    seed=101
    test=(random tb_polar_decoder -f "$out/bench.f" +TEST=random +JOBS=100)
    reset=(tb_polar_reset "$here/tb_polar_reset.sv")
    grep -v '^-f ' dv/polar/polar_decoder.f > "$out/bench.f"
    ;;
  flagship | reduced)
    seed=1
    [ "$build" = reduced ] && seed=2 && defines="$defines ${SIM_DEFINE:--D}CAL_REDUCED"
    test=(smoke_one_cell tb_top -f dv/tb.f +TEST=smoke_one_cell)
    reset=(tb_reset "$here/tb_reset.sv")
    ;;
  *)
    echo "FAIL gate $build: no gate-level tests for this build"
    exit 1
    ;;
esac

# Packages, the netlist, the memories and the cells
files=$out/gate.f
{
  packages "rtl/$build.f"
  echo "$netlist"
  echo "$here/cal_macro_models.sv"
  printf '%s\n' $ASAP7_CELL_MODELS
} > "$files"

status=0

run() {
  local name=$1 top=$2
  shift 2
  local log=$out/$name.log
  # shellcheck disable=SC2086
  if $GATE_SIM_RUN $defines -f "$files" "$@" --top "$top" ${SIM_SEED:?} "$seed" >"$log" 2>&1 \
     && grep -Eq '^[0-9]+ passed, 0 failed$' "$log"; then
    echo "PASS gate $build $name"
  else
    echo "FAIL gate $build $name ($log)"
    status=1
  fi
}

run "${test[@]}"
run reset_from_x "${reset[@]}"

exit $status

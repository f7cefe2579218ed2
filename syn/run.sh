#!/bin/sh
set -eu

usage() {
  echo "usage: syn/run.sh synth|netlist|timing|pnr|check|clean BLOCK=<block> [VARIABLE=value ...]" >&2
  exit 2
}

[ $# -ge 1 ] || usage
target=$1
shift

block=
for argument in "$@"; do
  case $argument in
    BLOCK=*) block=${argument#BLOCK=} ;;
  esac
done
[ -n "$block" ] || usage
: "${FLOW_HOME:?FLOW_HOME must name the flow directory of OpenROAD-flow-scripts}"

repo=$(cd "$(dirname "$0")/.." && pwd)
export WORK_HOME="${WORK_HOME:-$repo/build/syn}"
export SYN_STAGES="$repo/syn/stages/$block.tcl"

flow() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" "$@"
}

timing() {
  stage=$1
  shift
  TIMING_STAGE=$stage flow "$@" run RUN_SCRIPT="$repo/syn/timing.tcl" RUN_LOG_NAME_STEM="timing_$stage"
}

# flow variables as the flow sees them for this block
variable() {
  name=$1
  shift
  flow -s --no-print-directory "$@" "print-$name" | sed -n "s/^$name: //p"
}

# the yosys netlist alone, which is all that a block with black boxes can have
netlist() {
  results=$(variable RESULTS_DIR "$@")
  [ -n "$results" ] || {
    echo "syn/run.sh: the flow gave no RESULTS_DIR" >&2
    exit 1
  }
  flow "$@" "$results/1_2_yosys.v"
}

# OpenROAD cannot link a black box without a LEF view, so such a block is timed in OpenSTA
synth_timing() {
  if [ -n "$(variable SYNTH_BLACKBOXES "$@")" ]; then
    sta=$(command -v sta) || {
      echo "syn/run.sh: OpenSTA (sta) is not on PATH" >&2
      exit 1
    }
    timing netlist "$@" OPENROAD_EXE="$sta"
  else
    timing synth "$@"
  fi
}

check() {
  python3 "$repo/syn/signoff.py" "$WORK_HOME/logs/asap7/$block/base" \
    "$WORK_HOME/reports/asap7/$block/base" "$WORK_HOME/results/asap7/$block/base"
}

case $target in
  synth)
    if [ -n "$(variable SYNTH_BLACKBOXES "$@")" ]; then
      netlist "$@"
    else
      flow "$@" synth
    fi
    synth_timing "$@"
    ;;
  netlist)
    netlist "$@"
    ;;
  timing)
    synth_timing "$@"
    ;;
  pnr)
    flow "$@" finish
    timing final "$@"
    check
    ;;
  check)
    check
    ;;
  clean)
    flow "$@" clean_all
    ;;
  *) usage ;;
esac

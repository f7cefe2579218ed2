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

check() {
  python3 "$repo/syn/signoff.py" "$WORK_HOME/logs/asap7/$block/base" \
    "$WORK_HOME/reports/asap7/$block/base" "$WORK_HOME/results/asap7/$block/base"
}

case $target in
  synth)
    flow "$@" synth
    timing synth "$@"
    ;;
  netlist)
    flow "$@" synth
    ;;
  timing)
    timing synth "$@"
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

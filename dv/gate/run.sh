#!/bin/sh
set -eu
out=${1:-build/gate}
work=${WORK_HOME:-build/syn}
: "${FLOW_HOME:?FLOW_HOME must name the flow directory of OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
tile=$work/results/asap7/node_4x4/base/1_2_yosys.v
fabric=$work/results/asap7/fabric_4x4/base/1_2_yosys.v

for netlist in "$tile" "$fabric"; do
  [ -f "$netlist" ] || {
    echo "gate: no netlist $netlist, run make gate_netlist first" >&2
    exit 1
  }
done
mkdir -p "$out"

# zero-delay run, so the specify blocks of the cell models are skipped
iverilog -g2012 -gno-specify -o "$out/tb_gate" -s tb_gate \
  dv/gate/tb_gate.sv dv/gate/fakeregfile_*.v "$fabric" "$tile" \
  "$cells"/*RVT*.v "$cells/empty.v" 2> "$out/compile.log" || {
  cat "$out/compile.log" >&2
  exit 1
}

status=0
for test in reset smoke; do
  cycles=1
  [ "$test" = smoke ] && cycles=4
  vvp -n "$out/tb_gate" +test=$test +reset_cycles=$cycles > "$out/$test.log" 2>&1 || status=1
  result=$(grep '^gate ' "$out/$test.log" || echo "gate $test: FAIL, no result line")
  echo "$result"
  case "$result" in
    *PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status

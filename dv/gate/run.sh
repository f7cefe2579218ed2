#!/bin/sh
set -eu
out=${1:-build/gate}
jobs=${2:-2}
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
for tool in iverilog vvp verilator /usr/bin/time; do
  command -v "$tool" > /dev/null || {
    echo "gate: $tool not found" >&2
    exit 1
  }
done
mkdir -p "$out"
out=$(cd "$out" && pwd)
macros="dv/gate/fakeregfile_128x64.v dv/gate/fakeregfile_32x46.v $cells/empty.v"
models="$macros $(ls "$cells"/*RVT*.v)"

# Verilator runs the sequential tables of the cell library as blocking assignments, so a
# flop can take the value that the flop before it loads on the same edge. Its flops are
# therefore replaced with models that use nonblocking assignments.
verilator_models="$macros dv/gate/asap7_seq_verilator.v $(ls "$cells"/*RVT*.v | grep -v _SEQ_)"
verilator_flags="-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/10ps
  --x-assign unique --x-initial unique --output-split 20000 -j $jobs"

# time and peak memory of each step go to <step>.time
step() {
  name=$1
  shift
  if /usr/bin/time -o "$out/$name.time" -f "%e s, %M kB" "$@" > "$out/$name.log" 2>&1; then
    echo "gate: $name done in $(cat "$out/$name.time")"
  else
    tail -20 "$out/$name.log" >&2
    echo "gate: $name failed, see $out/$name.log" >&2
    return 1
  fi
}

# result line of test $2 in the log of step $1
verdict() {
  result=$(grep "^gate $2: " "$out/$1.log" || echo "gate $2: FAIL, no result line")
  echo "$result"
  case "$result" in
    *PASS*) return 0 ;;
    *) return 1 ;;
  esac
}

status=0

# flop chains of the cell library in Icarus, and of the replacement models in Verilator
# shellcheck disable=SC2086
if step cells_icarus_compile iverilog -g2012 -gno-specify -o "$out/tb_gate_cells" \
  -s tb_gate_cells dv/gate/tb_gate_cells.sv $models; then
  step cells_icarus vvp -n "$out/tb_gate_cells" || true
  verdict cells_icarus cells || status=1
else
  status=1
fi
# shellcheck disable=SC2086
if step cells_verilator_build verilator $verilator_flags --binary --timing \
  --top-module tb_gate_cells -Mdir "$out/cells" -o tb_gate_cells dv/gate/tb_gate_cells.sv \
  $verilator_models; then
  step cells_verilator "$out/cells/tb_gate_cells" +verilator+rand+reset+2 || true
  verdict cells_verilator cells || status=1
else
  status=1
fi

# The library models must fail the same bench in Verilator. If they pass, either the bench
# has lost the race it looks for or Verilator no longer has it, and the replacements are
# to be reviewed.
# shellcheck disable=SC2086
if step cells_library_build verilator $verilator_flags --binary --timing \
  --top-module tb_gate_cells -Mdir "$out/cells_library" -o tb_gate_cells \
  dv/gate/tb_gate_cells.sv $models; then
  step cells_library "$out/cells_library/tb_gate_cells" +verilator+rand+reset+2 || true
  if grep -q "^gate cells: FAIL, [1-9]" "$out/cells_library.log"; then
    echo "gate cells_library: PASS, the library models fail in Verilator"
  else
    echo "gate cells_library: FAIL, the library models give no errors in Verilator"
    status=1
  fi
else
  status=1
fi

# Reset from X in Icarus. The 16 tile netlists need about 26 GB there, so one tile is checked
# with the bench standing in for its neighbours, and the fabric netlist is checked around a
# model of the tile that gives the same outputs.
# shellcheck disable=SC2086
if step tile_compile iverilog -g2012 -gno-specify -o "$out/tb_gate_tile" -s tb_gate_tile \
  dv/gate/tb_gate_tile.sv "$tile" $models; then
  step tile_reset vvp -n "$out/tb_gate_tile" || true
  verdict tile_reset tile_reset || status=1
else
  status=1
fi
# shellcheck disable=SC2086
if step fabric_reset_compile iverilog -g2012 -gno-specify -o "$out/tb_gate_reset" -s tb_gate \
  dv/gate/tb_gate.sv dv/gate/tile_reset_model.v "$fabric" $models; then
  step fabric_reset vvp -n "$out/tb_gate_reset" +test=reset +reset_cycles=1 || true
  verdict fabric_reset reset || status=1
else
  status=1
fi

# Verilator elaborates every tile instance before it splits the design, about 10 GB for the
# 16 tiles, so the tile netlist is built once as a library and the fabric netlist calls it.
# The library is 550 MB of C++, so it is compiled file by file at -O0 to keep each compile
# small and short. By default -j groups it into one file per job.
# shellcheck disable=SC2086
if step tile_library verilator $verilator_flags --cc --build --lib-create phk_node \
  --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
  --top-module phk_node -Mdir "$out/tile" "$tile" $verilator_models \
  && step fabric_build verilator $verilator_flags --binary --timing --build-jobs "$jobs" \
    --top-module tb_gate -Mdir "$out/fabric" -o tb_gate dv/gate/tb_gate.sv "$fabric" \
    "$out/tile/phk_node.sv" "$out/tile/libphk_node.a" $verilator_models; then
  step smoke "$out/fabric/tb_gate" +test=smoke +reset_cycles=4 +verilator+rand+reset+2 \
    +verilator+seed+1 || true
  verdict smoke smoke || status=1
else
  status=1
fi

exit $status

#!/usr/bin/env bash
set -uo pipefail

out=${1:-build/formal_fault}
task=${2:-deep_packets}
limit=${FORMAL_TIME_LIMIT:-2400}
tree="$out/tree"

# copy of the sources with the same-address forward removed
rm -rf "$tree" "$out/$task"
mkdir -p "$tree/dv"
cp -r rtl "$tree/rtl"
cp -r dv/formal "$tree/dv/formal"
unit="$tree/rtl/router/phk_input_unit.sv"
sed -i 's/^\(  assign side_forward =\).*;$/\1 1'"'"'b0;/' "$unit"
if ! grep -q "^  assign side_forward = 1'b0;$" "$unit"; then
  echo "fault not applied to $unit"
  exit 2
fi
diff rtl/router/phk_input_unit.sv "$unit"

# the fault copy must fail, so a pass or any other result is reported as an escape
started=$(date +%s)
(cd "$tree" && timeout "$limit" sby -f --prefix "../$task/router" dv/formal/router.sby "$task") \
  >"$out/router_$task.log" 2>&1
seconds=$(($(date +%s) - started))
status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/router_$task.log" | tail -n 1)
grep -h 'Assert failed\|failed assertion\|BMC failed\|Writing trace' "$out/router_$task.log" | head -n 5
echo "fault copy $task ${status:-ERROR} ${seconds}s"
if [ "$status" = FAIL ]; then
  echo "fault caught"
  exit 0
fi
echo "fault escaped"
exit 1

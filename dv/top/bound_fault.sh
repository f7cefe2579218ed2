#!/usr/bin/env bash
set -uo pipefail

fault=${1:?fault name, starve_east, starve_east_while_busy or skip_source_egress}
out=${2:-build/bound_fault/$fault}
tests=${BOUND_FAULT_TESTS:-bound_hotspot bound_hotspot_mixed}
jobs=${BOUND_FAULT_JOBS:-1}
tree="$out/tree"

# The east input of every router loses its requests to the local output, for good or while
# any other input requests that output. Node 0 is the hot port, and its east input carries the
# frames of nodes 1 to 3, which have no other path to it. The egress fault keeps every landed
# head from node 1 out of the decision, so it waits in its landing VC. A head from node 1 that
# arrives into an empty VC while no other head waits still takes the bypass.
mask="{(3*VCS*NUM_PORTS)'(0), {VCS{NUM_PORTS'(1)}}, (VCS*NUM_PORTS)'(0)}"
busy="(requests.request & ~$mask & {(NUM_PORTS*VCS){NUM_PORTS'(1)}}) != '0"
case "$fault" in
  starve_east)
    file=rtl/router/phk_switch_alloc.sv
    original="  assign request = requests.request;"
    faulty="  assign request = requests.request & ~$mask;"
    ;;
  starve_east_while_busy)
    file=rtl/router/phk_switch_alloc.sv
    original="  assign request = requests.request;"
    faulty="  assign request = requests.request & ~($busy ? $mask : '0);"
    ;;
  skip_source_egress)
    file=rtl/egress/phk_egress_decide.sv
    original="      pending[v] = heads.front_valid[v] && (admit.vc_idle[v] ? heads.front[v].ctrl.ftype[0] :"
    faulty="      pending[v] = heads.front_valid[v] && (head[v].hdr.src != NODE_W'(1)) && (admit.vc_idle[v] ? heads.front[v].ctrl.ftype[0] :"
    ;;
  *)
    echo "unknown fault $fault"
    exit 2
    ;;
esac

# copy of the tracked sources with the fault applied
rm -rf "$tree"
mkdir -p "$tree"
git ls-files -z | xargs -0 cp --parents -t "$tree"
count=$(grep -cxF "$original" "$file")
if [ "$count" != 1 ]; then
  echo "expected one line to change in $file, found $count"
  exit 2
fi
pattern=$(sed 's/[].*^$[]/\\&/g' <<<"$original")
sed -i "s/^$pattern\$/${faulty//&/\\&}/" "$tree/$file"
if ! grep -qxF "$faulty" "$tree/$file"; then
  echo "fault not applied to $file"
  exit 2
fi
diff "$file" "$tree/$file"

# the fault copy must fail on the progress bound, so a pass or any other failure is an escape
selection=()
for test in $tests; do selection+=(--test "$test"); done
(cd "$tree" && python3 dv/run_tests.py --bench top --build build/sim --jobs "$jobs" --timeout 3000 \
  "${selection[@]}") | tee "$out/tally.txt"
status=0
for test in $tests; do
  log="$tree/build/sim/top/$test.log"
  message=$(grep -h -m 1 '^TEST FAILED' "$log" 2>/dev/null)
  if grep -q 'within its bound\|after its bound' <<<"$message"; then
    echo "$fault $test caught: $message"
  else
    echo "$fault $test escaped: ${message:-no failure message}"
    status=1
  fi
done
exit $status

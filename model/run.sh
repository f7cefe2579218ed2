#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/.."
out="${1:-build/model}"
limit="${MODEL_TIME_LIMIT:-900}"
mkdir -p "$out"

if ! command -v rumur > /dev/null 2>&1; then
  apt-get update
  apt-get install -y rumur
fi

passed=0
failed=0
threads=2

# check NAME MODEL EXPECT [SED ARGUMENTS]
# Runs a copy of the model edited by sed. With EXPECT empty the copy must pass, otherwise
# it must fail with a message that matches EXPECT. DEADLOCK is the rumur deadlock check.
check() {
  local name=$1 model=$2 expect=$3 code start seconds result
  shift 3
  sed -e "" "$@" "model/$model.m" > "$out/$name.m"
  rumur --threads "$threads" --deadlock-detection "${DEADLOCK:-off}" "$out/$name.m" \
    --output "$out/$name.c" > /dev/null
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  start=$(date +%s)
  set +e
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  code=$?
  set -e
  seconds=$(( $(date +%s) - start ))
  result="$(grep -E '^[[:space:]]*[0-9]+ states' "$out/$name.log" | tr -s ' \t' ' ' || true)"

  if [ "$code" -eq 124 ]; then
    echo "FAIL $name: no result within $limit s"
    failed=$((failed + 1))
  elif [ -z "$expect" ]; then
    if [ "$code" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "PASS $name in $seconds s,$result"
      passed=$((passed + 1))
    else
      echo "FAIL $name after $seconds s, see $out/$name.log"
      failed=$((failed + 1))
    fi
  elif [ "$code" -ne 0 ] && grep -qE "$expect" "$out/$name.log"; then
    echo "PASS $name fails as it must in $seconds s: $(grep -m 1 -oE "$expect" "$out/$name.log")"
    passed=$((passed + 1))
  else
    echo "FAIL $name must fail with \"$expect\", see $out/$name.log"
    failed=$((failed + 1))
  fi
}

# sizes of the message model
three=(-e 's/^  SOURCES: 2;/  SOURCES: 3;/' -e 's/^  POOL: 4;/  POOL: 2;/'
  -e 's/^  MAX_COST: 4;/  MAX_COST: 2;/')

two=(-e 's/^  DESTS: 1;/  DESTS: 2;/' -e 's/^  POOL: 4;/  POOL: 3;/'
  -e 's/^  MAX_COST: 4;/  MAX_COST: 3;/')

# the models
check space_msg space_msg ""
check space_msg_three space_msg "" "${three[@]}"
check space_msg_two space_msg "" "${two[@]}"
check space_order space_order ""
check space_quota space_quota ""
DEADLOCK=stuttering check order_pipe order_pipe ""

# Broken copies. Each leaves out one rule, and the invariant that restates the rule where
# there is one, so that the copy fails on what the rule prevents. They run on one thread,
# because with two the first error found can change from run to run.
threads=1

# the request rule as the revision gives it, which asks while the pool cannot cover the head
check broken_ask_beyond_pool space_msg 'grant leaves the waiting head short' \
  -e 's/ & SHARE + POOL - space\[s\]\[d\]\.used >= c;$/ \& need(s, d, c) > 0;/'

check broken_no_recall space_msg '"no deadlock"' \
  -e 's/^  return wanted(d) & s != egress\[d\]\.chosen/  return false \& s != egress[d].chosen/'

check broken_recall_overtakes_grant space_msg '"a recalled source holds no free lease[^"]*"' \
  -e 's/^    downlink\[s\]\[d\]\.behind := downlink\[s\]\[d\]\.grant > 0;$/    downlink[s][d].behind := false;/'

check broken_no_return_at_request space_msg 'grant leaves the waiting head short' \
  -e '/^procedure ask/,/^end;/{/^  give_back(s, d, true);$/d}' -e 's/ - returned(s, d);$/;/'

check broken_need_before_return space_msg 'grant leaves the waiting head short' \
  -e 's/ - returned(s, d);$/;/'

check broken_second_request_ahead space_msg 'second request (in flight|from one source)' \
  -e 's/^  if free(s, d) < c & asks(s, d, c) then$/  if free(s, d) < c \& SHARE + POOL - space[s][d].used >= c then/'

check broken_give_back_at_ack space_msg 'lease returned without a request, recall or wanted acknowledgement' \
  -e 's/^    if wanted(d) then$/    if wanted(d) | space[s][d].requesting then/'

check broken_idle_return space_msg 'lease returned without a request, recall or wanted acknowledgement' \
  -e 's/^-- one port with the stall limit off/ruleset s: source_t; d: dest_t do\n  rule "idle lease returned"\n    !space[s][d].requesting \& space[s][d].lease > 0\n  ==>\n  begin\n    give_back(s, d, false);\n  end;\nend;\n\n&/'

check broken_no_hold space_msg '"a request is passed over[^"]*"' \
  -e 's/^  return egress\[d\].chosen = s & /  return egress[d].pending[s] > 0 \& /'

check broken_send_short space_msg '"store within capacity and descriptors"' \
  -e 's/^  need_t: 0..MAX_COST;/  need_t: 0..STORE;/' \
  -e 's/free(s, d) >= c/free(s, d) + 1 >= c/' \
  -e 's/free(s, head\[s\].dest) >= head\[s\].cost/free(s, head[s].dest) + 1 >= head[s].cost/' \
  -e '/^invariant "no source uses more than it holds"/,/^$/d' \
  -e '/^invariant "no deadlock"/,/^$/d'

check broken_least_cost_one space_msg '"store within capacity and descriptors"' \
  -e 's/^  MIN_COST: 2;/  MIN_COST: 1;/' -e 's/^  DESCRIPTORS: STORE \/ MIN_COST;/  DESCRIPTORS: STORE \/ 2;/'

check broken_one_request_per_source space_msg '"no deadlock"' "${two[@]}" \
  -e 's/^  return !space\[s\]\[d\]\.requesting & /  return (forall e: dest_t do !space[s][e].requesting end) \& /'

# a choice of a class of weight 0 charged to its quota, as a plain reading of the rule has it
weight_zero_charged='/^  else$/,/^  end;$/{s/^    end;$/    end;\n    quota[k] := quota[k] - pending[k];/}'

check broken_weight_zero_charged space_quota '"quota never below one less than the largest need"' \
  -e "$weight_zero_charged"

check broken_weight_zero_refills space_quota 'a request waits more refills than its weight allows' \
  -e "$weight_zero_charged" -e '/^invariant "quota never below/,$d'

check broken_discard_keeps_queue space_order 'packet leaves ahead of an older packet' \
  -e '/^    while ready\[k\]\[0\].valid do$/,/^    end;$/d' \
  -e '/^invariant "ready queues empty in discard"/,/^$/d'

check broken_append_in_discard space_order 'packet leaves ahead of an older packet' \
  -e '/rule "waiting packet expected"/,/^end;/s/^    if discard then$/    if false then/' \
  -e '/^invariant "ready queues empty in discard"/,/^$/d'

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

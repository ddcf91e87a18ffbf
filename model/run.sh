#!/usr/bin/env bash
# Model checking runs

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model"
threads=${MODEL_THREADS:-2}
limit=${MODEL_TIME_LIMIT:-300}
models=(mz_proto_host mz_proto_close mz_proto_stop mz_proto_loss mz_commit)

# Check the tools
if ! command -v rumur > /dev/null 2>&1; then
  echo "model: rumur not found (install the Debian package rumur)"
  echo "model: 0 passed, ${#models[@]} failed"
  exit 1
fi
if ! command -v cc > /dev/null 2>&1; then
  echo "model: no C compiler found"
  echo "model: 0 passed, ${#models[@]} failed"
  exit 1
fi
mkdir -p "$build"

passed=0
failed=0

# CPU seconds of this shell's finished children, user and system together.
# times runs in this shell, because a subshell counts no children of its own.
child_cpu() {
  times > "$build/times.txt"
  tail -n 1 "$build/times.txt" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      total += part[1] * 60 + substr(part[2], 1, length(part[2]) - 1)
    }
    printf "%d", total
  }'
}

# Make a configuration of the message model from its file by editing the
# text, and fail when an edit finds nothing to change
configure() {
  local name=$1
  shift
  local setting before
  cp "$root/model/mz_proto.m" "$build/$name.m"
  for setting in "$@"; do
    before=$(md5sum < "$build/$name.m")
    sed -i "$setting" "$build/$name.m"
    if [ "$(md5sum < "$build/$name.m")" = "$before" ]; then
      echo "$name: setting $setting found nothing to change"
      echo "model: 0 passed, ${#models[@]} failed"
      exit 1
    fi
  done
}

# The message model as written runs in three parts, split by the cause of
# handback, so that each part stays within the time limit. Every part
# explores the states before the cause is chosen, and drops the cover
# points that only another part's causes reach.
cause_line='/^assume "causes of runs with losses"/a '
configure mz_proto_host \
  "${cause_line}assume \"causes of this part\" isundefined(cause) | cause = R_HOST;" \
  '/cover .*"FIN drain finishes the started record";$/d'
configure mz_proto_close \
  "${cause_line}assume \"causes of this part\" isundefined(cause) | cause = R_FIN | cause = R_RST;"
configure mz_proto_stop \
  "${cause_line}assume \"causes of this part\" isundefined(cause) | cause = R_DDR | cause = R_RETRIES | cause = R_KEEPALIVE;" \
  '/cover .*"FIN drain finishes the started record";$/d' \
  '/cover .*"retry limit ends a drain";$/d' \
  '/cover .*"RST ends a drain";$/d' \
  '/cover .*"keepalive failure ends a drain";$/d' \
  '/cover .*"RST in mid-record";$/d'

# Second configuration: one lost frame, a ring and a window of three units so
# that a fire and a message are in flight together, and one trigger
configure mz_proto_loss \
  's/^  LOSSES: 0;$/  LOSSES: 1;/' \
  's/^  RING_UNITS: 2;$/  RING_UNITS: 3;/' \
  's/^  WINDOW_MAX: 2;$/  WINDOW_MAX: 3;/' \
  's/^  TRIGGERS: 2;$/  TRIGGERS: 1;/' \
  '/cover .*"ring space held by a partly acknowledged segment";$/d'

for name in "${models[@]}"; do
  source="$root/model/$name.m"
  if [ ! -f "$source" ]; then
    source="$build/$name.m"
  fi
  log="$build/$name.log"
  echo "$name: generating the verifier ($threads threads)"
  if ! rumur --quiet --threads "$threads" --deadlock-detection stuck \
      --output "$build/$name.c" "$source" > "$build/$name.gen.log" 2>&1; then
    cat "$build/$name.gen.log"
    echo "$name: FAIL, rumur rejected the model"
    failed=$((failed + 1))
    continue
  fi

  echo "$name: compiling"
  if ! cc -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c" > "$build/$name.cc.log" 2>&1; then
    cat "$build/$name.cc.log"
    echo "$name: FAIL, the verifier did not compile"
    failed=$((failed + 1))
    continue
  fi

  # Show every 200th progress line of the verifier
  echo "$name: checking, full output in $log"
  start=$(date +%s)
  child_cpu > "$build/cpu_start.txt"
  cpu_start=$(cat "$build/cpu_start.txt")
  timeout "$limit" "$build/$name" 2>&1 | tee "$log" |
    awk '/states explored/ { if (n++ % 200 == 0) { print "'"$name"':" $0; fflush() } }'
  status=${PIPESTATUS[0]}
  seconds=$(( $(date +%s) - start ))
  child_cpu > "$build/cpu_end.txt"
  cpu=$(( $(cat "$build/cpu_end.txt") - cpu_start ))

  # Show every cover point with its hit count
  grep -E '^[[:space:]]*cover ' "$log" | sed "s/^[[:space:]]*/$name: /"

  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, [0-9][0-9]* rules fired.*/\1/p' "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    echo "$name: FAIL, time-out after $limit s, CPU $cpu s"
    failed=$((failed + 1))
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$log" || [ -z "$states" ]; then
    reason=$(grep -A 2 "error trace for the error" "$log" | sed -n '3p' | sed 's/^[[:space:]]*//')
    if grep -q 'cover .* not hit' "$log"; then
      reason="a cover point was not hit"
    fi
    echo "$name: FAIL, ${reason:-verifier exit status $status}, ${states:-unknown} states, $seconds s, CPU $cpu s"
    failed=$((failed + 1))
  else
    echo "$name: PASS, $states states explored, $seconds s, CPU $cpu s"
    passed=$((passed + 1))
  fi
done

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Model checking runs

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model"
threads=${MODEL_THREADS:-2}
limit=${MODEL_TIME_LIMIT:-300}
models=(mz_proto mz_proto_loss mz_commit)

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

# Second configuration of the message model: one lost frame, a ring and a
# window of three units so that a fire and a message are in flight together,
# and one trigger
loss_settings=(
  's/^  LOSSES: 0;$/  LOSSES: 1;/'
  's/^  RING_UNITS: 2;$/  RING_UNITS: 3;/'
  's/^  WINDOW_MAX: 2;$/  WINDOW_MAX: 3;/'
  's/^  TRIGGERS: 2;$/  TRIGGERS: 1;/'
  '/cover .*"ring space held by a partly acknowledged segment";$/d'
)
cp "$root/model/mz_proto.m" "$build/mz_proto_loss.m"
for setting in "${loss_settings[@]}"; do
  before=$(md5sum < "$build/mz_proto_loss.m")
  sed -i "$setting" "$build/mz_proto_loss.m"
  if [ "$(md5sum < "$build/mz_proto_loss.m")" = "$before" ]; then
    echo "mz_proto_loss: setting $setting found nothing to change"
    echo "model: 0 passed, ${#models[@]} failed"
    exit 1
  fi
done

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

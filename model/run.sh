#!/usr/bin/env bash
# Checks the commit protocol model, then checks that each known fault of the
# protocol, applied to a copy of the model, is caught.
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
build="${1:-$here/../build/model}"
mkdir -p "$build"
failures=0

# check MODEL NAME: generate, compile and run one model, output in NAME.out
check() {
  local model="$1" name="$2"
  rumur --deadlock-detection off --output "$build/$name.c" "$model" > "$build/$name.gen" 2>&1
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  local start=$SECONDS
  "$build/$name" > "$build/$name.out" 2>&1 || true
  echo "$name: $((SECONDS - start)) s, $(grep -E '^[[:space:]]+[0-9]+ states' "$build/$name.out" | tail -n 1 | awk '{print $1}') states"
}

# variant BEATS KIND: the model for one- or two-beat headers, checked for
# safety with three lists, or for progress with two lists
variant() {
  local beats="$1" kind="$2"
  if [ "$beats" = two ]; then
    sed 's/^  TWO_BEAT: false; /  TWO_BEAT: true;  /' "$here/commit.m"
  else
    cat "$here/commit.m"
  fi | if [ "$kind" = progress ]; then
    sed 's/^  LIST_LIMIT: 3; /  LIST_LIMIT: 2; /'
  else
    sed '/^liveness /d'
  fi
}

# PROTOCOL
for beats in one two; do
  for kind in safety progress; do
    name="commit_${beats}_$kind"
    variant "$beats" "$kind" > "$build/$name.m"
    check "$build/$name.m" "$name"
    if grep -q "No error found" "$build/$name.out"; then
      echo "$name: pass"
    else
      echo "$name: FAIL"
      grep -E "error|failed|violated" "$build/$name.out" | head -n 5
      failures=$((failures + 1))
    fi
  done
done

# KNOWN FAULTS
# Each line: name, header beats, check, sed program, pattern that the failure must match.
while IFS='@' read -r name beats kind program expect; do
  [ -z "$name" ] && continue
  base="$build/base_${beats}_$kind.m"
  model="$build/fault_$name.m"
  variant "$beats" "$kind" > "$base"
  sed "$program" "$base" > "$model"
  if cmp -s "$model" "$base"; then
    echo "fault $name: FAIL (the change did not apply)"
    failures=$((failures + 1))
    continue
  fi
  check "$model" "fault_$name"
  found="$(grep -E -o "$expect" "$build/fault_$name.out" | head -n 1 || true)"
  if grep -q "No error found" "$build/fault_$name.out" || [ -z "$found" ]; then
    echo "fault $name: FAIL (not caught as expected)"
    grep -E "error|failed|violated" "$build/fault_$name.out" | head -n 3
    failures=$((failures + 1))
  else
    echo "fault $name: caught ($found)"
  fi
done <<'EOF'
own_record@one@safety@s/records\[next\]\.\(select_air\|select_map\|mask\) := records\[active\]/records[next].\1 := records[next]/; s/records\[next\]\.\(select_air\|select_map\) := 1 - records\[active\]/records[next].\1 := 1 - records[next]/@commit over an unloaded table copy|group mask differs from the selected map
no_first_commit_rule@one@safety@s/if !calibrated & !(load_air & load_map) then/if false then/@commit over an unloaded table copy|commit over an invalid group
start_while_pending@one@safety@s/start_held & loader = LOAD_IDLE & !pending & /start_held \& loader = LOAD_IDLE \& /@pending set changed before its commit|commit over an invalid group|write to a live [a-z ]*
start_before_drain@one@safety@s/ & !pending & !in_flight(1 - active)/ \& !pending/@record of a live epoch overwritten|write to a live [a-z ]*|[a-z ]* changed under a pixel
pads_not_active@one@safety@s/return view = VIEW_FLUX | view = VIEW_OPEN | view = VIEW_PAD;/return view = VIEW_FLUX | view = VIEW_OPEN;/@[a-z ]* changed under a pixel|write to a live [a-z ]*
flux_not_active@two@safety@s/return view = VIEW_FLUX | view = VIEW_OPEN | view = VIEW_PAD;/return view = VIEW_OPEN | view = VIEW_PAD;/@active view belongs to the active epoch|[a-z ]* changed under a pixel|write to a live [a-z ]*
no_live_check@one@safety@s/if loader = LOAD_RUN & records\[active\]\.mask\[g\] then/if false then/@write to a live coefficient group|coefficient group changed under a pixel
write_pass_before_drain@one@safety@s/loader = LOAD_HOLD & !view_active() & !any_in_flight()/loader = LOAD_HOLD/@active view belongs to the active epoch|write to a live [a-z ]*|[a-z ]* changed under a pixel
header_during_hold@one@safety@s/header_waiting & calibrated & !hold & /header_waiting \& calibrated \& /@active view belongs to the active epoch|write to a live [a-z ]*|[a-z ]* changed under a pixel
hold_blocks_padding@one@progress@s/header_waiting & calibrated & (view = VIEW_OPEN/header_waiting \& calibrated \& !hold \& (view = VIEW_OPEN/@liveness[^"]*"[^"]*"
EOF

if [ "$failures" -ne 0 ]; then
  echo "model: $failures failed"
  exit 1
fi
echo "model: pass"

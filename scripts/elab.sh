#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail

build="$1"
out="$2"
params="$3"
defines="${4:-}"
log="$out/$build.log"

gopts=""
for p in $params; do
  gopts+=" -G $p"
done

# Elaborate and run the structural checks. The only intended latch is the
# enable latch inside the clock-gate wrapper.
if ! yosys -l "$log" -p "
  read_slang -D SYNTHESIS $defines -Irtl -f rtl/wry.f --top wry_top $gopts
  hierarchy -check -top wry_top
  proc
  flatten
  opt_clean
  check
  tee -o $out/$build.latches select -list t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u a:src=*wry_clk_gate.sv* %d
" >/dev/null 2>&1; then
  echo "elab: $build: yosys failed, see $log"
  tail -20 "$log"
  exit 1
fi

status=0

latches=$(grep -c '\$' "$out/$build.latches" || true)
if [ "$latches" -ne 0 ]; then
  echo "elab: $build: unintended latches"
  cat "$out/$build.latches"
  status=1
fi

if grep -Eq "found logic loop|Found logic loop" "$log"; then
  echo "elab: $build: combinational loop"
  grep -E -A3 "logic loop" "$log" | head -20
  status=1
fi

if grep -Eq "multiple conflicting drivers|is used but has no driver|Drivers conflicting" "$log"; then
  echo "elab: $build: undriven or multiply driven nets"
  grep -E "conflicting drivers|has no driver" "$log" | head -20
  status=1
fi

if ! grep -q "Found and reported 0 problems" "$log"; then
  echo "elab: $build: yosys check reported problems"
  grep -E "^Warning|problem" "$log" | head -20
  status=1
fi

[ "$status" -eq 0 ] && echo "elab: $build clean"
exit "$status"

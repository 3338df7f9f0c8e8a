#!/usr/bin/env bash
# =============================================================================
# model.sh : compile and run the Murphi protocol models
# =============================================================================
set -euo pipefail

out="${1:-build/model}"
limit=300
models="mdc_mem mdc_pipe"

command -v rumur >/dev/null || { echo "model: rumur not found (apt package rumur)"; exit 1; }
command -v cc >/dev/null || { echo "model: cc not found"; exit 1; }
mkdir -p "$out"

status=0
for m in $models; do
  rumur --threads 2 --pack-state off --deadlock-detection stuck --colour off \
    --output "$out/$m.c" "model/$m.m"
  cc -O2 -mcx16 -o "$out/$m" "$out/$m.c" -lpthread

  start=$(date +%s)
  rc=0
  timeout "$limit" "$out/$m" >"$out/$m.log" 2>&1 || rc=$?
  took=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$m.log" | tail -1 || true)

  if [ "$rc" -eq 124 ]; then
    echo "model: $m ran past ${limit} s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$out/$m.log"; then
    echo "model: $m failed after ${took} s, see $out/$m.log"
    sed -n '/error trace for the error/,+2p' "$out/$m.log"
    status=1
  else
    echo "model: $m passed, $states in ${took} s"
  fi
done
exit "$status"

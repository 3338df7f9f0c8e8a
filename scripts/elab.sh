#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail

build="$1"
out="$2"
params="$3"
log="$out/$build.log"

chparam=""
for p in $params; do
  chparam+=" -set ${p#*=} ${p%%=*}"
done

yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS -Irtl -f rtl/wry.f --top wry_top ${params:+$(for p in $params; do printf -- '-G %s ' "$p"; done)}
  hierarchy -check -top wry_top
  proc
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %% wry_clk_gate %n %i
" >/dev/null || { echo "elab: $build failed, see $log"; tail -20 "$log"; exit 1; }

if grep -Eiq "found (a )?logic loop|multiple conflicting drivers|is used but has no driver|latch" "$log"; then
  grep -Ei "logic loop|conflicting drivers|no driver|latch" "$log" | grep -v wry_clk_gate || true
  if grep -Ei "logic loop|conflicting drivers|no driver|latch" "$log" | grep -vq wry_clk_gate; then
    echo "elab: $build has unintended structures"
    exit 1
  fi
fi
echo "elab: $build clean"

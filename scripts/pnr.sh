#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of one unit
# =============================================================================
set -euo pipefail

usage="usage: pnr.sh DESIGN OUTDIR"
design="${1:?$usage}"
outdir="$(realpath -m "${2:?$usage}")"
out="$outdir/$design"
root="$(cd "$(dirname "$0")/.." && pwd)"

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp
start=$SECONDS

# The revision is read before the flow, since the checkout may move on during
# a run of an hour or more.
if [ -n "${WRY_REVISION:-}" ]; then
  revision=$WRY_REVISION
else
  revision=$(git -C "$root" describe --always --dirty 2>/dev/null || echo unknown)
fi

fail() {
  echo "pnr: $design: $*" >&2
  exit 1
}

flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$out" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$design"
  WORK_HOME="$out"
  NUM_CORES="${NUM_CORES:-2}")

flow_var() {
  make --no-print-directory -C "$root" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$design" -s "print-$1" |
    sed -n "s/^$1: //p"
}

rm -rf "$out"
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Flow up to the final report
# -----------------------------------------------------------------------------
# Steps are run in order through their do- targets, because the file rules
# of the flow name SDC files that only the steps themselves write. The GDS
# merge is left out, since nothing here reads it.
base="asap7/$design/base"
results="$out/results/$base"
for target in synth do-floorplan do-place do-cts do-route do-finish; do
  "${flow[@]}" "$target" >> "$out/flow.log" 2>&1 || {
    tail -30 "$out/flow.log"
    fail "flow failed at $target, see $out/flow.log"
  }
done
for file in 6_final.odb 6_final.sdc 6_final.spef; do
  [ -s "$results/$file" ] || fail "no $file"
done

# -----------------------------------------------------------------------------
# Routed timing at both corners
# -----------------------------------------------------------------------------
WRY_ODB="$results/6_final.odb" WRY_SDC="$results/6_final.sdc" \
  WRY_SPEF="$results/6_final.spef" \
  WRY_LIBS_WC="$(flow_var WC_LIB_FILES)" WRY_LIBS_BC="$(flow_var BC_LIB_FILES)" \
  openroad -no_init -no_splash -exit "$root/syn/pnr_sta.tcl" > "$out/sta_pnr.log" 2>&1 ||
  fail "routed timing failed, see $out/sta_pnr.log"

printf 'revision %s\nsize %s\nwall_s %d\n' "$revision" "${WRY_SIZE:-full}" $((SECONDS - start)) \
  > "$out/run.txt"

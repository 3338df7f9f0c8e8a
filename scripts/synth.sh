#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and post-synthesis timing of one design
# =============================================================================
set -euo pipefail

design="$1"
out="$(realpath -m "$2")/$design"
root="$(cd "$(dirname "$0")/.." && pwd)"

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
mkdir -p "$out"
export TMPDIR=/tmp

make -C "$out" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$design" \
  WORK_HOME="$out" \
  NUM_CORES="$(nproc)" \
  synth > "$out/synth.log" 2>&1 || { tail -30 "$out/synth.log"; exit 1; }

netlist=$(find "$out/results" -name 1_synth.v -o -name 1_2_yosys.v | head -1)
[ -n "$netlist" ] || { echo "synth: no netlist for $design"; exit 1; }

platform="$FLOW_HOME/platforms/asap7"
macros="fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64"

for corner in SS FF; do
  libs=$(ls "$platform"/lib/NLDM/*RVT_${corner}_nldm*.lib* | tr '\n' ' ')
  for m in $macros; do
    libs+=" $platform/lib/NLDM/$m.lib"
  done
  WRY_STA_LIBS="$libs" WRY_NETLIST="$netlist" DESIGN_NAME="$design" \
    SDC_FILE="$root/syn/constraints.sdc" \
    sta -no_init -exit "$root/syn/sta.tcl" > "$out/sta_$corner.log" 2>&1 || {
      tail -20 "$out/sta_$corner.log"; exit 1; }
done

area=$(grep -E "Chip area" "$out"/reports/*/*/*/synth_stat.txt 2>/dev/null | tail -1 || true)
cells=$(grep -E "Number of cells" "$out"/reports/*/*/*/synth_stat.txt 2>/dev/null | tail -1 || true)
echo "synth: $design $cells $area"
for corner in SS FF; do
  echo "synth: $design $corner $(grep -E '^(wns|tns|worst slack)' "$out/sta_$corner.log" | tr '\n' ' ')"
done

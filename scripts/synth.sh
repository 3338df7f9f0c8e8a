#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and post-synthesis timing of one design
# =============================================================================
set -euo pipefail

design="${1:?usage: synth.sh DESIGN OUTDIR}"
out="$(realpath -m "${2:?usage: synth.sh DESIGN OUTDIR}")/$design"
root="$(cd "$(dirname "$0")/.." && pwd)"

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp

fail() {
  echo "synth: $design: $*" >&2
  exit 1
}

flow=(make --no-print-directory -C "$out" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$design"
  WORK_HOME="$out"
  NUM_CORES="${NUM_CORES:-2}")

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Results of an earlier run are removed so that a failed step can never leave
# an old report behind to be read as the new one.
rm -rf "$out"
mkdir -p "$out"

"${flow[@]}" synth > "$out/synth.log" 2>&1 || {
  tail -30 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
}

base="asap7/$design/base"
netlist="$out/results/$base/1_2_yosys.v"
stat="$out/reports/$base/synth_stat.txt"
[ -s "$netlist" ] || fail "no netlist"
[ -s "$stat" ] || fail "no cell report"

# -----------------------------------------------------------------------------
# Cell count, area and macros of the top module
# -----------------------------------------------------------------------------
read -r cells area macros < <(awk -v top="$design" '
  $1 == "===" && $2 == top  { in_top = 1; next }
  $1 == "===" && $2 != top  { in_top = 0 }
  in_top && NF == 3 && $3 == "cells" && cells == "" { cells = $1 }
  in_top && NF == 3 && $3 ~ /^fake(ram|regfile)/   { macros += $1 }
  index($0, "Chip area for module") && index($0, "\\" top "'"'"'") {
    area = $NF
  }
  END { print (cells == "" ? "-" : cells), (area == "" ? "-" : area), macros + 0 }
' "$stat")
[ "$cells" != "-" ] || fail "cell count missing from $stat"
[ "$area" != "-" ] || fail "chip area missing from $stat"

check="$out/reports/$base/synth_check.txt"
problems=$(sed -n 's/.*Found and reported \([0-9]*\) problems.*/\1/p' "$check" 2>/dev/null | tail -1)
[ -n "$problems" ] || fail "problem count missing from $check"

# -----------------------------------------------------------------------------
# Timing at the slow (WC) and fast (BC) corners
# -----------------------------------------------------------------------------
keys="setup_slack setup_tns setup_internal_slack setup_internal_failing
  hold_slack hold_tns hold_internal_slack hold_internal_failing"
declare -A result
for corner in WC BC; do
  libs=$("${flow[@]}" -s "print-${corner}_LIB_FILES" | sed -n "s/^${corner}_LIB_FILES: //p")
  [ -n "$libs" ] || fail "no Liberty files for corner $corner"

  log="$out/sta_$corner.log"
  WRY_STA_LIBS="$libs" WRY_NETLIST="$netlist" DESIGN_NAME="$design" \
    SDC_FILE="$root/syn/constraints.sdc" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$log" 2>&1 || {
      tail -20 "$log"
      fail "timing failed at corner $corner, see $log"
    }

  for key in $keys; do
    value=$(awk -v key="$key" '$1 == "wry_result" && $2 == key { print $3 }' "$log")
    [ -n "$value" ] || fail "$key missing from $log"
    result[$corner.$key]=$value
  done
done

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
revision=$(git -C "$root" describe --always --dirty 2>/dev/null || echo unknown)

summary="$out/summary.txt"
{
  printf '%-30s %s\n' design "$design"
  printf '%-30s %s\n' revision "$revision"
  printf '%-30s %s\n' cells "$cells"
  printf '%-30s %s\n' area_um2 "$area"
  printf '%-30s %s\n' macros "$macros"
  printf '%-30s %s\n' check_problems "$problems"
  for corner in WC BC; do
    for key in $keys; do
      case $key in
        *_failing) name="${corner}_${key}" ;;
        *)         name="${corner}_${key}_ps" ;;
      esac
      printf '%-30s %s\n' "$name" "${result[$corner.$key]}"
    done
  done
} > "$summary"

sed "s/^/synth: /" "$summary"

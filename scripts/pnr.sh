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

# -----------------------------------------------------------------------------
# Flow steps
# -----------------------------------------------------------------------------
# Steps are run in order through their do- targets, because the file rules
# of the flow name SDC files that only the steps themselves write. The GDS
# merge is left out, since nothing here reads it. Each step is named by the
# prefix of its logs and results and is done when its result file exists.
steps=(1_synth 2_floorplan 3_place 4_cts 5_1_grt 5_2_route 5_3_fillcell 6_finish)
declare -A targets=(
  [1_synth]="synth"
  [2_floorplan]="do-floorplan"
  [3_place]="do-place"
  [4_cts]="do-cts"
  [5_1_grt]="do-5_1_grt"
  [5_2_route]="do-5_2_route"
  [5_3_fillcell]="do-5_3_fillcell do-5_route do-5_route.sdc"
  [6_finish]="do-finish"
)
declare -A done_file=(
  [1_synth]="1_synth.odb"
  [2_floorplan]="2_floorplan.odb"
  [3_place]="3_place.odb"
  [4_cts]="4_cts.odb"
  [5_1_grt]="5_1_grt.odb"
  [5_2_route]="5_2_route.odb"
  [5_3_fillcell]="5_route.odb"
  [6_finish]="6_final.spef"
)

base="asap7/$design/base"
results="$out/results/$base"

# -----------------------------------------------------------------------------
# New run or resumed run
# -----------------------------------------------------------------------------
# WRY_RESUME names the folder of an earlier run of the same unit. It is
# copied to the output folder and the flow goes on from its first unfinished
# step, or from WRY_RESUME_AT when that is earlier, with the settings of this
# checkout. The revision and size set of the earlier run are kept.
first=0
resumed=none
rm -rf "$out"
if [ -n "${WRY_RESUME:-}" ]; then
  from="$(realpath "$WRY_RESUME")"
  [ -d "$from/results/$base" ] || fail "no run of $design in $WRY_RESUME"
  [ "$from" != "$out" ] || fail "WRY_RESUME must not be the output folder"
  if [ -s "$from/start.txt" ]; then
    revision=$(sed -n 's/^revision //p' "$from/start.txt")
    size=$(sed -n 's/^size //p' "$from/start.txt")
  else
    # Runs made before start.txt existed record neither, so both are given.
    revision=${WRY_REVISION:?WRY_REVISION must name the revision of the resumed run}
    size=${WRY_SIZE:?WRY_SIZE must name the size set of the resumed run}
  fi
  [ "$size" = "${WRY_SIZE:-full}" ] || fail "resumed run is of size $size, not ${WRY_SIZE:-full}"

  while [ $first -lt ${#steps[@]} ] && [ -s "$from/results/$base/${done_file[${steps[$first]}]}" ]; do
    [ "${steps[$first]}" = "${WRY_RESUME_AT:-}" ] && break
    first=$((first + 1))
  done
  [ $first -gt 0 ] || fail "nothing to resume in $WRY_RESUME"
  [ $first -lt ${#steps[@]} ] || fail "run in $WRY_RESUME is finished"
  resumed=${steps[$first]}

  mkdir -p "$outdir"
  cp -a "$from" "$out"
  rm -f "$out/run.txt" "$out/sta_pnr.log"

  # Everything the resumed step and those after it write is removed, so a
  # stopped step leaves no partial log or report behind. Files are named by
  # step, and a step of stage 5 is named to the sub-step.
  shopt -s nullglob
  stage=${resumed%%_*}
  for dir in results logs reports; do
    for file in "$out/$dir/$base"/[0-9]_*; do
      name=$(basename "$file")
      prefix=${name%%_*}
      if [ "$prefix" -gt "$stage" ] ||
         { [ "$prefix" -eq "$stage" ] && { [ "$stage" -ne 5 ] || [[ ! "$name" < "$resumed" ]]; }; }; then
        rm -f "$file"
      fi
    done
  done
  rm -f "$out/reports/$base"/final_*
  [ "$stage" -gt 4 ] || rm -f "$out/reports/$base"/cts_*
  if [[ ! "5_2_route" < "$resumed" ]]; then
    rm -f "$results/maze.log" "$out/reports/$base/drt_antennas.log"
  fi
  if [[ ! "5_1_grt" < "$resumed" ]]; then
    rm -f "$results/route.guide" "$out/reports/$base"/congestion*.rpt \
      "$out/reports/$base/grt_antennas.log"
  fi
  shopt -u nullglob
  echo "pnr: resumed from $from at $resumed" >> "$out/flow.log"
else
  # The revision is read before the flow, since the checkout may move on
  # during a run of an hour or more.
  if [ -n "${WRY_REVISION:-}" ]; then
    revision=$WRY_REVISION
  else
    revision=$(git -C "$root" describe --always --dirty 2>/dev/null || echo unknown)
  fi
  size=${WRY_SIZE:-full}
  mkdir -p "$out"
fi
printf 'revision %s\nsize %s\n' "$revision" "$size" > "$out/start.txt"

# -----------------------------------------------------------------------------
# Flow up to the final report
# -----------------------------------------------------------------------------
for step in "${steps[@]:$first}"; do
  for target in ${targets[$step]}; do
    "${flow[@]}" "$target" >> "$out/flow.log" 2>&1 || {
      tail -30 "$out/flow.log"
      fail "flow failed at $target, see $out/flow.log"
    }
  done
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

printf 'revision %s\nsize %s\nresumed %s\nwall_s %d\n' "$revision" "$size" "$resumed" \
  $((SECONDS - start)) > "$out/run.txt"

#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and post-synthesis timing
# =============================================================================
set -euo pipefail

usage="usage: synth.sh DESIGN OUTDIR"
design="${1:?$usage}"
outdir="$(realpath -m "${2:?$usage}")"
out="$outdir/$design"
root="$(cd "$(dirname "$0")/.." && pwd)"
self="$root/scripts/synth.sh"

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp
parallel="${NUM_CORES:-2}"
start=$SECONDS

fail() {
  echo "synth: $design: $*" >&2
  exit 1
}

flow=(make --no-print-directory -C "$out" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$design"
  WORK_HOME="$out"
  NUM_CORES=1)

flow_var() {
  make --no-print-directory -C "$root" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$design" -s "print-$1" |
    sed -n "s/^$1: //p"
}

# Units of the top or of a wrapper
units=""
through=""
top=$(flow_var WRY_TOP)
[ -n "$top" ] || fail "WRY_TOP is not set"
if [ "$design" = "$top" ]; then
  units=$(flow_var WRY_UNITS)
  [ -n "$units" ] || fail "WRY_UNITS is empty"
elif [[ " $(flow_var WRY_WRAPPERS) " == *" $design "* ]]; then
  units=$(flow_var "WRY_UNITS_$design")
  [ -n "$units" ] || fail "WRY_UNITS_$design is empty"
  through=$(flow_var "WRY_THROUGH_$design")
fi

# Results of an earlier run are removed so that a failed step can never leave
# an old report behind to be read as the new one.
rm -rf "$out"
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
base="asap7/$design/base"
netlist="$out/results/$base/1_2_yosys.v"
stat="$out/reports/$base/synth_stat.txt"
check="$out/reports/$base/synth_check.txt"

"${flow[@]}" SYNTH_BLACKBOXES="$units" VERILOG_TOP_PARAMS="${WRY_TOP_PARAMS:-}" \
  "$netlist" > "$out/synth.log" 2>&1 || {
  tail -30 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
}

[ -s "$netlist" ] || fail "no netlist"
[ -s "$stat" ] || fail "no cell report"

# -----------------------------------------------------------------------------
# Cell count, area and macros
# -----------------------------------------------------------------------------
# Unit instances are black boxes here and are not counted.
read -r cells area macros < <(awk -v top="$design" -v units="$units" '
  BEGIN { split(units, list, " "); for (i in list) unit[list[i]] = 1 }
  $1 == "===" && $2 == top  { in_top = 1; next }
  $1 == "===" && $2 != top  { in_top = 0 }
  in_top && $NF == "cells" && cells == ""        { cells = $1 }
  in_top && ($NF in unit)                        { boxes += $1 }
  in_top && $NF ~ /^fake(ram|regfile)/           { macros += $1 }
  index($0, "Chip area for module") && index($0, "\\" top "'"'"'") {
    area = $NF
  }
  END {
    # Yosys prints no chip area for a module of black boxes alone
    if (area == "" && cells != "" && cells == boxes) {
      area = 0
    }
    print (cells == "" ? "-" : cells - boxes), (area == "" ? "-" : area), macros + 0
  }
' "$stat")
[ "$cells" != "-" ] || fail "cell count missing from $stat"
[ "$area" != "-" ] || fail "chip area missing from $stat"

problems=$(sed -n 's/.*Found and reported \([0-9]*\) problems.*/\1/p' "$check" 2>/dev/null | tail -1)
[ -n "$problems" ] || fail "problem count missing from $check"

# -----------------------------------------------------------------------------
# Units of the top
# -----------------------------------------------------------------------------
# Every unit is synthesized flat in its own run, up to NUM_CORES at a time,
# and its netlist joins the top netlist as one module.
if [ -n "$units" ]; then
  mkdir -p "$out/units"

  # Parameters of every unit instance, as names and decimal values
  awk '
    function decimal(text,   bits, value, i) {
      if (text !~ /^[0-9]+\047s?b[01]+$/) {
        return "?"
      }
      bits = text
      sub(/^[0-9]+\047s?b/, "", bits)
      value = 0
      for (i = 1; i <= length(bits); i++) {
        value = value * 2 + substr(bits, i, 1)
      }
      return value
    }
    /^ *[A-Za-z_][A-Za-z0-9_]* #\($/ { type = $1; params = ""; next }
    type != "" && /^ *\./ {
      line = $0
      gsub(/[ .,)]/, "", line)
      split(line, field, "(")
      params = params " " field[1] " " decimal(field[2])
      next
    }
    type != "" && /^ *\) [^ ]+ \($/ { print type params; type = "" }
  ' "$netlist" > "$out/units/parameters.txt"
  if grep -q '[?]' "$out/units/parameters.txt"; then
    fail "unit parameter that is not a binary number, see $out/units/parameters.txt"
  fi

  # Units named in WRY_REUSE keep the netlist and summary already in OUTDIR,
  # such as those of an unfinished top run, and are not synthesized again.
  declare -A unit_pid
  for unit in $units; do
    if [[ " ${WRY_REUSE:-} " == *" $unit "* ]]; then
      [ -s "$outdir/$unit/summary.txt" ] || fail "no earlier run of $unit to reuse"
      echo "synth: $design: reusing $outdir/$unit" > "$out/units/$unit.log"
      continue
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
      wait -n || true
    done
    # Only the parameters of the module header are passed on, because
    # yosys lists the local ones as well.
    declared=$(sed -n 's/^[[:space:]]*parameter[[:space:]].*[[:space:]]\([A-Z][A-Z0-9_]*\)[[:space:]]*=.*/\1/p' \
      "$root/rtl/$unit.sv")
    params=$(awk -v unit="$unit" -v declared="$declared" '
      BEGIN { split(declared, list); for (i in list) keep[list[i]] = 1 }
      $1 == unit {
        for (i = 2; i < NF; i += 2) {
          if ($i in keep) {
            printf " %s %s", $i, $(i + 1)
          }
        }
      }' "$out/units/parameters.txt")
    NUM_CORES=1 WRY_TOP_PARAMS="$params" "$self" "$unit" "$outdir" \
      > "$out/units/$unit.log" 2>&1 &
    unit_pid[$unit]=$!
  done

  failed=""
  for unit in "${!unit_pid[@]}"; do
    wait "${unit_pid[$unit]}" || failed="$failed $unit"
  done
  [ -z "$failed" ] || fail "unit runs failed:$failed, see $out/units"

  # OpenSTA reads no parameter values on instances, so they are removed. The
  # units were built with the same values above.
  glue_netlist="$netlist"
  netlist="$out/$design.v"
  awk '
    /^ *[A-Za-z_][A-Za-z0-9_]* #\($/ { type = $1; next }
    type != "" && /^ *\) [^ ]+ \($/ { print "  " type " " $2 " ("; type = ""; next }
    type == ""
  ' "$glue_netlist" > "$netlist"
  for unit in $units; do
    summary="$outdir/$unit/summary.txt"
    cat "$outdir/$unit/results/asap7/$unit/base/1_2_yosys.v" >> "$netlist"
    read -r unit_cells unit_area unit_macros unit_problems < <(awk '
      $1 == "cells" { c = $2 } $1 == "area_um2" { a = $2 }
      $1 == "macros" { m = $2 } $1 == "check_problems" { p = $2 }
      END { print c, a, m, p }' "$summary")
    [ -n "$unit_problems" ] || fail "incomplete summary $summary"
    cells=$((cells + unit_cells))
    macros=$((macros + unit_macros))
    problems=$((problems + unit_problems))
    area=$(awk -v a="$area" -v b="$unit_area" 'BEGIN { printf "%.2f", a + b }')
  done
fi

# -----------------------------------------------------------------------------
# Timing at the slow (WC) and fast (BC) corners
# -----------------------------------------------------------------------------
keys="setup_slack setup_tns
  setup_internal_slack setup_internal_failing
  setup_input_slack setup_input_failing
  setup_output_slack setup_output_failing
  setup_feedthrough_slack setup_feedthrough_failing
  setup_reset_slack setup_reset_failing
  hold_slack hold_tns hold_internal_slack hold_internal_failing
  hold_reset_slack hold_reset_failing
  macro_address_slack macro_address_input_slack"
declare -A result
pids=()
for corner in WC BC; do
  libs=$(flow_var "${corner}_LIB_FILES")
  [ -n "$libs" ] || fail "no Liberty files for corner $corner"

  # Unit boundaries are reported at the slow corner only
  boundaries=$([ "$corner" = WC ] && echo "$units" || true)
  WRY_STA_LIBS="$libs" WRY_NETLIST="$netlist" DESIGN_NAME="$design" \
    WRY_UNITS="$boundaries" WRY_THROUGH="$through" SDC_FILE="$root/syn/constraints.sdc" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta_$corner.log" 2>&1 &
  pids+=($!)
done

for index in 0 1; do
  corner=$([ $index -eq 0 ] && echo WC || echo BC)
  log="$out/sta_$corner.log"
  wait "${pids[$index]}" || {
    tail -20 "$log"
    fail "timing failed at corner $corner, see $log"
  }
  # OpenSTA only warns about a missing module or a port of the wrong width
  if grep -E -m 3 "Warning (198|200):" "$log"; then
    fail "netlist does not link, see $log"
  fi
  for key in $keys; do
    value=$(awk -v key="$key" '$1 == "wry_result" && $2 == key { print $3 }' "$log")
    [ -n "$value" ] || fail "$key missing from $log"
    result[$corner.$key]=$value
  done

  # Every reset flop must show a recovery and a removal check
  async=$(awk '$1 == "wry_result" && $2 == "async_pins" { print $3 }' "$log")
  [ -n "$async" ] || fail "async_pins missing from $log"
  if [ "$async" -gt 0 ]; then
    for key in setup_reset_slack hold_reset_slack; do
      [ "${result[$corner.$key]}" != none ] || fail "no recovery or removal check at corner $corner, see $log"
    done
  fi

  # Worst setup path through each listed pin, from anywhere and from registers
  for pin in $through; do
    for key in through through_reg; do
      value=$(awk -v key="$key" -v pin="$pin" '
        $1 == "wry_result" && $2 == key && $3 == pin { print $4 }' "$log")
      [[ "$value" =~ ^-?[0-9]+\.[0-9]$ ]] || fail "no $key setup path for $pin in $log"
      result[$corner.$key.$pin]=$value
    done
  done
done

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# A copy of the tree exported from git names its commit in WRY_REVISION,
# because git would otherwise describe whatever checkout holds the copy.
if [ -n "${WRY_REVISION:-}" ]; then
  revision=$WRY_REVISION
elif [ "$(git -C "$root" rev-parse --show-toplevel 2>/dev/null)" = "$root" ]; then
  revision=$(git -C "$root" describe --always --dirty)
else
  revision=unknown
fi

summary="$out/summary.txt"
{
  printf '%-32s %s\n' design "$design"
  printf '%-32s %s\n' revision "$revision"
  printf '%-32s %s\n' cells "$cells"
  printf '%-32s %s\n' area_um2 "$area"
  printf '%-32s %s\n' macros "$macros"
  printf '%-32s %s\n' check_problems "$problems"
  for corner in WC BC; do
    for key in $keys; do
      case $key in
        *_failing) name="${corner}_${key}" ;;
        *)         name="${corner}_${key}_ps" ;;
      esac
      printf '%-32s %s\n' "$name" "${result[$corner.$key]}"
    done
    for pin in $through; do
      for key in through through_reg; do
        printf '%-32s %s\n' "${corner}_${key}_${pin//\//.}_ps" "${result[$corner.$key.$pin]}"
      done
    done
  done
  printf '%-32s %s\n' wall_s $((SECONDS - start))
} > "$summary"

# One line per design, units first
if [ -n "$units" ]; then
  table="$out/table.txt"
  printf '%-20s %8s %10s %6s %9s %9s %9s %9s %9s %9s %7s\n' design cells area_um2 \
    macros WC_setup WC_reg BC_setup WC_hold BC_hold BC_reg wall_s > "$table"
  for name in $units $design; do
    awk -v name="$name" '
      { v[$1] = $2 }
      END {
        printf "%-20s %8s %10s %6s %9s %9s %9s %9s %9s %9s %7s\n", name,
          v["cells"], v["area_um2"], v["macros"], v["WC_setup_slack_ps"],
          v["WC_setup_internal_slack_ps"], v["BC_setup_slack_ps"],
          v["WC_hold_slack_ps"], v["BC_hold_slack_ps"],
          v["BC_hold_internal_slack_ps"], v["wall_s"]
      }' "$outdir/$name/summary.txt" >> "$table"
  done
  sed "s/^/synth: /" "$table"
fi

sed "s/^/synth: /" "$summary"

#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof and report each property
# =============================================================================
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="$root/${FORMAL_OUT:-build/formal}"
task_limit="${FORMAL_TASK_LIMIT:-1800}"
jobs="${FORMAL_JOBS:-1}"
only="${FORMAL_ONLY:-}"
first="${FORMAL_FIRST:-mdc_order_around mdc_small_reach mdc_order_fill mdc_order_reach mdc_small_fill mdc_progress_once}"
export TMPDIR=/tmp

if ! command -v sby >/dev/null 2>&1; then
  echo "formal: FAIL, sby not found"
  exit 1
fi

mkdir -p "$out"
status=0

# ---------------------------------------------------------------------------
# One task
# ---------------------------------------------------------------------------
run_task() {
  local sby_file="$1"
  local task="$2"
  local name
  local work
  local mode
  local depth
  local rc
  local result

  local config="$root/formal/$sby_file"
  local sizes
  local pkg_dir

  name="$(basename "$sby_file" .sby)${task:+_$task}"
  work="$out/$name"

  # Reduced sizes: a copy of the package with the listed values, and a copy
  # of the configuration that names every file by its absolute path
  sizes=$(awk '/^# package:/ {sub(/^# package:/, ""); print}' "$config")
  if [ -n "$sizes" ]; then
    pkg_dir="$out/${name}_pkg"
    mkdir -p "$pkg_dir"
    if ! python3 - "$root/rtl/wry_pkg.sv" "$pkg_dir/wry_pkg.sv" $sizes <<'PY'
import re
import sys
source, target, sizes = sys.argv[1], sys.argv[2], sys.argv[3:]
text = open(source).read()
# A size of the size sets is defined once per set, and a derived width is an
# expression, so every definition of a listed name is replaced whole.
for size in sizes:
    name, value = size.split("=")
    text, count = re.subn(r"(localparam int unsigned %s\s*=\s*)[^;]+;" % name, r"\g<1>%s;" % value, text)
    if count < 1:
        sys.exit(f"{name} is not defined in {source}")
open(target, "w").write(text)
PY
    then
      echo "$name: FAIL, reduced package sizes could not be applied"
      return 1
    fi
    awk -v formal="$root/formal" -v pkg="$pkg_dir/wry_pkg.sv" '
      /^\[/ { files = ($0 == "[files]") }
      files && NF == 1 && $1 !~ /^\[/ {
        n = split($1, part, "/")
        print part[n], (part[n] == "wry_pkg.sv") ? pkg : formal "/" $1
        next
      }
      { print }' "$config" > "$pkg_dir/$sby_file"
    config="$pkg_dir/$sby_file"
  fi

  mode=$(sby --dumpcfg "$config" $task | awk '$1 == "mode" {print $2}')
  depth=$(sby --dumpcfg "$config" $task | awk '$1 == "depth" {print $2}')
  depth="${depth:-20}"

  (cd "$root/formal" && timeout "$task_limit" sby -f -d "$work" "$config" $task) \
    >"$out/$name.log" 2>&1
  rc=$?
  result=$(cat "$work/status" 2>/dev/null | awk '{print $1}')

  if [ "$rc" -eq 124 ]; then
    echo "$name: UNDECIDED, time-out after $task_limit s"
    return 1
  fi
  if [ -z "$result" ] || [ "$result" = "ERROR" ]; then
    echo "$name: FAIL, sby error, see $out/$name.log"
    tail -5 "$out/$name.log"
    return 1
  fi

  # Properties of one generate loop are reported together
  sby --statusfmt csv "$work" 2>/dev/null | awk -F, -v task="$name" -v mode="$mode" -v depth="$depth" '
    NR == 1 || ($7 != "ASSERT" && $7 != "COVER") { next }
    {
      prop = $5
      sub(/^[^.]*\./, "", prop)
      gsub(/\\/, "", prop)
      gsub(/\[[0-9]+\]/, "[*]", prop)
      kind[prop] = $7
      state = ($8 == "PASS") ? 0 : ($8 == "FAIL") ? 2 : 1
      if (!(prop in worst) || state > worst[prop]) worst[prop] = state
      count[prop]++
      if ($8 == "FAIL" && $10 != "") at[prop] = " at step " $10
      if ($7 == "COVER" && $8 == "PASS") at[prop] = " at step " $10
    }
    END {
      for (prop in worst) {
        if (kind[prop] == "COVER") {
          if (worst[prop] == 0) {
            printf "%s: PASS %s reached%s, %d instances\n", task, prop, at[prop], count[prop]
          } else {
            printf "%s: FAIL %s not reached within depth %s, %d instances\n", task, prop, depth, count[prop]
          }
        } else if (worst[prop] == 0) {
          how = (mode == "bmc") ? "bounded to depth " depth : "proved by induction at depth " depth
          printf "%s: PASS %s, %s, %d instances\n", task, prop, how, count[prop]
        } else if (worst[prop] == 2) {
          printf "%s: FAIL %s%s, %d instances\n", task, prop, at[prop], count[prop]
        } else {
          printf "%s: UNDECIDED %s at depth %s, %d instances\n", task, prop, depth, count[prop]
        }
      }
    }' | sort

  if [ "$result" != "PASS" ]; then
    echo "$name: $result, see $out/$name.log"
    return 1
  fi
}

# ---------------------------------------------------------------------------
# Every task of every proof
# ---------------------------------------------------------------------------
names=()
declare -A task_file task_name
for sby_file in "$root"/formal/*.sby; do
  file="$(basename "$sby_file")"
  tasks=$(cd "$root/formal" && sby --dumptasks "$file")
  for task in ${tasks:--}; do
    [ "$task" = "-" ] && task=""
    name="$(basename "$file" .sby)${task:+_$task}"
    if [ -n "$only" ] && [[ ",$only," != *",$name,"* ]]; then
      continue
    fi
    names+=("$name")
    task_file[$name]="$file"
    task_name[$name]="$task"
  done
done

# The longest tasks start first, so that none of them starts last and runs
# alone. The rest follow in file order.
order=()
for name in $first "${names[@]}"; do
  [ -n "${task_file[$name]+set}" ] || continue
  [[ " ${order[*]} " == *" $name "* ]] && continue
  order+=("$name")
done

for name in "${order[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  (run_task "${task_file[$name]}" "${task_name[$name]}" > "$out/$name.report"; echo $? > "$out/$name.rc") &
done
wait

if [ "${#names[@]}" -eq 0 ]; then
  echo "formal: FAIL, no task matches FORMAL_ONLY=$only"
  exit 1
fi

for name in "${names[@]}"; do
  cat "$out/$name.report"
  [ "$(cat "$out/$name.rc" 2>/dev/null)" = 0 ] || status=1
done

if [ "$status" -eq 0 ]; then
  echo "formal: PASS"
else
  echo "formal: FAIL"
fi
exit "$status"

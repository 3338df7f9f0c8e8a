#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof and report each property
# =============================================================================
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="$root/${FORMAL_OUT:-build/formal}"
task_limit="${FORMAL_TASK_LIMIT:-600}"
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

  name="$(basename "$sby_file" .sby)${task:+_$task}"
  work="$out/$name"
  mode=$(cd "$root/formal" && sby --dumpcfg "$sby_file" $task | awk '$1 == "mode" {print $2}')
  depth=$(cd "$root/formal" && sby --dumpcfg "$sby_file" $task | awk '$1 == "depth" {print $2}')
  depth="${depth:-20}"

  (cd "$root/formal" && timeout "$task_limit" sby -f -d "$work" "$sby_file" $task) \
    >"$out/$name.log" 2>&1
  rc=$?
  result=$(cat "$work/status" 2>/dev/null | awk '{print $1}')

  if [ "$rc" -eq 124 ]; then
    echo "$name: UNDECIDED, time-out after $task_limit s"
    status=1
    return
  fi
  if [ -z "$result" ] || [ "$result" = "ERROR" ]; then
    echo "$name: FAIL, sby error, see $out/$name.log"
    tail -5 "$out/$name.log"
    status=1
    return
  fi

  # Properties of one generate loop are reported together
  sby --statusfmt csv "$work" 2>/dev/null | awk -F, -v task="$name" -v mode="$mode" -v depth="$depth" '
    NR == 1 || $7 != "ASSERT" { next }
    {
      prop = $5
      sub(/^[^.]*\./, "", prop)
      gsub(/\\/, "", prop)
      gsub(/\[[0-9]+\]/, "[*]", prop)
      state = ($8 == "PASS") ? 0 : ($8 == "FAIL") ? 2 : 1
      if (!(prop in worst) || state > worst[prop]) worst[prop] = state
      count[prop]++
      if ($8 == "FAIL" && $10 != "") at[prop] = " at step " $10
    }
    END {
      for (prop in worst) {
        if (worst[prop] == 0) {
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
    status=1
  fi
}

# ---------------------------------------------------------------------------
# Every task of every proof
# ---------------------------------------------------------------------------
for sby_file in "$root"/formal/*.sby; do
  file="$(basename "$sby_file")"
  tasks=$(cd "$root/formal" && sby --dumptasks "$file")
  if [ -z "$tasks" ]; then
    run_task "$file" ""
  else
    for task in $tasks; do
      run_task "$file" "$task"
    done
  fi
done

if [ "$status" -eq 0 ]; then
  echo "formal: PASS"
else
  echo "formal: FAIL"
fi
exit "$status"

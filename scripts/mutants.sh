#!/usr/bin/env bash
# =============================================================================
# mutants.sh : run each planted fault against its test
# =============================================================================
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
equiv="$root/dv/mutants/equiv.tsv"
out="$(realpath -m "${1:-$root/build/mutants}")"
jobs="${MUTANT_JOBS:-4}"
limit="${MUTANT_TIMEOUT:-1200}"
proof_limit="${MUTANT_PROOF_TIMEOUT:-1200}"
proof_jobs="${MUTANT_PROOF_JOBS:-2}"
only="${MUTANT_ONLY:-}"
export TMPDIR=/tmp
mkdir -p "$out"

[ -f "$table" ] || { echo "mutants: no table"; exit 1; }
for tool in verilator slang yosys eqy sby; do
  command -v "$tool" >/dev/null || { echo "mutants: FAIL, $tool not found"; exit 1; }
done

# A copy only counts as not building when the tree itself builds
if ! (cd "$root" && slang -q -Irtl -f rtl/wry.f --top wry_top) >"$out/baseline.log" 2>&1; then
  echo "mutants: FAIL, the tree does not compile, see $out/baseline.log"
  exit 1
fi

selected() {
  [ -z "$only" ] || [[ ",$only," == *",$1,"* ]]
}

# ---------------------------------------------------------------------------
# Equivalence of a surviving copy with the tree, by eqy
# ---------------------------------------------------------------------------
prove_equiv() {
  local id="$1" work="$2" file="$3"
  local top files depth nomatch sizes gold_files gate_files name
  IFS=$'\t' read -r _ top files depth nomatch sizes < <(grep "^$id	" "$equiv")

  # Reduced sizes apply to the package of both sides
  if [ "${sizes:--}" != "-" ]; then
    mkdir -p "$work/equiv_pkg"
    python3 - "$root/rtl/wry_pkg.sv" "$work/equiv_pkg/wry_pkg.sv" ${sizes//,/ } <<'PY' || return 1
import re
import sys
source, target, sizes = sys.argv[1], sys.argv[2], sys.argv[3:]
text = open(source).read()
for size in sizes:
    name, value = size.split("=")
    text, count = re.subn(r"(localparam int unsigned %s\s*=\s*)\d+;" % name, r"\g<1>%s;" % value, text)
    if count != 1:
        sys.exit(f"{name} is not defined once in {source}")
open(target, "w").write(text)
PY
  fi

  gold_files=""
  gate_files=""
  for name in ${files//,/ }; do
    if [ "$name" = rtl/wry_pkg.sv ] && [ -f "$work/equiv_pkg/wry_pkg.sv" ]; then
      gold_files+=" $work/equiv_pkg/wry_pkg.sv"
      gate_files+=" $work/equiv_pkg/wry_pkg.sv"
    elif [ "$name" = "$file" ]; then
      gold_files+=" $work/gold/$name"
      gate_files+=" $work/$name"
    else
      gold_files+=" $work/$name"
      gate_files+=" $work/$name"
    fi
  done
  {
    echo "[gold]"
    echo "read_slang -D SYNTHESIS -I $work/rtl --top $top$gold_files"
    echo "prep -flatten -top $top"
    echo "opt_clean -purge"
    echo
    echo "[gate]"
    echo "read_slang -D SYNTHESIS -I $work/rtl --top $top$gate_files"
    echo "prep -flatten -top $top"
    echo "opt_clean -purge"
    echo
    if [ "$nomatch" != "-" ]; then
      echo "[match *]"
      for name in ${nomatch//,/ }; do
        echo "gold-nomatch $name"
        echo "gate-nomatch $name"
      done
      echo
    fi
    echo "[strategy sat]"
    echo "use sat"
    echo "depth $depth"
    echo
    echo "[strategy sby]"
    echo "use sby"
    echo "depth $depth"
    echo "engine smtbmc bitwuzla"
    echo "xprop off"
  } > "$work/equiv.eqy"
  (cd "$work" && timeout "$proof_limit" eqy -f -j "$proof_jobs" -d equiv equiv.eqy) > "$work/equiv.log" 2>&1 &&
    grep -q "Successfully proved designs equivalent" "$work/equiv.log"
}

# ---------------------------------------------------------------------------
# One row
# ---------------------------------------------------------------------------
run_one() {
  local id="$1" file="$2" line="$3" test="$4" old="$5" new="$6"
  local work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' |
    tar -cf - -T -) | tar -xf - -C "$work"

  mkdir -p "$work/gold/$(dirname "$file")"
  cp "$work/$file" "$work/gold/$file"

  # The fault goes into the copy only. Edits above the line move it, so the
  # old text is looked up and the occurrence nearest the recorded line is used.
  if ! python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [n for n, text in enumerate(lines) if old in text]
if not hits:
    sys.exit(1)
n = min(hits, key=lambda h: abs(h - (line - 1)))
lines[n] = lines[n].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id GONE" > "$work/result"
    return
  fi
  # Warnings are allowed, because a fault may well make one. Only a copy that
  # does not compile leaves the table.
  if ! (cd "$work" && slang -q -Irtl -f rtl/wry.f --top wry_top) >"$work/build.log" 2>&1; then
    echo "$id NOBUILD" > "$work/result"
    return
  fi

  # A wall-clock time-out is not a kill; the test's own watchdog is.
  timeout "$limit" make -C "$work" --no-print-directory "$test" >"$work/test.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "$id TIMEOUT" > "$work/result"
  elif [ "$rc" -ne 0 ]; then
    echo "$id KILLED" > "$work/result"
  elif grep -q "^$id	" "$equiv" 2>/dev/null; then
    if prove_equiv "$id" "$work" "$file"; then
      echo "$id EQUIVALENT" > "$work/result"
    else
      echo "$id SURVIVED" > "$work/result"
    fi
  else
    echo "$id SURVIVED" > "$work/result"
  fi
}

while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  selected "$id" || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  run_one "$id" "$file" "$line" "$test" "$old" "$new" &
done < "$table"
wait

# ---------------------------------------------------------------------------
# Table
# ---------------------------------------------------------------------------
passed=0
failed=0
waivers=0
while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  selected "$id" || continue
  result=$(cat "$out/$id/result" 2>/dev/null || echo "$id NORESULT")
  status=${result#* }
  case "$status" in
    KILLED)
      passed=$((passed + 1))
      ;;
    EQUIVALENT)
      status="EQUIVALENT, eqy"
      passed=$((passed + 1))
      ;;
    SURVIVED)
      if grep -q "^$id	" "$waived" 2>/dev/null; then
        status="SURVIVED, waived: $(grep "^$id	" "$waived" | cut -f2)"
        passed=$((passed + 1))
        waivers=$((waivers + 1))
      else
        failed=$((failed + 1))
      fi
      ;;
    *)
      failed=$((failed + 1))
      ;;
  esac
  printf '%-4s %-30s %-7s %-14s %s\n' "$id" "$file:$line" "$kind" "$test" "$status"
done < "$table"

if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows waived, at most 2 allowed"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

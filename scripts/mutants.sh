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
cores="$(nproc)"
jobs="${MUTANT_JOBS:-$(((cores + 1) / 2))}"
limit="${MUTANT_TIMEOUT:-2400}"
proof_limit="${MUTANT_PROOF_TIMEOUT:-2400}"
proof_jobs="${MUTANT_PROOF_JOBS:-2}"
only="${MUTANT_ONLY:-}"
export TMPDIR=/tmp
mkdir -p "$out"

# Every copy compiles through the cache of the tree, so the files a fault
# leaves unchanged are compiled once
export CCACHE_DIR="${CCACHE_DIR:-$root/build/ccache}"

[ -f "$table" ] || { echo "mutants: FAIL, no table"; exit 1; }
for tool in verilator slang yosys eqy python3 timeout; do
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
  local top files depth nomatch sizes cut options side name list
  IFS=$'\t' read -r _ top files depth nomatch sizes cut options < <(grep "^$id	" "$equiv")
  options=",${options:--},"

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
    # Every definition is replaced whole, as the size sets define a size
    # once per set and derive the widths from it.
    text, count = re.subn(r"(localparam int unsigned %s\s*=\s*)[^;]+;" % name, r"\g<1>%s;" % value, text)
    if count < 1:
        sys.exit(f"{name} is not defined in {source}")
open(target, "w").write(text)
PY
  fi

  {
    for side in gold gate; do
      list=""
      for name in ${files//,/ }; do
        if [ "$name" = rtl/wry_pkg.sv ] && [ -f "$work/equiv_pkg/wry_pkg.sv" ]; then
          list+=" $work/equiv_pkg/wry_pkg.sv"
        elif [ "$name" = "$file" ] && [ "$side" = gold ]; then
          list+=" $work/gold/$name"
        else
          list+=" $work/$name"
        fi
      done
      echo "[$side]"
      # Unchanged submodules are cut out. Their inputs become outputs of the
      # unit and are compared, and their outputs become free inputs.
      if [ "${cut:--}" != "-" ]; then
        echo "read_slang --keep-hierarchy -D SYNTHESIS -I $work/rtl --top $top$list"
        echo "hierarchy -top $top"
        echo "proc"
        echo "expose -evert$(for name in ${cut//,/ }; do printf ' %s/%s' "$top" "$name"; done)"
        echo "hierarchy -top $top"
      else
        echo "read_slang -D SYNTHESIS -I $work/rtl --top $top$list"
      fi
      echo "prep -flatten -top $top"
      echo "opt_clean -purge"
      # An out-of-range read is X in the language and zero in Verilator. Both
      # sides take it as zero, because eqy would otherwise let the X differ.
      [[ "$options" == *,zero,* ]] && echo "setundef -zero"
      echo
    done
    if [ "$nomatch" != "-" ]; then
      echo "[match *]"
      for name in ${nomatch//,/ }; do
        echo "gold-nomatch $name"
        echo "gate-nomatch $name"
      done
      echo
    fi
    # One partition per net rather than per bit, to keep wide buses cheap.
    # The partitioner of eqy crashes on this for wry_mdc_lookup, so a row can
    # keep the partitions per bit.
    if [[ "$options" != *,bits,* ]]; then
      echo "[partition *]"
      echo "merge * \\1"
      echo
    fi
    # Yosys sat stalls on some wide compares, so it stops after a minute and
    # leaves the partition to bitwuzla
    echo "[strategy sat]"
    echo "use sat"
    echo "depth $depth"
    echo "timeout 60"
    echo
    echo "[strategy sby]"
    echo "use sby"
    echo "depth $depth"
    echo "engine smtbmc bitwuzla"
    echo "xprop off"
  } > "$work/equiv.eqy"
  (cd "$work" && timeout "$proof_limit" eqy -f -j "$proof_jobs" -d equiv equiv.eqy) > "$work/equiv.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    return 2
  fi
  [ "$rc" -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/equiv.log"
}

# ---------------------------------------------------------------------------
# One row
# ---------------------------------------------------------------------------
run_one() {
  local id="$1" file="$2" line="$3" test="$4" old="$5" new="$6"
  local work="$out/$id"
  local start=$SECONDS
  rm -rf "$work"
  mkdir -p "$work"

  # Only the sources and the testbenches are copied
  (cd "$root" && git ls-files -co --exclude-standard -- Makefile rtl dv include |
    tar -cf - -T -) | tar -xf - -C "$work"

  mkdir -p "$work/gold/$(dirname "$file")"
  cp "$work/$file" "$work/gold/$file"

  # The fault goes into the copy only. Edits above the line move it, so the
  # old text is looked up and the occurrence nearest the recorded line is used.
  local found
  if ! found=$(python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [n for n, text in enumerate(lines) if old in text]
if not hits:
    sys.exit(1)
n = min(hits, key=lambda h: abs(h - (line - 1)))
lines[n] = lines[n].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
print(n + 1)
PY
  ); then
    printf '%s\tGONE\t-\t%s\n' "$id" "$((SECONDS - start))" > "$work/result"
    return
  fi

  # Warnings are allowed, because a fault may well make one. Only a copy that
  # does not compile leaves the table.
  if ! (cd "$work" && slang -q -Irtl -f rtl/wry.f --top wry_top) >"$work/build.log" 2>&1; then
    printf '%s\tNOBUILD\t%s\t%s\n' "$id" "$found" "$((SECONDS - start))" > "$work/result"
    return
  fi

  # A wall-clock time-out is not a kill, and neither is a testbench that does
  # not build. The watchdog of a testbench counts cycles and is a kill.
  local status
  timeout "$limit" make -C "$work" --no-print-directory "$test" >"$work/test.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ] || grep -q "wall-clock time-out" "$work/test.log"; then
    status=TIMEOUT
  elif [ "$rc" -ne 0 ] && grep -q "^%Error: Exiting due to\|\.\(cpp\|h\):[0-9]*:[0-9]*: error:" "$work/test.log"; then
    status=TESTBUILD
  elif [ "$rc" -ne 0 ]; then
    status=KILLED
  elif grep -q "^$id	" "$equiv" 2>/dev/null; then
    prove_equiv "$id" "$work" "$file"
    case $? in
      0) status=EQUIVALENT ;;
      2) status=TIMEOUT ;;
      *) status=SURVIVED ;;
    esac
  else
    status=SURVIVED
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$found" "$((SECONDS - start))" > "$work/result"
}

# ---------------------------------------------------------------------------
# Rows, the longest first
# ---------------------------------------------------------------------------
# Rows with a proof start first, then the tests by their usual length, so
# that no long row is left alone at the end. The wry_pctab testbench takes
# 430 s or more of one core to build, so its row starts ahead of every other.
weight() {
  local id="$1" test="$2" base
  case "$test" in
    unit-pctab)   base=70 ;;
    unit-combine) base=60 ;;
    unit-mdc)     base=50 ;;
    unit-rank)    base=40 ;;
    *)            base=10 ;;
  esac
  if grep -q "^$id	" "$equiv" 2>/dev/null; then
    base=$((base + 100))
  fi
  echo "$base"
}

started=$SECONDS
while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  selected "$id" || continue
  printf '%s\t%s\n' "$(weight "$id" "$test")" "$id"
done < "$table" | sort -s -k1,1nr | cut -f2 > "$out/order"

while read -r next; do
  while IFS=$'\t' read -r id file line op kind test old new; do
    [ "$id" = "$next" ] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
    run_one "$id" "$file" "$line" "$test" "$old" "$new" &
  done < "$table"
done < "$out/order"
wait

# ---------------------------------------------------------------------------
# Table
# ---------------------------------------------------------------------------
passed=0
failed=0
waivers=0
printf '%-4s %-30s %-7s %-13s %6s  %s\n' Id Line Kind Test Time Status
while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  selected "$id" || continue
  IFS=$'\t' read -r _ status found seconds < "$out/$id/result" 2>/dev/null ||
    { status=NORESULT; found=-; seconds=-; }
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
  if [ "$found" != - ] && [ "$found" != "$line" ]; then
    status="$status (now line $found)"
  fi
  printf '%-4s %-30s %-7s %-13s %5ss  %s\n' "$id" "${file#rtl/}:$line" "$kind" "$test" "$seconds" "$status"
done < "$table"

if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows waived, at most 2 allowed"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed, $((SECONDS - started)) s with $jobs jobs on $cores cores"
[ "$failed" -eq 0 ]

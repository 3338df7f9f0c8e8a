#!/usr/bin/env bash
# =============================================================================
# mutants.sh : run each planted fault against its test
# =============================================================================
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
out="$(realpath -m "${1:-$root/build/mutants}")"
jobs="${MUTANT_JOBS:-4}"
limit="${MUTANT_TIMEOUT:-1200}"
mkdir -p "$out"

[ -f "$table" ] || { echo "mutants: no table"; exit 1; }

run_one() {
  local id="$1" file="$2" line="$3" test="$4" old="$5" new="$6"
  local work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' |
    tar -cf - -T -) | tar -xf - -C "$work"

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
  if ! make -C "$work" --no-print-directory lint-one >"$work/build.log" 2>&1; then
    echo "$id NOBUILD" > "$work/result"
    return
  fi

  # A wall-clock time-out is not a kill; the test's own watchdog is.
  timeout "$limit" make -C "$work" --no-print-directory "$test" >"$work/test.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "$id TIMEOUT" > "$work/result"
  elif [ "$rc" -eq 0 ]; then
    echo "$id SURVIVED" > "$work/result"
  else
    echo "$id KILLED" > "$work/result"
  fi
}

while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  run_one "$id" "$file" "$line" "$test" "$old" "$new" &
done < "$table"
wait

killed=0
failed=0
while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  result=$(cat "$out/$id/result" 2>/dev/null || echo "$id NORESULT")
  status=${result#* }
  if [ "$status" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$status" = SURVIVED ] && grep -q "^$id	" "$waived" 2>/dev/null; then
    status="SURVIVED, waived: $(grep "^$id	" "$waived" | cut -f2)"
    killed=$((killed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-4s %-28s %-6s %-14s %s\n' "$id" "$file:$line" "$kind" "$test" "$status"
done < "$table"

echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]

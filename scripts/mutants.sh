#!/usr/bin/env bash
# =============================================================================
# mutants.sh : run each planted fault against its test
# =============================================================================
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
out="$(realpath -m "${1:-$root/build/mutants}")"
waived="$root/dv/mutants/waived.tsv"
mkdir -p "$out"

[ -f "$table" ] || { echo "mutants: no table"; exit 1; }

killed=0
survived=0
failed_ids=()

run_one() {
  local id="$1" file="$2" line="$3" test="$4" old="$5" new="$6"
  local work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' |
    tar -cf - -T -) | tar -xf - -C "$work"

  # The fault is applied to the copy, and the line must still hold the old text.
  if ! sed -n "${line}p" "$work/$file" | grep -qF -- "$old"; then
    echo "$id GONE"
    return 2
  fi
  python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  if ! make -C "$work" --no-print-directory lint-one >"$work/build.log" 2>&1; then
    echo "$id NOBUILD"
    return 3
  fi
  if make -C "$work" --no-print-directory "$test" >"$work/test.log" 2>&1; then
    echo "$id SURVIVED ($test)"
    return 1
  fi
  echo "$id KILLED ($test)"
  return 0
}

while IFS=$'\t' read -r id file line op kind test old new; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  run_one "$id" "$file" "$line" "$test" "$old" "$new"
  case $? in
    0) killed=$((killed + 1)) ;;
    1) if grep -q "^$id	" "$waived" 2>/dev/null; then
         echo "$id waived: $(grep "^$id	" "$waived" | cut -f2)"
       else
         survived=$((survived + 1)); failed_ids+=("$id")
       fi ;;
    *) survived=$((survived + 1)); failed_ids+=("$id") ;;
  esac
done < "$table"

echo "mutants: ${failed_ids[*]:-none} not killed"
echo "$killed passed, $survived failed"
[ "$survived" -eq 0 ]

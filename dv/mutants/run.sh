#!/usr/bin/env bash
# =============================================================================
# run.sh : applies each mutant to a copy and runs its test
# =============================================================================
# Usage: run.sh TABLE UNITS...   (only rows of the named files run)
set -uo pipefail
table=$1; shift
units=" $* "
root=$(pwd)
out=${BUILD:-build}/mutants
mkdir -p "$out"

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy="$out/$id"
  rm -rf "$copy"; mkdir -p "$copy"
  git -C "$root" archive HEAD | tar -C "$copy" -xf -
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY' || { echo "$id LINE_GONE"; return; }
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# the line is found by its text when edits above it moved it
if number > len(lines) or lines[number - 1].strip() != old:
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit(1)
    number = found[0]
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  # a mutant that does not build is no kill
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing \
        -f rtl/lul.f rtl/lul_barrel.sv --top-module lul_barrel) > "$copy/build.log" 2>&1; then
    echo "$id NO_BUILD"; return
  fi
  # a survivor proved equal to the original runs its proof instead
  if grep -q "^$id	" "$root/dv/mutants/equivalent.txt"; then
    local top
    top=$(grep "^$id	" "$root/dv/mutants/equivalent.txt" | cut -f2)
    if timeout 900 bash "$root/dv/mutants/equiv.sh" "$copy" "$file" "$top" > "$copy/equiv.log" 2>&1; then
      echo "$id EQUIVALENT"
    else
      echo "$id NOT_PROVED"
    fi
    return
  fi
  if (cd "$copy" && timeout 900 make -s BUILD=build $test) > "$copy/test.log" 2>&1; then
    echo "$id SURVIVED"
  elif [ $? -eq 124 ]; then
    echo "$id TIMEOUT"
  else
    echo "$id KILLED"
  fi
}
export -f run_one
export out root

grep -v '^#' "$table" | while IFS=$'\t' read -r id file line kind test old new; do
  [ -n "$id" ] || continue
  name=$(basename "$file" .sv)
  case "$units" in *" $name "*) printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$old" "$new";; esac
done > "$out/selected.tsv"

total=$(wc -l < "$out/selected.tsv")
results=$(while IFS=$'\t' read -r id file line test old new; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done < "$out/selected.tsv" | xargs -0 -n 6 -P "${JOBS:-4}" bash -c 'run_one "$@"' _)
echo "$results" | sort
killed=$(echo "$results" | grep -cE ' (KILLED|EQUIVALENT)$' || true)
echo "$killed passed, $((total - killed)) failed"
[ "$killed" -eq "$total" ]

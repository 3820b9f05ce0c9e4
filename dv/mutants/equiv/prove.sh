#!/usr/bin/env bash
# Usage: dv/mutants/equiv/prove.sh [ID ...]   (default: every ID with a configuration here)
# EQUIV_JOBS sets the partitions that eqy proves at once (4 by default).
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

if [ $# -eq 0 ]; then
  set -- $(ls dv/mutants/equiv/*.eqy dv/mutants/equiv/*.sby | xargs -n1 basename | sed 's/\.[a-z]*$//')
fi

status=0
for id in "$@"; do
  config=dv/mutants/equiv/$id.eqy
  [ -f "$config" ] || config=dv/mutants/equiv/$id.sby
  work=build/equiv/$id
  if [ ! -f "$config" ]; then
    echo "$id: no configuration dv/mutants/equiv/$id.eqy or .sby"
    status=1
    continue
  fi

  # mutated copy of the sources
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  if ! python3 - "$id" "$work" <<'PYTHON'; then
import pathlib
import sys

identifier, work = sys.argv[1], pathlib.Path(sys.argv[2])
lines = pathlib.Path("dv/mutants/mutants.tsv").read_text().splitlines()
header = lines[0].split("\t")
rows = [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]
row = next((r for r in rows if r["id"] == identifier), None)
if row is None:
    sys.exit(f"{identifier}: not in mutants.tsv")
target = work / row["file"]
text = target.read_text().splitlines(keepends=True)
number = int(row["line"])
if number > len(text) or text[number - 1].strip() != row["old"]:
    sys.exit(f"{identifier}: line {number} of {row['file']} no longer holds the original text")
text[number - 1] = text[number - 1].replace(row["old"], row["new"])
target.write_text("".join(text))
PYTHON
    echo "$id: could not apply the fault"
    status=1
    continue
  fi

  # a miter reads both designs together, so the copied modules take a suffix
  if [ "${config##*.}" = sby ]; then
    copies=$(grep -o "build/equiv/$id/rtl/[^ ]*" "$config" || true)
    if [ -z "$copies" ]; then
      echo "$id: $config reads no faulty copy"
      status=1
      continue
    fi
    for module in $(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $copies); do
      sed -i "s/\b$module\b/${module}_mutant/g" $copies
    done

    # every task must pass, the cover task shows that the assumptions leave the design free
    start=$(date +%s)
    sby -f --prefix "$work/sby" "$config" > "$work/sby.log" 2>&1 || true
    seconds=$(($(date +%s) - start))
    failed=""
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "$config"); do
      read -r result _ < "$work/sby_$task/status" 2>/dev/null || result="no status"
      [ "$result" = PASS ] || failed="$failed $task ($result)"
    done
    if [ -z "$failed" ]; then
      echo "$id: equivalent from reset (${seconds} s)"
    else
      echo "$id: not proven,$failed (${seconds} s), see $work/sby.log"
      grep -E 'summary|DONE|ERROR' "$work/sby.log" | tail -n 8 || true
      status=1
    fi
    continue
  fi

  # only a full proof counts
  start=$(date +%s)
  if eqy -f -j "${EQUIV_JOBS:-4}" -d "$work/eqy" "$config" > "$work/eqy.log" 2>&1 && [ -f "$work/eqy/PASS" ]; then
    echo "$id: equivalent ($(($(date +%s) - start)) s)"
  else
    echo "$id: not proven ($(($(date +%s) - start)) s), see $work/eqy.log"
    tail -n 5 "$work/eqy.log"
    status=1
  fi
done

exit $status

#!/usr/bin/env bash
# Usage: dv/mutants/equiv/reset_miter.sh ID [ID ...]
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

if [ $# -eq 0 ]; then
  echo "usage: $0 ID [ID ...]"
  exit 2
fi

status=0
for id in "$@"; do
  work=build/equiv/reset/$id
  rm -rf "$work"
  mkdir -p "$work"

  if ! python3 dv/mutants/equiv/reset_miter.py "$id" "$work"; then
    echo "$id: no miter"
    status=1
    continue
  fi

  # both tasks must pass, the cover shows that the assumptions leave runs to check
  start=$(date +%s)
  sby -f --prefix "$work/sby" "$work/miter.sby" > "$work/sby.log" 2>&1
  seconds=$(($(date +%s) - start))
  prove=$(cat "$work/sby_prove/status" 2>/dev/null | cut -d' ' -f1)
  reach=$(cat "$work/sby_reach/status" 2>/dev/null | cut -d' ' -f1)
  if [ "$prove" = PASS ] && [ "$reach" = PASS ]; then
    echo "$id: equivalent from reset (${seconds} s)"
  else
    echo "$id: not proven, prove ${prove:-no status}, reach ${reach:-no status} (${seconds} s), see $work/sby.log"
    grep -E 'summary|DONE|ERROR' "$work/sby.log" | tail -n 8
    status=1
  fi
done

exit $status

#!/usr/bin/env bash
# Usage: dv/mutants/equiv/run_proved.sh
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

table=dv/mutants/proved.tsv
if [ ! -f "$table" ]; then
  echo "$table is missing"
  exit 1
fi

status=0
count=0
failed=0
while IFS=$'\t' read -r id method command extra; do
  [ "$id" = id ] && continue
  [ -z "$id$method$command" ] && continue
  if [ -z "$id" ] || [ -z "$method" ] || [ -z "$command" ] || [ -n "${extra:-}" ]; then
    echo "$table: cannot read the row for '$id'"
    status=1
    continue
  fi
  # a row must rerun its own fault, not some other proof
  case " $command " in
    *" $id "*) ;;
    *)
      echo "$id: the command does not name $id"
      status=1
      continue
      ;;
  esac
  count=$((count + 1))
  echo "$id: $command"
  if ! bash -c "$command"; then
    echo "$id: FAILED"
    failed=$((failed + 1))
    status=1
  fi
done < "$table"

if [ $count -eq 0 ]; then
  echo "$table lists no proof"
  status=1
fi
echo "proofs of equivalent mutants: $((count - failed)) of $count passed"

exit $status

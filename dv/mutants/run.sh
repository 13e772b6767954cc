#!/usr/bin/env bash
# Usage: run.sh ID [ID...]
# Applies each row to a copy of the tree in build/mutants/ID, runs the row's
# test there and prints killed, survived, build error, timeout or stale.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
limit=${MUTANT_TIMEOUT:-900}

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "$id: no such row"
    continue
  fi
  IFS=$'\t' read -r _ _ unit file line _ old new test <<< "$row"
  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"

  # the line must still read as drawn
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    echo "$id: stale, $file:$line no longer reads as drawn"
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os
import sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
assert lines[index] == os.environ["OLD"]
lines[index] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY

  log=$copy/mutant.log
  (cd "$copy" && timeout "$limit" make --no-print-directory "test-$test" TEST_TIMEOUT="$limit") > "$log" 2>&1
  rc=$?
  test_log=$copy/build/test/$test.log
  if [ $rc -eq 124 ] || grep -q "^FAIL exit 124" "$copy/build/test/$test.status" 2>/dev/null; then
    result="timeout (no kill)"
  elif [ ! -s "$test_log" ]; then
    result="build error (no kill)"
  elif grep -q "TEST PASSED" "$test_log" && grep -q "^PASS" "$copy/build/test/$test.status"; then
    result="survived"
  elif grep -qE "TEST FAILED|ERROR|watchdog|FATAL|Error:|error: .*assert" "$test_log" &&
    ! grep -qE "^[^ ]+\.sv:[0-9]+: error:" "$test_log"; then
    result="killed"
  else
    result="build error (no kill)"
  fi
  echo -e "$id\t$unit\t$test\t$result"
done

#!/usr/bin/env bash
# Prints one line a test and the closing count; known failures do not fail the suite.
set -u
dir=$1
tests=$2
known=" $3 "
passed=0
failed=0
expected=0
for name in $tests; do
  status=$(cat "$dir/$name.status" 2>/dev/null || echo "FAIL no result")
  case "$status" in
    PASS)
      passed=$((passed + 1))
      if [[ "$known" == *" $name "* ]]; then echo "PASS  $name (listed as known failure, now passes)"; else echo "PASS  $name"; fi
      ;;
    *)
      if [[ "$known" == *" $name "* ]]; then
        expected=$((expected + 1))
        echo "KNOWN $name: $status (known issue)"
      else
        failed=$((failed + 1))
        echo "FAIL  $name: $status, log $dir/$name.log"
      fi
      ;;
  esac
done
echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ -n "$tests" ]

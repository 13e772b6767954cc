#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD="${BUILD:-build}"
SEED="${SEED:-1}"
JOBS="${JOBS:-$(nproc)}"
TEST_TIMEOUT="${TEST_TIMEOUT:-900}"
OUT="$BUILD/coverage"

if [ $# -eq 0 ]; then
  set -- $(ls -d dv/unit/*/ | xargs -n1 basename)
fi

for tool in verilator verilator_coverage; do
  command -v "$tool" >/dev/null || { echo "COVERAGE FAILED: $tool not found"; exit 1; }
done

# FILE LISTS
# Verilator refuses a bind declared twice, and the unit lists name their own
# checker again after rtl/assert.f, so nested lists are flattened and repeats
# dropped.
flatten() {
  local line
  while read -r line || [ -n "$line" ]; do
    line="${line%%//*}"
    line="${line%"${line##*[![:space:]]}"}"
    [ -z "$line" ] && continue
    case "$line" in
      "-f "*) flatten "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

# Verilator resolves the imports of every checker in rtl/assert.f, bound or
# not, so a package that a listed file imports and the list lacks is added
# after gxa_pkg, or first where the list has no gxa_pkg.
add_packages() {
  local list="$1" missing name file
  for _ in 1 2 3; do
    missing=""
    for name in $(xargs grep -ho 'import *[a-z0-9_]*::' < "$list" 2>/dev/null |
      sed 's/import *//; s/:://' | sort -u); do
      xargs grep -lq "^ *package *$name *;" < "$list" 2>/dev/null && continue
      file=$(grep -rl "^ *package *$name *;" rtl | head -n 1)
      [ -n "$file" ] && missing="$missing $file"
    done
    [ -z "$missing" ] && return 0
    if grep -q 'gxa_pkg\.sv$' "$list"; then
      awk -v extra="$missing" '
        { print }
        /gxa_pkg\.sv$/ && !done { n = split(extra, f, " "); for (i = 1; i <= n; i++) print f[i]; done = 1 }
      ' "$list" > "$list.tmp"
    else
      { printf '%s\n' $missing; cat "$list"; } > "$list.tmp"
    fi
    mv "$list.tmp" "$list"
  done
}

# BUILD AND RUN
mkdir -p "$OUT"
failed=()
passed=()
for test in "$@"; do
  dir="dv/unit/$test"
  work="$OUT/$test"
  rm -rf "$work"
  mkdir -p "$work"
  if [ ! -f "$dir/files.f" ]; then
    echo "FAIL $test: no $dir/files.f"
    failed+=("$test")
    continue
  fi

  flatten "$dir/files.f" | awk '!seen[$0]++' > "$work/files.f"
  add_packages "$work/files.f"

  echo "building $test"
  if ! verilator --binary --timing --assert --coverage-line --timescale 1ns/1ps \
    -Wno-fatal -Wno-lint -Wno-style -j "$JOBS" --top-module "tb_$test" \
    -f "$work/files.f" --Mdir "$work/obj" -o "tb_$test" > "$work/build.log" 2>&1; then
    echo "FAIL $test: build failed, see $work/build.log"
    grep -m 10 '%Error' "$work/build.log"
    failed+=("$test")
    continue
  fi

  echo "running $test"
  timeout "$TEST_TIMEOUT" "$work/obj/tb_$test" "+verilator+seed+$SEED" \
    "+verilator+coverage+file+$work/coverage.dat" > "$work/run.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || ! grep -q "TEST PASSED" "$work/run.log" || [ ! -s "$work/coverage.dat" ]; then
    echo "FAIL $test: run exit $rc, see $work/run.log"
    grep -m 10 -i 'error\|failed' "$work/run.log"
    failed+=("$test")
    continue
  fi
  passed+=("$test")
done

if [ ${#passed[@]} -eq 0 ]; then
  echo "COVERAGE FAILED: no test ran to completion (failed: ${failed[*]})"
  exit 1
fi

# MERGE
datafiles=()
for test in "${passed[@]}"; do datafiles+=("$OUT/$test/coverage.dat"); done
verilator_coverage --write "$OUT/merged.dat" "${datafiles[@]}" || { echo "COVERAGE FAILED: merge"; exit 1; }
verilator_coverage --write-info "$OUT/lines.info" "$OUT/merged.dat" || { echo "COVERAGE FAILED: lcov"; exit 1; }
verilator_coverage --filter-type branch --write-info "$OUT/branches.info" "$OUT/merged.dat" ||
  { echo "COVERAGE FAILED: lcov"; exit 1; }

# REPORT
# A line counts as hit when any coverage point on it was hit. Branches are the
# arms of if, case and ?: expressions.
echo
echo "merged tests: ${passed[*]}"
awk '
  FNR == 1 { kind = (FILENAME ~ /branches/) ? "b" : "l" }
  /^SF:/ { file = substr($0, 4); keep = (file ~ /^rtl\// && file !~ /^rtl\/assert\//) }
  !keep { next }
  kind == "l" && /^DA:/ { split(substr($0, 4), field, ","); lines[file]++; lhit[file] += (field[2] > 0) }
  kind == "b" && /^BRDA:/ { n = split($0, field, ","); branches[file]++; bhit[file] += (field[n] > 0) }
  END { for (name in lines) print name, lhit[name] + 0, lines[name] + 0, bhit[name] + 0, branches[name] + 0 }
' "$OUT/lines.info" "$OUT/branches.info" | sort | awk '
  function pct(hit, total) { return total ? sprintf("%5.1f%% %5d/%-5d", 100 * hit / total, hit, total) : "    -            " }
  BEGIN { printf "%-44s %-19s %-19s\n", "file", "lines", "branches" }
  { printf "%-44s %s %s\n", $1, pct($2, $3), pct($4, $5); lh += $2; lt += $3; bh += $4; bt += $5 }
  END { printf "%-44s %s %s\n", "total", pct(lh, lt), pct(bh, bt) }
' > "$OUT/summary.txt" || { echo "COVERAGE FAILED: report"; exit 1; }
cat "$OUT/summary.txt"
grep -q '^rtl/' "$OUT/summary.txt" || { echo "COVERAGE FAILED: no RTL file in the coverage data"; exit 1; }

# modules of the design that no test above elaborated
for file in $(flatten rtl/gxa.f | grep '^rtl/'); do
  grep -q '^ *module ' "$file" && ! grep -q "^$file " "$OUT/summary.txt" && echo "no data: $file"
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "COVERAGE FAILED: ${failed[*]} did not build or pass, figures above leave them out"
  exit 1
fi
echo "COVERAGE DONE"

#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD="${BUILD:-build}"
SEED="${SEED:-1}"
JOBS="${JOBS:-$(nproc)}"
TEST_TIMEOUT="${TEST_TIMEOUT:-900}"
TARGET="${COVERAGE_TARGET:-90}"
OUT="$BUILD/coverage"
EXCLUSIONS=dv/coverage_exclusions.tsv
COVER_FILE=rtl/assert/gxa_cover_points.sv
export BUILD SEED TEST_TIMEOUT OUT COVER_FILE

die() {
  echo "COVERAGE FAILED: $*" >&2
  exit 1
}

for tool in verilator verilator_coverage make; do
  command -v "$tool" >/dev/null || die "$tool not found"
done

# TEST LIST
# Known failures of the simulator run are left out and named. Top-level tests
# go first because their builds take longest.
make_var() { make --no-print-directory -pn FORCE 2>/dev/null | sed -n "s/^$1 := *//p" | head -n 1; }
known=" $(make_var KNOWN_FAIL) "
if [ $# -eq 0 ]; then
  for test in $(make_var TOP_TESTS) $(make_var UNIT_TESTS); do
    if [[ "$known" == *" $test "* ]]; then
      echo "SKIP  $test: listed in KNOWN_FAIL, so its figures are left out"
    else
      set -- "$@" "$test"
    fi
  done
fi
[ $# -gt 0 ] || die "no test to run"

# BUILD AND RUN
list_files() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "-f "*) list_files "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

run_test() {
  local test=$1 dir work extra=()
  dir=$(ls -d "dv/unit/$test" "dv/top/$test" 2>/dev/null | head -n 1)
  work="$OUT/$test"
  mkdir -p "$work"
  rm -f "$work/coverage.dat" "$work/status"
  if [ -z "$dir" ] || [ ! -f "$dir/files.f" ]; then
    echo "FAIL  $test: no test folder with files.f" >"$work/status"
    return
  fi

  # The cover points need the package, and a list that already holds them
  # through rtl/assert.f must not bind them twice.
  if list_files "$dir/files.f" | grep -q 'gxa_pkg\.sv$' &&
    ! list_files "$dir/files.f" | grep -q "$COVER_FILE"; then
    extra=("$COVER_FILE")
  fi

  # Compile time dominates, so the model is built at -O1 and its run-once
  # code at -O0.
  if ! verilator --binary --timing --assert --coverage-line --coverage-user \
    --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module "tb_$test" \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
    -f "$dir/files.f" "${extra[@]}" --Mdir "$work/obj" -o "tb_$test" >"$work/build.log" 2>&1; then
    echo "FAIL  $test: build failed, $(grep -m 1 "%Error" "$work/build.log" || tail -n 1 "$work/build.log")" >"$work/status"
    return
  fi

  timeout "$TEST_TIMEOUT" "$work/obj/tb_$test" "+verilator+seed+$SEED" \
    "+verilator+coverage+file+$work/coverage.dat" >"$work/run.log" 2>&1
  local rc=$?
  if [ $rc -ne 0 ] || ! grep -q "TEST PASSED" "$work/run.log" || [ ! -s "$work/coverage.dat" ]; then
    echo "FAIL  $test: run exit $rc, see $work/run.log" >"$work/status"
    return
  fi
  echo "PASS  $test" >"$work/status"
}
export -f list_files run_test

# A top-level build holds about 3 GB while it compiles, so the parallel builds
# are capped by the free memory as well as by the cores.
mem_jobs=$(awk '/^MemAvailable:/ { n = int($2 / 4000000); print (n < 1) ? 1 : n }' /proc/meminfo)
[ "$mem_jobs" -lt "$JOBS" ] && JOBS=$mem_jobs

mkdir -p "$OUT"
start=$(date +%s)
printf '%s\n' "$@" | xargs -P "$JOBS" -I{} bash -c 'run_test "$1"' _ {}

passed=()
failed=()
for test in "$@"; do
  status=$(cat "$OUT/$test/status" 2>/dev/null || echo "FAIL  $test: no result")
  echo "$status"
  case "$status" in
    PASS*) passed+=("$test") ;;
    *) failed+=("$test") ;;
  esac
done
echo "build and run: $(($(date +%s) - start)) s, $JOBS at a time"
[ ${#passed[@]} -gt 0 ] || die "no test ran to completion"

# MERGE
datafiles=()
for test in "${passed[@]}"; do datafiles+=("$OUT/$test/coverage.dat"); done
verilator_coverage --write "$OUT/merged.dat" "${datafiles[@]}" || die "merge"
verilator_coverage --write-info "$OUT/lines.info" "$OUT/merged.dat" || die "lcov"
verilator_coverage --filter-type branch --write-info "$OUT/branches.info" "$OUT/merged.dat" || die "lcov"

# EXCLUSIONS
# Every row needs an existing file, a line or range and a reason.
awk -F'\t' '
  /^#/ || NF == 0 || $1 == "file" { next }
  NF < 3 || $3 ~ /^ *$/ || $2 !~ /^[0-9]+(-[0-9]+)?$/ { print "bad exclusion row " FNR ": " $0; bad = 1 }
  END { exit bad }
' "$EXCLUSIONS" || die "$EXCLUSIONS"
while IFS=$'\t' read -r file lines _; do
  case "$file" in "#"* | "" | file) continue ;; esac
  [ -f "$file" ] || die "$EXCLUSIONS names a missing file $file"
  echo "exclusion $file:$lines: $(sed -n "${lines%-*}p" "$file" | sed 's/^ *//')"
done <"$EXCLUSIONS" >"$OUT/exclusions.txt"

# REPORT
# A line is hit when any instance hit it, and a branch is one arm of an if,
# case or ?: at its line.
awk -F'\t' -v excl="$EXCLUSIONS" -v excluded="$OUT/excluded.txt" -v uncovered="$OUT/uncovered.txt" '
  BEGIN {
    while ((getline row < excl) > 0) {
      split(row, f, "\t")
      if (row ~ /^#/ || f[1] == "file" || f[1] == "") continue
      n = split(f[2], r, "-")
      lo[++rows] = r[1]; hi[rows] = (n > 1) ? r[2] : r[1]; ef[rows] = f[1]
    }
  }
  function is_excluded(file, line,   i) {
    for (i = 1; i <= rows; i++) if (ef[i] == file && line >= lo[i] && line <= hi[i]) return 1
    return 0
  }
  FNR == 1 { kind = (FILENAME ~ /branches/) ? "b" : "l" }
  /^SF:/ { file = substr($0, 4); keep = (file ~ /^rtl\// && file !~ /^rtl\/assert\//); next }
  !keep { next }
  kind == "l" && /^DA:/ {
    split(substr($0, 4), d, ",")
    key = file SUBSEP d[1]
    if (!(key in lcount)) lcount[key] = 0
    lcount[key] += d[2]
  }
  kind == "b" && /^BRDA:/ {
    split(substr($0, 6), d, ",")
    key = file SUBSEP d[1] SUBSEP d[2] SUBSEP d[3]
    if (!(key in bcount)) bcount[key] = 0
    bcount[key] += d[4]
  }
  END {
    for (key in lcount) {
      split(key, k, SUBSEP)
      if (is_excluded(k[1], k[2])) { lx++; if (lcount[key] > 0) print "excluded line hit: " k[1] ":" k[2] > excluded; continue }
      lt[k[1]]++; lh[k[1]] += (lcount[key] > 0)
      if (lcount[key] == 0) print k[1] ":" k[2] " line" > uncovered
    }
    for (key in bcount) {
      split(key, k, SUBSEP)
      if (is_excluded(k[1], k[2])) { bx++; if (bcount[key] > 0) print "excluded branch hit: " k[1] ":" k[2] > excluded; continue }
      bt[k[1]]++; bh[k[1]] += (bcount[key] > 0); lt[k[1]] += 0
      if (bcount[key] == 0) print k[1] ":" k[2] " branch " k[4] > uncovered
    }
    for (name in lt) print name, lh[name] + 0, lt[name] + 0, bh[name] + 0, bt[name] + 0
    print "#excluded", lx + 0, bx + 0
  }
' "$OUT/lines.info" "$OUT/branches.info" >"$OUT/figures.txt" || die "report"
touch "$OUT/uncovered.txt" "$OUT/excluded.txt"
sort -t: -k1,1 -k2,2n -o "$OUT/uncovered.txt" "$OUT/uncovered.txt"

grep -v '^#' "$OUT/figures.txt" | sort | awk -v target="$TARGET" '
  function pct(hit, total) { return total ? sprintf("%5.1f%% %5d/%-5d", 100 * hit / total, hit, total) : "    -            " }
  BEGIN { printf "%-40s %-19s %-19s\n", "file", "lines", "branches" }
  { printf "%-40s %s %s\n", $1, pct($2, $3), pct($4, $5); lh += $2; lt += $3; bh += $4; bt += $5 }
  END {
    printf "%-40s %s %s\n", "total", pct(lh, lt), pct(bh, bt)
    if (lt == 0 || bt == 0 || 100 * lh < target * lt || 100 * bh < target * bt) print "below target " target "%"
  }
' >"$OUT/summary.txt"
cat "$OUT/summary.txt"
read -r _ lx bx < <(grep '^#excluded' "$OUT/figures.txt")
echo "excluded by $EXCLUSIONS: $lx lines, $bx branches"
cat "$OUT/exclusions.txt" "$OUT/excluded.txt"
echo "uncovered lines and branches: $OUT/uncovered.txt"

problems=()
nodata=0
for file in $(list_files rtl/gxa.f | grep '^rtl/'); do
  if grep -q '^ *module ' "$file" && ! grep -q "^$file " "$OUT/summary.txt"; then
    echo "no data: $file (no test elaborated it)"
    nodata=$((nodata + 1))
  fi
done
[ $nodata -eq 0 ] || problems+=("$nodata design files have no data")
grep -q '^below target' "$OUT/summary.txt" && problems+=("total below ${TARGET}%")

# COVER POINTS
# Hits are summed over every bound instance, and a point that no build
# elaborated counts as not hit.
echo
echo "cover points"
tr '\001\002' '\t=' <"$OUT/merged.dat" | awk -F'\t' '
  /t=user/ { name = ""; for (i = 1; i <= NF; i++) if ($i ~ /^o=/) name = substr($i, 3)
             n = split($NF, c, " "); hits[name] += c[n] }
  END { for (name in hits) print name, hits[name] }
' >"$OUT/cover_hits.txt"
unmet=0
for point in $(sed -n 's/^ *\(cp_[a-z0-9_]*\) *:.*/\1/p' "$COVER_FILE"); do
  hits=$(awk -v p="$point" '$1 == p { print $2 }' "$OUT/cover_hits.txt")
  if [ -z "$hits" ]; then
    printf '  %-32s %s\n' "$point" "UNMET, not elaborated by any test"
    unmet=$((unmet + 1))
  elif [ "$hits" -eq 0 ]; then
    printf '  %-32s %s\n' "$point" "UNMET, 0 hits"
    unmet=$((unmet + 1))
  else
    printf '  %-32s %s\n' "$point" "$hits"
  fi
done
[ $unmet -eq 0 ] || problems+=("$unmet cover points unmet")
[ ${#failed[@]} -eq 0 ] || problems+=("${failed[*]} did not build or pass, the figures above leave them out")

echo "wall time: $(($(date +%s) - start)) s"
[ ${#problems[@]} -eq 0 ] || die "$(printf '%s; ' "${problems[@]}")"
echo "COVERAGE PASSED"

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
NO_POINTS=dv/coverage_no_points.tsv
COVER_FILE=rtl/assert/gxa_cover_points.sv
SHARED=top_all
export BUILD SEED TEST_TIMEOUT

die() {
  echo "COVERAGE FAILED: $*" >&2
  exit 1
}

list_files() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "-f "*) list_files "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# CPU time of the finished children of this shell, written to a file because
# a command substitution would run times in a subshell
cpu_seconds() {
  times >"$1"
  tail -n 1 "$1" | awk '{
    for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); sum += t[1] * 60 + t[2] }
    printf "%d", sum
  }'
}

# ---------------------------------------------------------------------------
# ONE BUILD
# ---------------------------------------------------------------------------
# build NAME TOP FILELIST: verilates into $OUT/NAME/obj and compiles under the
# caller's make jobserver. It always exits 0 and leaves build.status.
build_model() {
  local name=$1 top=$2 list=$3 work="$OUT/$1" extra=() start
  mkdir -p "$work"
  if [ -n "${COVERAGE_REUSE:-}" ] && grep -q '^built' "$work/build.status" 2>/dev/null; then
    return 0
  fi
  rm -rf "$work/obj" "$work/build.status"
  start=$(date +%s)

  # The cover points need the package, and a list that already holds them
  # through rtl/assert.f must not bind them twice.
  local sources
  sources=$(list_files "$list")
  if grep -q 'gxa_pkg\.sv$' <<<"$sources" && ! grep -q "$COVER_FILE" <<<"$sources"; then
    extra=("$COVER_FILE")
  fi

  # Compile time dominates, so the model is built at -O1 and its run-once
  # code at -O0. Unique initial values let a run start from random state.
  if ! verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
    --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" -f "$list" "${extra[@]}" --Mdir "$work/obj" -o "$top" \
    >"$work/build.log" 2>&1; then
    echo "build failed, $(grep -m 1 "%Error" "$work/build.log" || tail -n 1 "$work/build.log")" \
      >"$work/build.status"
    return 0
  fi

  # Verilator inlines a whole test body into one coroutine of up to 150,000
  # lines, which GCC takes over ten minutes to compile at -O1 and about one
  # at -O0, so the files holding initial blocks join the -O0 list.
  local bodies
  bodies=$(grep -l '^VlCoroutine .*_eval_initial__' "$work/obj/"*.cpp 2>/dev/null |
    grep -v '__Slow\.cpp$' | xargs -r -n 1 basename | sed 's/\.cpp$//' | tr '\n' ' ')
  if [ -n "$bodies" ]; then
    {
      echo "VM_CLASSES_FAST := \$(filter-out $bodies,\$(VM_CLASSES_FAST))"
      echo "VM_CLASSES_SLOW += $bodies"
    } >>"$work/obj/V${top}_classes.mk"
  fi
  if ! make -C "$work/obj" -f "V$top.mk" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
    >>"$work/build.log" 2>&1; then
    echo "C++ build failed, $(grep -m 1 "error" "$work/build.log" || tail -n 1 "$work/build.log")" \
      >"$work/build.status"
    return 0
  fi
  cpu_seconds "$work/times.txt" >"$work/cpu.txt"
  echo "built in $(($(date +%s) - start)) s, $(cat "$work/cpu.txt") CPU s" >"$work/build.status"
}

# ---------------------------------------------------------------------------
# ONE RUN
# ---------------------------------------------------------------------------
# run TEST MODEL TOP [ARGS]: runs a built model and leaves status.
run_model() {
  local test=$1 model=$2 top=$3 work="$OUT/$1" start rc
  shift 3
  mkdir -p "$work"
  if [ -n "${COVERAGE_REUSE:-}" ] && grep -q '^PASS' "$work/status" 2>/dev/null &&
    [ -s "$work/coverage.dat" ]; then
    return 0
  fi
  rm -f "$work/coverage.dat" "$work/status"
  if ! grep -q '^built' "$OUT/$model/build.status" 2>/dev/null; then
    echo "FAIL  $test: $(cat "$OUT/$model/build.status" 2>/dev/null || echo "no build")" >"$work/status"
    return 0
  fi
  start=$(date +%s)
  timeout "$TEST_TIMEOUT" "$OUT/$model/obj/$top" "+verilator+seed+$SEED" "$@" \
    "+verilator+coverage+file+$work/coverage.dat" >"$work/run.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || ! grep -q "TEST PASSED" "$work/run.log" || [ ! -s "$work/coverage.dat" ]; then
    echo "FAIL  $test: run exit $rc, see $work/run.log" >"$work/status"
    return 0
  fi
  cpu_seconds "$work/times.txt" >"$work/cpu.txt"
  echo "PASS  $test (run $(($(date +%s) - start)) s, $(cat "$work/cpu.txt") CPU s)" >"$work/status"
}

case "${1:-}" in
  --build)
    shift
    build_model "$@"
    exit 0
    ;;
  --run)
    shift
    run_model "$@"
    exit 0
    ;;
esac

for tool in verilator verilator_coverage make; do
  command -v "$tool" >/dev/null || die "$tool not found"
done

# ---------------------------------------------------------------------------
# TEST LIST
# ---------------------------------------------------------------------------
# Known failures of the simulator run are left out and named.
make_var() { make --no-print-directory -pn FORCE 2>/dev/null | sed -n "s/^$1 := *//p" | head -n 1; }
known=" $(make_var KNOWN_FAIL) "
long=" $(make_var COVERAGE_SKIP) "
random_state=" $(make_var COVERAGE_RANDOM_STATE) "
top_tests=" $(make_var TOP_TESTS) "
if [ $# -eq 0 ]; then
  for test in $top_tests $(make_var UNIT_TESTS); do
    if [[ "$known" == *" $test "* ]]; then
      echo "SKIP  $test: listed in KNOWN_FAIL, so its figures are left out"
    elif [[ "$long" == *" $test "* ]]; then
      echo "SKIP  $test: listed in COVERAGE_SKIP, run in the simulator only"
    else
      set -- "$@" "$test"
    fi
  done
fi
[ $# -gt 0 ] || die "no test to run"

# A top-level test written as a run_test task in NAME.svh shares one build
# with the others, as long as its list adds nothing but include folders. Any
# other test is built alone.
shared_list() {
  local test=$1 line
  [[ "$top_tests" == *" $test "* ]] && [ -f "dv/top/$test/$test.svh" ] || return 1
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "-f dv/top/common/common.f" | "dv/top/$test/tb_$test.sv" | +incdir+*) ;;
      *) return 1 ;;
    esac
  done <"dv/top/$test/files.f"
}
shared=()
alone=()
for test in "$@"; do
  if shared_list "$test"; then
    shared+=("$test")
  else
    alone+=("$test")
  fi
done

# ---------------------------------------------------------------------------
# SHARED TOP-LEVEL TESTBENCH
# ---------------------------------------------------------------------------
# Each test goes in a generate block of its own, so helper names may repeat
# between tests, and runs only when +test names it.
mkdir -p "$OUT/$SHARED"
if [ ${#shared[@]} -gt 0 ]; then
  {
    echo "module tb_$SHARED;"
    echo "  import gxa_pkg::*;"
    echo "  import gxa_ref_pkg::*;"
    echo "  import gxa_axi_mem_pkg::*;"
    echo "  import gxa_tb_pkg::*;"
    echo
    echo "  \`include \"gxa_tb_env.svh\""
    echo
    echo "  function automatic bit chosen(string name);"
    echo "    string test;"
    echo "    if (!\$value\$plusargs(\"test=%s\", test)) \$fatal(1, \"no +test=NAME given\");"
    echo "    return test == name;"
    echo "  endfunction"
    for test in "${shared[@]}"; do
      echo
      echo "  if (1) begin : test_$test"
      echo "    \`include \"$test.svh\""
      echo "    initial if (chosen(\"$test\")) run_test();"
      echo "  end"
    done
    echo "endmodule"
  } >"$OUT/$SHARED/tb_$SHARED.sv"
  {
    echo "-f dv/top/common/common.f"
    for test in "${shared[@]}"; do grep -h '^+incdir+' "dv/top/$test/files.f"; done | sort -u
    echo "$OUT/$SHARED/tb_$SHARED.sv"
  } >"$OUT/$SHARED/files.f"
fi

# ---------------------------------------------------------------------------
# BUILD AND RUN
# ---------------------------------------------------------------------------
# One make runs every build and run, so the C++ compiles share its job slots.
# The shared build is listed first because it takes longest.
rules="$OUT/tests.mk"
{
  echo "SHELL := /bin/bash"
  echo "all:"
  echo ".PHONY: all"
  if [ ${#shared[@]} -gt 0 ]; then
    echo ".PHONY: $OUT/$SHARED/build.status"
    echo "$OUT/$SHARED/build.status:"
    echo "	+@dv/coverage.sh --build $SHARED tb_$SHARED $OUT/$SHARED/files.f"
  fi
  for test in "${shared[@]}"; do
    args="+test=$test"
    [[ "$random_state" == *" $test "* ]] && args="$args +verilator+rand+reset+2"
    echo "all: $OUT/$test/status"
    echo "$OUT/$test/status: $OUT/$SHARED/build.status"
    echo "	@dv/coverage.sh --run $test $SHARED tb_$SHARED $args"
  done
  for test in "${alone[@]}"; do
    dir=$(ls -d "dv/unit/$test" "dv/top/$test" 2>/dev/null | head -n 1)
    args=""
    [[ "$random_state" == *" $test "* ]] && args="+verilator+rand+reset+2"
    echo "all: $OUT/$test/status"
    if [ -z "$dir" ] || [ ! -f "$dir/files.f" ]; then
      echo "$OUT/$test/status:"
      echo "	@mkdir -p $OUT/$test && echo 'FAIL  $test: no test folder with files.f' >\$@"
      continue
    fi
    echo ".PHONY: $OUT/$test/build.status"
    echo "$OUT/$test/build.status:"
    echo "	+@dv/coverage.sh --build $test tb_$test $dir/files.f"
    echo "$OUT/$test/status: $OUT/$test/build.status"
    echo "	@dv/coverage.sh --run $test $test tb_$test $args"
  done
} >"$rules"

# A top-level model takes 1 to 2 GB to verilate and each C++ compile about
# 0.5 GB, so the job count is capped by the free memory as well.
mem_jobs=$(awk '/^MemAvailable:/ { n = int($2 / 1500000); print (n < 1) ? 1 : n }' /proc/meminfo)
[ "$mem_jobs" -lt "$JOBS" ] && JOBS=$mem_jobs

start=$(date +%s)
# COVERAGE_REUSE=1 keeps every finished build and passed run, to redo the
# report alone.
if [ -z "${COVERAGE_REUSE:-}" ]; then
  for test in "${shared[@]}" "${alone[@]}"; do rm -f "$OUT/$test/status"; done
fi
make --no-print-directory -k -j"$JOBS" -f "$rules" all || die "make of $rules"

passed=()
failed=()
for test in "${shared[@]}" "${alone[@]}"; do
  status=$(cat "$OUT/$test/status" 2>/dev/null || echo "FAIL  $test: no result")
  echo "$status"
  case "$status" in
    PASS*) passed+=("$test") ;;
    *) failed+=("$test") ;;
  esac
done
[ ${#shared[@]} -gt 0 ] &&
  echo "shared top-level build of ${#shared[@]} tests: $(cat "$OUT/$SHARED/build.status" 2>/dev/null)"
[ ${#alone[@]} -gt 0 ] && echo "built alone: ${alone[*]}"
echo "build and run: $(($(date +%s) - start)) s, $JOBS jobs"
[ ${#passed[@]} -gt 0 ] || die "no test ran to completion"

# ---------------------------------------------------------------------------
# MERGE
# ---------------------------------------------------------------------------
datafiles=()
for test in "${passed[@]}"; do datafiles+=("$OUT/$test/coverage.dat"); done
rm -f "$OUT/merged.dat" "$OUT/lines.info" "$OUT/branches.info"
verilator_coverage --write "$OUT/merged.dat" "${datafiles[@]}" || die "merge"
verilator_coverage --write-info "$OUT/lines.info" "$OUT/merged.dat" || die "line report"
verilator_coverage --filter-type branch --write-info "$OUT/branches.info" "$OUT/merged.dat" ||
  die "branch report"
for report in merged.dat lines.info branches.info; do
  [ -s "$OUT/$report" ] || die "empty report $OUT/$report"
done

# ---------------------------------------------------------------------------
# EXCLUSIONS
# ---------------------------------------------------------------------------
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

# ---------------------------------------------------------------------------
# FIGURES
# ---------------------------------------------------------------------------
# A line is hit when any instance hit it, and a branch is one arm of an if,
# case or ?: at its line. A record the parser does not know fails the run.
rm -f "$OUT/uncovered.txt" "$OUT/excluded.txt" "$OUT/unparsed.txt"
awk -F'\t' -v excl="$EXCLUSIONS" -v excluded="$OUT/excluded.txt" -v uncovered="$OUT/uncovered.txt" \
  -v unparsed="$OUT/unparsed.txt" '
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
  /^(TN:|LF:|LH:|BRF:|BRH:|end_of_record$)/ { next }
  # Each report holds both kinds, and only one kind is taken from each.
  /^DA:[0-9]+,[0-9]+$/ {
    if (!keep || kind != "l") next
    split(substr($0, 4), d, ",")
    key = file SUBSEP d[1]
    if (!(key in lcount)) lcount[key] = 0
    lcount[key] += d[2]
    next
  }
  /^BRDA:[0-9]+,[0-9]+,[^,]+,([0-9]+|-)$/ {
    if (!keep || kind != "b") next
    split(substr($0, 6), d, ",")
    key = file SUBSEP d[1] SUBSEP d[2] SUBSEP d[3]
    if (!(key in bcount)) bcount[key] = 0
    bcount[key] += (d[4] == "-") ? 0 : d[4]
    next
  }
  { print FILENAME ": " $0 > unparsed }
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
' "$OUT/lines.info" "$OUT/branches.info" >"$OUT/figures.txt" || die "figures"
touch "$OUT/uncovered.txt" "$OUT/excluded.txt" "$OUT/unparsed.txt"
sort -t: -k1,1 -k2,2n -o "$OUT/uncovered.txt" "$OUT/uncovered.txt"
sort -u -o "$OUT/excluded.txt" "$OUT/excluded.txt"

# The whole table goes to a file, and the summary names the files below target.
grep -v '^#' "$OUT/figures.txt" | sort | awk -v target="$TARGET" -v below="$OUT/below.txt" '
  function pct(hit, total) { return total ? sprintf("%5.1f%% %6d/%-6d", 100 * hit / total, hit, total) : "     -             " }
  BEGIN { printf "%-40s %-21s %-21s\n", "file", "lines", "branches"; printf "" > below }
  {
    row = sprintf("%-40s %s %s", $1, pct($2, $3), pct($4, $5))
    print row
    if (100 * $2 < target * $3 || 100 * $4 < target * $5) print row > below
    lh += $2; lt += $3; bh += $4; bt += $5
  }
  END {
    printf "%-40s %s %s\n", "total", pct(lh, lt), pct(bh, bt)
    if (lt == 0 || bt == 0 || 100 * lh < target * lt || 100 * bh < target * bt) print "below target " target "%"
  }
' >"$OUT/table.txt"
read -r _ lx bx < <(grep '^#excluded' "$OUT/figures.txt")

problems=()
nodata=0
# A file listed in the no-points table holds only instances and wires, so
# Verilator counts no line in it. It must still have been read by a built model.
for file in $(list_files rtl/gxa.f | grep '^rtl/'); do
  grep -q '^ *module ' "$file" || continue
  if grep -q "^$file " "$OUT/table.txt"; then
    grep -q "^$file	" "$NO_POINTS" && problems+=("$file is in $NO_POINTS but has coverage points")
  elif grep -q "^$file	" "$NO_POINTS"; then
    if ! grep -qs "$file" "$OUT"/*/obj/*__ver.d; then
      echo "no data: $file (no model read it)"
      nodata=$((nodata + 1))
    fi
  else
    echo "no data: $file (no test elaborated it)"
    nodata=$((nodata + 1))
  fi
done
[ $nodata -eq 0 ] || problems+=("$nodata design files have no data")
grep -q '^below target' "$OUT/table.txt" && problems+=("total below ${TARGET}%")
[ -s "$OUT/excluded.txt" ] &&
  problems+=("$(wc -l <"$OUT/excluded.txt") excluded lines or branches were reached, see $OUT/excluded.txt")
[ -s "$OUT/unparsed.txt" ] &&
  problems+=("$(wc -l <"$OUT/unparsed.txt") report lines not parsed, see $OUT/unparsed.txt")

# ---------------------------------------------------------------------------
# COVER POINTS
# ---------------------------------------------------------------------------
# Hits are summed over every bound instance, and a point that no build
# elaborated counts as not hit.
tr '\001\002' '\t=' <"$OUT/merged.dat" | awk -F'\t' '
  /t=user/ { name = ""; for (i = 1; i <= NF; i++) if ($i ~ /^o=/) name = substr($i, 3)
             n = split($NF, c, " "); hits[name] += c[n] }
  END { for (name in hits) print name, hits[name] }
' >"$OUT/cover_hits.txt"
points=0
unmet=0
: >"$OUT/cover_points.txt"
for point in $(sed -n 's/^ *\(cp_[a-z0-9_]*\) *:.*/\1/p' "$COVER_FILE"); do
  points=$((points + 1))
  hits=$(awk -v p="$point" '$1 == p { print $2 }' "$OUT/cover_hits.txt")
  if [ -z "$hits" ]; then
    printf '  %-32s %s\n' "$point" "UNMET, not elaborated by any test" >>"$OUT/cover_points.txt"
    unmet=$((unmet + 1))
  elif [ "$hits" -eq 0 ]; then
    printf '  %-32s %s\n' "$point" "UNMET, 0 hits" >>"$OUT/cover_points.txt"
    unmet=$((unmet + 1))
  else
    printf '  %-32s %s\n' "$point" "$hits" >>"$OUT/cover_points.txt"
  fi
done
[ $points -gt 0 ] || problems+=("no cover point found in $COVER_FILE")
[ $unmet -eq 0 ] || problems+=("$unmet cover points unmet")
[ ${#failed[@]} -eq 0 ] || problems+=("${failed[*]} did not build or pass, the figures above leave them out")

# ---------------------------------------------------------------------------
# SUMMARY
# ---------------------------------------------------------------------------
echo
echo "per file: $OUT/table.txt, missed lines and branches: $OUT/uncovered.txt"
echo "excluded by $EXCLUSIONS: $lx lines, $bx branches"
if [ -s "$OUT/below.txt" ]; then
  echo "files below ${TARGET}%:"
  cat "$OUT/below.txt"
fi
grep -i UNMET "$OUT/cover_points.txt"
grep '^total ' "$OUT/table.txt"
echo "cover points: $((points - unmet)) of $points hit"
echo "wall time: $(($(date +%s) - start)) s"
[ ${#problems[@]} -eq 0 ] || die "$(printf '%s; ' "${problems[@]}")"
echo "COVERAGE PASSED"

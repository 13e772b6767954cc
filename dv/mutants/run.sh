#!/usr/bin/env bash
# Usage: run.sh WORK_DIR
set -uo pipefail

work=$(realpath -m "${1:?usage: run.sh WORK_DIR}")
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-900}
cd "$(dirname "$0")/../.." || exit 1

# Make exports its command-line variables, and a BUILD or SEED inherited here
# would send every copy's results to one folder or change the tests.
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD SEED

# COMMITTED TREE
rm -rf "$work"
mkdir -p "$work/results" || exit 1
git archive --format=tar -o "$work/tree.tar" HEAD || exit 1
unpack() { mkdir -p "$1" && tar -xf "$work/tree.tar" -C "$1"; }
unpack "$work/clean" || exit 1
echo "commit $(git rev-parse HEAD)"
[ -z "$(git status --porcelain --untracked-files=no)" ] || echo "uncommitted changes are not part of this run"

tables=$work/clean/dv/mutants
rows() { grep -v -e '^#' -e '^id'$'\t' "$tables/$1"; }
listed() { cut -f1 "$tables/$1" | grep -qx "$2"; }

# TABLE CHECKS
awk -F'\t' '
  function bad(text) { print FILENAME ":" FNR ": " text; failed = 1 }
  /^#/ || $1 == "id" { next }
  FILENAME ~ /mutants.tsv$/ {
    if (NF != 9 || $1 in row || $2 !~ /^(control|datapath)$/) bad("malformed or repeated row")
    row[$1] = 1
    next
  }
  NF != 2 || $2 == "" || !($1 in row) || $1 in listed { bad("needs a row of the table and a reason") }
  { listed[$1] = 1 }
  FILENAME ~ /waived.tsv$/ { waived++ }
  END {
    if (waived > 2) bad(waived " rows waived, at most 2 allowed")
    if (length(row) == 0) bad("no rows")
    exit failed
  }' "$tables/mutants.tsv" "$tables/waived.tsv" "$tables/equivalent.tsv" || exit 1

# A package is not a module, so a row in it must pass the front end of the
# whole design.
module_of() {
  local module
  module=$(basename -s .sv "$1")
  [ "$module" != gxa_pkg ] || module=gxa_top
  echo "$module"
}

throttle() { while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done; }

# BASELINE
# A test that fails on the unchanged tree cannot kill anything, so the run
# stops there.
for test in $(rows mutants.tsv | cut -f9 | sort -u); do
  throttle
  (make -C "$work/clean" TEST_TIMEOUT="$limit" "test-$test" > "$work/clean/test-$test.log" 2>&1
    grep -qx PASS "$work/clean/build/test/$test.status" || echo "baseline: test $test fails" >> "$work/baseline") &
done
for module in $(rows mutants.tsv | cut -f4 | while read -r file; do module_of "$file"; done | sort -u); do
  throttle
  (timeout "$limit" make -C "$work/clean" "mutant-front-$module" > "$work/clean/front-$module.log" 2>&1 ||
    echo "baseline: front end refuses $module" >> "$work/baseline") &
done
wait
if [ -s "$work/baseline" ]; then
  cat "$work/baseline"
  exit 1
fi

# APPLY
# The old text must fill a whole line. Of several such lines the one nearest
# the drawn line is changed, and a tie counts as a gone line.
apply() {
  OLD=$3 NEW=$4 awk -v drawn="$2" '
    BEGIN { best = -1 }
    { text[NR] = $0 }
    $0 == ENVIRON["OLD"] {
      hits++
      distance = NR > drawn ? NR - drawn : drawn - NR
      if (best < 0 || distance < best) { best = distance; at = NR; tie = 0 }
      else if (distance == best) tie = 1
    }
    END {
      if (!hits || tie) exit 1
      for (i = 1; i <= NR; i++) print (i == at ? ENVIRON["NEW"] : text[i]) > (FILENAME ".new")
      print at, hits
    }' "$1" && mv "$1.new" "$1"
}

# EQUIVALENCE
flat() {
  while read -r entry; do
    case $entry in
      -f\ *) flat "$1" "${entry#-f }" ;;
      ?*) echo "$1/$entry" ;;
    esac
  done < "$1/$2"
}

prove() {
  local copy=$1 module=$2
  mkdir -p "$copy/eqy"
  flat "$work/clean" rtl/gxa.f > "$copy/eqy/gold.f"
  flat "$copy" rtl/gxa.f > "$copy/eqy/gate.f"
  cat > "$copy/eqy/$module.eqy" << EOF
[gold]
read_slang --allow-toplevel-iface-ports --top $module -f $copy/eqy/gold.f
prep -top $module

[gate]
read_slang --allow-toplevel-iface-ports --top $module -f $copy/eqy/gate.f
prep -top $module

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF
  (cd "$copy/eqy" && timeout "$limit" eqy -f -j 1 -d work "$module.eqy") > "$copy/eqy/eqy.log" 2>&1 &&
    grep -q "Successfully proved designs equivalent" "$copy/eqy/eqy.log"
}

# ONE ROW
run_row() {
  local id=$1 copy=$work/$1 row kind file line old new test module where note="" result="" rc
  row=$(rows mutants.tsv | awk -F'\t' -v id="$id" '$1 == id')
  kind=$(cut -f2 <<< "$row")
  file=$(cut -f4 <<< "$row")
  line=$(cut -f5 <<< "$row")
  old=$(cut -f7 <<< "$row")
  new=$(cut -f8 <<< "$row")
  test=$(cut -f9 <<< "$row")
  module=$(module_of "$file")

  unpack "$copy"
  if ! where=$(apply "$copy/$file" "$line" "$old" "$new"); then
    result="line gone"
    where=$line
  else
    [ "${where% *}" = "$line" ] || note="drawn at line $line; "
    [ "${where#* }" = 1 ] || note="${note}nearest of ${where#* } copies; "
    where=${where% *}
  fi

  if [ -z "$result" ]; then
    timeout -k 10 "$limit" make -C "$copy" "mutant-front-$module" > "$copy/front.log" 2>&1 &&
      timeout -k 10 "$limit" make -C "$copy" "sim-build-$test" > "$copy/build.log" 2>&1
    rc=$?
    [ $rc -eq 0 ] || result="build error" note="${note}logs in $copy"
    [ $rc -ne 124 ] || result=timeout
  fi
  if [ -z "$result" ]; then
    make -C "$copy" TEST_TIMEOUT="$limit" "test-$test" > "$copy/test.log" 2>&1
    local status check
    status=$(cat "$copy/build/test/$test.status" 2>/dev/null)
    check=$(grep -m1 -E 'TEST FAILED|ERROR:|FATAL:' "$copy/build/test/$test.log" 2>/dev/null | cut -c1-90)
    case $status in
      PASS) result=survived ;;
      "FAIL exit 124" | "FAIL exit 137") result=timeout ;;
      "FAIL exit "?? | "FAIL exit "?)
        if [ -n "$check" ]; then result=killed note="$note$check"; else result=undecided note="$note$status without a check message"; fi
        ;;
      *) result=undecided note="$note${status:-no status}" ;;
    esac
  fi

  if [ "$result" = survived ] && listed equivalent.tsv "$id"; then
    if prove "$copy" "$module"; then result=equivalent note="${note}eqy proof passed"; else result=unproved note="${note}log $copy/eqy/eqy.log"; fi
  elif [ "$result" = survived ] && listed waived.tsv "$id"; then
    result=waived note="${note}waived.tsv"
  elif listed waived.tsv "$id" || listed equivalent.tsv "$id"; then
    note="${note:+$note; }listed as a survivor but $result"
  fi
  note=${note%; }
  printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$kind" "$file" "$where" "$test" "$result" "$note" > "$work/results/$id"
}

for id in $(rows mutants.tsv | cut -f1); do
  throttle
  run_row "$id" &
done
wait

# REPORT
printf 'id\tkind\tline\ttest\tresult\tnote\n'
for id in $(rows mutants.tsv | cut -f1); do
  cat "$work/results/$id" 2>/dev/null || printf '%s\t\t\t\tno result\t\n' "$id"
done | tee "$work/results/table.tsv"
awk -F'\t' '
  { count[$5]++ }
  END {
    printf "%d rows: %d killed, %d equivalent, %d waived, %d survived, %d unproved, ", NR,
      count["killed"], count["equivalent"], count["waived"], count["survived"], count["unproved"]
    printf "%d build error, %d line gone, %d timeout, %d undecided\n",
      count["build error"], count["line gone"], count["timeout"], count["undecided"] + count["no result"]
    exit count["killed"] + count["equivalent"] + count["waived"] != NR
  }' "$work/results/table.tsv"

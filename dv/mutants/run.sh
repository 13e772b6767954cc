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
  NF < 2 || NF > (FILENAME ~ /equivalent.tsv$/ ? 3 : 2) || $2 == "" || !($1 in row) || $1 in listed {
    bad("needs a row of the table and a reason")
  }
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

# A recode setting names a register and the codes it swaps, such as
# state:101=110,110=101. Every other code keeps its value, so the listed codes
# must be a permutation of themselves.
encoding() {
  awk -v setting="$1" 'BEGIN {
    split(setting, part, ":")
    count = split(part[2], pairs, ",")
    for (i = 1; i <= count; i++) {
      split(pairs[i], codes, "=")
      to[codes[1]] = codes[2]
      from[codes[2]] = codes[1]
      width = length(codes[1])
    }
    for (code in to) if (!(code in from)) exit 1
    for (code in from) if (!(code in to)) exit 1
    print ".fsm gold " part[1]
    for (value = 0; value < 2 ^ width; value++) {
      bits = ""
      for (bit = width - 1; bit >= 0; bit--) bits = bits (int(value / 2 ^ bit) % 2)
      print ".map " bits " " (bits in to ? to[bits] : bits)
    }
  }'
}

# The proof is an induction over the registers of the two flattened modules,
# matched by name, so it holds from reset and is not bounded.
prove() {
  local copy=$1 module=$2 settings=$3 defines="" encfile="" setting side
  mkdir -p "$copy/equiv"
  for setting in $settings; do
    case $setting in
      define=?*) defines="$defines -D${setting#define=}" ;;
      recode=?*:?*)
        encfile=$copy/equiv/encoding
        encoding "${setting#recode=}" > "$encfile" || { echo "recode $setting is no permutation" > "$copy/equiv/equiv.log"; return 1; }
        ;;
      *) echo "unknown setting $setting" > "$copy/equiv/equiv.log"; return 1 ;;
    esac
  done

  flat "$work/clean" rtl/gxa.f > "$copy/equiv/gold.f"
  flat "$copy" rtl/gxa.f > "$copy/equiv/gate.f"
  for side in gold gate; do
    cat << EOF
read_slang$defines --allow-toplevel-iface-ports --top $module -f $copy/equiv/$side.f
prep -top $module -flatten
memory_map; async2sync; opt_clean
rename $module $side
design -stash $side
EOF
  done > "$copy/equiv/$module.ys"
  cat >> "$copy/equiv/$module.ys" << EOF
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make ${encfile:+-encfile $encfile} gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
EOF
  timeout "$limit" yosys -ql "$copy/equiv/equiv.log" "$copy/equiv/$module.ys" > /dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$copy/equiv/equiv.log"
}

# ONE ROW
run_row() {
  local id=$1 copy=$work/$1 row kind file line old new test module where settings note="" result="" rc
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
    settings=$(rows equivalent.tsv | awk -F'\t' -v id="$id" '$1 == id { print $3 }')
    if prove "$copy" "$module" "$settings"; then
      result=equivalent note="${note}proof passed${settings:+ ($settings)}"
    else
      result=unproved note="${note}log $copy/equiv/equiv.log"
    fi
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

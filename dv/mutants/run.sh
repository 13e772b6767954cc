#!/usr/bin/env bash
# Usage: run.sh [-j JOBS] [--with PATH]... [ID...]
set -uo pipefail

usage() {
  cat << 'TEXT'
Usage: run.sh [-j JOBS] [--with PATH]... [ID...]

Applies each row of dv/mutants/mutants.tsv (every row when no ID is given) to
its own copy of the HEAD commit in build/mutants/ID and runs the row's test,
and any test that dv/mutants/added_tests.tsv adds to the row, in that copy.

  -j JOBS      rows run at once (MUTANT_JOBS, default: the number of cores)
  --with PATH  lay a working-tree file or folder over the commit, for a test
               or waiver that is not committed yet; the output names it
  --with PATH=SOURCE
               lay the file or folder SOURCE over PATH instead

MUTANT_TIMEOUT is the wall-clock limit of one row in seconds (default 900).
A survivor listed in dv/mutants/equivalent.tsv is checked with eqy against the
unchanged module and counts as equivalent only when that proof passes.

The exit status is 1 when a row survives that dv/mutants/waived.tsv does not
waive and eqy does not prove equivalent, or when a row cannot be decided
(timeout, simulator crash, ambiguous line), and 2 when the table or the
waivers cannot be read.
TEXT
}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2

jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
overlays=()
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    -j)
      jobs=$2
      shift 2
      ;;
    --with)
      overlays+=("$2")
      shift 2
      ;;
    -h | --help)
      usage
      exit 0
      ;;
    -*)
      echo "unknown option $1" >&2
      exit 2
      ;;
    *)
      ids+=("$1")
      shift
      ;;
  esac
done

work=$root/build/mutants
results=$work/results
build_rules=$root/tools/sim_build.mk

# SOURCE TREE
commit=$(git rev-parse HEAD) || exit 2
mkdir -p "$work"
rm -rf "$results" "$work/head" "$work/baseline"
mkdir -p "$results" "$work/head"
git archive --format=tar HEAD > "$work/tree.tar" || exit 2
rm -rf "$work/overlay"
for spec in "${overlays[@]}"; do
  path=${spec%%=*}
  source=${spec#*=}
  if [ ! -e "$source" ]; then
    echo "--with $spec: no such file or folder" >&2
    exit 2
  fi
  mkdir -p "$work/overlay/$(dirname "$path")"
  cp -r "$source" "$work/overlay/$path" || exit 2
  tar --exclude=build -rf "$work/tree.tar" -C "$work/overlay" "$path" || exit 2
done
tar -xf "$work/tree.tar" -C "$work/head" || exit 2

echo "commit $commit"
if [ -n "$(git status --porcelain --untracked-files=no)" ]; then
  echo "the working tree has uncommitted changes; the rows run on the commit, not on them"
fi
if [ ${#overlays[@]} -gt 0 ]; then
  echo "laid over the commit from the working tree: ${overlays[*]}"
  echo "these results belong to the commit plus those files, not to the commit alone"
fi

table=$work/head/dv/mutants/mutants.tsv
waivers=$work/head/dv/mutants/waived.tsv
equivalents=$work/head/dv/mutants/equivalent.tsv
added=$work/head/dv/mutants/added_tests.tsv

make_var() {
  make -s --no-print-directory -C "$work/head" -f Makefile --eval 'print-var-%: ; @echo $($*)' \
    "print-var-$1"
}
lint_front=$(make_var LINT_SLANG)
rtl_list=$(make_var RTL_LIST)
if [ -z "$lint_front" ] || [ -z "$rtl_list" ]; then
  echo "cannot read LINT_SLANG and RTL_LIST from the Makefile" >&2
  exit 2
fi

# TABLE AND WAIVERS
if ! awk -F'\t' '!/^#/ && $1 != "id" && NF != 9 { print FILENAME ":" NR ": " NF " fields, 9 expected"; bad = 1 }
  END { exit bad }' "$table"; then
  exit 2
fi
all_ids=$(awk -F'\t' '!/^#/ && $1 != "id" { print $1 }' "$table")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids <<< "$all_ids"
fi
for id in "${ids[@]}"; do
  if ! grep -qx "$id" <<< "$all_ids"; then
    echo "$id: no such row" >&2
    exit 2
  fi
done

# read_reasons FILE ARRAY: fills ARRAY with id -> reason from a table of rows
read_reasons() {
  local file=$1 id reason
  local -n into=$2
  [ -f "$file" ] || return 0
  while IFS=$'\t' read -r id reason; do
    case $id in '' | '#'* | id) continue ;; esac
    if [ -z "$reason" ] || ! grep -qx "$id" <<< "$all_ids"; then
      echo "${file##*/}: $id needs a row of the table and a reason" >&2
      exit 2
    fi
    into[$id]=$reason
  done < "$file"
}
declare -A waived=() equivalent=()
read_reasons "$waivers" waived
read_reasons "$equivalents" equivalent
if [ ${#waived[@]} -gt 2 ]; then
  echo "waived.tsv waives ${#waived[@]} rows, at most 2 are allowed" >&2
  exit 2
fi

tests_of() {
  awk -F'\t' -v id="$1" '!/^#/ && $1 == id { print $9 }' "$table"
  if [ -f "$added" ]; then
    awk -F'\t' -v id="$1" '!/^#/ && $1 == id { print $2 }' "$added"
  fi
}

# ONE TEST IN ONE COPY
# Prints pass, fail, timeout, crash or build error. The testbench is built on
# its own first, so a source the simulator refuses is never taken for a kill.
run_test() {
  local dir=$1 test=$2 seconds=$3 rc status
  if [ "$seconds" -le 0 ]; then
    echo timeout
    return
  fi
  (cd "$dir" && timeout -k 10 "$seconds" \
    make --no-print-directory -f Makefile -f "$build_rules" "sim-build-$test") \
    > "$dir/build-$test.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo timeout
    return
  elif [ $rc -ne 0 ]; then
    echo "build error"
    return
  fi
  (cd "$dir" && timeout -k 10 $((seconds + 30)) \
    make --no-print-directory "test-$test" TEST_TIMEOUT="$seconds") > "$dir/test-$test.log" 2>&1
  rc=$?
  status=$(cat "$dir/build/test/$test.status" 2>/dev/null)
  case $status in
    PASS) echo pass ;;
    "FAIL exit 124" | "FAIL exit 137") echo timeout ;;
    "FAIL exit "*)
      if [ "${status#FAIL exit }" -ge 128 ]; then echo crash; else echo fail; fi
      ;;
    *)
      if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then echo timeout; else echo "crash"; fi
      ;;
  esac
}

# The lint front end must also take the mutated module, because a source that
# the simulator accepts can still be refused there (an index out of bounds).
front_end() {
  (cd "$1" && $lint_front -f "$rtl_list" --top "$2") > "$1/front-$2.log" 2>&1
}

# EQUIVALENCE
# The file list is flattened to absolute paths, because eqy runs the front end
# in its own folder.
flat_list() {
  local dir=$1 list=$2 entry
  while read -r entry; do
    case $entry in
      '') ;;
      '-f '*) flat_list "$dir" "${entry#-f }" ;;
      *) echo "$dir/$entry" ;;
    esac
  done < "$dir/$list"
}

# Prints proved, or why not. The mutated module is the top of both designs.
prove_equivalent() {
  local copy=$1 module=$2 seconds=$3 rc
  local run=$copy/eqy
  rm -rf "$run"
  mkdir -p "$run"
  flat_list "$work/baseline" "$rtl_list" > "$run/gold.f"
  flat_list "$copy" "$rtl_list" > "$run/gate.f"
  cat > "$run/$module.eqy" << EQY
[gold]
read_slang --top $module -f $run/gold.f
prep -top $module

[gate]
read_slang --top $module -f $run/gate.f
prep -top $module

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EQY
  if [ "$seconds" -le 0 ]; then
    echo "not proved (no time left)"
    return
  fi
  (cd "$run" && timeout -k 10 "$seconds" eqy -f -j 1 -d work "$module.eqy") > "$run/eqy.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$run/eqy.log"; then
    echo proved
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "not proved (eqy timeout)"
  else
    echo "not proved (eqy exit $rc)"
  fi
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# BASELINE
# Every test runs once on the unchanged copy. A test that fails there cannot
# judge a mutant, and a row left with no such test is not run.
mkdir -p "$work/baseline"
tar -xf "$work/tree.tar" -C "$work/baseline"
mapfile -t needed < <(for id in "${ids[@]}"; do tests_of "$id"; done | sort -u)
for test in "${needed[@]}"; do
  throttle
  run_test "$work/baseline" "$test" "$limit" > "$results/base-$test" &
done
mapfile -t modules < <(for id in "${ids[@]}"; do
  awk -F'\t' -v id="$id" '!/^#/ && $1 == id { n = split($4, part, "/"); sub(/\.sv$/, "", part[n]); print part[n] }' "$table"
done | sort -u)
for module in "${modules[@]}"; do
  throttle
  (if front_end "$work/baseline" "$module"; then echo pass; else echo fail; fi) > "$results/front-$module" &
done
wait

baseline_of() {
  cat "$results/base-$1" 2>/dev/null || echo "no result"
}

# ONE ROW
run_row() {
  local id=$1 kind unit file line operator old new test
  IFS=$'\t' read -r _ kind unit file line operator old new test \
    < <(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
  local copy=$work/$id started=$SECONDS module=${file##*/}
  module=${module%.sv}
  local -a usable=() skipped=()
  local note="" result="" where

  for test in $(tests_of "$id"); do
    if [ "$(baseline_of "$test")" = pass ]; then usable+=("$test"); else skipped+=("$test"); fi
  done
  if [ ${#skipped[@]} -gt 0 ]; then
    note="${skipped[*]} fails without the mutant"
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  tar -xf "$work/tree.tar" -C "$copy"

  # Use the drawn line while it reads as drawn. Otherwise the old text is taken
  # where it now stands. Of several copies the one nearest the drawn line is
  # taken, and a tie is left undecided rather than guessed.
  where=$(OLD="$old" NEW="$new" python3 - "$copy/$file" "$line" << 'PY'
import os
import sys

path, drawn = sys.argv[1], int(sys.argv[2])
old, new = os.environ["OLD"], os.environ["NEW"]
copies = 1
try:
    lines = open(path).read().split("\n")
except FileNotFoundError:
    print("gone")
    sys.exit(0)
if 0 < drawn <= len(lines) and lines[drawn - 1] == old:
    index = drawn - 1
else:
    hits = sorted((abs(i + 1 - drawn), i) for i, text in enumerate(lines) if text == old)
    if not hits:
        print("gone")
        sys.exit(0)
    if len(hits) > 1 and hits[0][0] == hits[1][0]:
        print("ambiguous %d" % len(hits))
        sys.exit(0)
    index = hits[0][1]
    copies = len(hits)
lines[index] = new
open(path, "w").write("\n".join(lines))
print(index + 1, copies)
PY
  )

  local copies=1
  case $where in
    gone) result="line gone" ;;
    ambiguous*) result="line ambiguous (${where#ambiguous } copies equally near, not run)" ;;
    [0-9]*' '[0-9]*)
      copies=${where#* }
      where=${where% *}
      ;;
    *) result="runner error (could not apply the row)" ;;
  esac
  if [ -z "$result" ] && [ "$where" != "$line" ]; then
    note="${note:+$note; }drawn at line $line, applied at line $where"
    if [ "$copies" -gt 1 ]; then note="$note, the nearest of $copies copies"; fi
  fi
  if [ -z "$result" ] && [ ${#usable[@]} -eq 0 ]; then
    result="not run (unit test fails)"
  fi
  if [ -z "$result" ]; then
    if [ "$(cat "$results/front-$module" 2>/dev/null)" != pass ]; then
      note="${note:+$note; }lint front end not checked, $module fails it without the mutant"
    elif ! front_end "$copy" "$module"; then
      result="build error (no kill)"
      note="${note:+$note; }lint front end refuses $module"
    fi
  fi

  if [ -z "$result" ]; then
    local outcome killer="" timed_out="" crashed=""
    for test in "${usable[@]}"; do
      outcome=$(run_test "$copy" "$test" $((limit - (SECONDS - started))))
      case $outcome in
        "build error")
          result="build error (no kill)"
          break
          ;;
        fail)
          killer=$test
          break
          ;;
        timeout) timed_out="$timed_out $test" ;;
        crash) crashed="$crashed $test" ;;
      esac
    done
    if [ -n "$result" ]; then
      :
    elif [ -n "$killer" ]; then
      result="killed"
      note="${note:+$note; }by $killer"
    elif [ -n "$timed_out" ]; then
      result="timeout (no kill)"
      note="${note:+$note; }limit ${limit} s reached in${timed_out}"
    elif [ -n "$crashed" ]; then
      result="simulator crash (no kill)"
      note="${note:+$note; }in${crashed}"
    elif [ -n "${equivalent[$id]:-}" ]; then
      local proof
      proof=$(prove_equivalent "$copy" "$module" $((limit - (SECONDS - started))))
      if [ "$proof" = proved ]; then
        result="survived, proved equivalent"
        note="${note:+$note; }eqy: ${equivalent[$id]}"
      else
        result="survived"
        note="${note:+$note; }listed as equivalent, $proof, log $copy/eqy/eqy.log"
      fi
    elif [ -n "${waived[$id]:-}" ]; then
      result="survived, waived"
      note="${note:+$note; }${waived[$id]}"
    else
      result="survived"
    fi
  fi

  local list
  list=$(tests_of "$id" | paste -sd, -)
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$kind" "$unit" "$list" "$result" "$note" > "$results/$id"
}

for id in "${ids[@]}"; do
  throttle
  run_row "$id" &
done
wait

# REPORT
for test in "${needed[@]}"; do
  state=$(baseline_of "$test")
  if [ "$state" != pass ]; then
    echo "baseline: $test gives '$state' without a mutant, log build/mutants/baseline/test-$test.log"
  fi
done
printf '%s\t%s\t%s\t%s\t%s\t%s\n' id kind unit tests result note
for id in "${ids[@]}"; do
  if [ -s "$results/$id" ]; then
    cat "$results/$id"
  else
    printf '%s\t\t\t\trunner error (no result)\t\n' "$id"
  fi
done | tee "$results/table.tsv"

count() {
  awk -F'\t' -v want="$1" '$5 ~ want { n++ } END { print n + 0 }' "$results/table.tsv"
}
killed=$(count '^killed$')
survived=$(count '^survived$')
waived_count=$(count '^survived, waived$')
equivalent_count=$(count '^survived, proved equivalent$')
build_errors=$(count '^build error')
gone=$(count '^line gone$')
not_run=$(count '^not run')
timeouts=$(count '^timeout')
undecided=$(count '^(simulator crash|line ambiguous|runner error)')
echo "summary: ${#ids[@]} rows on ${commit:0:12}${overlays:+ with working-tree files}:" \
  "$killed killed, $survived survived, $waived_count survived and waived," \
  "$equivalent_count survived and proved equivalent," \
  "$build_errors build error, $gone line gone, $timeouts timeout," \
  "$not_run not run (unit test fails), $undecided undecided"

for id in "${!waived[@]}"; do
  if ! awk -F'\t' -v id="$id" '$1 == id && $5 == "survived, waived" { found = 1 } END { exit !found }' \
    "$results/table.tsv"; then
    if printf '%s\n' "${ids[@]}" | grep -qx "$id"; then
      echo "note: $id is waived but did not survive"
    fi
  fi
done

[ "$survived" -eq 0 ] && [ "$timeouts" -eq 0 ] && [ "$undecided" -eq 0 ]

#!/usr/bin/env bash
# Usage: coverage_lists.sh OUT "UNIT_TESTS" "TOP_TESTS"
set -euo pipefail
cd "$(dirname "$0")/.."
out=$1
units=$2
tops=$3
cover=rtl/assert/gxa_cover_points.sv

flatten() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "-f "*) flatten "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# The cover points import the package, so they join a list that holds it and
# does not bind them already.
cover_points() {
  local sources
  sources=$(flatten "$1")
  if grep -q 'gxa_pkg\.sv$' <<<"$sources" && ! grep -qx "$cover" <<<"$sources"; then
    echo "$cover"
  fi
}

# UNIT TESTBENCHES
for test in $units; do
  list=dv/unit/$test/files.f
  [ -f "$list" ] || list=dv/top/$test/files.f
  [ -f "$list" ] || { echo "no files.f for $test" >&2; exit 1; }
  mkdir -p "$out/$test"
  { echo "-f $list"; cover_points "$list"; } >"$out/$test/files.f"
done

# SHARED TOP-LEVEL TESTBENCH
# Each test sits in a generate block of its own, so helper names may repeat
# between tests, and runs only when +test names it.
[ -n "$tops" ] || exit 0
mkdir -p "$out/top_all"
for test in $tops; do
  [ -f "dv/top/$test/$test.svh" ] || { echo "$test has no $test.svh to share the top-level build" >&2; exit 1; }
  if grep -v -x -e '-f dv/top/common/common.f' -e "dv/top/$test/tb_$test.sv" -e '+incdir+.*' -e '' \
    "dv/top/$test/files.f"; then
    echo "dv/top/$test/files.f adds the sources above, so $test cannot share the top-level build" >&2
    exit 1
  fi
done
{
  echo "module tb_top_all;"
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
  for test in $tops; do
    echo
    echo "  if (1) begin : test_$test"
    echo "    \`include \"$test.svh\""
    echo "    initial if (chosen(\"$test\")) run_test();"
    echo "  end"
  done
  echo "endmodule"
} >"$out/top_all/tb_top_all.sv"
{
  echo "-f dv/top/common/common.f"
  for test in $tops; do grep -h '^+incdir+' "dv/top/$test/files.f"; done | sort -u
  cover_points dv/top/common/common.f
  echo "$out/top_all/tb_top_all.sv"
} >"$out/top_all/files.f"

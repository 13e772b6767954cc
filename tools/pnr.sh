#!/usr/bin/env bash
# Usage: tools/pnr.sh TOP OUT_DIR NETLIST
# Lays out a synthesized netlist with laypnr under OpenROAD-flow-scripts, then
# runs the sign-off checks of syn/signoff.tcl on the routed design.
set -euo pipefail
top=$1
out_dir=$(realpath -m "$2")
netlist=$(realpath "$3")
repo=$(pwd)
pnr_exe=${PNR_EXE:-/usr/local/bin/laypnr}

rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/flow.log
if ! make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$repo/syn/config.mk" \
    DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$netlist" \
    OPENROAD_EXE="$pnr_exe" \
    WORK_HOME="$out_dir" \
    NUM_CORES="${NUM_CORES:-$(nproc)}" \
    > "$log" 2>&1; then
  tail -n 40 "$log"
  echo "PNR $top FAILED in the flow (see $log)"
  exit 1
fi

flow_variable() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$netlist" "print-$1" | sed -n "s/^$1: //p"
}

results=$out_dir/results/asap7/$top/base
reports=$out_dir/reports/asap7/$top/base
RESULTS_DIR=$results REPORTS_DIR=$reports DESIGN_NAME=$top \
  WC_LIB_FILES=$(flow_variable WC_LIB_FILES) BC_LIB_FILES=$(flow_variable BC_LIB_FILES) \
  "$pnr_exe" -exit -no_init "$repo/syn/signoff.tcl" > "$out_dir/signoff.log" 2>&1 || {
  tail -n 40 "$out_dir/signoff.log"
  echo "PNR $top FAILED in the sign-off checks (see $out_dir/signoff.log)"
  exit 1
}
grep -E "^SIGNOFF" "$out_dir/signoff.log"
grep -q "^SIGNOFF $top PASS" "$out_dir/signoff.log"

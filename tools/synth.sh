#!/usr/bin/env bash
# Usage: tools/synth.sh TOP OUT_DIR SDC DEFINES FILE_LIST...
# DEFINES is a comma list or "-". Writes OUT_DIR/TOP.v, OUT_DIR/stages and
# OUT_DIR/sources.f, and fails when synthesis fails or misses the clock.
# SYNTH_KEEP_MODULES may name modules that are built once (space list), and
# SYNTH_EFFORT may replace the effort "high", and SYNTH_AIM (below 1) the share
# of the period that synthesis builds for.
set -euo pipefail
top=$1
out_dir=$2
sdc=$3
defines=$4
shift 4

lib_dir=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib/NLDM}
LIBERTY="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
MACRO_LIBERTY="$lib_dir/fakeram7_64x256.lib $lib_dir/fakeram7_256x256.lib $lib_dir/fakeregfile_64x64.lib"
DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*"
THREADS=${THREADS:-$(nproc)}
export LIBERTY MACRO_LIBERTY DONT_USE THREADS

expand() {
  local list=$1
  while read -r word rest; do
    case "$word" in
      ''|'//'*|'#'*) ;;
      -f) expand "$rest" ;;
      *) echo "$word" ;;
    esac
  done < "$list"
}

# The sources are copied beside the netlist, so that the equivalence check
# reads exactly the RTL that was synthesized.
rm -rf "$out_dir"
mkdir -p "$out_dir/sources"
: > "$out_dir/sources.f"
for list in "$@"; do
  while read -r file; do
    mkdir -p "$out_dir/sources/$(dirname "$file")"
    cp "$file" "$out_dir/sources/$file"
    echo "$out_dir/sources/$file" >> "$out_dir/sources.f"
  done < <(expand "$list")
done

log=$out_dir/synth.log
if ! gatesyn tools/synth.tcl "$top" "$out_dir" "$sdc" "$defines" "$out_dir/sources.f" > "$log" 2>&1; then
  tail -n 30 "$log"
  echo "SYNTH $top FAILED (see $log)"
  exit 1
fi

# Two figures are kept: the layout estimate of FLOW-040, which judges the
# block, and the timing of the netlist with ideal clocks and fan-out wires,
# whose endpoints below zero are only listed. The second came out far below
# the routed slack (gxa_gather: -292 ps there, +13 ps at WC after routing).
grep -E "^SYNTH |FLOW-040|FLOW-042|SDC-002" "$log" || true
summary=$(grep "^SYNTH $top " "$log") || { echo "SYNTH $top FAILED: no summary in $log"; exit 1; }
estimate=$(grep "FLOW-040" "$log") || { echo "SYNTH $top FAILED: no FLOW-040 in $log"; exit 1; }
slack=$(echo "$summary" | awk '{print $(NF-1)}')
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "SYNTH $top ideal-clock endpoints below zero:"
  grep -E "^Endpoint|^Startpoint" "$out_dir/failing.rpt" | paste - - | head -n 10
fi
if ! echo "$estimate" | grep -q "is met"; then
  echo "SYNTH $top misses the clock by the layout estimate; latest paths:"
  cat "$out_dir/estimate.rpt"
  exit 1
fi
echo "SYNTH $top meets the clock by the layout estimate"

#!/usr/bin/env bash
# Usage: tools/eqcheck.sh TOP OUT_DIR NETLIST STAGES_DIR DEFINES FILE_LIST...
# Proves NETLIST equal to the RTL of TOP. DEFINES is a comma list or "-".
# Only exit 0 of eqcheck passes; no answer is a failure.
set -euo pipefail
top=$1
out_dir=$(realpath -m "$2")
netlist=$(realpath "$3")
stages=$(realpath "$4")
defines=$5
shift 5

lib_dir=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/fakeram7_64x256.lib"
  "$lib_dir/fakeram7_256x256.lib"
  "$lib_dir/fakeregfile_64x64.lib"
)

define_flags=()
if [ "$defines" != "-" ]; then
  IFS=, read -ra names <<< "$defines"
  for name in "${names[@]}"; do define_flags+=(-D "$name"); done
fi
list_flags=()
for list in "$@"; do list_flags+=(-f "$list"); done
lib_flags=()
for lib in "${libs[@]}"; do lib_flags+=(--lib "$lib"); done

# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below.
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"

if ! gatesyn ref --top "$top" "${lib_flags[@]}" "${define_flags[@]}" --ignore-assertions \
    --findings "$out_dir/in/ref.findings" -o "$out_dir/in/ref.v" "${list_flags[@]}" \
    > "$out_dir/ref.log" 2>&1; then
  tail -n 20 "$out_dir/ref.log"
  echo "EQUIV $top FAILED: no reference (see $out_dir/ref.log)"
  exit 1
fi

golden_x=free
if grep -qE "^(x|undriven|full_case|parallel_case)\b" "$out_dir/in/ref.findings"; then
  golden_x=dont_care
fi

# A block without a reset is compared once both have run a few cycles,
# because there is no reset to start the one-way comparison from.
mode_lines=$'mode: settled'
if grep -qE "^\s*input\s+rst_n\s*;" "$out_dir/in/net.v"; then
  mode_lines=$'mode: replace\nreset: {rst_n: 0}\nreset_cycles: 2'
fi

# A block without a clock holds no registers and is compared as logic alone.
clock_line="clock: ['clk']"
if ! grep -qE "^\s*input\s+clk\s*;" "$out_dir/in/net.v"; then
  mode_lines=$'mode: strict'
  clock_line=""
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
$mode_lines
golden_x: $golden_x
coarse_cells: true
$clock_line
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: ${EQUIV_BUDGET_S:-1800}
threads: ${THREADS:-$(nproc)}
JOB

cd "$out_dir"
set +e
eqcheck --config job.yaml > eqcheck.log 2>&1
rc=$?
set -e
tail -n 5 eqcheck.log
case $rc in
  0) echo "EQUIV $top PASS (golden_x $golden_x)" ;;
  1) echo "EQUIV $top FAIL: not equivalent" ;;
  2) echo "EQUIV $top FAIL: no answer" ;;
  *) echo "EQUIV $top FAIL: eqcheck exit $rc" ;;
esac
exit $rc

#!/usr/bin/env bash
# Usage: tools/gatesim.sh TOP NETLIST OUT_DIR
# Runs dv/gate/tb_gate_reset on a gate netlist from X with the PDK's cell
# models and no timing. Passes on exit 0 with "TEST PASSED".
set -euo pipefail
top=$1
netlist=$2
out_dir=$3
cell_dir=${ASAP7_CELL_MODELS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}
macro_models=(dv/gate/fakeram7_64x256.sv dv/gate/fakeram7_256x256.sv dv/gate/fakeregfile_64x64.sv)

rm -rf "$out_dir"
mkdir -p "$out_dir"
if ! python3 dv/gate/gate_harness.py "$netlist" "$top" > "$out_dir/gate_harness.sv"; then
  echo "GATESIM $top FAILED: no harness"
  exit 1
fi

models=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")
if grep -qE "^\s*(fakeram|fakeregfile)" "$netlist"; then
  for model in "${macro_models[@]}"; do
    if [ ! -f "$model" ]; then
      echo "GATESIM $top FAILED: the netlist holds RAM macros and $model is missing"
      exit 1
    fi
  done
  models+=("${macro_models[@]}")
fi

set +e
poppy sim --timescale 1ns/1ps -nospecify --seed 1 \
  "${models[@]}" "$netlist" "$out_dir/gate_harness.sv" dv/gate/tb_gate_reset.sv \
  --top tb_gate_reset > "$out_dir/sim.log" 2>&1
rc=$?
set -e
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$out_dir/sim.log"; then
  echo "GATESIM $top PASS"
else
  grep -E "^X on|Error|error" "$out_dir/sim.log" | head -n 20
  echo "GATESIM $top FAILED (exit $rc, see $out_dir/sim.log)"
  exit 1
fi

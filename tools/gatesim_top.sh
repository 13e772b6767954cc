#!/usr/bin/env bash
# Usage: tools/gatesim_top.sh NETLIST OUT_DIR
# Runs dv/gate/tb_gate_top on the reduced gxa_top netlist from X with the PDK's
# cell models, the RAM macro models and no timing. Passes on exit 0 with
# "TEST PASSED".
set -euo pipefail
netlist=$1
out_dir=$2
cell_dir=${ASAP7_CELL_MODELS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}
macro_models=(dv/gate/fakeram7_64x256.sv dv/gate/fakeram7_256x256.sv dv/gate/fakeregfile_64x64.sv)
bench=(rtl/common/gxa_pkg.sv dv/mem/gxa_axi_mem_pkg.sv dv/mem/gxa_axi_mem.sv
  dv/model/gxa_ref_pkg.sv dv/model/gxa_ref.c dv/gate/tb_gate_top.sv)

rm -rf "$out_dir"
mkdir -p "$out_dir"
if [ ! -f "$netlist" ]; then
  echo "GATESIM gxa_top FAILED: no netlist $netlist"
  exit 1
fi

# The package is compiled for the reduced build, as the netlist was.
set +e
poppy sim --timescale 1ns/1ps -nospecify --seed "${SEED:-1}" +define+GXA_REDUCED \
  "$cell_dir"/*RVT*.v "$cell_dir/empty.v" "${macro_models[@]}" "$netlist" "${bench[@]}" \
  --top tb_gate_top > "$out_dir/sim.log" 2>&1
rc=$?
set -e
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$out_dir/sim.log"; then
  grep -E "status|control" "$out_dir/sim.log" || true
  echo "GATESIM gxa_top PASS"
else
  grep -E "^ERROR|Error|error" "$out_dir/sim.log" | head -n 20
  echo "GATESIM gxa_top FAILED (exit $rc, see $out_dir/sim.log)"
  exit 1
fi

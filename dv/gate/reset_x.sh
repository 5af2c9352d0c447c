#!/usr/bin/env bash
# Icarus reset check of the 8-port netlist from unknown state
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
netlist=$(realpath "${1:?usage: reset_x.sh NETLIST [OUT_DIR]}")
out=$(realpath -m "${2:-$repo/build/gate_reset}")
stdcell=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/verilog/stdcell
mkdir -p "$out"

# Compile the testbench, the netlist and the cell models
models=("$stdcell"/asap7sc7p5t_*_RVT_*.v)
[ ${#models[@]} -eq 5 ] || { echo "gate reset: FAIL, expected 5 RVT cell model files in $stdcell"; exit 1; }
echo "gate reset: compiling $netlist"
iverilog -g2012 -o "$out/reset.vvp" -s chx_gate_reset_tb \
  "$repo/rtl/pkg/chx_pkg.sv" "$repo/dv/gate/chx_gate_reset_tb.sv" "$netlist" \
  "${models[@]}" "$repo"/syn/pnr/asap7/fakeregfile_*.sv >"$out/compile.log" 2>&1 || {
  echo "gate reset: FAIL, iverilog stopped, see $out/compile.log"
  exit 1
}

# Run without reset first: the check must see unknown outputs, or it cannot catch anything
echo "gate reset: control run without reset"
vvp -n "$out/reset.vvp" +skip_reset=1 >"$out/control.log" 2>&1 || true
if ! grep -q "^gate reset: FAIL" "$out/control.log"; then
  echo "gate reset: FAIL, the run without reset showed no unknown output, so the check is blind"
  tail -5 "$out/control.log"
  exit 1
fi
echo "gate reset: control run saw unknown outputs as expected"

# Run with reset and require every control output known
echo "gate reset: run with reset"
vvp -n "$out/reset.vvp" | tee "$out/reset.log"
grep -q "^gate reset: PASS" "$out/reset.log"

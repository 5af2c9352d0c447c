#!/usr/bin/env bash
# Elaborate one build with Yosys and fail on latches, combinational loops, undriven or multiply driven nets,
# and on any inferred memory over 4,096 bits outside the register-file wrapper.
# Usage: syn/elab.sh TOP OUT_DIR
set -euo pipefail
export TMPDIR=/tmp
top=$1
out=$2
repo=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
files=$(python3 -c "import sys; sys.path.insert(0, '$repo/dv'); from tb.runner import read_filelist; print(' '.join(str(p) for p in read_filelist('rtl/chx.f')))")
echo "elab: $top"
yosys -q -l "$out/elab.log" -p "
  read_slang --top $top $files
  hierarchy -check -top $top
  proc
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  check -assert
  memory_collect
  select t:\$mem_v2
  write_json -selected $out/memories.json
" > /dev/null || { echo "elab: FAIL, see $out/elab.log"; grep -iE "error|warning|latch|loop" "$out/elab.log" | head -20; exit 1; }
python3 - "$out/memories.json" <<'PY'
import json, sys
design = json.load(open(sys.argv[1]))
count = 0
bad = []
for module, body in design["modules"].items():
    for cell, data in body.get("cells", {}).items():
        if data["type"] != "$mem_v2":
            continue
        count += 1
        size = int(data["parameters"]["SIZE"], 2)
        width = int(data["parameters"]["WIDTH"], 2)
        source = data.get("attributes", {}).get("src", "")
        if size * width > 4096 and "chx_rf_1r1w.sv" not in source:
            bad.append(f"{module} {cell}: {size} x {width} = {size * width} bits")
print(f"elab: {count} inferred memories checked against the 4,096-bit rule")
if bad:
    print("elab: FAIL, memories over 4,096 bits outside the register-file wrapper chx_rf_1r1w:")
    print("\n".join(bad))
    sys.exit(1)
PY
echo "elab: PASS $top (no latch, no combinational loop, no undriven or multiply driven net)"

#!/usr/bin/env bash
# Gate-level netlist of the 8-port build
set -euo pipefail
export TMPDIR=/tmp

repo=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$repo/build/gate}")
top=${CHX_GATE_TOP:-chx_top_8p}
platform=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
mkdir -p "$out/lib"

# Unpack the slow-corner cell libraries
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  lib=$out/lib/asap7sc7p5t_$name.lib
  [ -f "$lib" ] || gunzip -c "$lib_dir/asap7sc7p5t_$name.lib.gz" >"$lib"
  libs+=("$lib")
done
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
macro_libs=("$lib_dir/fakeregfile_64x64.lib" "$lib_dir/fakeregfile_128x64.lib")

# Collect the RTL with the ASAP7 register-file wrapper in place of the generic one
sources=$(cd "$repo" && python3 -c "
import sys
sys.path.insert(0, 'dv')
from tb.runner import read_filelist
for path in read_filelist('rtl/chx.f'):
    print(path)
" | sed "s#^$repo/rtl/common/chx_rf_1r1w.sv\$#$repo/syn/pnr/asap7/chx_rf_1r1w.sv#")
echo "$sources" >"$out/sources.txt"
grep -q "syn/pnr/asap7/chx_rf_1r1w.sv" "$out/sources.txt" || { echo "gate: FAIL, register-file wrapper not swapped"; exit 1; }

liberty_args=""
for lib in "${libs[@]}"; do liberty_args+=" -liberty $lib"; done
read_libs=""
for lib in "${libs[@]}" "$seq_lib" "${macro_libs[@]}"; do read_libs+="read_liberty -lib $lib; "; done

# Synthesize each module once and keep the hierarchy
echo "gate: synthesizing $top into $out"
start=$SECONDS
/usr/bin/time -v -o "$out/synth_time.txt" yosys -q -l "$out/synth.log" -p "
  $read_libs
  read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --top $top \
    --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 $(echo $sources)
  setattr -unset init
  hierarchy -check -top $top
  synth -top $top
  dfflibmap -liberty $seq_lib
  abc -D 2083 $liberty_args
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  opt_clean -purge
  tee -o $out/stat.txt stat $liberty_args -liberty $seq_lib
  check -assert
  write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
"
peak=$(awk -F: '/Maximum resident/ {printf "%.1f", $2 / 1048576}' "$out/synth_time.txt")
echo "gate: wrote $out/$top.v in $(((SECONDS - start) / 60)) min, peak ${peak} GB"

#!/usr/bin/env bash
# Synthesize one unit and report its worst setup path at the slow ASAP7 corner.
# Usage: syn/unit_timing.sh TOP OUT_DIR [-G NAME=VALUE ...] FILE_OR_DASH_F...
#   Example: syn/unit_timing.sh chx_auction build/d5/syn -G NPORTS=32 -f rtl/common/common.f -f rtl/auction/auction.f
# Prints cell count, flop count and the worst setup path against a 2083 ps clock after global placement and
# buffering; exits 1 on negative slack.
set -euo pipefail
export TMPDIR=/tmp

top=$1
out=$2
shift 2
period=${CHX_PERIOD_PS:-2083}
utilization=${CHX_UTILIZATION:-40}
mkdir -p "$out"
repo=$(cd "$(dirname "$0")/.." && pwd)

# Expand file lists and parameters
params=()
files=()
expand_list() {
  while read -r line; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    if [[ $line == -f\ * ]]; then
      expand_list "$repo/${line#-f }"
    else
      files+=("$repo/$line")
    fi
  done < "$1"
}
while [ $# -gt 0 ]; do
  case $1 in
    -G) params+=("-G" "$2"); shift 2 ;;
    -f) expand_list "$repo/$2"; shift 2 ;;
    *) files+=("$1"); shift ;;
  esac
done

# Load the ASAP7 libraries
source "$repo/syn/asap7_setup.sh"

# Swap in the ASAP7 register-file wrapper, which puts an array of a macro's depth or more into the
# platform's register files, and give every tool their views
macro_names=(fakeregfile_64x64 fakeregfile_128x64)
macro_read_libs=""
macro_blackboxes=""
macro_lefs=""
macro_libs=""
macro_liberty_args=""
for index in "${!files[@]}"; do
  if [ "${files[$index]}" = "$repo/rtl/common/chx_rf_1r1w.sv" ]; then
    files[$index]=$repo/syn/pnr/asap7/chx_rf_1r1w.sv
    for name in "${macro_names[@]}"; do
      macro_read_libs+="read_liberty -lib $platform/lib/NLDM/$name.lib; "
      macro_blackboxes+=" --blackboxed-module $name"
      macro_lefs+=" $lef_dir/$name.lef"
      macro_libs+=" $platform/lib/NLDM/$name.lib"
      macro_liberty_args+=" -liberty $platform/lib/NLDM/$name.lib"
    done
  fi
done

# Name flops after their register bits and gates after the nets they drive, when asked, so that a
# path can be read. The names change no logic, but ABC may map a few hundred cells differently.
name_flops=""
name_gates=""
if [ "${CHX_KEEP_NAMES:-0}" = 1 ]; then
  name_flops="rename -wire t:*DFF*"
  name_gates="rename -wire"
fi

# Synthesize
echo "unit_timing: synthesizing $top"
yosys -q -l "$out/yosys.log" -p "
  $macro_read_libs
  read_slang --top $top ${params[*]}$macro_blackboxes ${files[*]}
  hierarchy -top $top
  synth -flatten -top $top
  $name_flops
  dfflibmap -liberty $seq_lib
  abc -D $period $liberty_args
  $name_gates
  opt_clean -purge
  tee -o $out/stat.txt stat $liberty_args$macro_liberty_args
  write_verilog -noattr $out/netlist.v
"
cells=$(awk '$NF == "cells" {print $1; exit}' "$out/stat.txt")
flops=$(awk '$NF ~ /DFF/ {s+=$1} END {print s+0}' "$out/stat.txt")
echo "unit_timing: $top cells $cells flops $flops"

# Place, buffer and time. Pins stay unplaced, because the wide units have more pins than a small die edge
# holds; resets are unbuffered before placement, so only data pins are timed
cat > "$out/sta.tcl" <<TCL
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef {$macro_lefs} { read_lef \$lef }
foreach lib {${libs[*]}$macro_libs} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $top
create_clock -name clk -period $period [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
initialize_floorplan -utilization $utilization -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
global_placement -skip_io -density 0.5
source $platform/setRC.tcl
estimate_parasitics -placement
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design
estimate_parasitics -placement
report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout net}
report_checks -path_delay max -group_path_count 400 -format end
report_wns
report_tns
TCL
openroad -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1 || { echo "unit_timing: FAIL, openroad stopped, see $out/sta.log"; exit 1; }
grep -E "slack|^wns|^tns|Startpoint|Endpoint" "$out/sta.log" | head -8
slack=$(awk '/slack \((MET|VIOLATED)\)/ {print $1}' "$out/sta.log" | sort -g | head -1)
[ -n "$slack" ] || { echo "unit_timing: FAIL, no timing report in $out/sta.log"; exit 1; }
awk -v w="$slack" 'BEGIN { exit (w < 0) }' || { echo "unit_timing: FAIL, worst slack $slack ps at $period ps"; exit 1; }
echo "unit_timing: PASS, worst slack $slack ps at $period ps (placed, buffered, ideal clock)"

#!/usr/bin/env bash
# Full-build synthesis and timing
# Usage: syn/synth.sh TOP OUT_DIR [--reuse-units]   (TOP is chx_top_8p or chx_top_32p)
set -euo pipefail
export TMPDIR=/tmp

top=$1
out=$2
mode=${3:-}
period=${CHX_PERIOD_PS:-2083}
repo=$(cd "$(dirname "$0")/.." && pwd)
units=(link_rx link_tx xbar slot_ctl fence csr req_track weight auction commit credit)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Load the ASAP7 libraries
source "$repo/syn/asap7_setup.sh"

# Elaborate the build with its hierarchy
elaborate() {
  local files
  files=$(python3 -c "import sys; sys.path.insert(0, '$repo/dv'); from tb.runner import read_filelist; print(' '.join(str(p) for p in read_filelist('rtl/chx.f')))")
  echo "synth: elaborating $top"
  (cd "$repo" && yosys -q -l "$out/elab.log" -p "
    read_slang --keep-hierarchy --top $top $files
    hierarchy -check -top $top
    write_rtlil $out/elab.il
    tee -q -o $out/modules.txt ls
  ") > /dev/null || { echo "synth: FAIL, elaboration stopped, see $out/elab.log"; exit 1; }
}

# Synthesize one instance of a unit, flat inside the unit; every instance of a unit is the same
synthesize_unit() {
  local unit=$1 modules
  mapfile -t modules < <(awk -v prefix="chx_$unit" 'index($1, prefix "$") == 1 {print $1}' "$out/modules.txt" | sort)
  [ ${#modules[@]} -gt 0 ] || { echo "synth: FAIL, no chx_$unit instance under $top"; exit 1; }
  printf '%s\n' "${modules[@]}" > "$out/$unit.modules"
  echo "synth: synthesizing chx_$unit (${#modules[@]} instances)"
  cat > "$out/$unit.ys" <<YS
read_rtlil $out/elab.il
hierarchy -top ${modules[0]}
synth -flatten -top ${modules[0]}
dfflibmap -liberty $seq_lib
abc -D $period -constr $out/abc.constr $liberty_args
opt_clean -purge
rename -top chx_${unit}_netlist
tee -q -o $out/$unit.stat stat $liberty_args
write_verilog -noattr $out/$unit.v
YS
  yosys -q -l "$out/$unit.log" -s "$out/$unit.ys" > /dev/null ||
    { echo "synth: FAIL, chx_$unit did not synthesize, see $out/$unit.log"; exit 1; }
  echo "synth: chx_$unit has $(awk '$NF == "cells" {print $1; exit}' "$out/$unit.stat") cells"
}

# Synthesize the glue around the unit netlists, which stay black boxes
synthesize_glue() {
  echo "synth: synthesizing the glue of $top"
  {
    echo "read_rtlil $out/elab.il"
    for unit in "${units[@]}"; do
      while read -r module; do echo "chtype -map $module chx_${unit}_netlist"; done < "$out/$unit.modules"
      echo "read_verilog -lib $out/$unit.v"
    done
    echo "hierarchy -top $top"
    echo "synth -top $top"
    echo "dfflibmap -liberty $seq_lib"
    echo "abc -D $period -constr $out/abc.constr $liberty_args"
    echo "opt_clean -purge"
    echo "write_verilog -noattr $out/glue.v"
    echo "flatten"
    echo "tee -q -o $out/glue.stat stat $liberty_args"
  } > "$out/glue.ys"
  yosys -q -l "$out/glue.log" -s "$out/glue.ys" > /dev/null ||
    { echo "synth: FAIL, glue did not synthesize, see $out/glue.log"; exit 1; }
}

# Drive and load seen by ABC when it buffers and sizes
cat > "$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 2.0
CONSTR

# Build the netlists; a rerun of the glue and timing can reuse the unit netlists of an earlier run
if [ "$mode" = --reuse-units ]; then
  echo "synth: reusing the unit netlists in $out"
  for unit in "${units[@]}"; do
    [ -f "$out/$unit.v" ] && [ -f "$out/$unit.modules" ] && [ -f "$out/elab.il" ] ||
      { echo "synth: FAIL, no netlist of chx_$unit in $out"; exit 1; }
  done
else
  elaborate
  for unit in "${units[@]}"; do synthesize_unit "$unit"; done
fi
synthesize_glue

# Write one timing script for a netlist and its top. The reset tree is one unbuffered net before
# placement (over 17,000 loads at 8 ports), so paths from the reset synchronizer and recovery checks
# are left to layout, and only data pins are timed here.
sta_script() {
  local design=$1 netlists=$2 report=$3
  cat <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
foreach netlist {$netlists} { read_verilog \$netlist }
link_design $design
set sta_recovery_removal_checks_enabled 0
create_clock -name clk -period $period [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
set reset_sync [get_cells -quiet u_top/u_reset_sync/*]
if {[llength \$reset_sync] > 0} { set_false_path -from \$reset_sync }
report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout} > $report
report_wns >> $report
TCL
}

# Read the worst slack of a report, or nothing
worst_slack() {
  awk '/slack \((MET|VIOLATED)\)/ {print $1}' "$1" | sort -g | head -1
}

# Count the instances of each unit
declare -A unit_instances
for unit in "${units[@]}"; do
  unit_instances[$unit]=$(grep -c . "$out/$unit.modules")
done

# Time each unit netlist alone
status=0
netlists=""
total=0
printf '%-12s %9s %10s %13s\n' unit instances cells "worst slack"
for unit in "${units[@]}"; do
  netlists+=" $out/$unit.v"
  rm -f "$out/$unit.timing"
  sta_script "chx_${unit}_netlist" "$out/$unit.v" "$out/$unit.timing" > "$out/$unit.tcl"
  sta -no_init -no_splash -exit "$out/$unit.tcl" > "$out/$unit.sta.log" 2>&1 || true
  cells=$(awk '$NF == "cells" {print $1; exit}' "$out/$unit.stat")
  total=$((total + cells * unit_instances[$unit]))
  slack=$([ -f "$out/$unit.timing" ] && worst_slack "$out/$unit.timing" || true)
  printf '%-12s %9s %10s %13s\n' "$unit" "${unit_instances[$unit]}" "$cells" "${slack:-missing}"
  if [ -z "$slack" ]; then
    echo "synth: FAIL, no timing report for chx_$unit, see $out/$unit.sta.log"
    status=1
  elif awk -v w="$slack" 'BEGIN { exit !(w < 0) }'; then
    status=1
  fi
done

# Time the assembled build
echo "synth: timing the assembled $top"
rm -f "$out/top.timing"
sta_script "$top" "$netlists $out/glue.v" "$out/top.timing" > "$out/top.tcl"
sta -no_init -no_splash -exit "$out/top.tcl" > "$out/top.sta.log" 2>&1 || true
all_instances=0
for unit in "${units[@]}"; do all_instances=$((all_instances + unit_instances[$unit])); done
glue_cells=$(($(awk '$NF == "cells" {print $1; exit}' "$out/glue.stat") - all_instances))
total=$((total + glue_cells))
slack=$([ -f "$out/top.timing" ] && worst_slack "$out/top.timing" || true)
printf '%-12s %9s %10s %13s\n' glue 1 "$glue_cells" ""
printf '%-12s %9s %10s %13s\n' "$top" 1 "$total" "${slack:-missing}"
[ -n "$slack" ] || { echo "synth: FAIL, no timing report for the assembled $top, see $out/top.sta.log"; exit 1; }
grep -E "Startpoint|Endpoint" "$out/top.timing" | head -2
[ $status -eq 0 ] || { echo "synth: FAIL, a unit has negative slack or no report at $period ps"; exit 1; }
awk -v w="$slack" 'BEGIN { exit (w < 0) }' || { echo "synth: FAIL, $top worst slack $slack ps at $period ps"; exit 1; }
echo "synth: PASS, $top worst slack $slack ps at $period ps (synthesized, unplaced, ideal clock, data pins)"

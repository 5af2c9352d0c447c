#!/usr/bin/env bash
# Full-build synthesis and timing
# Usage: syn/synth.sh TOP OUT_DIR [--fresh] [--netlists-only] [--units "UNIT..."] [--reuse-from EARLIER_OUT_DIR]...
#   (TOP is chx_top_8p or chx_top_32p; --units builds and times only those units, without the assembly)
set -euo pipefail
export TMPDIR=/tmp

top=$1
out=$2
shift 2
fresh=0
netlists_only=0
only_units=""
reuse_dirs=()
while [ $# -gt 0 ]; do
  case $1 in
    --fresh) fresh=1; shift ;;
    --netlists-only) netlists_only=1; shift ;;
    --units) only_units=" $2 "; shift 2 ;;
    --reuse-from)
      if [ -d "$2" ]; then reuse_dirs+=("$(cd "$2" && pwd)"); else echo "synth: no earlier run in $2"; fi
      shift 2
      ;;
    *) echo "synth: FAIL, unknown option $1"; exit 1 ;;
  esac
done
period=${CHX_PERIOD_PS:-2083}
max_fanout=${CHX_MAX_FANOUT:-16}
repo=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Units, and split units that get their own netlist inside the unit that instantiates them. The
# auction is split per stage because the whole 32-port auction takes one Yosys process to about 12 GB.
units=(link_rx link_tx xbar slot_ctl fence csr req_track weight auction commit credit)
split_units=(${CHX_SYNTH_SPLIT_UNITS-xbar_output auction_value auction_min_tree auction_reduce auction_increment auction_assign})

# Load the ASAP7 libraries
source "$repo/syn/asap7_setup.sh"
yosys_version=$(yosys -V)

# Elaborate the build with its hierarchy, or take the elaboration of the same sources from this
# folder or an earlier run. At 32 ports an elaboration takes several minutes on a loaded machine.
elaborate() {
  local files key folder
  files=$(python3 -c "import sys; sys.path.insert(0, '$repo/dv'); from tb.runner import read_filelist; print(' '.join(str(p) for p in read_filelist('rtl/chx.f')))")
  key=$({
    echo "$top $yosys_version"
    (cd "$repo" && find rtl -type f | LC_ALL=C sort | xargs sha256sum)
  } | sha256sum | cut -d' ' -f1)
  for folder in "$out" "${reuse_dirs[@]}"; do
    if [ -s "$folder/elab.il" ] && [ "$(cat "$folder/elab.key" 2> /dev/null)" = "$key" ]; then
      if [ "$folder" != "$out" ]; then
        cp -p "$folder/elab.il" "$folder/elab.log" "$out/"
        echo "$key" > "$out/elab.key"
      fi
      echo "synth: $top elaboration of the same sources taken from $folder"
      return 0
    fi
  done
  echo "synth: elaborating $top"
  rm -f "$out/elab.il" "$out/elab.key"
  (cd "$repo" && yosys -q -l "$out/elab.log" -p "
    read_slang --keep-hierarchy --top $top $files
    hierarchy -check -top $top
    write_rtlil $out/elab.il
  ") > /dev/null || { echo "synth: FAIL, elaboration stopped, see $out/elab.log"; exit 1; }
  echo "$key" > "$out/elab.key"
}

# Plan the units of an elaborated design: one line per unit, contained units first, giving its
# instance count, first instance, RTL digest and the units inside it. The digest covers the unit's
# module tree with source locations dropped and Yosys's numbered names renumbered in order, so it
# changes only when the elaborated logic does. With a folder, each unit's instances go to UNIT.modules.
unit_plan() {
  python3 - "$1" "${units[*]}" "${split_units[*]}" "${2:-}" <<'PY'
import hashlib
import re
import sys
from pathlib import Path

elab, required, optional, folder = sys.argv[1], sys.argv[2].split(), sys.argv[3].split(), sys.argv[4]

# Read the modules, dropping source locations
modules = {}
attributes = []
name = None
with open(elab) as text:
    for line in text:
        if name is None:
            if line.startswith("module "):
                name = line.split()[1].lstrip("\\")
                modules[name] = [a for a in attributes if not a.startswith("attribute \\src ")]
                attributes = []
            elif line.startswith("attribute "):
                attributes.append(line)
            else:
                attributes = []
        elif line == "end\n":
            name = None
        elif not line.lstrip().startswith("attribute \\src "):
            modules[name].append(line)

# Find the module instances of each module
children = {}
for module, body in modules.items():
    children[module] = set()
    for line in body:
        fields = line.split()
        if len(fields) >= 3 and fields[0] == "cell" and fields[1].lstrip("\\") in modules:
            children[module].add(fields[1].lstrip("\\"))

# Digest a module tree
digests = {}


def digest(module):
    if module not in digests:
        # Rank the numbers of private names, which shift with every module elaborated before this one
        private = re.compile(r"(?<!\S)\$\S*")
        numbers = sorted({int(n) for name in private.findall("".join(modules[module])) for n in re.findall(r"\$(\d+)", name)})
        rank = {str(n): str(i) for i, n in enumerate(numbers)}

        def renumber(match):
            return re.sub(r"\$(\d+)", lambda number: "$#" + rank[str(int(number.group(1)))], match.group(0))

        # Group the statements, so that the order Yosys writes them in does not count
        statements = []
        attributes = []
        for line in modules[module]:
            fields = line.split()
            if len(fields) >= 3 and fields[0] == "cell" and fields[1].lstrip("\\") in modules:
                line = line.replace(fields[1], "<" + digest(fields[1].lstrip("\\")) + ">", 1)
            line = private.sub(renumber, line)
            if len(line) - len(line.lstrip(" ")) != 2 or fields == ["end"]:
                statements[-1].append(line)
            elif fields[0] == "attribute":
                attributes.append(line)
            else:
                statements.append(attributes + [line])
                attributes = []
        text = "".join(sorted("".join(statement) for statement in statements))
        digests[module] = hashlib.sha256(text.encode()).hexdigest()
    return digests[module]


def below(module):
    found = set()
    stack = [module]
    while stack:
        for child in children[stack.pop()]:
            if child not in found:
                found.add(child)
                stack.append(child)
    return found


# Check that every instance of a unit can share one netlist
instances = {}
for unit in required + optional:
    names = sorted(m for m in modules if m.startswith(f"chx_{unit}$"))
    if not names:
        if unit in required:
            sys.exit(f"synth: FAIL, no chx_{unit} instance in {elab}")
        continue
    if len({digest(m) for m in names}) != 1:
        sys.exit(f"synth: FAIL, the instances of chx_{unit} differ, so they cannot share one netlist")
    instances[unit] = names

# Order the units so that contained units come first
inside = {}
for unit, names in instances.items():
    tree = below(names[0])
    inside[unit] = [other for other in instances if other != unit and tree & set(instances[other])]
ordered = []
while len(ordered) < len(instances):
    for unit in instances:
        if unit not in ordered and all(other in ordered for other in inside[unit]):
            ordered.append(unit)
            break
    else:
        sys.exit("synth: FAIL, units contain each other")

for unit in ordered:
    names = instances[unit]
    if folder:
        Path(folder, f"{unit}.modules").write_text("".join(m + "\n" for m in names))
    print(unit, len(names), names[0], digest(names[0]), ",".join(inside[unit]) or "-")
PY
}

# Key of a unit netlist: its RTL digest, its script with folder and module names taken out, the
# ABC constraints and the Yosys version
unit_key() {
  local digest=$1 script=$2 folder=$3 constraints=$4 version=$5
  {
    echo "$digest"
    sed -e "s#$folder#OUT#g" -E -e 's#chx_[A-Za-z0-9_]+\$[^ ]+#MODULE#g' "$script"
    cat "$constraints"
    echo "$version"
  } | sha256sum | cut -d' ' -f1
}

# True when a folder holds a finished netlist of a unit
netlist_complete() {
  local folder=$1 unit=$2
  [ -s "$folder/$unit.v" ] && [ -s "$folder/$unit.stat" ] && [ -f "$folder/$unit.log" ] &&
    grep -q "^End of script" "$folder/$unit.log"
}

# Write the synthesis script of a unit, flat inside the unit, with the units inside it as black boxes
unit_script() {
  local unit=$1 module=$2 contained=$3 inner
  echo "read_rtlil $out/elab.il"
  if [ "$contained" != - ]; then
    for inner in ${contained//,/ }; do
      while read -r instance; do echo "chtype -map $instance chx_${inner}_netlist"; done < "$out/$inner.modules"
      echo "read_verilog -lib $out/$inner.ports.v"
    done
  fi
  cat <<YS
hierarchy -top $module
synth -flatten -top $module
dfflibmap -liberty $seq_lib
abc -D $period -constr $out/abc.constr $liberty_args
opt_clean -purge
rename -top chx_${unit}_netlist
tee -q -o $out/$unit.stat stat $liberty_args
write_verilog -noattr $out/$unit.v
YS
}

# Take a unit netlist from this folder or an earlier run when its key matches, or say why not
reuse_unit() {
  local unit=$1 key=$2 folder earlier_key earlier_digest plan
  if [ -f "$out/$unit.hash" ] && [ "$(cat "$out/$unit.hash")" = "$key" ] && netlist_complete "$out" "$unit"; then
    echo "this folder"
    return 0
  fi
  for folder in "${reuse_dirs[@]}"; do
    netlist_complete "$folder" "$unit" && [ -f "$folder/$unit.ys" ] && [ -f "$folder/abc.constr" ] || continue
    if [ -f "$folder/$unit.hash" ] && [ "$(cat "$folder/$unit.hash")" = "$key" ]; then
      :
    elif [ -f "$folder/elab.il" ] && [ "$folder/$unit.v" -nt "$folder/elab.il" ]; then
      # Digest the earlier run from its own elaboration, once. A netlist older than that
      # elaboration belongs to RTL before it and is never taken this way.
      plan="$out/reuse.$(echo "$folder" | sha256sum | cut -c1-12).plan"
      [ -f "$plan" ] || unit_plan "$folder/elab.il" > "$plan" 2> /dev/null || : > "$plan"
      earlier_digest=$(awk -v u="$unit" '$1 == u {print $4}' "$plan")
      [ -n "$earlier_digest" ] || continue
      earlier_key=$(unit_key "$earlier_digest" "$folder/$unit.ys" "$folder" "$folder/abc.constr" \
        "$(grep '^Yosys [0-9]' "$folder/$unit.log" | tail -1)")
      [ "$earlier_key" = "$key" ] || continue
    else
      continue
    fi
    for file in v stat log; do cp "$folder/$unit.$file" "$out/$unit.$file"; done
    echo "$key" > "$out/$unit.hash"
    echo "$folder"
    return 0
  done
  return 1
}

# Write the ports of a unit netlist alone, which is all that the units around it read
write_ports() {
  local unit=$1
  awk 'header { print; if (/\);[[:space:]]*$/) header = 0; next }
       /^module / { print; header = !/\);[[:space:]]*$/; next }
       /^[[:space:]]*(input|output|inout)[[:space:]]/ { print }
       /^endmodule/ { print; exit }' "$out/$unit.v" > "$out/$unit.ports.v"
  grep -q "^endmodule" "$out/$unit.ports.v" ||
    { echo "synth: FAIL, no module found in $out/$unit.v"; exit 1; }
}

# Synthesize one instance of a unit; every instance of a unit is the same
synthesize_unit() {
  local unit=$1 count=$2 module=$3 digest=$4 contained=$5 key source
  unit_script "$unit" "$module" "$contained" > "$out/$unit.ys.next"
  key=$(unit_key "$digest" "$out/$unit.ys.next" "$out" "$out/abc.constr" "$yosys_version")
  if [ $fresh -eq 0 ] && source=$(reuse_unit "$unit" "$key"); then
    mv "$out/$unit.ys.next" "$out/$unit.ys"
    unit_source[$unit]=reused
    write_ports "$unit"
    echo "synth: chx_$unit unchanged, netlist taken from $source"
    return 0
  fi
  mv "$out/$unit.ys.next" "$out/$unit.ys"
  rm -f "$out/$unit.hash" "$out/$unit.v" "$out/$unit.stat"
  echo "synth: synthesizing chx_$unit ($count instances)"
  yosys -q -l "$out/$unit.log" -s "$out/$unit.ys" > /dev/null ||
    { echo "synth: FAIL, chx_$unit did not synthesize, see $out/$unit.log"; exit 1; }
  echo "$key" > "$out/$unit.hash"
  unit_source[$unit]=synthesized
  write_ports "$unit"
  echo "synth: chx_$unit has $(own_cells "$out/$unit.stat") cells"
}

# Synthesize the glue around the unit netlists, which stay black boxes
synthesize_glue() {
  echo "synth: synthesizing the glue of $top"
  {
    echo "read_rtlil $out/elab.il"
    for unit in "${planned[@]}"; do
      while read -r module; do echo "chtype -map $module chx_${unit}_netlist"; done < "$out/$unit.modules"
      echo "read_verilog -lib $out/$unit.ports.v"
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

# Count the cells of a netlist without the unit black boxes and Yosys scope markers
own_cells() {
  awk '$NF == "cells" && !total {total = $1; next}
       total && ($NF ~ /^\$/ || $NF ~ /^chx_.*_netlist$/) {inner += $1}
       END {print total - inner}' "$1"
}

# Drive and load seen by ABC when it buffers and sizes
cat > "$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 2.0
CONSTR

# Plan the units of this elaboration
elaborate
unit_plan "$out/elab.il" "$out" > "$out/units.plan"
planned=()
declare -A unit_instances unit_module unit_digest unit_contains unit_source
while read -r unit count module digest contained; do
  planned+=("$unit")
  unit_instances[$unit]=$count
  unit_module[$unit]=$module
  unit_digest[$unit]=$digest
  unit_contains[$unit]=$contained
done < "$out/units.plan"
for unit in "${split_units[@]}"; do
  [ -n "${unit_instances[$unit]:-}" ] || echo "synth: no chx_$unit in $top, so it stays inside its unit"
done

# Build the unit netlists, reusing those whose RTL and script are unchanged
for unit in "${planned[@]}"; do
  [ -z "$only_units" ] || [[ $only_units == *" $unit "* ]] || continue
  synthesize_unit "$unit" "${unit_instances[$unit]}" "${unit_module[$unit]}" "${unit_digest[$unit]}" \
    "${unit_contains[$unit]}"
done
if [ -n "$only_units" ] && [ $netlists_only -eq 1 ]; then
  echo "synth: netlists of${only_units% } written, not timed (--netlists-only)"
  exit 0
fi
[ -n "$only_units" ] || synthesize_glue
if [ $netlists_only -eq 1 ]; then
  echo "synth: netlists of $top written, not timed (--netlists-only)"
  exit 0
fi

# Write the clock and delays of a netlist. The reset tree is one unbuffered net before placement
# (over 17,000 loads at 8 ports), so paths from the reset synchronizer and recovery checks are left
# to layout, and only data pins are timed here.
sta_constraints() {
  cat <<TCL
set sta_recovery_removal_checks_enabled 0
create_clock -name clk -period $period [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
set reset_sync [get_cells -quiet u_top/u_reset_sync/*]
if {[llength \$reset_sync] > 0} { set_false_path -from \$reset_sync }
TCL
}

# Read the libraries, the timing models of inner units and one netlist into OpenROAD
read_design() {
  local design=$1 netlist=$2 models=$3
  cat <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
foreach model {$models} { read_liberty \$model.lib }
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach model {$models} { read_lef \$model.lef }
read_verilog $netlist
link_design $design
set block [ord::get_db_block]
TCL
  sta_constraints
}

# Buffer the open nets with buffers only, write the result and list what was added and resized.
# The netlist is timed again in a fresh OpenSTA, because the delays OpenROAD reports after a repair
# that follows buffer_ports differ from those of the same netlist read anew.
repair_nets() {
  local tag=$1 netlist=$2 buffers=$3
  cat <<TCL
set last_id 0
foreach inst [\$block getInsts] {
  set master([\$inst getId]) [[\$inst getMaster] getName]
  if {[\$inst getId] > \$last_id} { set last_id [\$inst getId] }
}
foreach cell [get_lib_cells */*] {
  if {![string match BUF* [get_name \$cell]] && ![string match HB* [get_name \$cell]]} { set_dont_use \$cell }
}
set_max_fanout $max_fanout [current_design]
TCL
  [ "$tag" = unit ] && echo "buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R"
  cat <<TCL
repair_design -pre_placement -verbose

# List the cells added and resized
set list [open $buffers w]
set added 0
set resized 0
foreach inst [\$block getInsts] {
  if {[\$inst getId] <= \$last_id} {
    if {\$master([\$inst getId]) ne [[\$inst getMaster] getName]} {
      puts "$tag: resized [\$inst getName] from \$master([\$inst getId]) to [[\$inst getMaster] getName]"
      incr resized
    }
  } else {
    puts \$list "[\$inst getName] [[\$inst getMaster] getName]"
    incr added
  }
}
close \$list
puts "$tag: \$added cells added, \$resized cells resized"
write_verilog $netlist
puts "$tag: netlist written"
TCL
}

# Write the OpenROAD script of one unit netlist, with the units directly inside it as timing models.
# It times the unit alone with ideal ports, then buffers every port and the nets to the inner models
# as a chip flow does when it closes a block. Nets inside the netlist are held, and the clock and
# reset stay unbuffered.
unit_buffer_script() {
  local unit=$1 models=$2
  read_design "chx_${unit}_netlist" "$out/$unit.v" "$models"
  cat <<TCL
report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout} > $out/$unit.timing
report_wns >> $out/$unit.timing

# Hold nets that reach neither a port nor an inner unit
set held 0
set open 0
foreach net [\$block getNets] {
  set boundary [llength [\$net getBTerms]]
  foreach iterm [\$net getITerms] {
    if {[string match chx_*_netlist [[[\$iterm getInst] getMaster] getName]]} { set boundary 1 }
  }
  if {\$boundary == 0 || [\$net getName] in {clk rst_n}} {
    \$net setDoNotTouch 1
    incr held
  } else {
    incr open
  }
}
puts "unit: \$held nets held, \$open nets on ports and inner units"
TCL
  repair_nets unit "$out/$unit.buffered.v" "$out/$unit.buffers"
}

# Write the OpenSTA script that times a buffered netlist and, for a unit, writes its timing model
model_script() {
  local design=$1 netlist=$2 models=$3 report=$4 model=${5:-}
  cat <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
foreach model {$models} { read_liberty \$model.lib }
read_verilog $netlist
link_design $design
TCL
  sta_constraints
  cat <<TCL
report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout} > $report
report_wns >> $report
TCL
  [ -z "$model" ] || cat <<TCL
write_timing_model -library_name ${design}_model -cell_name $design $model.lib
puts "model: written"
TCL
}

# Write a LEF abstract of a timing model, so that OpenROAD can hold the unit as one block
model_lef() {
  python3 - "$1.lib" "$1.lef" <<'PY'
import re
import sys
from pathlib import Path

text = Path(sys.argv[1]).read_text()
cell = re.search(r'^\s*cell\s*\("?([^")]+)"?\)', text, re.MULTILINE)
pins = re.findall(r'pin\("([^"]+)"\)\s*\{\s*direction\s*:\s*(\w+)', text)
if not cell or not pins:
    sys.exit(f"synth: FAIL, no cell or no pins in the timing model {sys.argv[1]}")
lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', f"MACRO {cell.group(1)}", "  CLASS BLOCK ;",
         "  ORIGIN 0 0 ;", "  SIZE 10.8 BY 10.8 ;"]
for name, direction in pins:
    lines += [f"  PIN {name}", f"    DIRECTION {direction.upper()} ;", "    USE SIGNAL ;", "    PORT",
              "      LAYER M4 ;", "        RECT 0 0 0.024 0.024 ;", "    END", f"  END {name}"]
lines += [f"END {cell.group(1)}", "END LIBRARY"]
Path(sys.argv[2]).write_text("\n".join(lines) + "\n")
PY
}

# Write the OpenROAD script that buffers the glue between the timing models of the units
assembly_script() {
  local models=$1
  read_design "$top" "$out/glue.v" "$models"
  echo 'puts "assembly: [llength [$block getNets]] nets between units"'
  repair_nets assembly "$out/top.buffered.v" "$out/top.buffers"
}

# Read the worst slack of a report, or nothing
worst_slack() {
  awk '/slack \((MET|VIOLATED)\)/ {print $1}' "$1" | sort -g | head -1
}

# Read the added and resized counts of a repair from its log, or fail
repair_counts() {
  local log=$1 tag=$2 buffers=$3 netlist=$4 counts inserted
  counts=$(awk -v t="$tag:" '$1 == t && $3 == "cells" && $4 == "added," {print $2, $5}' "$log")
  inserted=$(sed -nE 's/.*RSZ-00(27|28|38)\] Inserted ([0-9]+) .*/\2/p' "$log" | awk '{n += $1} END {print n + 0}')
  if [ -z "$counts" ] || [ ! -f "$buffers" ] || [ ! -s "$netlist" ] || ! grep -q "^$tag: netlist written" "$log"; then
    echo "synth: FAIL, the $tag buffering did not finish, see $log" >&2
    return 1
  fi
  set -- $counts
  if [ "$1" -ne "$inserted" ]; then
    echo "synth: FAIL, the repair reports $inserted buffers but $1 cells were added, see $buffers" >&2
    return 1
  fi
  if awk '$2 !~ /^(BUF|HB[0-9])/' "$buffers" | grep -q .; then
    echo "synth: FAIL, the repair added cells that are not buffers, see $buffers" >&2
    return 1
  fi
  echo "$1 $2"
}

echo "synth: each unit is timed alone with ideal ports (no input drive, no output load), then with a buffer"
echo "synth: on every port and the nets to its inner units repaired (max fanout $max_fanout); units inside a"
echo "synth: unit are timing models written from their own buffered netlists"

# Time one unit netlist, buffer its ports and write its timing model
time_unit() {
  local unit=$1 models=$2 counts
  unit_buffer_script "$unit" "$models" > "$out/$unit.tcl"
  openroad -no_init -no_splash -exit "$out/$unit.tcl" > "$out/$unit.sta.log" 2>&1 || true
  counts=$(repair_counts "$out/$unit.sta.log" unit "$out/$unit.buffers" "$out/$unit.buffered.v" 2> "$out/$unit.fail") ||
    { echo "synth: chx_$unit stopped before its ports were buffered"; return 0; }
  model_script "chx_${unit}_netlist" "$out/$unit.buffered.v" "$models" "$out/$unit.ports.timing" \
    "$out/$unit.model" > "$out/$unit.model.tcl"
  sta -no_init -no_splash -exit "$out/$unit.model.tcl" > "$out/$unit.model.log" 2>&1 || true
  if grep -q "^model: written" "$out/$unit.model.log" && [ -s "$out/$unit.model.lib" ]; then
    model_lef "$out/$unit.model" 2>> "$out/$unit.fail" || rm -f "$out/$unit.model.lef"
  fi
  echo "$counts" > "$out/$unit.counts"
  echo "synth: chx_$unit timed, worst slack $(worst_slack "$out/$unit.timing") ps alone and" \
    "$(worst_slack "$out/$unit.ports.timing" 2> /dev/null) ps with its ports buffered"
}

# Time the units, several at once, and each unit only once the units inside it have their models
jobs=${CHX_SYNTH_JOBS:-1}
declare -A unit_models
for unit in "${planned[@]}"; do
  [ -z "$only_units" ] || [[ $only_units == *" $unit "* ]] || continue
  models=""
  if [ "${unit_contains[$unit]}" != - ]; then
    wait
    for inner in ${unit_contains[$unit]//,/ }; do
      # Read only the units directly inside this one, as deeper ones are inside their models
      direct=1
      for other in ${unit_contains[$unit]//,/ }; do
        [[ ",${unit_contains[$other]}," == *",$inner,"* ]] && direct=0
      done
      [ $direct -eq 0 ] || models+=" $out/$inner.model"
    done
  fi
  unit_models[$unit]=$models
  rm -f "$out/$unit".{timing,ports.timing,buffers,buffered.v,model.lib,model.lef,counts,fail}
  echo "synth: timing chx_$unit"
  time_unit "$unit" "$models" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
done
wait

# Report each unit; a unit without both reports, its buffer counts or its model fails the run
status=0
no_model=0
total=0
printf '%-18s %9s %10s %13s %15s %8s  %s\n' unit instances cells alone "ports buffered" buffers netlist
for unit in "${planned[@]}"; do
  [ -z "$only_units" ] || [[ $only_units == *" $unit "* ]] || continue
  cells=$(own_cells "$out/$unit.stat")
  alone=$([ -f "$out/$unit.timing" ] && worst_slack "$out/$unit.timing" || true)
  buffered=$([ -f "$out/$unit.ports.timing" ] && worst_slack "$out/$unit.ports.timing" || true)
  counts=$(cat "$out/$unit.counts" 2> /dev/null || true)
  set -- ${counts:-0 0}
  total=$((total + (cells + $1) * unit_instances[$unit]))
  printf '%-18s %9s %10s %13s %15s %8s  %s\n' "$unit" "${unit_instances[$unit]}" "$cells" "${alone:-missing}" \
    "${buffered:-missing}" "${counts:+$1}" "${unit_source[$unit]}"
  [ "$2" -eq 0 ] || sed -n 's/^unit: resized /synth:   resized /p' "$out/$unit.sta.log"
  [ ! -s "$out/$unit.fail" ] || cat "$out/$unit.fail"
  if [ -z "$counts" ]; then
    echo "synth: FAIL, the port buffering of chx_$unit did not finish, see $out/$unit.sta.log"
    status=1
  elif [ -z "$alone" ] || [ -z "$buffered" ]; then
    echo "synth: FAIL, no timing report for chx_$unit, see $out/$unit.sta.log and $out/$unit.model.log"
    status=1
  elif awk -v a="$alone" -v b="$buffered" 'BEGIN { exit !(a < 0 || b < 0) }'; then
    status=1
  fi
  if [ ! -s "$out/$unit.model.lef" ]; then
    echo "synth: FAIL, no timing model of chx_$unit, see $out/$unit.model.log"
    no_model=1
  fi
done
[ $no_model -eq 0 ] || exit 1
if [ -n "$only_units" ]; then
  [ $status -eq 0 ] || { echo "synth: FAIL, a unit has negative slack or no report at $period ps"; exit 1; }
  echo "synth: PASS,${only_units% } timed alone at $period ps, the assembly not timed (--units)"
  exit 0
fi

# Find the units that the glue instances
top_units=()
for unit in "${planned[@]}"; do
  inside=0
  for other in "${planned[@]}"; do
    [[ ",${unit_contains[$other]}," == *",$unit,"* ]] && inside=1
  done
  [ $inside -eq 1 ] || top_units+=("$unit")
done
models=""
for unit in "${top_units[@]}"; do models+=" $out/$unit.model"; done

# Buffer the glue between the unit models and time it
echo "synth: timing the paths between the units of $top through their timing models and the buffered glue"
echo "synth: not timed: wires, placement, clock skew, reset and recovery paths and hold, and a model's"
echo "synth: setup and delay from an input pin do not follow the slew at that pin"
rm -f "$out/top.timing" "$out/top.buffers" "$out/top.buffered.v"
assembly_script "$models" > "$out/top.tcl"
openroad -no_init -no_splash -exit "$out/top.tcl" > "$out/top.sta.log" 2>&1 || true
counts=$(repair_counts "$out/top.sta.log" assembly "$out/top.buffers" "$out/top.buffered.v") || exit 1
model_script "$top" "$out/top.buffered.v" "$models" "$out/top.timing" > "$out/top.model.tcl"
sta -no_init -no_splash -exit "$out/top.model.tcl" > "$out/top.model.log" 2>&1 || true
glue_cells=$(own_cells "$out/glue.stat")
set -- $counts
echo "synth: $1 buffers inserted on nets between units, $2 cells resized"
sed -n 's/^assembly: resized /synth:   resized /p' "$out/top.sta.log"
awk '{print $2}' "$out/top.buffers" | sort | uniq -c | awk '{printf "synth:   %s %s\n", $1, $2}'
total=$((total + glue_cells + $1))
between=$([ -f "$out/top.timing" ] && worst_slack "$out/top.timing" || true)
[ -n "$between" ] || { echo "synth: FAIL, no timing report for the assembled $top, see $out/top.model.log"; exit 1; }

# Take the worst of every unit with its port buffers and the paths between units
worst=$between
where="between units"
report=$out/top.timing
for unit in "${planned[@]}"; do
  slack=$(worst_slack "$out/$unit.ports.timing" || true)
  if [ -n "$slack" ] && awk -v s="$slack" -v w="$worst" 'BEGIN { exit !(s < w) }'; then
    worst=$slack
    where="inside chx_$unit"
    report=$out/$unit.ports.timing
  fi
done
printf '%-18s %9s %10s %13s\n' glue 1 "$glue_cells" "$between"
printf '%-18s %9s %10s %13s\n' buffers 1 "$1" ""
printf '%-18s %9s %10s %13s\n' "$top" 1 "$total" "$worst"
echo "synth: worst path $where"
grep -E "^(Startpoint|Endpoint)" "$report" | head -2
[ $status -eq 0 ] || { echo "synth: FAIL, a unit has negative slack or no report at $period ps"; exit 1; }
awk -v w="$worst" 'BEGIN { exit (w < 0) }' || { echo "synth: FAIL, $top worst slack $worst ps at $period ps"; exit 1; }
echo "synth: PASS, $top worst slack $worst ps at $period ps (synthesized, ports and nets between units buffered, unplaced, ideal clock, data pins)"

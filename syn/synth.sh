#!/usr/bin/env bash
# Full-build synthesis and timing
# Usage: syn/synth.sh TOP OUT_DIR [--fresh] [--netlists-only] [--reuse-from EARLIER_OUT_DIR]...   (TOP is chx_top_8p or chx_top_32p)
set -euo pipefail
export TMPDIR=/tmp

top=$1
out=$2
shift 2
fresh=0
netlists_only=0
reuse_dirs=()
while [ $# -gt 0 ]; do
  case $1 in
    --fresh) fresh=1; shift ;;
    --netlists-only) netlists_only=1; shift ;;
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

# Units, and split units that get their own netlist inside the unit that instantiates them
units=(link_rx link_tx xbar slot_ctl fence csr req_track weight auction commit credit)
split_units=(${CHX_SYNTH_SPLIT_UNITS-xbar_output})

# Load the ASAP7 libraries
source "$repo/syn/asap7_setup.sh"
yosys_version=$(yosys -V)

# Elaborate the build with its hierarchy
elaborate() {
  local files
  files=$(python3 -c "import sys; sys.path.insert(0, '$repo/dv'); from tb.runner import read_filelist; print(' '.join(str(p) for p in read_filelist('rtl/chx.f')))")
  echo "synth: elaborating $top"
  rm -f "$out/elab.il"
  (cd "$repo" && yosys -q -l "$out/elab.log" -p "
    read_slang --keep-hierarchy --top $top $files
    hierarchy -check -top $top
    write_rtlil $out/elab.il
  ") > /dev/null || { echo "synth: FAIL, elaboration stopped, see $out/elab.log"; exit 1; }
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
      echo "read_verilog -lib $out/$inner.v"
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

# Synthesize one instance of a unit; every instance of a unit is the same
synthesize_unit() {
  local unit=$1 count=$2 module=$3 digest=$4 contained=$5 key source
  unit_script "$unit" "$module" "$contained" > "$out/$unit.ys.next"
  key=$(unit_key "$digest" "$out/$unit.ys.next" "$out" "$out/abc.constr" "$yosys_version")
  if [ $fresh -eq 0 ] && source=$(reuse_unit "$unit" "$key"); then
    mv "$out/$unit.ys.next" "$out/$unit.ys"
    unit_source[$unit]=reused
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
  echo "synth: chx_$unit has $(own_cells "$out/$unit.stat") cells"
}

# Synthesize the glue around the unit netlists, which stay black boxes
synthesize_glue() {
  echo "synth: synthesizing the glue of $top"
  {
    echo "read_rtlil $out/elab.il"
    for unit in "${planned[@]}"; do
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
  synthesize_unit "$unit" "${unit_instances[$unit]}" "${unit_module[$unit]}" "${unit_digest[$unit]}" \
    "${unit_contains[$unit]}"
done
synthesize_glue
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

# Write one OpenSTA script for a netlist and its top
sta_script() {
  local design=$1 netlists=$2 report=$3
  cat <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
foreach netlist {$netlists} { read_verilog \$netlist }
link_design $design
TCL
  sta_constraints
  cat <<TCL
report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout} > $report
report_wns >> $report
TCL
}

# Write the OpenROAD script that buffers and times the assembled build. Nets between unit netlists
# are top-level nets, which a chip flow buffers at assembly, so only they are opened to
# repair_design. Every net inside one unit netlist is held, and only buffers may be used, so a
# driver of a net between units can at most be swapped for a stronger buffer.
assembly_script() {
  local netlists=$1 report=$2 buffers=$3
  cat <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach netlist {$netlists} { read_verilog \$netlist }
link_design $top
set block [ord::get_db_block]

# Hold nets whose pins all sit in one scope
set held 0
set open 0
set scopes [dict create]
foreach net [\$block getNets] {
  set net_scopes [dict create]
  foreach iterm [\$net getITerms] {
    set name [[\$iterm getInst] getName]
    dict set net_scopes [string range \$name 0 [string last / \$name]] 1
  }
  set scopes [dict merge \$scopes \$net_scopes]
  if {[llength [\$net getBTerms]] == 0 && [dict size \$net_scopes] < 2} {
    \$net setDoNotTouch 1
    incr held
  } else {
    incr open
  }
}
puts "assembly: [dict size \$scopes] scopes, \$held nets held inside them, \$open nets between them"

# Note every existing cell, and leave only buffers to the repair
set last_id 0
foreach inst [\$block getInsts] {
  set master([\$inst getId]) [[\$inst getMaster] getName]
  if {[\$inst getId] > \$last_id} { set last_id [\$inst getId] }
}
puts "assembly: [array size master] cells before the repair"
foreach cell [get_lib_cells */*] {
  if {![string match BUF* [get_name \$cell]] && ![string match HB* [get_name \$cell]]} { set_dont_use \$cell }
}
TCL
  sta_constraints
  cat <<TCL
set_max_fanout $max_fanout [current_design]

# Buffer the nets between units
repair_design -pre_placement -verbose

# List the buffers inserted and the cells resized
set list [open $buffers w]
set added 0
set resized 0
foreach inst [\$block getInsts] {
  if {[\$inst getId] <= \$last_id} {
    if {\$master([\$inst getId]) ne [[\$inst getMaster] getName]} {
      puts "assembly: resized [\$inst getName] from \$master([\$inst getId]) to [[\$inst getMaster] getName]"
      incr resized
    }
  } else {
    set nets {}
    foreach iterm [\$inst getITerms] {
      if {[\$iterm isOutputSignal]} { lappend nets [[\$iterm getNet] getName] }
    }
    puts \$list "[\$inst getName] [[\$inst getMaster] getName] \$nets"
    incr added
  }
}
close \$list
puts "assembly: \$added cells added, \$resized cells resized"

report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout} > $report
report_wns >> $report
TCL
}

# Read the worst slack of a report, or nothing
worst_slack() {
  awk '/slack \((MET|VIOLATED)\)/ {print $1}' "$1" | sort -g | head -1
}

# Time each unit netlist alone, with the netlists of the units inside it
status=0
netlists=""
total=0
printf '%-14s %9s %10s %13s  %s\n' unit instances cells "worst slack" netlist
for unit in "${planned[@]}"; do
  netlists+=" $out/$unit.v"
  unit_netlists="$out/$unit.v"
  if [ "${unit_contains[$unit]}" != - ]; then
    for inner in ${unit_contains[$unit]//,/ }; do unit_netlists+=" $out/$inner.v"; done
  fi
  rm -f "$out/$unit.timing"
  sta_script "chx_${unit}_netlist" "$unit_netlists" "$out/$unit.timing" > "$out/$unit.tcl"
  sta -no_init -no_splash -exit "$out/$unit.tcl" > "$out/$unit.sta.log" 2>&1 || true
  cells=$(own_cells "$out/$unit.stat")
  total=$((total + cells * unit_instances[$unit]))
  slack=$([ -f "$out/$unit.timing" ] && worst_slack "$out/$unit.timing" || true)
  printf '%-14s %9s %10s %13s  %s\n' "$unit" "${unit_instances[$unit]}" "$cells" "${slack:-missing}" \
    "${unit_source[$unit]}"
  if [ -z "$slack" ]; then
    echo "synth: FAIL, no timing report for chx_$unit, see $out/$unit.sta.log"
    status=1
  elif awk -v w="$slack" 'BEGIN { exit !(w < 0) }'; then
    status=1
  fi
done

# Buffer and time the assembled build
echo "synth: timing the assembled $top after buffering the nets between unit netlists (max fanout $max_fanout)"
rm -f "$out/top.timing" "$out/top.buffers"
assembly_script "$netlists $out/glue.v" "$out/top.timing" "$out/top.buffers" > "$out/top.tcl"
openroad -no_init -no_splash -exit "$out/top.tcl" > "$out/top.sta.log" 2>&1 || true
glue_cells=$(own_cells "$out/glue.stat")
total=$((total + glue_cells))

# Read what the repair did; a line that is missing or unread fails the run
scopes_line=$(grep "^assembly: .* scopes, .* nets held inside them, .* nets between them$" "$out/top.sta.log" || true)
added=$(awk '/^assembly: [0-9]+ cells added, [0-9]+ cells resized$/ {print $2}' "$out/top.sta.log")
resized=$(awk '/^assembly: [0-9]+ cells added, [0-9]+ cells resized$/ {print $5}' "$out/top.sta.log")
inserted=$(sed -nE 's/.*RSZ-0038\] Inserted ([0-9]+) buffers in ([0-9]+) nets\./\1 \2/p' "$out/top.sta.log")
if [ -z "$scopes_line" ] || [ -z "$added" ] || [ ! -f "$out/top.buffers" ]; then
  echo "synth: FAIL, the buffering of the assembled $top did not finish, see $out/top.sta.log"
  exit 1
fi
echo "synth: ${scopes_line#assembly: }"
if [ "$added" -gt 0 ] && [ -z "$inserted" ]; then
  echo "synth: FAIL, $added cells were added but the repair's buffer count was not found, see $out/top.sta.log"
  exit 1
fi
set -- ${inserted:-0 0}
[ "$1" -eq "$added" ] ||
  { echo "synth: FAIL, the repair reports $1 buffers but $added cells were added, see $out/top.buffers"; exit 1; }
if awk '$2 !~ /^(BUF|HB[0-9])/' "$out/top.buffers" | grep -q .; then
  echo "synth: FAIL, the repair added cells that are not buffers, see $out/top.buffers"
  exit 1
fi
echo "synth: $1 buffers inserted on $2 nets between unit netlists, $resized cells of the unit netlists resized"
sed -n 's/^assembly: resized /synth:   resized /p' "$out/top.sta.log"
awk '{print $2}' "$out/top.buffers" | sort | uniq -c | awk '{printf "synth:   %s %s\n", $1, $2}'
total=$((total + added))

slack=$([ -f "$out/top.timing" ] && worst_slack "$out/top.timing" || true)
printf '%-14s %9s %10s %13s\n' glue 1 "$glue_cells" ""
printf '%-14s %9s %10s %13s\n' buffers 1 "$added" ""
printf '%-14s %9s %10s %13s\n' "$top" 1 "$total" "${slack:-missing}"
[ -n "$slack" ] || { echo "synth: FAIL, no timing report for the assembled $top, see $out/top.sta.log"; exit 1; }
grep -E "Startpoint|Endpoint" "$out/top.timing" | head -2
[ $status -eq 0 ] || { echo "synth: FAIL, a unit has negative slack or no report at $period ps"; exit 1; }
awk -v w="$slack" 'BEGIN { exit (w < 0) }' || { echo "synth: FAIL, $top worst slack $slack ps at $period ps"; exit 1; }
echo "synth: PASS, $top worst slack $slack ps at $period ps (synthesized, nets between units buffered, unplaced, ideal clock, data pins)"

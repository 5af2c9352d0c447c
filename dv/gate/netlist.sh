#!/usr/bin/env bash
# Gate-level netlist of a full build from the unit netlists
# Usage: dv/gate/netlist.sh OUT_DIR [TOP] [--reuse-from EARLIER_SYNTH_DIR]...
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:?usage: netlist.sh OUT_DIR [TOP] [--reuse-from DIR]...}")
shift
top=chx_top_8p
if [ $# -gt 0 ] && [[ $1 != --* ]]; then
  top=$1
  shift
fi
synth=$out/synth
mkdir -p "$synth"

# Synthesize unit by unit; the glue is removed first so that a run that stops early leaves none
rm -f "$synth/glue.v" "$out/$top.v"
echo "gate netlist: synthesizing $top in $synth"
status=0
"$repo/syn/synth.sh" "$top" "$synth" --netlists-only "$@" | tee "$out/synth.out" || status=$?
[ $status -eq 0 ] && [ -s "$synth/glue.v" ] && grep -q "^synth: netlists of $top written" "$out/synth.out" || {
  echo "gate netlist: FAIL, synthesis of $top stopped before its netlists were complete"
  exit 1
}

# Join the glue and one netlist of each unit
files=("$synth/glue.v")
while read -r unit _; do files+=("$synth/$unit.v"); done < "$synth/units.plan"
cat "${files[@]}" > "$out/$top.v.part"
mv "$out/$top.v.part" "$out/$top.v"
echo "gate netlist: wrote $out/$top.v from ${#files[@]} netlists"

# Timing is left to make synth
echo "gate netlist: not timed here, make synth times the same unit netlists"

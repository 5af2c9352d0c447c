#!/usr/bin/env bash
# Synthesis step runner
# Usage: syn/synth.sh yosys|openroad|sta|tclsh SCRIPT LOG, with the step's settings in CHX_* variables
set -euo pipefail
export TMPDIR=/tmp
tool=$1
script=$2
log=$3

# Load the ASAP7 libraries into the build folder
out=$(dirname "$log")
mkdir -p "$out"
source "$(dirname "$0")/asap7_setup.sh"
export CHX_LIBS="${libs[*]}" CHX_SEQ_LIB=$seq_lib CHX_PLATFORM=$platform CHX_PERIOD=2083

# Run the step, keeping its log and showing its progress
progress='^(synth:|Error|ERROR|\[ERROR)'
case $tool in
  yosys) command=(yosys -c "$script") ;;
  tclsh) command=(tclsh "$script") progress='' ;;
  *) command=("$tool" -no_init -no_splash -exit "$script") ;;
esac
"${command[@]}" 2>&1 | tee "$log" | grep --line-buffered -E "$progress" ||
  { echo "synth: FAIL, $tool $script stopped, see $log"; exit 1; }

#!/usr/bin/env bash
# Unit layout runner
set -euo pipefail
export TMPDIR=/tmp

repo=$(cd "$(dirname "$0")/../.." && pwd)
pnr_dir=$repo/syn/pnr
runs=$(realpath -m "${CHX_PNR_RUNS:-$repo/build/pnr}")
flow_home=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}
platform=$flow_home/platforms/asap7
export NUM_CORES=${NUM_CORES:-$(nproc)}

# Unit table: name, top module, port count (- for a single-port unit), file list,
# utilization, density, minimum pin spacing in routing tracks, hold repair margin in ps.
# Hold is repaired on global routing parasitics, and detailed routing took about 5 ps more
# from xbar's direct flop-to-flop output paths at BC, so xbar repairs to 20 ps.
units="
link_rx   chx_link_rx   -  rtl/link_rx/link_rx.f     30 0.42 3 0
link_tx   chx_link_tx   -  rtl/link_tx/link_tx.f     30 0.42 3 0
xbar      chx_xbar      4  rtl/xbar/xbar.f           40 0.55 1 20
slot_ctl  chx_slot_ctl  8  rtl/slot_ctl/slot_ctl.f   40 0.55 2 0
commit    chx_commit    8  rtl/commit/commit.f       40 0.55 2 0
credit    chx_credit    8  rtl/credit/credit.f       40 0.55 2 0
fence     chx_fence     8  rtl/fence/fence.f         40 0.55 2 0
csr       chx_csr       8  rtl/csr/csr.f             40 0.55 2 5
req_track chx_req_track 4  rtl/req_track/req_track.f 40 0.55 2 0
weight    chx_weight    4  rtl/weight/weight.f       40 0.55 2 0
auction   chx_auction   4  rtl/auction/auction.f     40 0.55 2 5
"

# Expand a file list into absolute paths
expand_list() {
  local line
  while read -r line; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    if [[ $line == -f\ * ]]; then
      expand_list "$repo/${line#-f }"
    else
      echo "$repo/$line"
    fi
  done <"$1"
}

# Swap in the ASAP7 register-file wrapper, and give the flow the macros when a unit of its own uses one
macro_setup() {
  local list=$1
  CHX_FILES_RTL=${CHX_FILES_RTL//$repo\/rtl\/common\/chx_rf_1r1w.sv/$pnr_dir\/asap7\/chx_rf_1r1w.sv}
  CHX_MACRO_LEFS=""
  CHX_MACRO_LIBS=""
  if grep -q "chx_rf_1r1w" $(expand_list "$repo/$list"); then
    for shape in 64x64 128x64; do
      CHX_MACRO_LEFS+=" $platform/lef/fakeregfile_$shape.lef"
      CHX_MACRO_LIBS+=" $platform/lib/NLDM/fakeregfile_$shape.lib"
    done
  fi
}

run_unit() {
  local name=$1 top=$2 nports=$3 list=$4 utilization=$5 density=$6 pin_tracks=$7 hold_margin=$8
  local out=$runs/$name
  mkdir -p "$out"

  # Resolve sources and parameters
  CHX_FILES_RTL=$(expand_list "$repo/rtl/common/common.f"; expand_list "$repo/$list")
  CHX_FILES_RTL=$(echo "$CHX_FILES_RTL" | awk '!seen[$0]++' | tr '\n' ' ')
  local params=""
  [ "$nports" != "-" ] && params="NPORTS $nports"
  macro_setup "$list"

  echo "pnr: $name ($top${params:+, $params}) in $out with $NUM_CORES cores"
  local flow=(make -C "$out" -f "$flow_home/Makefile"
    DESIGN_CONFIG="$pnr_dir/config.mk"
    WORK_HOME="$out"
    CHX_UNIT="$name" CHX_TOP="$top" CHX_PARAMS="$params"
    CHX_FILES="$CHX_FILES_RTL" CHX_PNR_DIR="$pnr_dir"
    CHX_MACRO_LEFS="$CHX_MACRO_LEFS" CHX_MACRO_LIBS="$CHX_MACRO_LIBS"
    CHX_UTILIZATION="$utilization" CHX_DENSITY="$density"
    CHX_PIN_TRACKS="$pin_tracks" CHX_HOLD_MARGIN="$hold_margin")
  local start=$SECONDS
  local status=0

  # Lay out the unit, then check it at both corners
  /usr/bin/time -v -o "$out/time.txt" "${flow[@]}" finish >"$out/flow.log" 2>&1 || status=$?
  if [ $status -eq 0 ]; then
    echo "pnr: $name routed, running the corner checks"
    "${flow[@]}" run RUN_SCRIPT="$pnr_dir/signoff.tcl" RUN_LOG_NAME_STEM=chx_signoff >"$out/signoff.log" 2>&1 || status=$?
  fi

  # Record run time and peak memory for the reader
  local seconds=$((SECONDS - start))
  local peak_kb
  peak_kb=$(awk -F: '/Maximum resident/ {print $2 + 0}' "$out/time.txt")
  echo "seconds $seconds peak_kb ${peak_kb:-unknown} status $status" >"$out/run_stats.txt"
  if [ $status -ne 0 ]; then
    echo "pnr: $name FAILED after $((seconds / 60)) min, see $out/flow.log"
    return 1
  fi
  echo "pnr: $name done in $((seconds / 60)) min"
}

# Run the named units, or all of them
wanted=("$@")
[ ${#wanted[@]} -eq 0 ] && wanted=($(echo "$units" | awk 'NF {print $1}'))
failed=0
for unit in "${wanted[@]}"; do
  row=$(echo "$units" | awk -v u="$unit" '$1 == u')
  [ -n "$row" ] || { echo "pnr: unknown unit $unit"; exit 2; }
  run_unit $row || failed=1
done
exit $failed

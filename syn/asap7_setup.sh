# ASAP7 slow-corner libraries
# Needs $out; sets platform, lef_dir, libs, seq_lib and liberty_args.

platform=${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}/platforms/asap7
lef_dir=$platform/lef
[ -d "$platform/lib/NLDM" ] || { echo "asap7_setup: FAIL, no ASAP7 platform under $platform (set FLOW_HOME)"; exit 1; }

# Unpack the combinational libraries once
mkdir -p "$out/lib"
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  lib="$out/lib/asap7sc7p5t_$name.lib"
  [ -f "$lib" ] || gunzip -c "$platform/lib/NLDM/asap7sc7p5t_$name.lib.gz" > "$lib"
  libs+=("$lib")
done
seq_lib="$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
libs+=("$seq_lib")

liberty_args=""
for lib in "${libs[@]}"; do liberty_args+=" -liberty $lib"; done

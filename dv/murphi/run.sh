#!/usr/bin/env bash
# Loop protocol models
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
repo="$(cd "$here/../.." && pwd)"
out="${CHX_BUILD:-$repo/build}/murphi"
threads="${CHX_MURPHI_THREADS:-2}"
mkdir -p "$out"

# Install rumur when it is missing
if ! command -v rumur > /dev/null; then
  echo "murphi: installing rumur"
  sudo=""
  [ "$(id -u)" -eq 0 ] || sudo=sudo
  $sudo apt-get install -y rumur > "$out/apt.log" 2>&1 ||
    { $sudo apt-get update && $sudo apt-get install -y rumur; } >> "$out/apt.log" 2>&1 || true
fi
command -v rumur > /dev/null || { echo "murphi: rumur could not be installed, see $out/apt.log"; exit 1; }

# Check one model; expect is "pass" or the text of the error it must find
check() {
  local name="$1" source="$2" expect="$3"
  shift 3
  sed "$@" "$source" > "$out/$name.m"
  rumur --threads "$threads" --pack-state off -o "$out/$name.c" "$out/$name.m"
  cc -std=gnu11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  local start end status=0
  start=$(date +%s)
  "$out/$name" > "$out/$name.log" 2>&1 || status=$?
  end=$(date +%s)
  local states
  states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -1 || true)
  if [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "murphi: $name passed, ${states:-no state count}, $((end - start)) s"
      return 0
    fi
    echo "murphi: $name FAILED (exit $status), see $out/$name.log"
    grep -m1 -A1 "error trace for" "$out/$name.log" || tail -5 "$out/$name.log"
    return 1
  fi
  if [ "$status" -ne 0 ] && grep -q "$expect" "$out/$name.log"; then
    echo "murphi: $name found its counterexample ($expect), ${states:-no state count}, $((end - start)) s"
    return 0
  fi
  echo "murphi: $name did not find \"$expect\" (exit $status), see $out/$name.log"
  return 1
}

failed=0

# Run the models as specified
echo "murphi: loop messages of one VOQ"
check loop_messages "$here/loop_messages.m" pass -e '' || failed=1
echo "murphi: tracker event pipeline, depth 3, every in-flight result forwarded"
check track_pipeline "$here/track_pipeline.m" pass -e '' || failed=1
echo "murphi: tracker event pipeline, depth 2, forwarded"
check track_pipeline_depth2 "$here/track_pipeline.m" pass -e 's/PIPE_DEPTH: 3;/PIPE_DEPTH: 2;/' || failed=1

echo "murphi: MC loop messages of one queue"
check mc_messages "$here/mc_messages.m" pass -e '' || failed=1

# Show that each finding needs its rule, on one thread so that the first error found is fixed
threads=1
echo "murphi: counterexamples"
check loop_messages_limit_at_modulus "$here/loop_messages.m" "charged grants stay within one count modulus" \
  -e 's/^  VOQ_LIMIT: 3;/  VOQ_LIMIT: 4;/' || failed=1
check track_pipeline_no_bypass "$here/track_pipeline.m" "pipelined record differs" \
  -e 's/BYPASS_NEAR: true;/BYPASS_NEAR: false;/' -e 's/BYPASS_FAR: true;/BYPASS_FAR: false;/' || failed=1
check track_pipeline_near_bypass_only "$here/track_pipeline.m" "pipelined record differs" \
  -e 's/BYPASS_FAR: true;/BYPASS_FAR: false;/' || failed=1
check mc_messages_fence_passes_granted_only "$here/mc_messages.m" "copy counted lost twice" \
  -e 's/^  PASS_COUNTED: true;/  PASS_COUNTED: false;/' || failed=1
check mc_messages_resync_to_down_keeps_groups "$here/mc_messages.m" "released count lies in the card's numbered range" \
  -e 's/^  FORGET_EVERY_DOWN: true;/  FORGET_EVERY_DOWN: false;/' || failed=1
check mc_messages_learns_in_down "$here/mc_messages.m" "released count lies in the card's numbered range" \
  -e 's/^  LEARN_IN_DOWN: false;/  LEARN_IN_DOWN: true;/' || failed=1
check mc_messages_count_before_grant "$here/mc_messages.m" "grant for a cell the card does not hold" \
  -e 's/^  GRANT_FIRST: true;/  GRANT_FIRST: false;/' || failed=1
check mc_messages_reset_without_down "$here/mc_messages.m" "released count lies in the card's numbered range" \
  -e 's/^  WAIT_FOR_DOWN: true;/  WAIT_FOR_DOWN: false;/' || failed=1
check mc_messages_first_down_header "$here/mc_messages.m" "released count lies in the card's numbered range" \
  -e 's/^  SECOND_DOWN: true;/  SECOND_DOWN: false;/' || failed=1
check mc_messages_reports_past_range "$here/mc_messages.m" "copy counted lost after its delivery" \
  -e 's/^  CARD_RANGE: true;/  CARD_RANGE: false;/' \
  -e 's/^  INPUT_FENCES: true;/  INPUT_FENCES: false;/' -e 's/^  CARD_RESETS: true;/  CARD_RESETS: false;/' || failed=1
check mc_messages_modulus_3 "$here/mc_messages.m" "copy counted lost after its delivery" \
  -e 's/^  SEQ_MOD: 4;/  SEQ_MOD: 3;/' || failed=1
check mc_messages_no_output_order "$here/mc_messages.m" "copy overtakes an older cell at its output" \
  -e 's/if older < k \& active\[older\].residue\[j\] then/if false then/' || failed=1

if [ "$failed" -ne 0 ]; then
  echo "murphi: FAILED"
  exit 1
fi
echo "murphi: all models done"

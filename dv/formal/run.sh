#!/usr/bin/env bash
# Run the formal proofs, and plant each fault of faults.txt and expect a counterexample
# Usage: run.sh [proofs] [faults]

set -u
cd "$(dirname "$0")"
BUILD_DIR=${CHX_BUILD:-../../build/f1}/formal
PROOFS=${CHX_PROOFS:-commit slot_ctl slot_ctl_count credit fence auction}
# Each sby run keeps a base case and an induction solver busy, so it takes two cores
JOBS=${CHX_FORMAL_JOBS:-$(($(nproc) / 2 > 0 ? $(nproc) / 2 : 1))}
export TMPDIR=/tmp
mkdir -p "$BUILD_DIR"
BUILD_DIR=$(cd "$BUILD_DIR" && pwd)

# Wall-clock limit of one sby run in seconds
# The slot_ctl induction step checks every history row at once and took from 447 s to over
# 600 s on a loaded machine, so it gets more time than the others.
time_limit() {
  case "$1" in
    slot_ctl) echo 1800 ;;
    *) echo 600 ;;
  esac
}

# Status word of a finished sby run
status_of() {
  awk '/DONE \(/ { sub(/.*DONE \(/, ""); sub(/,.*/, ""); print }' "$1/logfile.txt" 2>/dev/null
}

# Method, depth and wall time of a finished sby run
detail_of() {
  local method depth seconds
  method=$(grep -o 'successful proof by [a-z-]*' "$1/logfile.txt" 2>/dev/null | sed 's/successful proof by //')
  depth=$(awk '/^depth / { print $2 }' "$2")
  seconds=$(grep -o 'Elapsed clock time .*(\([0-9]*\))' "$1/logfile.txt" 2>/dev/null | sed 's/.*(\([0-9]*\))$/\1/')
  echo "${method:-no proof}, depth ${depth:-unknown}, ${seconds:-unknown} s"
}

# One proof, which must pass
prove() {
  local proof=$1
  timeout "$(time_limit "$proof")" sby -f -d "$BUILD_DIR/$proof" "$proof.sby" > "$BUILD_DIR/$proof.log" 2>&1
  status=$(status_of "$BUILD_DIR/$proof")
  echo "formal: $proof ${status:-TIMEOUT} ($(detail_of "$BUILD_DIR/$proof" "$proof.sby"))"
  [ "$status" = "PASS" ]
}

# One planted fault on a copy of its unit source, which must give a counterexample
plant() {
  local index=$1 proof=$2 source=$3 old=$4 new=$5
  local work="$BUILD_DIR/fault_$index"
  rm -rf "$work" && mkdir -p "$work"
  python3 -c 'import sys
text = open(sys.argv[1]).read()
old = sys.argv[2].replace("\\n", "\n")
new = sys.argv[3].replace("\\n", "\n")
assert text.count(old) == 1, "fault text not found once"
open(sys.argv[4], "w").write(text.replace(old, new))' "../../$source" "$old" "$new" "$work/$(basename "$source")" || {
    echo "fault $index $proof NOT PLANTED: $source '$old'"
    return 1
  }
  sed "s#\.\./\.\./$source#$work/$(basename "$source")#" "$proof.sby" > "$work/$proof.sby"
  timeout "$(time_limit "$proof")" sby -f -d "$work/run" "$work/$proof.sby" > "$work/run.log" 2>&1
  status=$(status_of "$work/run")
  cex=$(grep -m1 -o 'failed assertion .*' "$work/run/logfile.txt")
  echo "fault $index $proof ${status:-TIMEOUT}: $source '$old' -> '$new' ($cex)"
  [ "$status" = "FAIL" ]
}

# Start a job once fewer than JOBS are running; each job leaves its exit code in its own file
results="$BUILD_DIR/results.$$"
rm -rf "$results" && mkdir -p "$results"
started=0
launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  started=$((started + 1))
  ("$@"; echo $? > "$results/$started") &
}

modes=${*:-proofs}
if [[ " $modes " == *" proofs "* ]]; then
  echo "formal: proving $PROOFS, $JOBS runs at a time"
  # Start the slot_ctl proof first, as it takes the longest
  for proof in $PROOFS; do [ "$proof" = slot_ctl ] && launch prove "$proof"; done
  for proof in $PROOFS; do [ "$proof" = slot_ctl ] || launch prove "$proof"; done
fi
if [[ " $modes " == *" faults "* ]]; then
  echo "formal: planting the faults of faults.txt, $JOBS runs at a time"
  index=0
  while IFS='|' read -r proof source old new; do
    index=$((index + 1))
    # Skip the faults of proofs left out of CHX_PROOFS
    case " $PROOFS " in *" $proof "*) ;; *) continue ;; esac
    launch plant "$index" "$proof" "$source" "$old" "$new"
  done < <(grep -v '^#' faults.txt)
fi
wait

# Every started job must have left a zero
failed=0
for job in $(seq 1 "$started"); do
  [ "$(cat "$results/$job" 2>/dev/null)" = 0 ] || failed=1
done
rm -rf "$results"
[ "$started" -gt 0 ] || failed=1
[ "$failed" = 0 ] && echo "formal: PASS" || { echo "formal: FAIL"; exit 1; }

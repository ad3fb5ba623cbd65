#!/usr/bin/env bash
set -uo pipefail

if [[ $# -lt 3 ]]; then
  echo "usage: run_top_test.sh <harness> <program.elf> <run folder> [harness options...]" >&2
  echo "       GS_REF_MODEL must name the reference model binary" >&2
  exit 2
fi

harness=$1
elf=$2
out=$3
shift 3
name=$(basename "$elf" .elf)
here=$(dirname "$0")

if [[ ! -f $elf ]]; then
  echo "FAIL $elf: program not built"
  exit 1
fi
model=${GS_REF_MODEL:-}
if [[ -z $model || ! -x $model ]]; then
  echo "FAIL $elf: reference model not found (GS_REF_MODEL='$model')"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"

# HARNESS
"$harness" +elf="$elf" +out="$out" "$@" > "$out/harness.out" 2>&1
harness_status=$?
tail -n 1 "$out/harness.out"
grep '^FAIL cycle' "$out/harness.out" | head -n 5

# REFERENCE MODEL
"$model" --quiet "$elf" --events "$out/events.log" --log "$out/model_commits.log" > "$out/model.out" 2>&1
model_status=$?
grep -E '^MISMATCH' "$out/model.out" | head -n 5
echo "model: $(tail -n 1 "$out/model.out")"

# SPIKE
# Spike takes the interrupts where the design took them and reads the device
# values the design read at its port.
spike_status=0
if GS_SPIKE_EVENTS="$out/events.log" "$here/../spike/run_spike.sh" "$elf" "$out" > "$out/spike_runner.out" 2>&1; then
  python3 "$here/compare_commits.py" "$out/commits.log" "$out/spike_commits.log" > "$out/spike_compare.out" 2>&1
  spike_status=$?
  spike_verdict=$(tail -n 1 "$out/spike_compare.out")
else
  spike_status=1
  spike_verdict="FAIL Spike run failed: $(tail -n 1 "$out/spike_runner.out")"
fi

[[ $spike_status -eq 0 ]] || head -n 5 "$out/spike_compare.out" 2> /dev/null
echo "spike: $spike_verdict"

if [[ $harness_status -eq 0 && $model_status -eq 0 && $spike_status -eq 0 ]]; then
  echo "PASS $name"
  exit 0
fi
echo "FAIL $name (harness $harness_status, model $model_status, spike $spike_status)"
exit 1

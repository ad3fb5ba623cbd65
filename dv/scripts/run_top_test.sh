#!/usr/bin/env bash
set -uo pipefail

if [[ $# -lt 3 ]]; then
  echo "usage: run_top_test.sh <harness> <program.elf> <run folder> [harness options...]" >&2
  exit 2
fi

harness=$1
elf=$2
out=$3
shift 3

if [[ ! -f $elf ]]; then
  echo "FAIL $elf: program not built"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"

"$harness" +elf="$elf" +out="$out" "$@" > "$out/harness.out" 2>&1
harness_status=$?
tail -n 1 "$out/harness.out"
grep '^FAIL cycle' "$out/harness.out" | head -n 5

spike_dir=$(dirname "$0")/../spike
"$spike_dir/run_spike.sh" "$elf" "$out" > "$out/spike_runner.out" 2>&1
spike_status=$?
if [[ $spike_status -ne 0 ]]; then
  echo "FAIL $elf: Spike run failed"
  cat "$out/spike_runner.out"
  exit 1
fi

python3 "$(dirname "$0")/compare_commits.py" "$out/commits.log" "$out/spike_commits.log"
compare_status=$?
[[ $harness_status -eq 0 && $compare_status -eq 0 ]]

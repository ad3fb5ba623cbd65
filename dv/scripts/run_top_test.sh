#!/usr/bin/env bash
set -uo pipefail

# Programs that check behaviour of the block which Spike does not model. The reference model is
# their reference, and Spike's verdict is printed but not counted.
declare -A SPIKE_NOT_COUNTED=(
  [isa_csr]="mie bit 3 (MSIP) is read-only here, and Spike has no 0x7C0, 0x7C1, 0xFC0 or 0xFC1"
  [isa_exceptions]="a data access to the ITCM takes an access fault, Spike allows it"
  [isa_irq]="interrupts from the harness devices and the custom interrupt CSRs"
  [ctrl_loop]="interrupts from the harness devices and the custom interrupt CSRs"
  [dev_exerciser]="interrupts from the harness devices and the custom interrupt CSRs"
  [directed_wfi_order]="interrupts from the harness devices and the custom interrupt CSRs"
  [directed_irq_latency]="interrupts from the harness devices and the custom interrupt CSRs"
)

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
spike_status=0
if "$here/../spike/run_spike.sh" "$elf" "$out" > "$out/spike_runner.out" 2>&1; then
  python3 "$here/compare_commits.py" "$out/commits.log" "$out/spike_commits.log" > "$out/spike_compare.out" 2>&1
  spike_status=$?
  spike_verdict=$(tail -n 1 "$out/spike_compare.out")
else
  spike_status=1
  spike_verdict="FAIL Spike run failed: $(tail -n 1 "$out/spike_runner.out")"
fi

if [[ -n ${SPIKE_NOT_COUNTED[$name]+set} ]]; then
  echo "spike, not counted (${SPIKE_NOT_COUNTED[$name]}): $spike_verdict"
  spike_status=0
else
  [[ $spike_status -eq 0 ]] || head -n 5 "$out/spike_compare.out" 2> /dev/null
  echo "spike: $spike_verdict"
fi

if [[ $harness_status -eq 0 && $model_status -eq 0 && $spike_status -eq 0 ]]; then
  echo "PASS $name"
  exit 0
fi
echo "FAIL $name (harness $harness_status, model $model_status, spike $spike_status)"
exit 1

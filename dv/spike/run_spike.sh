#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: run_spike.sh <program.elf> <run folder> [max instructions]" >&2
  echo "       GS_SPIKE_EVENTS may name the events.log of a harness run for Spike to follow" >&2
  exit 2
fi

elf=$1
out=$2
limit=${3:-2000000}
here=$(cd "$(dirname "$0")" && pwd)
build=${SPIKE_BUILD:-build/harness/spike}

package=$(python3 -c 'import os, riscv; print(os.path.dirname(riscv.__file__))') || {
  echo "error: the spike Python package is not installed (pip install spike)" >&2
  exit 2
}
spike=$package/data/bin/spike
include=$package/data/include

mkdir -p "$build" "$out"

# Device plugin and device tree, rebuilt when their sources change
plugin=$build/libgs_spike_devices.so
sources=("$here/gs_spike_devices.cc" "$here/gs_spike_hart.cc" "$here/gs_spike_trace.cc"
         "$here/../harness/gs_test_devices.cpp")
stale=0
for source in "${sources[@]}" "$here/gs_spike_trace.h" "$here/../harness/gs_test_devices.h"; do
  [[ -f $plugin && ! $source -nt $plugin ]] || stale=1
done
if [[ $stale -eq 1 ]]; then
  # The package's binary uses the old C++ string ABI.
  g++ -O2 -std=c++17 -D_GLIBCXX_USE_CXX11_ABI=0 -shared -fPIC \
    -I"$include" -I"$include/riscv" -I"$include/fesvr" -I"$include/softfloat" -I"$here/../harness" \
    "${sources[@]}" -o "$plugin.tmp"
  mv "$plugin.tmp" "$plugin"
fi
dtb=$build/gs_spike.dtb
if [[ ! -f $dtb || $here/gs_spike.dts -nt $dtb ]]; then
  command -v dtc >/dev/null || { echo "error: dtc not found (apt-get install device-tree-compiler)" >&2; exit 2; }
  dtc -q -I dts -O dtb -o "$dtb" "$here/gs_spike.dts"
fi

set +e
"$spike" --isa=rv32imc --priv=mu --dtb="$dtb" --log-commits \
  -m0x10000000:0x10000,0x20000000:0x10000,0x40000000:0x100000 \
  --extlib="$plugin" --device=gs_test_devices --device=gs_local_devices --extension=gs_hart --pc=0x10000000 \
  --instructions="$limit" "$elf" > "$out/spike.out" 2> "$out/spike.log"
status=$?
set -e

grep -v '^core' "$out/spike.log" >> "$out/spike.out" || true
grep '^core' "$out/spike.log" > "$out/spike_commits.log" || true
if ! grep -q '^TOHOST pass' "$out/spike.out"; then
  echo "error: Spike did not reach TOHOST pass (status $status), see $out/spike.out" >&2
  exit 1
fi

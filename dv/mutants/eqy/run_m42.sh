#!/usr/bin/env bash
# Equivalence proof of mutation row M42: the row applied to a copy of the lane
# is the gate, the lane itself the gold. Run from the repository root.
set -euo pipefail
out=${1:-build/mutants/eqy/M42}
mkdir -p "$out"
sed '230s/uncorr_ptr_q + 1'"'"'b1;/uncorr_ptr_q - 1'"'"'b1;/' rtl/scrub/gs_scrub_lane.sv > "$out/gate.sv"
if cmp -s rtl/scrub/gs_scrub_lane.sv "$out/gate.sv"; then
  echo "FAIL row M42 no longer applies at line 230"
  exit 1
fi

# The proof script names the gate by its default place
sed "s|build/mutants/eqy/M42/gate.sv|$out/gate.sv|" dv/mutants/eqy/M42.eqy > "$out/M42.eqy"
eqy -f -d "$out/work" "$out/M42.eqy"

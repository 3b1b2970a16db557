#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of every shipped build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/../rtl"

status=0
for top in bk_dtof_sensor bk_dtof_host; do
  for num_ch in 32 8; do
    echo "lint: ${top} NUM_CH=${num_ch} (verilator -Wall)"
    verilator --lint-only -Wall lint/waivers.vlt -f ${top}.f \
      --top-module ${top} -GNUM_CH=${num_ch} || status=1

    # A unique case keeps its default arm, so an encoding that cannot occur
    # still goes to a safe state in the netlist.
    echo "lint: ${top} NUM_CH=${num_ch} (slang -Wextra)"
    slang --quiet -Wextra -Wno-case-redundant-default -Werror \
      -f ${top}.f --top ${top} -G NUM_CH=${num_ch} || status=1
  done
done

if [ "${status}" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"

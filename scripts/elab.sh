#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# =============================================================================
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
mkdir -p "${root}/build/elab"
cd "${root}/rtl"

status=0
for num_ch in 32 8; do
  log="${root}/build/elab/elab_${num_ch}.log"
  echo "elab: bk_dtof_sensor NUM_CH=${num_ch}"
  if ! yosys -q -l "${log}" -p "
      read_slang -D SYNTHESIS -f bk_dtof_sensor.f --top bk_dtof_sensor -G NUM_CH=${num_ch};
      hierarchy -check -top bk_dtof_sensor;
      proc;
      flatten;
      opt_clean;
      check -assert;
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
      tee -o ${root}/build/elab/stat_${num_ch}.txt stat -width;
    "; then
    echo "elab: NUM_CH=${num_ch} FAILED, see ${log}"
    status=1
  fi
done

if [ "${status}" -ne 0 ]; then
  exit 1
fi
echo "elab: passed"

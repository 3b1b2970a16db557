#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# =============================================================================
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
mkdir -p "${root}/build/elab"
cd "${root}/rtl"

status=0
for top in bk_dtof_sensor bk_dtof_host; do
  for num_ch in 32 8; do
    log="${root}/build/elab/elab_${top}_${num_ch}.log"
    echo "elab: ${top} NUM_CH=${num_ch}"
    if ! yosys -q -l "${log}" -p "
        read_slang -D SYNTHESIS -f ${top}.f --top ${top} -G NUM_CH=${num_ch};
        hierarchy -check -top ${top};
        proc;
        flatten;
        opt_clean;
        check -assert;
        select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
        tee -o ${root}/build/elab/stat_${top}_${num_ch}.txt stat -width;
      "; then
      echo "elab: ${top} NUM_CH=${num_ch} FAILED, see ${log}"
      status=1
    fi
  done
done

if [ "${status}" -ne 0 ]; then
  exit 1
fi
echo "elab: passed"

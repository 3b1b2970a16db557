#!/usr/bin/env bash
# =============================================================================
# formal.sh : SymbiYosys proofs, every task must end in PASS
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."
root="$(cd "$(dirname "$0")/.." && pwd)"
mkdir -p "${root}/build/formal"

# Seconds one task may take before it counts as failed
TASK_LIMIT=${FORMAL_TASK_LIMIT:-1200}

# Each task runs as its own sby call under a time limit. With all tasks of a
# file in one call, sby has been seen to wait for ever on a task whose engine
# never started after the losing engines of other tasks were stopped.
status=0
for sby_file in "${root}"/formal/*/*.sby; do
  name="$(basename "${sby_file}" .sby)"
  tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "${sby_file}")
  for task in ${tasks:-.}; do
    [ "${task}" = "." ] && task=""
    label="${name}${task:+_${task}}"
    log="${root}/build/formal/${label}.log"
    echo "formal: ${label}"
    timeout --kill-after=30 "${TASK_LIMIT}" \
      sby -f --prefix "${root}/build/formal/${name}" "${sby_file}" ${task} > "${log}" 2>&1
    rc=$?
    done_count=$(grep -c "DONE (" "${log}")
    pass_count=$(grep -c "DONE (PASS" "${log}")
    grep -E "DONE \(" "${log}"
    if [ "${rc}" -eq 124 ] || [ "${rc}" -eq 137 ]; then
      echo "formal: ${label} ran past ${TASK_LIMIT} s and counts as failed"
      status=1
    elif [ "${rc}" -ne 0 ] || [ "${done_count}" -eq 0 ] || [ "${pass_count}" -ne "${done_count}" ]; then
      echo "formal: ${label} did not pass (${pass_count} of ${done_count} tasks), see build/formal/${label}.log"
      status=1
    fi
  done
done

if [ "${status}" -ne 0 ]; then
  exit 1
fi
echo "formal: passed"

#!/usr/bin/env bash
# =============================================================================
# formal.sh : SymbiYosys proofs, every task must end in PASS
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."
root="$(cd "$(dirname "$0")/.." && pwd)"
out="${root}/build/formal"
mkdir -p "${out}"

# Seconds one task may take before it counts as failed, and tasks at once
TASK_LIMIT=${FORMAL_TASK_LIMIT:-1200}
FORMAL_JOBS=${FORMAL_JOBS:-4}

# Each task runs as its own sby call under a time limit. With all tasks of a
# file in one call, sby has been seen to wait for ever on a task whose engine
# never started after the losing engines of other tasks were stopped.
run_task() {
  local sby_file=$1 task=$2
  local name label log rc
  name="$(basename "${sby_file}" .sby)"
  [ "${task}" = "." ] && task=""
  label="${name}${task:+_${task}}"
  log="${out}/${label}.log"
  # Each task gets a prefix of its own, so that tasks of one file running at
  # once do not share the status database, which they can corrupt.
  timeout --kill-after=30 "${TASK_LIMIT}" \
    sby -f --prefix "${out}/${label}" "${sby_file}" ${task} > "${log}" 2>&1
  rc=$?
  if [ "${rc}" -eq 124 ] || [ "${rc}" -eq 137 ]; then
    echo "${label} TIMEOUT"
  elif [ "${rc}" -eq 0 ] && grep -q "DONE (PASS" "${log}" && ! grep "DONE (" "${log}" | grep -vq "DONE (PASS"; then
    echo "${label} PASS"
  else
    echo "${label} FAIL"
  fi
}
export -f run_task
export out TASK_LIMIT

for sby_file in "${root}"/formal/*/*.sby; do
  tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "${sby_file}")
  for task in ${tasks:-.}; do
    echo "${sby_file} ${task}"
  done
done | xargs -P "${FORMAL_JOBS}" -L 1 bash -c 'run_task "$0" "$1"' | sort > "${out}/results.txt"

cat "${out}/results.txt"
expected=$(for sby_file in "${root}"/formal/*/*.sby; do
  awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { n++ } END { print (n ? n : 1) }' "${sby_file}"
done | awk '{ s += $1 } END { print s }')
passed=$(grep -c " PASS$" "${out}/results.txt")
if [ "${passed}" -ne "${expected}" ]; then
  grep -v " PASS$" "${out}/results.txt" | sed 's/^/formal: did not pass: /'
  echo "formal: ${passed} of ${expected} tasks passed, logs in build/formal"
  exit 1
fi
echo "formal: passed, ${passed} tasks"

#!/usr/bin/env bash
# =============================================================================
# formal.sh : SymbiYosys proofs, every task must end in PASS
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."
root="$(cd "$(dirname "$0")/.." && pwd)"
mkdir -p "${root}/build/formal"

status=0
for sby_file in "${root}"/formal/*/*.sby; do
  name="$(basename "${sby_file}" .sby)"
  log="${root}/build/formal/${name}.log"
  rm -rf "${root}/build/formal/${name}"*_*/
  echo "formal: ${name}"
  sby -f --prefix "${root}/build/formal/${name}" "${sby_file}" > "${log}" 2>&1
  rc=$?
  done_count=$(grep -c "DONE (" "${log}")
  pass_count=$(grep -c "DONE (PASS" "${log}")
  grep -E "DONE \(" "${log}"
  if [ "${rc}" -ne 0 ] || [ "${done_count}" -eq 0 ] || [ "${pass_count}" -ne "${done_count}" ]; then
    echo "formal: ${name} did not pass (${pass_count} of ${done_count} tasks), see build/formal/${name}.log"
    status=1
  fi
done

if [ "${status}" -ne 0 ]; then
  exit 1
fi
echo "formal: passed"

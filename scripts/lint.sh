#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -euo pipefail
cd "$(dirname "$0")/.."

command -v verilator >/dev/null || { echo "lint: verilator not found"; exit 1; }
command -v slang >/dev/null || { echo "lint: slang not found"; exit 1; }

mapfile -t sources < <(grep -v '^\s*\(//\|$\)' rtl/jw_rxdsp.f | sed 's#^#rtl/#')
mapfile -t checkers < <(grep -v '^\s*\(//\|$\)' rtl/jw_rxdsp_sva.f | sed 's#^#rtl/#')
logs=build/lint
mkdir -p "${logs}"

# Start every run in the background, one log each, no more at a time than there are cores,
# because a full-size Verilator run takes about 1.5 GB
jobs_max="${LINT_JOBS:-$(nproc)}"
names=()
start() {
  local name=$1
  shift
  while [ "$(jobs -rp | wc -l)" -ge "${jobs_max}" ]; do
    sleep 1
  done
  names+=("${name}")
  "$@" >"${logs}/${name}.log" 2>&1 &
  pids+=($!)
}
pids=()

# Start the longest runs first, so that a machine with few cores ends them together. The
# checker runs and the MLSE builds take longest. UNUSEDSIGNAL is waived for the checker runs
# only, because a checker binds whole port structs and looks at a few of their fields.
for mon in 1 0; do
  start "verilator_checkers_mon${mon}" verilator --lint-only -Wall -Wno-UNUSEDSIGNAL \
    --top-module jw_rxdsp -GMON_EN="${mon}" "${sources[@]}" "${checkers[@]}"
done
for mlse in 1 0; do
  for mon in 1 0; do
    start "verilator_mlse${mlse}_mon${mon}" verilator --lint-only -Wall --top-module jw_rxdsp \
      -GMLSE_EN="${mlse}" -GMON_EN="${mon}" "${sources[@]}"
  done
done
for mlse in 1 0; do
  for mon in 1 0; do
    start "slang_mlse${mlse}_mon${mon}" slang --quiet --top jw_rxdsp -G MLSE_EN="${mlse}" \
      -G MON_EN="${mon}" "${sources[@]}"
  done
done

# Collect the results in a fixed order
status=0
for index in "${!names[@]}"; do
  if wait "${pids[${index}]}"; then
    echo "lint: ${names[${index}]} passed"
  else
    echo "lint: ${names[${index}]} FAILED"
    cat "${logs}/${names[${index}]}.log"
    status=1
  fi
done

if [ "${status}" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"

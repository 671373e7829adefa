#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -euo pipefail
cd "$(dirname "$0")/.."

command -v verilator >/dev/null || { echo "lint: verilator not found"; exit 1; }
command -v slang >/dev/null || { echo "lint: slang not found"; exit 1; }

mapfile -t sources < <(grep -v '^\s*\(//\|$\)' rtl/jw_rxdsp.f | sed 's#^#rtl/#')

status=0
for mlse in 0 1; do
  for mon in 0 1; do
    echo "lint: verilator -Wall, MLSE_EN=${mlse} MON_EN=${mon}"
    verilator --lint-only -Wall --top-module jw_rxdsp -GMLSE_EN="${mlse}" -GMON_EN="${mon}" \
      "${sources[@]}" || status=1
    echo "lint: slang, MLSE_EN=${mlse} MON_EN=${mon}"
    slang --quiet --top jw_rxdsp -G MLSE_EN="${mlse}" -G MON_EN="${mon}" "${sources[@]}" || status=1
  done
done

# Check the bound assertion modules too. UNUSEDSIGNAL is waived for this run only,
# because a checker binds whole port structs and looks at a few of their fields.
mapfile -t checkers < <(grep -v '^\s*\(//\|$\)' rtl/jw_rxdsp_sva.f | sed 's#^#rtl/#')
for mon in 0 1; do
  echo "lint: verilator -Wall with checkers, MON_EN=${mon}"
  verilator --lint-only -Wall -Wno-UNUSEDSIGNAL --top-module jw_rxdsp -GMON_EN="${mon}" \
    "${sources[@]}" "${checkers[@]}" || status=1
done

if [ "${status}" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"

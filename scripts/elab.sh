#!/usr/bin/env bash
# Elaborate both shipped builds in Yosys and check for latches, loops and bad drivers
set -euo pipefail
cd "$(dirname "$0")/.."

command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }
export TMPDIR=/tmp

mapfile -t sources < <(grep -v '^\s*\(//\|$\)' rtl/jw_rxdsp.f | sed 's#^#rtl/#')
lanes="${ELAB_LANES:-144}"
mkdir -p build/elab

for mlse in 0 1; do
  echo "elab: N_LANES=${lanes} MLSE_EN=${mlse}"
  log="build/elab/elab_mlse${mlse}.log"
  yosys -q -l "${log}" -p "
    read_slang --top jw_rxdsp -G N_LANES=${lanes} -G MLSE_EN=${mlse} ${sources[*]}
    hierarchy -check -top jw_rxdsp
    proc
    flatten
    opt_clean
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
    check -assert
  " || { echo "elab: FAILED for MLSE_EN=${mlse}, see ${log}"; exit 1; }
  grep -E "Found and reported|problems" "${log}" || true
done
echo "elab: passed"

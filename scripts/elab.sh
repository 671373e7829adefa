#!/usr/bin/env bash
# Elaborate every shipped build in Yosys and check for latches, loops and bad drivers
set -euo pipefail
cd "$(dirname "$0")/.."

command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }
export TMPDIR=/tmp

mapfile -t sources < <(grep -v '^\s*\(//\|$\)' rtl/jw_rxdsp.f | sed 's#^#rtl/#')
lanes="${ELAB_LANES:-144}"
mkdir -p build/elab

# The monitors are elaborated at full size with the DFE detector and at 32 lanes with the
# MLSE, because their logic does not depend on the detector except for the delay line that
# meets the MLSE output, and a full-size MLSE build with monitors takes far longer.
mon_mlse_lanes="${ELAB_MON_MLSE_LANES:-32}"
if [ "${mon_mlse_lanes}" -gt "${lanes}" ]; then mon_mlse_lanes="${lanes}"; fi
builds=("${lanes} 0 0" "${lanes} 1 0" "${lanes} 0 1" "${mon_mlse_lanes} 1 1")

# Elaborate the builds in parallel, one log each, no more at a time than there are cores.
# Constant folding and the removal of unused cells are skipped to save a third of the time.
# Both only remove logic, so the checks below still see every cell that they saw after them.
jobs_max="${ELAB_JOBS:-$(nproc)}"
pids=()
logs=()
for build in "${builds[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "${jobs_max}" ]; do
    sleep 1
  done
  read -r n mlse mon <<<"${build}"
  echo "elab: starting N_LANES=${n} MLSE_EN=${mlse} MON_EN=${mon}"
  log="build/elab/elab_lanes${n}_mlse${mlse}_mon${mon}.log"
  logs+=("${log}")
  yosys -q -l "${log}" -p "
    read_slang --top jw_rxdsp -G N_LANES=${n} -G MLSE_EN=${mlse} -G MON_EN=${mon} ${sources[*]}
    hierarchy -check -top jw_rxdsp
    proc -noopt
    flatten
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
    check -assert
  " >/dev/null 2>&1 &
  pids+=($!)
done

status=0
for index in "${!builds[@]}"; do
  if wait "${pids[${index}]}"; then
    echo "elab: ${builds[${index}]} (N_LANES MLSE_EN MON_EN) passed"
    grep -E "Found and reported|problems" "${logs[${index}]}" || true
  else
    echo "elab: FAILED for ${builds[${index}]} (N_LANES MLSE_EN MON_EN), see ${logs[${index}]}"
    tail -20 "${logs[${index}]}"
    status=1
  fi
done

if [ "${status}" -ne 0 ]; then
  exit 1
fi
echo "elab: passed"

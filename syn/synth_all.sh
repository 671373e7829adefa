#!/usr/bin/env bash
# Synthesize, buffer and time every distinct module
#
# Usage: syn/synth_all.sh [JOB_FILE]
# Each line of JOB_FILE names a module, its parameters and any SYN_ settings of syn/synth.sh
# (default syn/modules.txt).
# SYN_JOBS sets how many run at once (default 3).
set -euo pipefail
syn_home=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$syn_home")
job_file=${1:-$syn_home/modules.txt}
limit=${SYN_JOBS:-3}
logs=$root/build/syn/logs
mkdir -p "$logs"

mapfile -t jobs < <(sed -e 's/#.*$//' -e '/^[[:space:]]*$/d' "$job_file")
echo "synth_all: ${#jobs[@]} modules, ${limit} at a time, logs in ${logs}"

# Run one job into its own log
# Words of the form SYN_NAME=VALUE are flow settings for that job, the others are parameters.
run_job() {
  local log=$1
  shift
  local settings=()
  local params=()
  local word
  for word in "${@:2}"; do
    case $word in
      SYN_*=*) settings+=("$word") ;;
      *) params+=("$word") ;;
    esac
  done
  echo "synth_all: start $*"
  if env "${settings[@]}" "$syn_home/synth.sh" "$1" "$root/rtl/jw_rxdsp.f" "${params[@]}" >"$log" 2>&1; then
    echo "synth_all: done $* in $(sed -n 's/.*runtime_s=//p' "$log") s"
  else
    echo "synth_all: FAILED $*, see $log"
  fi
}

# Start the jobs, at most limit at a time
declare -a job_logs
for index in "${!jobs[@]}"; do
  read -r -a words <<<"${jobs[$index]}"
  job_logs[index]=$logs/$(echo "${words[*]}" | sed 's/ SYN_[^ ]*//g' | tr ' =' '_-').log
  while [ "$(jobs -rp | wc -l)" -ge "$limit" ]; do
    wait -n || true
  done
  run_job "${job_logs[index]}" "${words[@]}" &
done
wait

# Tabulate, failing on any module without a complete result
failed=0
printf '\n%-16s %-22s %9s %8s %10s %9s %9s %9s  %s\n' module parameters cells flops "area_um2" \
  reg2reg in2reg reg2out "worst register-to-register path"
for index in "${!jobs[@]}"; do
  read -r -a words <<<"${jobs[$index]}"
  line=$(grep '^result:' "${job_logs[index]}" 2>/dev/null || true)
  value() { echo "$line" | tr ' ' '\n' | sed -n "s/^$1=//p"; }
  cells=$(value cells)
  slack=$(value reg2reg_ps)
  if [ -z "$line" ] || [ -z "$cells" ] || [ -z "$slack" ]; then
    printf '%-16s %-22s %s\n' "${words[0]}" "${words[*]:1}" "no result, see ${job_logs[index]}"
    failed=1
    continue
  fi
  printf '%-16s %-22s %9s %8s %10s %9s %9s %9s  %s -> %s\n' "${words[0]}" "${words[*]:1}" \
    "$cells" "$(value flops)" "$(value area_um2)" "$slack" "$(value in2reg_ps)" \
    "$(value reg2out_ps)" "$(value from)" "$(value to)"
done
exit $failed

#!/bin/sh
# Synthesize and time every distinct module at full size
set -eu
syn_home=$(cd "$(dirname "$0")" && pwd)
list=$syn_home/../rtl/jw_rxdsp.f

# One MLSE window stands for its instances
for top in jw_apb_regs jw_adc_front jw_agc_baseline jw_level_est jw_ffe jw_dfe jw_cdr \
  jw_mlse_window jw_output; do
  case $top in
    jw_level_est | jw_mlse_window) "$syn_home/synth.sh" "$top" "$list" ;;
    *) "$syn_home/synth.sh" "$top" "$list" N_LANES=144 ;;
  esac
done 2>&1 | grep -E "^(synth|result):"

#!/bin/sh
# Synthesize, buffer and time one module for ASAP7
#
# Usage: syn/synth.sh TOP FILELIST [NAME=VALUE ...]
# NAME=VALUE pairs override top-level parameters. SYN_DIR sets the output folder
# (default build/syn/TOP_NAME-VALUE). SYN_KEEP lists the module patterns that keep their own
# hierarchy. FLOW_HOME must point at the OpenROAD flow scripts.
set -eu

if [ $# -lt 2 ]; then
  echo "usage: $0 TOP FILELIST [NAME=VALUE ...]" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

top=$1
filelist=$2
shift 2
syn_home=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$syn_home")
list_dir=$(cd "$(dirname "$filelist")" && pwd)
tag=$(echo "$top $*" | tr ' =' '_-' | sed 's/_$//')
out=${SYN_DIR:-$root/build/syn/$tag}
rm -f "$out/netlist.v" "$out/repair.log"
mkdir -p "$out/lib"

# Unpack the RVT libraries of the slow corner
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
for group in AO INVBUF OA SIMPLE SEQ; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    name=$(basename "$lib" .gz)
    [ -f "$out/lib/$name" ] || gzip -cdf "$lib" >"$out/lib/$name"
  done
done
libs=$(ls "$out"/lib/*_SS_*.lib | tr '\n' ' ')

# Resolve the file list against its own folder
sources=$(sed -e 's://.*$::' -e '/^[[:space:]]*$/d' "$filelist" | while read -r file; do
  case $file in
    /*) echo "$file" ;;
    *) echo "$list_dir/$file" ;;
  esac
done | tr '\n' ' ')

# Map at the slow corner
echo "synth: $top $* -> $out"
start=$(date +%s)
TMPDIR=/tmp TERM=${TERM:-xterm} SYN_KEEP=${SYN_KEEP:-jw_ffe_subfilter\$* jw_mlse_acs\$*} SYN_TOP=$top SYN_SOURCES=$sources SYN_PARAMS="$*" \
  SYN_LIBS=$libs SYN_OUT=$out \
  yosys -q -l "$out/yosys.log" -c "$syn_home/synth.tcl" >/dev/null
echo "synth: $top yosys took $(($(date +%s) - start)) s"

# Buffer and time with OpenROAD
SYN_TOP=$top SYN_OUT=$out SYN_LIBS=$libs SYN_SDC=$syn_home/constraints.sdc \
  openroad -no_init -no_splash -exit "$syn_home/repair.tcl" >"$out/repair.log" 2>&1
echo "synth: $top repair and timing took $(($(date +%s) - start)) s"

# Summarize
figure() {
  awk -v key="$1" -v field="$2" '$1 == "figure" && $2 == key {print $field; exit}' "$out/repair.log"
}
area=$(awk '/^Design area/ {print $3; exit}' "$out/repair.log")
echo "result: top=$top params='$*' cells=$(figure cells 3) flops=$(figure flops 3)" \
  "area_um2=$area reg2reg_ps=$(figure reg2reg 3) in2reg_ps=$(figure in2reg 3)" \
  "reg2out_ps=$(figure reg2out 3) from=$(figure reg2reg 4) to=$(figure reg2reg 5)" \
  "runtime_s=$(($(date +%s) - start))"

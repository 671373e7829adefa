#!/bin/sh
# Synthesize and time one module for ASAP7
#
# Usage: syn/synth.sh TOP FILELIST [NAME=VALUE ...]
# FILELIST is an rtl/*.f list; NAME=VALUE pairs override top-level parameters.
# SYN_DIR sets the output folder (default build/syn/TOP_NAME-VALUE). FLOW_HOME must point
# at the OpenROAD flow scripts, whose ASAP7 platform supplies the libraries.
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
mkdir -p "$out/lib"

# Unpack the RVT libraries of the slow corner
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
for group in AO INVBUF OA SIMPLE SEQ; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    name=$(basename "$lib" .gz)
    [ -f "$out/lib/$name" ] || gzip -cdf "$lib" >"$out/lib/$name"
  done
done

# Resolve the file list against its own folder
sources=$(sed -e 's://.*$::' -e '/^[[:space:]]*$/d' "$filelist" | while read -r file; do
  case $file in
    /*) echo "$file" ;;
    *) echo "$list_dir/$file" ;;
  esac
done | tr '\n' ' ')

# Map and report at the slow corner
echo "synth: $top $* -> $out"
start=$(date +%s)
TMPDIR=/tmp TERM=${TERM:-xterm} SYN_TOP=$top SYN_SOURCES=$sources SYN_PARAMS="$*" \
  SYN_LIBS=$(ls "$out"/lib/*_SS_*.lib | tr '\n' ' ') SYN_OUT=$out \
  yosys -q -l "$out/yosys.log" -c "$syn_home/synth.tcl"
echo "synth: yosys took $(($(date +%s) - start)) s"

# Time the netlist at the slow corner
STA_TOP=$top STA_NETLIST=$out/netlist.v STA_SDC=$syn_home/constraints.sdc \
  STA_LIBS=$(ls "$out"/lib/*_SS_*.lib | tr '\n' ' ') \
  sta -no_init -exit "$syn_home/sta.tcl" | tee "$out/sta.log"

# Summarize
cells=$(awk '$3 == "cells" {print $1}' "$out/stat.txt" | tail -1)
area=$(awk '/Chip area/ {print $NF}' "$out/stat.txt" | tail -1)
flops=$(awk '/DFF/ {n += $1} END {print n}' "$out/stat.txt")
slack=$(awk '/^worst slack/ {print $NF}' "$out/sta.log")
groups=$(awk '/^slack / {printf " %s_ps=%s", $2, $3}' "$out/sta.log")
echo "result: top=$top params='$*' cells=$cells flops=$flops area_um2=$area wns_ps=$slack$groups runtime_s=$(($(date +%s) - start))"

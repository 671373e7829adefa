#!/bin/sh
# Synthesize, buffer and time one module for ASAP7
#
# Usage: syn/synth.sh TOP FILELIST [NAME=VALUE ...]
# NAME=VALUE pairs override top-level parameters. SYN_DIR sets the output folder
# (default build/syn/TOP_NAME-VALUE). SYN_KEEP lists the module patterns that keep their own
# hierarchy. SYN_MODELS lists the kept module patterns that are buffered and timed once on their
# own and enter the parent as timing models. SYN_ABC_LIGHT lists the module patterns that abc maps
# without its SAT sweep. SYN_REUSE=1 times the netlist and the models of an earlier run again.
# FLOW_HOME must point at the OpenROAD flow scripts.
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
reuse=${SYN_REUSE:-0}
[ "$reuse" = 1 ] && [ -f "$out/netlist.v" ] || reuse=0
if [ "$reuse" = 0 ]; then
  rm -f "$out/netlist.v"
fi
rm -f "$out/repair.log"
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
if [ "$reuse" = 1 ]; then
  echo "synth: $top reuses $out/netlist.v"
else
  TMPDIR=/tmp TERM=${TERM:-xterm} SYN_KEEP=${SYN_KEEP:-jw_ffe_subfilter\$* jw_mlse_acs\$*} SYN_TOP=$top SYN_SOURCES=$sources SYN_PARAMS="$*" \
    SYN_LIBS=$libs SYN_OUT=$out \
    yosys -q -l "$out/yosys.log" -c "$syn_home/synth.tcl" >/dev/null
  echo "synth: $top yosys took $(($(date +%s) - start)) s"
fi

# Write a timing model of every module that SYN_MODELS names
models=
if [ -n "${SYN_MODELS:-}" ]; then
  [ "$reuse" = 1 ] || rm -rf "$out/models"
  rm -f "$out/models/names"
  mkdir -p "$out/models"
  modules=$(sed -n 's/^module \\\([^ ]*\) .*/\1/p' "$out/netlist.v")
  # Match the patterns against module names, never against files
  set -f
  for module in $modules; do
    for pattern in $SYN_MODELS; do
      # shellcheck disable=SC2254
      case $module in
        $pattern) echo "$module $(echo "$module" | tr -c 'A-Za-z0-9_\n' '_')" >>"$out/models/names" ;;
      esac
    done
  done
  set +f
  [ -s "$out/models/names" ] || { echo "synth: no module matches $SYN_MODELS" >&2; exit 1; }

  # Give the modules plain names, then keep the parent without them
  awk 'NR == FNR {name["\\" $1 " "] = $2 " "; next}
    {for (old in name) {while ((at = index($0, old)) > 0) $0 = substr($0, 1, at - 1) name[old] substr($0, at + length(old))} print}' \
    "$out/models/names" "$out/netlist.v" >"$out/models/netlist.v"
  models=$(awk '{print $2}' "$out/models/names" | tr '\n' ' ')
  awk -v models=" $models" '$1 == "module" && index(models, " " $2 " ") {skip = 1}
    !skip {print} $1 == "endmodule" {skip = 0}' "$out/models/netlist.v" >"$out/models/parent.v"

  for model in $models; do
    if [ "$reuse" = 1 ] && [ -f "$out/models/$model.figures" ]; then
      echo "synth: $top reuses the model $model"
      continue
    fi
    SYN_MODEL=$model SYN_OUT=$out SYN_LIBS=$libs SYN_NETLIST=$out/models/netlist.v \
      openroad -no_init -no_splash -exit "$syn_home/model.tcl" >"$out/models/$model.log" 2>&1
    grep '^model:' "$out/models/$model.log"
  done
fi

# Buffer and time with OpenROAD
if [ -n "$models" ]; then
  SYN_TOP=$top SYN_OUT=$out SYN_LIBS=$libs SYN_SDC=$syn_home/constraints.sdc \
    SYN_MODELS=$models SYN_NETLIST=$out/models/parent.v \
    openroad -no_init -no_splash -exit "$syn_home/repair.tcl" >"$out/repair.log" 2>&1
else
  SYN_TOP=$top SYN_OUT=$out SYN_LIBS=$libs SYN_SDC=$syn_home/constraints.sdc \
    openroad -no_init -no_splash -exit "$syn_home/repair.tcl" >"$out/repair.log" 2>&1
fi
echo "synth: $top repair and timing took $(($(date +%s) - start)) s"

# Summarize
figure() {
  awk -v key="$1" -v field="$2" '$1 == "figure" && $2 == key {print $field; exit}' "$out/repair.log"
}
area=$(figure area 3)
echo "result: top=$top params='$*' cells=$(figure cells 3) flops=$(figure flops 3)" \
  "area_um2=$area reg2reg_ps=$(figure reg2reg 3) in2reg_ps=$(figure in2reg 3)" \
  "reg2out_ps=$(figure reg2out 3) from=$(figure reg2reg 4) to=$(figure reg2reg 5)" \
  "runtime_s=$(($(date +%s) - start))"

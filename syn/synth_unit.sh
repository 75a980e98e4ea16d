#!/usr/bin/env bash
# Synthesize one unit, or fr_top, of the default build on ASAP7 (RVT, slow corner), print its cell count and write its netlist.
# usage: syn/synth_unit.sh TOP [-G NAME=VALUE ...]
set -euo pipefail
top=$1
shift
out=${FR_SYN_OUT:-build}
libdir=$(bash syn/asap7_libs.sh)
mkdir -p "$out/syn"
rm -f "$out/syn/$top.log" "$out/syn/$top.stat" "$out/syn/$top.v"

# The recipe itself is syn/synth.tcl, the same for every unit and the top.
FR_TOP=$top FR_ARGS="$*" FR_LIBDIR=$libdir FR_OUT=$out/syn yosys -q -l "$out/syn/$top.log" -c syn/synth.tcl
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$out/syn/$top.stat")
if [ -z "$cells" ]; then
  echo "$top: no cell count in $out/syn/$top.stat" >&2
  exit 1
fi
echo "$top: $cells cells"

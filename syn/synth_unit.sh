#!/usr/bin/env bash
# Synthesize one unit of the default build on ASAP7 (RVT, slow corner), print its cell count and write its netlist.
# usage: syn/synth_unit.sh TOP [-G NAME=VALUE ...]
set -euo pipefail
top=$1
shift
libdir=${TMPDIR:-/tmp}/fr_asap7
mkdir -p "$libdir" build/syn
for lib in AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120; do
  [ -f "$libdir/$lib.lib" ] || zcat "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_$lib.lib.gz" > "$libdir/$lib.lib"
done
cp -n "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$libdir/SEQ_RVT_SS_nldm_220123.lib"
liberty=""
for lib in "$libdir"/*.lib; do liberty="$liberty -liberty $lib"; done

# A black-boxed RAM array is turned into ports, so STA times its pins at the port budget.
yosys -q -l "build/syn/$top.log" -p "read_slang -f rtl/fr_top.f --top $top $*;
  hierarchy -top $top; synth -flatten -top $top; rename -wire;
  dfflibmap -liberty $libdir/SEQ_RVT_SS_nldm_220123.lib -dont_use *ICG* -dont_use *SDF* -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*;
  abc $liberty -dont_use *ICG* -dont_use *SDF* -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*; expose -evert t:fr_ram_array; opt_clean -purge; tee -o build/syn/$top.stat stat $liberty;
  write_verilog -noattr build/syn/$top.v"
cells=$(awk '/cells$/ || /Number of cells/ {print $1 == "Number" ? $NF : $1; exit}' "build/syn/$top.stat")
echo "$top: $cells cells"

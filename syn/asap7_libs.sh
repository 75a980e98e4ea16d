#!/usr/bin/env bash
# Unpack the ASAP7 RVT slow-corner libraries once and print their folder.
set -euo pipefail
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
libdir=${TMPDIR:-/tmp}/fr_asap7
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$libdir"

# Each library is written under a temporary name and renamed, so runs started
# at the same time never read a half-written file.
for lib in AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120; do
  if [ ! -s "$libdir/$lib.lib" ]; then
    tmp=$(mktemp "$libdir/.$lib.XXXXXX")
    zcat "$nldm/asap7sc7p5t_$lib.lib.gz" > "$tmp"
    mv "$tmp" "$libdir/$lib.lib"
  fi
done
if [ ! -s "$libdir/SEQ_RVT_SS_nldm_220123.lib" ]; then
  tmp=$(mktemp "$libdir/.SEQ.XXXXXX")
  cp "$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$tmp"
  mv "$tmp" "$libdir/SEQ_RVT_SS_nldm_220123.lib"
fi
echo "$libdir"

#!/usr/bin/env bash
# Time one synthesized unit, or fr_top, at the slow corner and print its worst setup slack and latch borrow.
# usage: syn/timing_unit.sh TOP (after syn/synth_unit.sh TOP)
set -euo pipefail
top=$1
out=${FR_SYN_OUT:-build}
libdir=$(bash syn/asap7_libs.sh)
lefdir=$FLOW_HOME/platforms/asap7/lef
mkdir -p "$out/timing"
rpt=$out/timing/$top.rpt
rm -f "$rpt"
[ -s "$out/syn/$top.v" ] || { echo "$top: no netlist $out/syn/$top.v" >&2; exit 1; }

# The yosys netlist drives hundreds of loads from one flop or gate where layout
# would buffer, so we time it as mapped and again after port and pre-placement
# buffering, which keeps to the dont_use list of synthesis. Recovery and removal
# are off because the resets have no buffer tree yet. Every latch D pin is
# reported, because a path that borrows through a clock-gate latch shows zero
# slack at the latch and hides among the others.
openroad -no_init -no_splash -exit > "$rpt" 2>&1 <<EOT
read_lef $lefdir/asap7_tech_1x_201209.lef
read_lef $lefdir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [lsort [glob $libdir/*.lib]] { read_liberty \$lib }
read_verilog $out/syn/$top.v
link_design $top
read_sdc syn/fr_unit.sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* *ICG* *SDF*}
set sta_recovery_removal_checks_enabled 0

check_setup -verbose
puts "unbuffered [sta::format_time [sta::worst_slack_cmd max] 0]"
report_checks -path_delay max -fields {fanout} -digits 0
buffer_ports -inputs -outputs
repair_design -pre_placement
puts "buffered"

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 0
report_checks -path_delay min -group_path_count 1 -digits 0
set latch_pins [all_registers -level_sensitive -data_pins]
puts "latch pins [llength \$latch_pins]"
if {[llength \$latch_pins] > 0} {
  report_checks -path_delay max -to \$latch_pins -group_path_count [llength \$latch_pins] -endpoint_path_count 1 -digits 0
}
puts "latch report end"
report_worst_slack -max -digits 0
report_wns -digits 0
report_tns -digits 0
EOT
unbuffered=$(awk '/^unbuffered/ {print $2}' "$rpt")
slack=$(awk '/^worst slack max/ {print $NF}' "$rpt")
tns=$(awk '/^tns/ {print $NF}' "$rpt")
latches=$(awk '/^latch pins/ {print $NF}' "$rpt")
borrow=$(awk '/^latch pins/ {on = 1} /^latch report end/ {on = 0} on && /time borrowed from endpoint/ && $1 > max {max = $1} END {print max + 0}' "$rpt")
if [ -z "$slack" ] || [ -z "$unbuffered" ] || [ -z "$tns" ] || [ -z "$latches" ] || ! grep -q '^latch report end' "$rpt"; then
  echo "$top: timing report $rpt incomplete" >&2
  exit 1
fi
echo "$top: worst setup slack $slack ps ($unbuffered ps unbuffered), tns $tns ps, latch borrow $borrow ps ($latches latch pins)"

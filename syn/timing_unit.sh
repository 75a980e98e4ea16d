#!/usr/bin/env bash
# Time one synthesized unit at the slow corner and print its worst setup slack.
# usage: syn/timing_unit.sh TOP (after syn/synth_unit.sh TOP)
set -euo pipefail
top=$1
libdir=${TMPDIR:-/tmp}/fr_asap7
lefdir=$FLOW_HOME/platforms/asap7/lef
mkdir -p build/timing

# The yosys netlist drives hundreds of loads from one flop or gate where layout
# would buffer, so we time it as mapped and again after port and pre-placement buffering.
# Recovery and removal are off because the resets have no buffer tree yet.
openroad -no_init -no_splash -exit > "build/timing/$top.rpt" 2>&1 <<EOT
read_lef $lefdir/asap7_tech_1x_201209.lef
read_lef $lefdir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [lsort [glob $libdir/*.lib]] { read_liberty \$lib }
read_verilog build/syn/$top.v
link_design $top
read_sdc syn/fr_unit.sdc
set sta_recovery_removal_checks_enabled 0

check_setup -verbose
puts "unbuffered [sta::format_time [sta::worst_slack_cmd max] 0]"
report_checks -path_delay max -fields {fanout} -digits 0
buffer_ports -inputs -outputs
repair_design -pre_placement
puts "buffered"

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 0
report_checks -path_delay min -group_path_count 1 -digits 0
report_worst_slack -max -digits 0
report_wns -digits 0
report_tns -digits 0
EOT
unbuffered=$(awk '/^unbuffered/ {print $2}' "build/timing/$top.rpt")
slack=$(awk '/^worst slack max/ {print $NF}' "build/timing/$top.rpt")
tns=$(awk '/^tns/ {print $NF}' "build/timing/$top.rpt")
borrow=$(awk '/^buffered/ {on = 1} on && /actual time borrow/ && $NF > max {max = $NF} END {print max + 0}' "build/timing/$top.rpt")
echo "$top: worst setup slack ${slack:-none} ps (${unbuffered:-none} ps unbuffered), tns ${tns:-none} ps, latch borrow $borrow ps"

# Sign-off checks of one routed unit: routing, router DRC, and setup and hold at WC and BC
# Environment: FR_UNIT, FR_RESULTS and FR_REPORTS (the flow's folders of that unit), FR_ROOT, FLOW_HOME.

set unit $::env(FR_UNIT)
set results $::env(FR_RESULTS)
set reports $::env(FR_REPORTS)
set platform $::env(FLOW_HOME)/platforms/asap7
set failures {}

# Libraries per corner, the same files as the flow reads
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  foreach lib {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
      OA_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib SIMPLE_RVT_%s_nldm_211120.lib.gz} {
    read_liberty -corner $corner $platform/lib/NLDM/asap7sc7p5t_[format $lib $tag]
  }
}

read_db $results/6_final.odb
# The unit is signed off against the constraints in the repository, not the
# copy that the flow wrote when the layout started.
read_sdc $::env(FR_ROOT)/pnr/fr_unit.sdc
source $platform/setRC.tcl
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# Cells, without tap, filler and decap cells
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {![regexp {^(TAPCELL|FILLER|DECAP)} $master]} {
    incr cells
  }
}
puts "result cells $cells"

# Routing
# A signal net with two or more pins and no wire is unrouted.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted [$net getName]"
  } else {
    incr routed
  }
}
puts "result routed $routed"
puts "result unrouted $unrouted"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# Router DRC
# The router writes its report on every run, empty when clean.
set drc_file $reports/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts "result drc missing"
  lappend failures "no router DRC report"
} else {
  set handle [open $drc_file]
  set drc [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  puts "result drc $drc"
  if {$drc > 0} {
    lappend failures "$drc router DRC violations"
  }
}

# Timing
check_setup -verbose
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$min_max]
    puts [format "result %s_%s %.0f" $check $corner $slack]
    if {$slack < 0} {
      lappend failures "$check slack $slack ps at $corner"
    }
  }
}
foreach corner {WC BC} {
  puts "worst paths at $corner"
  report_checks -corner $corner -path_delay max -group_path_count 3 -fields {fanout} -digits 0
  report_checks -corner $corner -path_delay min -group_path_count 3 -digits 0
}
report_check_types -max_slew -max_capacitance -violators

if {[llength $failures] > 0} {
  puts "result verdict fail: [join $failures {, }]"
  exit 1
}
puts "result verdict pass"

# Layout constraints of one Froe-DFT unit at 533 MHz, slow and fast corners

set clk_period 1876
set tck_period 20000

# Clocks
# The flow propagates the clocks after CTS. The fr_cg gates need no generated
# clock, because STA carries clk through the latch and AND of each gate.
create_clock -name clk -period $clk_period [get_ports clk]
set tck_ports {}
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  set tck_ports {trst_n tms tdi tdo tdo_en}

  # Clock crossings
  # clk and tck meet only in the synchronizer wrappers. We cut paths from the
  # other clock into fr_sync2 and fr_rst_sync flops, whose first stage resolves
  # the metastability. The fr_hs data is held from request to acknowledge and
  # taken two destination edges after the request is sampled, so its hold check
  # across the clocks is cut and its delay is bounded by one clk period. Each
  # exception ends only at flops of the destination clock, so the checks within
  # a domain stay, and any other crossing is timed as usual and fails.
  proc fr_flops_on {clock patterns} {
    set on_clock {}
    foreach cell [all_registers -cells -clock $clock] {
      dict set on_clock [get_full_name $cell] 1
    }
    set flops {}
    foreach cell [get_cells -quiet $patterns] {
      if {[dict exists $on_clock [get_full_name $cell]]} {
        lappend flops $cell
      }
    }
    if {[llength $flops] == 0} {
      error "no flops of $patterns on $clock"
    }
    return $flops
  }

  foreach {from to} {clk tck tck clk} {
    set sync_flops [fr_flops_on $to {*.meta_q* *.sync_q*}]
    set data_flops [fr_flops_on $to *.dst_data_q*]
    set_false_path -from [get_clocks $from] -to $sync_flops
    set_false_path -hold -from [get_clocks $from] -to $data_flops
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to $data_flops $clk_period
  }
}

# Port delays
# A port is budgeted as a neighbour flop plus a little logic, 25 percent of the
# period at most. The input minimum of 5 percent stands for the neighbour's
# clock-to-output. An output must hold for the same 5 percent after the edge,
# because that is what the neighbour's input minimum assumes, so its minimum
# output delay is negative.
proc fr_port_delays {clock period ports} {
  set inputs [get_ports -quiet $ports -filter "direction == input"]
  set outputs [get_ports -quiet $ports -filter "direction == output"]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {0.25 * $period}] $inputs
    set_input_delay -clock $clock -min [expr {0.05 * $period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {0.25 * $period}] $outputs
    set_output_delay -clock $clock -min [expr {-0.05 * $period}] $outputs
  }
}

# Every port but the clocks is timed, the resets included: rst_n leaves the
# reset synchronizer of fr_top on clk, so recovery and removal are checked
# against the same budget. The clock pin of the black-boxed RAM array becomes
# an output that clk drives straight through, and is left as a clock.
set clk_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[lsearch -exact [concat {clk tck} $tck_ports] $name] < 0 &&
      ![string match *.clk $name]} {
    lappend clk_ports $name
  }
}
fr_port_delays clk $clk_period $clk_ports
if {[llength $tck_ports] > 0} {
  fr_port_delays tck $tck_period $tck_ports
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2 [all_outputs]

# Asynchronous inputs
# axi_en and axi_rst_n come from other reset and security domains of the SoC,
# so their paths are not timed against clk. axi_en reaches only the first stage
# of an fr_sync2. axi_rst_n also holds the port's VALID and READY outputs low
# and gates the one flop per channel that decides a handshake; the master is
# reset with it, so a handshake on the edge of its fall may go either way.
set_false_path -from [get_ports -quiet {axi_en axi_rst_n}]

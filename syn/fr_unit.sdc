# One unit of Froe-DFT at 533 MHz, slow corner, ideal clocks before CTS

set clk_period 1876
set tck_period 20000

# Clocks
# The fr_cg gated clocks need no generated clock. STA carries clk through the
# latch-and-AND of each gate and checks the enable at the AND.
create_clock -name clk -period $clk_period [get_ports clk]
set tck_ports {}
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  set tck_ports {tms tdi tdo tdo_en}

  # The TAP crosses to clk only through fr_sync2 and fr_hs, whose data is held
  # stable from request to acknowledge, so the two clocks are not timed together.
  set_clock_groups -asynchronous -group clk -group tck
}

# Port delays
# A unit port is budgeted as a neighbour flop plus a little logic, 25 percent of
# the period at most. The minimum of 5 percent stands for one clock-to-output at
# an input and for the neighbour's hold margin at an output.
proc fr_port_delays {clock period ports} {
  set inputs [get_ports -quiet $ports -filter "direction == input"]
  set outputs [get_ports -quiet $ports -filter "direction == output"]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr 0.25 * $period] $inputs
    set_input_delay -clock $clock -min [expr 0.05 * $period] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr 0.25 * $period] $outputs
    set_output_delay -clock $clock -min [expr 0.05 * $period] $outputs
  }
}

# The clock pin of a black-boxed RAM array is a clock, not a data port.
set clk_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[lsearch -exact [concat {clk tck trst_n} $tck_ports] $name] < 0 &&
      ![string match *.clk $name]} {
    lappend clk_ports $name
  }
}
fr_port_delays clk $clk_period $clk_ports
if {[llength $tck_ports] > 0} {
  fr_port_delays tck $tck_period [concat $tck_ports [get_full_name [get_ports -quiet trst_n]]]
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2 [all_outputs]

# Resets
# Reset nets are unbuffered before placement, so we leave the asynchronous reset
# ports untimed here. Recovery and removal are checked after CTS in the layout.
set_false_path -from [get_ports -quiet {rst_n trst_n}]

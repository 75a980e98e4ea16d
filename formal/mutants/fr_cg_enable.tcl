# Gated flops onto clk. The gate of fr_cg_enable.v drives its enable on the
# clock net, so every flop clocked from anything but clk takes that net as a
# clock enable of the same polarity and is clocked from clk.
yosys -import
if {$argc != 1} {error "fr_cg_enable: give the top module"}
yosys cd [lindex $argv 0]

proc listed {args} {
  set names {}
  foreach line [split [tee -q -s result.string select -list {*}$args] "\n"] {
    set line [string trim $line]
    if {$line ne ""} {lappend names [lindex [split $line /] 1]}
  }
  return $names
}

set flops 0
foreach polarity {0 1} {
  foreach cell [listed {t:$dff} r:CLK_POLARITY=$polarity %i w:clk %co1 %d] {
    set enable [lindex [listed $cell %ci1:+\[CLK\] w:* %i] 0]
    if {$enable eq "" || $enable eq "clk"} {error "fr_cg_enable: no gate signal on $cell"}
    setparam -type {$dffe} -set EN_POLARITY $polarity -set CLK_POLARITY 1 $cell
    connect -port $cell EN $enable
    connect -port $cell CLK clk
    incr flops
  }
}
if {$flops == 0} {error "fr_cg_enable: no gated flop found"}
yosys cd ..
puts "fr_cg_enable: $flops gated flops on clk"

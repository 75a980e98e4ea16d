# Yosys recipe of syn/synth_unit.sh, the same for every unit and for fr_top.
# Environment: FR_TOP, FR_ARGS (slang -G options), FR_LIBDIR, FR_OUT.
set top $::env(FR_TOP)
set libdir $::env(FR_LIBDIR)
set out $::env(FR_OUT)
set liberty {}
foreach lib [lsort [glob $libdir/*.lib]] { lappend liberty -liberty $lib }
set dont_use {-dont_use *ICG* -dont_use *SDF* -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*}

# slang elaborates the design flat, with every RAM array left as a black box
yosys read_slang -f rtl/fr_top.f --top $top {*}$::env(FR_ARGS) --blackboxed-module fr_ram_array

# slang declares one black box for all arrays, with the ports of one of them.
# Each array gets a black box of its own widths, so that its pins become ports
# of the right width below.
set stub_file $out/$top.ram_stubs.v
set stubs [open $stub_file w]
set types {}
foreach path [yosys tee -q -s result.string select -list t:fr_ram_array] {
  set split [string first / $path]
  set module [string range $path 0 [expr {$split - 1}]]
  set cell [string range $path [expr {$split + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set addr_w [rtlil::get_param -uint $module $cell ADDR_W]
  set type fr_ram_array_a${addr_w}_w${width}
  if {[lsearch -exact $types $type] < 0} {
    lappend types $type
    puts $stubs "module $type (input clk, input en, input we, input \[[expr {$addr_w - 1}]:0\] addr,"
    puts $stubs "  input \[[expr {$width - 1}]:0\] wdata, output \[[expr {$width - 1}]:0\] rdata);"
    puts $stubs "endmodule"
  }
  yosys setparam -unset DEPTH -unset ADDR_W -unset WIDTH $path
  yosys chtype -set $type $path
}
close $stubs
if {[llength $types] > 0} {
  yosys read_verilog -lib $stub_file
}

# Black-box pins become ports, so STA times them at the port budget.
yosys hierarchy -check -top $top
yosys synth -flatten -top $top
yosys rename -wire
yosys dfflibmap -liberty $libdir/SEQ_RVT_SS_nldm_220123.lib {*}$dont_use
yosys abc {*}$liberty {*}$dont_use
yosys expose -evert t:fr_ram_array*
yosys opt_clean -purge
yosys tee -o $out/$top.stat stat {*}$liberty
yosys write_verilog -noattr $out/$top.v

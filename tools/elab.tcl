# Elaboration check of one build: no latch outside the clock gates, no loop,
# no undriven or multiply driven net. The file list comes from FR_FILELIST and
# the top from FR_TOP (fr_top when unset).
set top fr_top
if {[info exists ::env(FR_TOP)]} { set top $::env(FR_TOP) }
yosys read_slang -f $::env(FR_FILELIST) --top $top
yosys hierarchy -check -top $top
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u w:*_cg.enable_latch %ci1:+\$dlatch\[Q\] %d
yosys flatten
yosys opt_clean
yosys check -assert

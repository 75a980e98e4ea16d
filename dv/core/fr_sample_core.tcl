# Sample core to a flat netlist of cells that kyupy's built-in library reads.
# Run from the repository root; the netlist goes to FR_CORE_NETLIST.
yosys read_verilog -lib dv/core/fr_sample_scan_cell.v
yosys read_verilog dv/core/fr_sample_lane.v dv/core/fr_sample_core.v
yosys hierarchy -check -top fr_sample_core
yosys synth -flatten -top fr_sample_core -noabc
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR
yosys opt_clean -purge
yosys techmap -map dv/core/fr_sample_cells.v
yosys opt_clean -purge
yosys tee -o $::env(FR_CORE_NETLIST).stat stat
yosys write_verilog -noattr -noexpr -nohex -nodec $::env(FR_CORE_NETLIST)

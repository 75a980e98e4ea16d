`verilator_config
// The localparam include files are shared whole, and each module uses only some of their fields.
lint_off -rule UNUSEDPARAM
// The clock gate holds the one intended latch of the design.
lint_off -rule LATCH -file "*fr_cg.v"
// Functional write data is packed at 144 bits per memory, and narrower memories leave the top bits unused.
lint_off -rule UNUSEDSIGNAL -file "*fr_top.v" -match "*mem_wdata*"
// The capture busy flag is read through the capture segment, not at the top.
lint_off -rule UNUSEDSIGNAL -file "*fr_top.v" -match "*cap_busy*"
// The AXI cache, protection, QoS and lock attributes are ignored by the port.
lint_off -rule UNUSEDSIGNAL -file "*fr_top.v" -match "*axi_*lock*"
lint_off -rule UNUSEDSIGNAL -file "*fr_top.v" -match "*axi_*cache*"
lint_off -rule UNUSEDSIGNAL -file "*fr_top.v" -match "*axi_*prot*"
lint_off -rule UNUSEDSIGNAL -file "*fr_top.v" -match "*axi_*qos*"
// AXI address bits 1:0 are ignored, because every beat is a whole word.
lint_off -rule UNUSEDSIGNAL -file "*fr_axi_*.v" -match "*axi_awaddr*"
lint_off -rule UNUSEDSIGNAL -file "*fr_axi_*.v" -match "*axi_araddr*"
// The write control takes only the UPDATE segment number from the data; the image and PKT_IN take the word.
lint_off -rule UNUSEDSIGNAL -file "*fr_axi_wr.v" -match "*axi_wdata*"

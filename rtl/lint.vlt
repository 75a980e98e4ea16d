`verilator_config
// The localparam include files are shared whole, and each module uses only some of their fields.
lint_off -rule UNUSEDPARAM

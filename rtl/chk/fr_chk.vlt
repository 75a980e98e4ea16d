`verilator_config
// Read only with the bound checkers. They sample the resets in disable iff, which Verilator counts as
// a synchronous use of every reset net, so the RTL lint runs without this waiver.
lint_off -rule SYNCASYNCNET

`verilator_config

// The synchronizer output is flopped as data by its last stage and drives
// asynchronous resets downstream, which is the purpose of the module.
lint_off -rule SYNCASYNCNET -file "*rtl/common/mg_rst_sync.sv"

// Assertions switch off through the reset in their disable clause, which
// the lint counts as a synchronous use of a net that also resets flip-flops
// asynchronously. No flip-flop in the design uses a reset synchronously.
lint_off -rule SYNCASYNCNET

// The package constants serve both builds and every unit, so a build does not
// read each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/mg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/mg_ldpc_tables_pkg.sv"

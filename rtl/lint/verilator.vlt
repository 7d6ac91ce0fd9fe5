`verilator_config

// The synchronizer output is flopped as data by its last stage and drives
// asynchronous resets downstream, which is the purpose of the module.
lint_off -rule SYNCASYNCNET -file "*rtl/common/mg_rst_sync.sv"

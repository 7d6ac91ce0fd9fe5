rtl/arq/mg_arq_pkg.sv
rtl/arq/mg_arq_xfer.sv
rtl/arq/mg_arq_tx.sv
rtl/arq/mg_arq_rx.sv
rtl/arq/mg_arq.sv

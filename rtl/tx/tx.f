rtl/tx/mg_tx_tables_pkg.sv
rtl/tx/mg_ldpc_enc_buf.sv
rtl/tx/mg_ldpc_enc.sv
rtl/tx/mg_tx_framer.sv
rtl/tx/mg_tx_shaper.sv
rtl/tx/mg_tx_upconv.sv
rtl/tx/mg_tx.sv

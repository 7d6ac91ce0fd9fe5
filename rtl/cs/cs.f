rtl/cs/mg_crc32.sv
rtl/cs/mg_cs_tx.sv
rtl/cs/mg_cs_rx.sv
rtl/cs/mg_cs.sv

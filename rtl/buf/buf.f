rtl/buf/mg_buf.sv

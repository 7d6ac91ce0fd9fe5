rtl/dmp/mg_dmp_tables_pkg.sv
rtl/dmp/mg_dmp_front.sv
rtl/dmp/mg_dmp_square.sv
rtl/dmp/mg_dmp_search.sv
rtl/dmp/mg_dmp_turn.sv
rtl/dmp/mg_dmp_carrier.sv
rtl/dmp/mg_dmp_hdr.sv
rtl/dmp/mg_dmp_est.sv
rtl/dmp/mg_dmp_llr.sv
rtl/dmp/mg_dmp.sv

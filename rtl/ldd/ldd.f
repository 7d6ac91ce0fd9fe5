rtl/ldd/mg_ldd_pkg.sv
rtl/ldd/mg_ldd_rotate.sv
rtl/ldd/mg_ldd_post_mem.sv
rtl/ldd/mg_ldd_input.sv
rtl/ldd/mg_ldd_front.sv
rtl/ldd/mg_ldd_cnu.sv
rtl/ldd/mg_ldd_back.sv
rtl/ldd/mg_ldd_ctrl.sv
rtl/ldd/mg_ldd_output.sv
rtl/ldd/mg_ldd.sv

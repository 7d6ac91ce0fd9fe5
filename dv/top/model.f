+incdir+dv/top
+define+MG_TOP_DUT=mg_top_model
+define+MG_TOP_SELFTEST
rtl/mg_pkg.sv
dv/phy/mg_wall_clock.c
dv/phy/mg_channel.sv
dv/top/mg_top_regs_pkg.sv
dv/top/mg_top_pkg.sv
dv/top/mg_top_link.sv
dv/top/mg_top_if.sv
dv/top/mg_top_model.sv
dv/top/tb_mg_top.sv

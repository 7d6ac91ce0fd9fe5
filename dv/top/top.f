+incdir+dv/top
dv/phy/mg_wall_clock.c
dv/phy/mg_channel.sv
dv/link/mg_macro_backdoor.sv
dv/common/mg_tmr_upset.sv
dv/top/mg_top_probe.sv
dv/top/mg_top_regs_pkg.sv
dv/top/mg_top_pkg.sv
dv/link/mg_link_model.sv
dv/top/mg_top_check_pkg.sv
dv/top/mg_top_link.sv
dv/top/mg_top_if.sv
dv/top/tb_mg_top.sv

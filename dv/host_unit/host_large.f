rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/host/host.f
dv/host_unit/mg_host_tb_if.sv
dv/host_unit/mg_host_tb_pkg.sv
dv/host_unit/tb_mg_host.sv

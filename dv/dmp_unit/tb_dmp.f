rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/dmp/dmp.f
dv/dmp_unit/tb_mg_dmp.sv

rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/trk/trk.f
dv/trk_unit/tb_mg_trk.sv

+define+MG_BUILD_SMALL
rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/ldd/ldd.f
-f rtl/dfe/dfe.f
-f rtl/acq/acq.f
-f rtl/trk/trk.f
-f rtl/dmp/dmp.f
dv/phy/mg_wall_clock.c
dv/phy/mg_channel.sv
dv/phy/tb_mg_rxchain.sv

+define+MG_BUILD_SMALL
rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/acq/acq.f
dv/dfe_unit/tb_mg_acq_pull.sv

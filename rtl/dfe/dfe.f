rtl/dfe/mg_dfe_tables_pkg.sv
rtl/dfe/mg_dfe_dc.sv
rtl/dfe/mg_dfe_mixer.sv
rtl/dfe/mg_dfe_cic.sv
rtl/dfe/mg_dfe_fir.sv
rtl/dfe/mg_dfe_agc.sv
rtl/dfe/mg_dfe.sv

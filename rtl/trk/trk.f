rtl/trk/mg_trk_tables_pkg.sv
rtl/trk/mg_trk_known_pkg.sv
rtl/trk/mg_trk_cmul.sv
rtl/trk/mg_trk_farrow.sv
rtl/trk/mg_trk_engine.sv
rtl/trk/mg_trk_timing.sv
rtl/trk/mg_trk_refine.sv
rtl/trk/mg_trk_carrier.sv
rtl/trk/mg_trk.sv

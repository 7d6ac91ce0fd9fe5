rtl/acq/mg_acq_tables_pkg.sv
rtl/acq/mg_acq_power.sv
rtl/acq/mg_acq_band_edge.sv
rtl/acq/mg_acq_fll.sv
rtl/acq/mg_acq_step.sv
rtl/acq/mg_acq.sv

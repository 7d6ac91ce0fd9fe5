+incdir+rtl/common
rtl/common/mg_ram_pkg.sv
rtl/common/mg_secded_pkg.sv
rtl/common/mg_ldpc_tables_pkg.sv
rtl/common/mg_mult.sv
rtl/common/mg_split_acc.sv
rtl/common/mg_angle.sv
rtl/common/mg_lag_corr.sv
rtl/common/mg_rst_sync.sv
rtl/common/mg_fifo.sv
rtl/common/mg_ram_sp.sv
rtl/common/mg_ram_1r1w.sv
rtl/common/mg_secded_enc.sv
rtl/common/mg_secded_dec.sv
rtl/common/mg_secded_39_32_enc.sv
rtl/common/mg_secded_39_32_dec.sv
rtl/common/mg_tmr_copy.sv
rtl/common/mg_tmr_reg.sv
rtl/common/mg_tmr_gather.sv
rtl/common/macro_models/mg_fakeram_model.sv
rtl/common/macro_models/mg_fakeregfile_model.sv
rtl/common/macro_models/fakeram7_2048x39.sv
rtl/common/macro_models/fakeram7_256x256.sv
rtl/common/macro_models/fakeram7_64x256.sv
rtl/common/macro_models/fakeram7_128x64.sv
rtl/common/macro_models/fakeram7_256x32.sv
rtl/common/macro_models/fakeram7_256x34.sv
rtl/common/macro_models/fakeram7_64x21.sv
rtl/common/macro_models/fakeram7_64x25.sv
rtl/common/macro_models/fakeram7_64x28.sv
rtl/common/macro_models/fakeregfile_128x64.sv
rtl/common/macro_models/fakeregfile_64x64.sv
rtl/common/macro_models/fakeregfile_32x46.sv

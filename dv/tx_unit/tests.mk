# Transmitter unit tests

TESTS += tx_enc
tx_enc_TOP := tb_mg_tx_enc
tx_enc_FILES := dv/tx_unit/tx.f dv/tx_unit/tb_mg_tx_enc.sv
tx_enc_PRE := python3 dv/tx_unit/gen_enc_vectors.py --out $(BUILD)/tx_enc --seed 7
tx_enc_ARGS := +vectors=$(BUILD)/tx_enc
tx_enc_SEEDS := 1 2 3
tx_enc_RANDOM_INIT := mg_ldpc_enc mg_ldpc_enc_buf

TESTS += tx_symbols
tx_symbols_TOP := tb_mg_tx
tx_symbols_FILES := dv/tx_unit/tx.f dv/tx_unit/tb_mg_tx.sv
tx_symbols_PRE := python3 dv/tx_unit/gen_tx_vectors.py --out $(BUILD)/tx_symbols --seed 3
tx_symbols_ARGS := +vectors=$(BUILD)/tx_symbols
tx_symbols_SEEDS := 1 2
tx_symbols_RANDOM_INIT := mg_tx mg_tx_framer mg_tx_shaper mg_tx_upconv mg_ldpc_enc

TESTS += tx_symbols_small
tx_symbols_small_TOP := tb_mg_tx
tx_symbols_small_FILES := dv/tx_unit/small.f dv/tx_unit/tb_mg_tx.sv
tx_symbols_small_PRE := python3 dv/tx_unit/gen_tx_vectors.py --out $(BUILD)/tx_symbols_small --seed 4
tx_symbols_small_ARGS := +vectors=$(BUILD)/tx_symbols_small
tx_symbols_small_RANDOM_INIT := mg_tx mg_tx_framer mg_tx_shaper mg_tx_upconv

TESTS += tx_shaper
tx_shaper_TOP := tb_mg_tx_dsp
tx_shaper_FILES := dv/tx_unit/tx.f dv/tx_unit/tb_mg_tx_dsp.sv
tx_shaper_PRE := python3 dv/tx_unit/gen_dsp_vectors.py --out $(BUILD)/tx_shaper --seed 5
tx_shaper_ARGS := +vectors=$(BUILD)/tx_shaper

TESTS += tx_shaper_small
tx_shaper_small_TOP := tb_mg_tx_dsp
tx_shaper_small_FILES := dv/tx_unit/small.f dv/tx_unit/tb_mg_tx_dsp.sv
tx_shaper_small_PRE := python3 dv/tx_unit/gen_dsp_vectors.py --small --out $(BUILD)/tx_shaper_small --seed 6
tx_shaper_small_ARGS := +vectors=$(BUILD)/tx_shaper_small

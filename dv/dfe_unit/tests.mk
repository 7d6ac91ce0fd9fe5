# Receive front-end and acquisition unit tests

TESTS += dfe_unit_large
dfe_unit_large_TOP := tb_mg_dfe
dfe_unit_large_FILES := dv/dfe_unit/tb_dfe_large.f
dfe_unit_large_PRE := python3 dv/dfe_unit/gen_dfe_vectors.py --build large --out $(BUILD)/dfe_unit_large/vec
dfe_unit_large_ARGS := +vectors=$(BUILD)/dfe_unit_large/vec
dfe_unit_large_SEEDS := 1 2
dfe_unit_large_RANDOM_INIT := mg_dfe mg_dfe_dc mg_dfe_mixer mg_dfe_cic mg_dfe_fir mg_dfe_agc

TESTS += dfe_unit_small
dfe_unit_small_TOP := tb_mg_dfe
dfe_unit_small_FILES := dv/dfe_unit/tb_dfe_small.f
dfe_unit_small_PRE := python3 dv/dfe_unit/gen_dfe_vectors.py --build small --out $(BUILD)/dfe_unit_small/vec
dfe_unit_small_ARGS := +vectors=$(BUILD)/dfe_unit_small/vec
dfe_unit_small_SEEDS := 1
dfe_unit_small_RANDOM_INIT := mg_dfe mg_dfe_dc mg_dfe_mixer mg_dfe_cic mg_dfe_fir mg_dfe_agc

TESTS += acq_unit_large
acq_unit_large_TOP := tb_mg_acq
acq_unit_large_FILES := dv/dfe_unit/tb_acq_large.f
acq_unit_large_PRE := python3 dv/dfe_unit/gen_acq_vectors.py --build large --set hail --out $(BUILD)/acq_unit_large/vec
acq_unit_large_ARGS := +vectors=$(BUILD)/acq_unit_large/vec
acq_unit_large_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

TESTS += acq_unit_small
acq_unit_small_TOP := tb_mg_acq
acq_unit_small_FILES := dv/dfe_unit/tb_acq_small.f
acq_unit_small_PRE := python3 dv/dfe_unit/gen_acq_vectors.py --build small --set hail --out $(BUILD)/acq_unit_small/vec
acq_unit_small_ARGS := +vectors=$(BUILD)/acq_unit_small/vec
acq_unit_small_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

TESTS += acq_search_large
acq_search_large_TOP := tb_mg_acq
acq_search_large_FILES := dv/dfe_unit/tb_acq_large.f
acq_search_large_PRE := python3 dv/dfe_unit/gen_acq_vectors.py --build large --set search --out $(BUILD)/acq_search_large/vec
acq_search_large_ARGS := +vectors=$(BUILD)/acq_search_large/vec
acq_search_large_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

TESTS += acq_search_small
acq_search_small_TOP := tb_mg_acq
acq_search_small_FILES := dv/dfe_unit/tb_acq_small.f
acq_search_small_PRE := python3 dv/dfe_unit/gen_acq_vectors.py --build small --set search --out $(BUILD)/acq_search_small/vec
acq_search_small_ARGS := +vectors=$(BUILD)/acq_search_small/vec
acq_search_small_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

# Large build at R = 1: tracking from the detection without the FLL
TESTS += acq_early_large
acq_early_large_TOP := tb_mg_acq
acq_early_large_FILES := dv/dfe_unit/tb_acq_large.f
acq_early_large_PRE := python3 dv/dfe_unit/gen_acq_vectors.py --build large --set early --out $(BUILD)/acq_early_large/vec
acq_early_large_ARGS := +vectors=$(BUILD)/acq_early_large/vec +early=1
acq_early_large_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

# The same after a lock, without a reset between the cases: the hand-off carried from
# the last good frequency must wait 16 power blocks for the AGC too
TESTS += acq_carry_large
acq_carry_large_TOP := tb_mg_acq
acq_carry_large_FILES := dv/dfe_unit/tb_acq_large.f
acq_carry_large_PRE := python3 dv/dfe_unit/gen_acq_vectors.py --build large --set early --out $(BUILD)/acq_carry_large/vec
acq_carry_large_ARGS := +vectors=$(BUILD)/acq_carry_large/vec +early=1 +carry=1
acq_carry_large_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

TESTS += acq_pull_large
acq_pull_large_TOP := tb_mg_acq_pull
acq_pull_large_FILES := dv/dfe_unit/tb_acq_pull_large.f
acq_pull_large_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

TESTS += acq_pull_small
acq_pull_small_TOP := tb_mg_acq_pull
acq_pull_small_FILES := dv/dfe_unit/tb_acq_pull_small.f
acq_pull_small_RANDOM_INIT := mg_acq mg_acq_power mg_acq_band_edge mg_acq_fll mg_acq_step

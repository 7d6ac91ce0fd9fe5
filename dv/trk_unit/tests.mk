# Tracking unit tests

TRK_GEN := python3 dv/trk_unit/gen_trk_vectors.py
TRK_INIT := mg_trk mg_trk_farrow mg_trk_engine mg_trk_timing mg_trk_carrier

TESTS += trk_qpsk_track
trk_qpsk_track_TOP := tb_mg_trk
trk_qpsk_track_FILES := dv/trk_unit/tb_trk_large.f
trk_qpsk_track_PRE := $(TRK_GEN) --out $(BUILD)/trk_qpsk_track/vec --symbols 8000 --esn0 10 --ppm 200 --freq 0.002
trk_qpsk_track_ARGS := +vectors=$(BUILD)/trk_qpsk_track/vec +lock_by=1100 +ser_ppm=5000 +evm_db=-9
trk_qpsk_track_SEEDS := 1 2
trk_qpsk_track_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_bpsk_track
trk_bpsk_track_TOP := tb_mg_trk
trk_bpsk_track_FILES := dv/trk_unit/tb_trk_large.f
trk_bpsk_track_PRE := $(TRK_GEN) --out $(BUILD)/trk_bpsk_track/vec --mod bpsk --symbols 8000 --esn0 10 --ppm -200 --freq -0.003 --delay 0.8
trk_bpsk_track_ARGS := +vectors=$(BUILD)/trk_bpsk_track/vec +bpsk=1 +lock_by=1100 +ser_ppm=1000 +evm_db=-9
trk_bpsk_track_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_low_snr
trk_low_snr_TOP := tb_mg_trk
trk_low_snr_FILES := dv/trk_unit/tb_trk_large.f
trk_low_snr_PRE := $(TRK_GEN) --out $(BUILD)/trk_low_snr/vec --symbols 6000 --esn0 3 --ppm 200 --freq 0.0005 --seed 3
trk_low_snr_ARGS := +vectors=$(BUILD)/trk_low_snr/vec +lock_by=2100 +tail=2000 +ser_ppm=180000 +evm_db=-3.5
trk_low_snr_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_equalizer_isi
trk_equalizer_isi_TOP := tb_mg_trk
trk_equalizer_isi_FILES := dv/trk_unit/tb_trk_large.f
trk_equalizer_isi_PRE := $(TRK_GEN) --out $(BUILD)/trk_equalizer_isi/vec --symbols 8000 --esn0 15 --ppm 100 --freq 0.001 --isi 0.3 --rolloff 0.25
trk_equalizer_isi_ARGS := +vectors=$(BUILD)/trk_equalizer_isi/vec +lock_by=1100 +evm_db=-13
trk_equalizer_isi_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_equalizer_gain
trk_equalizer_gain_TOP := tb_mg_trk
trk_equalizer_gain_FILES := dv/trk_unit/tb_trk_large.f
trk_equalizer_gain_PRE := $(TRK_GEN) --out $(BUILD)/trk_equalizer_gain/vec --symbols 8000 --esn0 15 --gain 0.55 --rolloff 0.5
trk_equalizer_gain_ARGS := +vectors=$(BUILD)/trk_equalizer_gain/vec +lock_by=1100 +evm_db=-13
trk_equalizer_gain_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_offload
trk_offload_TOP := tb_mg_trk
trk_offload_FILES := dv/trk_unit/tb_trk_large.f
trk_offload_PRE := $(TRK_GEN) --out $(BUILD)/trk_offload/vec --symbols 16000 --esn0 15 --freq 0.003
trk_offload_ARGS := +vectors=$(BUILD)/trk_offload/vec +lock_by=1100 +evm_db=-13 +freq_expect=2250000 +freq_tol=450000
trk_offload_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_slip
trk_slip_TOP := tb_mg_trk
trk_slip_FILES := dv/trk_unit/tb_trk_large.f
trk_slip_PRE := $(TRK_GEN) --out $(BUILD)/trk_slip/vec --symbols 8000 --esn0 15 --step-at 4000 --step 0.01
trk_slip_ARGS := +vectors=$(BUILD)/trk_slip/vec +evm_db=-12 +expect_slip=1 +slip_after=3900
trk_slip_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_loss
trk_loss_TOP := tb_mg_trk
trk_loss_FILES := dv/trk_unit/tb_trk_large.f
trk_loss_PRE := $(TRK_GEN) --out $(BUILD)/trk_loss/vec --symbols 6000 --esn0 15 --drop-at 2500
trk_loss_ARGS := +vectors=$(BUILD)/trk_loss/vec +expect_loss=1
trk_loss_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_restart
trk_restart_TOP := tb_mg_trk
trk_restart_FILES := dv/trk_unit/tb_trk_large.f
trk_restart_PRE := $(TRK_GEN) --out $(BUILD)/trk_restart/vec --symbols 8000 --esn0 12 --ppm 150 --freq 0.001
trk_restart_ARGS := +vectors=$(BUILD)/trk_restart/vec +restart_at=3000 +lock_by=4200 +evm_db=-11 +ser_ppm=1000
trk_restart_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_reset
trk_reset_TOP := tb_mg_trk
trk_reset_FILES := dv/trk_unit/tb_trk_large.f
trk_reset_PRE := $(TRK_GEN) --out $(BUILD)/trk_reset/vec --symbols 8000 --esn0 12 --ppm -150 --freq 0.001
trk_reset_ARGS := +vectors=$(BUILD)/trk_reset/vec +reset_at=2500 +lock_by=3700 +evm_db=-11 +ser_ppm=1000
trk_reset_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_burst
trk_burst_TOP := tb_mg_trk
trk_burst_FILES := dv/trk_unit/tb_trk_large.f
trk_burst_PRE := $(TRK_GEN) --out $(BUILD)/trk_burst/vec --symbols 8000 --esn0 10 --ppm 200 --freq 0.002 --seed 4
trk_burst_ARGS := +vectors=$(BUILD)/trk_burst/vec +burst=4 +lock_by=1100 +ser_ppm=5000 +evm_db=-9
trk_burst_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_lock_window
trk_lock_window_TOP := tb_mg_trk
trk_lock_window_FILES := dv/trk_unit/tb_trk_large.f
trk_lock_window_PRE := $(TRK_GEN) --out $(BUILD)/trk_lock_window/vec --symbols 6000 --esn0 12 --ppm 100 --freq 0.001 --seed 5
trk_lock_window_ARGS := +vectors=$(BUILD)/trk_lock_window/vec +lock_model=1 +lock_symbols=1 +lock_threshold=1 +lock_by=100 +ser_ppm=1000 +evm_db=-10
trk_lock_window_RANDOM_INIT := $(TRK_INIT)

# A threshold above the window length, so lock must never come
TESTS += trk_lock_never
trk_lock_never_TOP := tb_mg_trk
trk_lock_never_FILES := dv/trk_unit/tb_trk_large.f
trk_lock_never_PRE := $(TRK_GEN) --out $(BUILD)/trk_lock_never/vec --symbols 6000 --esn0 12 --ppm 100 --freq 0.001 --seed 6
trk_lock_never_ARGS := +vectors=$(BUILD)/trk_lock_never/vec +lock_model=1 +lock_symbols=1 +lock_threshold=2 +expect_lock=0 +ser_ppm=1000 +evm_db=-10
trk_lock_never_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_small_qpsk
trk_small_qpsk_TOP := tb_mg_trk
trk_small_qpsk_FILES := dv/trk_unit/tb_trk_small.f
trk_small_qpsk_PRE := $(TRK_GEN) --out $(BUILD)/trk_small_qpsk/vec --build small --symbols 6000 --esn0 10 --ppm 200 --freq 0.001
trk_small_qpsk_ARGS := +vectors=$(BUILD)/trk_small_qpsk/vec +gap=30 +lock_by=1100 +ser_ppm=5000 +evm_db=-9
trk_small_qpsk_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_small_bpsk
trk_small_bpsk_TOP := tb_mg_trk
trk_small_bpsk_FILES := dv/trk_unit/tb_trk_small.f
trk_small_bpsk_PRE := $(TRK_GEN) --out $(BUILD)/trk_small_bpsk/vec --build small --mod bpsk --symbols 6000 --esn0 8 --ppm -200 --freq 0.001
trk_small_bpsk_ARGS := +vectors=$(BUILD)/trk_small_bpsk/vec +gap=30 +bpsk=1 +rate_div=4 +lock_by=1100 +ser_ppm=2000 +evm_db=-7
trk_small_bpsk_RANDOM_INIT := $(TRK_INIT)

# Idle blocks with a load far outside the pull-in of the decision-directed loop:
# held until n_L, open over the block at the loaded phase and frequency, then
# the second estimate
TESTS += trk_refine_qpsk
trk_refine_qpsk_TOP := tb_mg_trk
trk_refine_qpsk_FILES := dv/trk_unit/tb_trk_large.f
trk_refine_qpsk_PRE := $(TRK_GEN) --out $(BUILD)/trk_refine_qpsk/vec --idle --symbols 5000 --esn0 60 --freq 0.04 --seed 7
trk_refine_qpsk_ARGS := +vectors=$(BUILD)/trk_refine_qpsk/vec +gap=10 +freq_in=0.04 +align_at=500 +load_error=0.002 +phase_error=0.03 +refine=1 +check_load=1 +refine_freq_limit=0.00002 +refine_phase_limit=0.01 +lock_by=2600 +evm_db=-20
trk_refine_qpsk_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_refine_bpsk
trk_refine_bpsk_TOP := tb_mg_trk
trk_refine_bpsk_FILES := dv/trk_unit/tb_trk_large.f
trk_refine_bpsk_PRE := $(TRK_GEN) --out $(BUILD)/trk_refine_bpsk/vec --mod bpsk --idle --symbols 5000 --esn0 60 --freq -0.02 --seed 8
trk_refine_bpsk_ARGS := +vectors=$(BUILD)/trk_refine_bpsk/vec +bpsk=1 +gap=24 +freq_in=-0.02 +align_at=500 +load_error=-0.003 +phase_error=0.1 +refine=1 +check_load=1 +refine_freq_limit=0.00002 +refine_phase_limit=0.01 +lock_by=3000 +evm_db=-20
trk_refine_bpsk_RANDOM_INIT := $(TRK_INIT)

# Es/N0 3 dB with the spread of the marker estimate, against the largest error
# of the model in 400 bursts
TESTS += trk_refine_noisy
trk_refine_noisy_TOP := tb_mg_trk
trk_refine_noisy_FILES := dv/trk_unit/tb_trk_large.f
trk_refine_noisy_PRE := $(TRK_GEN) --out $(BUILD)/trk_refine_noisy/vec --idle --symbols 5000 --esn0 3 --freq 0.03 --seed 12
trk_refine_noisy_ARGS := +vectors=$(BUILD)/trk_refine_noisy/vec +gap=10 +freq_in=0.03 +align_at=500 +load_error=-0.0019 +phase_error=-0.04 +refine=1 +refine_freq_limit=0.00032 +refine_phase_limit=0.05 +lock_by=2600 +tail=2000 +ser_ppm=180000 +evm_db=-3.5
trk_refine_noisy_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_load_directed
trk_load_directed_TOP := tb_mg_trk
trk_load_directed_FILES := dv/trk_unit/tb_trk_large.f
trk_load_directed_PRE := $(TRK_GEN) --out $(BUILD)/trk_load_directed/vec --symbols 5000 --esn0 30 --freq -0.03 --seed 9
trk_load_directed_ARGS := +vectors=$(BUILD)/trk_load_directed/vec +load_at=400 +load_freq=-0.03 +load_phase=-0.02 +check_load=1 +freq_in=-0.03 +lock_by=1500 +ser_ppm=1000 +evm_db=-12
trk_load_directed_RANDOM_INIT := $(TRK_INIT)

# A search before lock returns the loop to held, a search while locked does not
TESTS += trk_search_held
trk_search_held_TOP := tb_mg_trk
trk_search_held_FILES := dv/trk_unit/tb_trk_large.f
trk_search_held_PRE := $(TRK_GEN) --out $(BUILD)/trk_search_held/vec --symbols 3000 --esn0 30 --freq 0.02 --seed 10
trk_search_held_ARGS := +vectors=$(BUILD)/trk_search_held/vec +load_at=400 +load_freq=0.02 +check_load=1 +freq_in=0.02 +search_at=700 +expect_held=1 +expect_lock=0 +tail=0
trk_search_held_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_search_open
trk_search_open_TOP := tb_mg_trk
trk_search_open_FILES := dv/trk_unit/tb_trk_large.f
trk_search_open_PRE := $(TRK_GEN) --out $(BUILD)/trk_search_open/vec --idle --symbols 3000 --esn0 30 --freq 0.02 --seed 13
trk_search_open_ARGS := +vectors=$(BUILD)/trk_search_open/vec +gap=10 +freq_in=0.02 +align_at=500 +load_error=0.001 +refine=1 +search_at=760 +expect_held=1 +expect_lock=0 +tail=0
trk_search_open_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_search_locked
trk_search_locked_TOP := tb_mg_trk
trk_search_locked_FILES := dv/trk_unit/tb_trk_large.f
trk_search_locked_PRE := $(TRK_GEN) --out $(BUILD)/trk_search_locked/vec --symbols 5000 --esn0 15 --freq 0.001 --seed 11
trk_search_locked_ARGS := +vectors=$(BUILD)/trk_search_locked/vec +search_at=2500 +lock_by=1100 +evm_db=-13
trk_search_locked_RANDOM_INIT := $(TRK_INIT)

TESTS += trk_small_refine
trk_small_refine_TOP := tb_mg_trk
trk_small_refine_FILES := dv/trk_unit/tb_trk_small.f
trk_small_refine_PRE := $(TRK_GEN) --out $(BUILD)/trk_small_refine/vec --build small --idle --symbols 4000 --esn0 60 --freq 0.03 --seed 14
trk_small_refine_ARGS := +vectors=$(BUILD)/trk_small_refine/vec +gap=30 +freq_in=0.03 +align_at=500 +load_error=0.002 +phase_error=0.02 +refine=1 +check_load=1 +refine_freq_limit=0.00002 +refine_phase_limit=0.01 +lock_by=2600 +evm_db=-20
trk_small_refine_RANDOM_INIT := $(TRK_INIT)

# Two- and three-stage multipliers at the interpolator widths against the exact product
TESTS += trk_mult
trk_mult_TOP := tb_trk_mult
trk_mult_FILES := rtl/common/common.f dv/trk_unit/tb_trk_mult_lane.sv dv/trk_unit/tb_trk_mult.sv
trk_mult_SEEDS := 1 2

# Demapper and framer unit tests

DMP_GEN := python3 dv/dmp_unit/gen_dmp_vectors.py
DMP_INIT := mg_dmp mg_dmp_front mg_dmp_search mg_dmp_square mg_dmp_carrier mg_lag_corr mg_dmp_turn mg_dmp_hdr mg_dmp_est mg_dmp_llr

# Marker search in every rotation of every modulation
DMP_ROTATIONS := qpsk_0 qpsk_1 qpsk_2 qpsk_3 bpsk_0 bpsk_1 dbpsk_1 dqpsk_3
define dmp_rotation_test
TESTS += dmp_rot_$(1)
dmp_rot_$(1)_TOP := tb_mg_dmp
dmp_rot_$(1)_FILES := dv/dmp_unit/tb_dmp.f
dmp_rot_$(1)_PRE := $(DMP_GEN) --out $(BUILD)/dmp_rot_$(1)/vec --mod $(word 1,$(subst _, ,$(1))) --rotation $(word 2,$(subst _, ,$(1))) --esn0 8 --headers 1,20,6,9,0x19,0x2e
dmp_rot_$(1)_ARGS := +vectors=$(BUILD)/dmp_rot_$(1)/vec +min_blocks=5 +min_headers=6
dmp_rot_$(1)_RANDOM_INIT := $(DMP_INIT)
endef
$(foreach r,$(DMP_ROTATIONS),$(eval $(call dmp_rotation_test,$(r))))

TESTS += dmp_headers
dmp_headers_TOP := tb_mg_dmp
dmp_headers_FILES := dv/dmp_unit/tb_dmp.f
dmp_headers_PRE := $(DMP_GEN) --out $(BUILD)/dmp_headers/vec --esn0 12 --seed 7 --headers $(shell seq -s, 0 63)
dmp_headers_ARGS := +vectors=$(BUILD)/dmp_headers/vec +min_blocks=36 +min_headers=48
dmp_headers_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_clean_bits
dmp_clean_bits_TOP := tb_mg_dmp
dmp_clean_bits_FILES := dv/dmp_unit/tb_dmp.f
dmp_clean_bits_PRE := $(DMP_GEN) --out $(BUILD)/dmp_clean_bits/vec --mod dqpsk --esn0 20 --seed 4 --headers 0x21,0x15,0x0e,0x0f,0x03
dmp_clean_bits_ARGS := +vectors=$(BUILD)/dmp_clean_bits/vec +min_blocks=4
dmp_clean_bits_SEEDS := 1 2
dmp_clean_bits_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_low_snr
dmp_low_snr_TOP := tb_mg_dmp
dmp_low_snr_FILES := dv/dmp_unit/tb_dmp.f
dmp_low_snr_PRE := $(DMP_GEN) --out $(BUILD)/dmp_low_snr/vec --esn0 2 --seed 5 --headers 1,20,4,9,0x25
dmp_low_snr_ARGS := +vectors=$(BUILD)/dmp_low_snr/vec +min_blocks=4
dmp_low_snr_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_flywheel
dmp_flywheel_TOP := tb_mg_dmp
dmp_flywheel_FILES := dv/dmp_unit/tb_dmp.f
dmp_flywheel_PRE := $(DMP_GEN) --out $(BUILD)/dmp_flywheel/vec --esn0 12 --headers 1,20,4,9,0 --spoil-marker 2 --flywheel 2
dmp_flywheel_ARGS := +vectors=$(BUILD)/dmp_flywheel/vec +min_blocks=5
dmp_flywheel_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_flywheel_search
dmp_flywheel_search_TOP := tb_mg_dmp
dmp_flywheel_search_FILES := dv/dmp_unit/tb_dmp.f
dmp_flywheel_search_PRE := $(DMP_GEN) --out $(BUILD)/dmp_flywheel_search/vec --mod bpsk --esn0 12 --headers 1,20,4,9,0 --spoil-marker 2 --flywheel 1
dmp_flywheel_search_ARGS := +vectors=$(BUILD)/dmp_flywheel_search/vec +min_blocks=3
dmp_flywheel_search_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_bad_header
dmp_bad_header_TOP := tb_mg_dmp
dmp_bad_header_FILES := dv/dmp_unit/tb_dmp.f
dmp_bad_header_PRE := $(DMP_GEN) --out $(BUILD)/dmp_bad_header/vec --esn0 12 --headers 1,20,4,9,0 --spoil-header 1
dmp_bad_header_ARGS := +vectors=$(BUILD)/dmp_bad_header/vec +min_blocks=3
dmp_bad_header_RANDOM_INIT := $(DMP_INIT)

# One more ambiguity step in data block 3 (symbols 1,336 to 1,895) is one slip
# at its marker check. The slip is not counted again when mg_trk has reported
# one in the same block.
TESTS += dmp_slip
dmp_slip_TOP := tb_mg_dmp
dmp_slip_FILES := dv/dmp_unit/tb_dmp.f
dmp_slip_PRE := $(DMP_GEN) --out $(BUILD)/dmp_slip/vec --esn0 12 --headers 1,20,4,9,0 --turn-at 1500
dmp_slip_ARGS := +vectors=$(BUILD)/dmp_slip/vec +min_blocks=5 +slips=1
dmp_slip_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_slip_bpsk
dmp_slip_bpsk_TOP := tb_mg_dmp
dmp_slip_bpsk_FILES := dv/dmp_unit/tb_dmp.f
dmp_slip_bpsk_PRE := $(DMP_GEN) --out $(BUILD)/dmp_slip_bpsk/vec --mod bpsk --esn0 12 --headers 1,20,4,9,0 --turn-at 2000
dmp_slip_bpsk_ARGS := +vectors=$(BUILD)/dmp_slip_bpsk/vec +min_blocks=4 +slips=1
dmp_slip_bpsk_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_slip_trk
dmp_slip_trk_TOP := tb_mg_dmp
dmp_slip_trk_FILES := dv/dmp_unit/tb_dmp.f
dmp_slip_trk_PRE := $(DMP_GEN) --out $(BUILD)/dmp_slip_trk/vec --esn0 12 --headers 1,20,4,9,0 --turn-at 1500 --trk-slip-at 1600
dmp_slip_trk_ARGS := +vectors=$(BUILD)/dmp_slip_trk/vec +min_blocks=5 +slips=0
dmp_slip_trk_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_abort
dmp_abort_TOP := tb_mg_dmp
dmp_abort_FILES := dv/dmp_unit/tb_dmp.f
dmp_abort_PRE := $(DMP_GEN) --out $(BUILD)/dmp_abort/vec --esn0 12 --headers 1,20,4,9,0 --lock-drop 1500
dmp_abort_ARGS := +vectors=$(BUILD)/dmp_abort/vec +min_blocks=4
dmp_abort_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_reset
dmp_reset_TOP := tb_mg_dmp
dmp_reset_FILES := dv/dmp_unit/tb_dmp.f
dmp_reset_PRE := $(DMP_GEN) --out $(BUILD)/dmp_reset/vec --mod dbpsk --esn0 12 --headers 1,20,4,9,0,5,6 --reset-at 2600
dmp_reset_ARGS := +vectors=$(BUILD)/dmp_reset/vec +min_blocks=4
dmp_reset_RANDOM_INIT := $(DMP_INIT)

TESTS += dmp_high_snr
dmp_high_snr_TOP := tb_mg_dmp
dmp_high_snr_FILES := dv/dmp_unit/tb_dmp.f
dmp_high_snr_PRE := $(DMP_GEN) --out $(BUILD)/dmp_high_snr/vec --esn0 35 --headers 1,20,6,9
dmp_high_snr_ARGS := +vectors=$(BUILD)/dmp_high_snr/vec +min_blocks=3
dmp_high_snr_RANDOM_INIT := $(DMP_INIT)

# Idle blocks and an unreadable header at the hailing rate, where each header
# is decoded before the first symbol of its codeblock arrives
TESTS += dmp_idle_hailing
dmp_idle_hailing_TOP := tb_mg_dmp
dmp_idle_hailing_FILES := dv/dmp_unit/tb_dmp.f
dmp_idle_hailing_PRE := $(DMP_GEN) --out $(BUILD)/dmp_idle_hailing/vec --esn0 12 --seed 8 --headers 0x0c,0x0c,0x0c,0x0c,0x01,0x0c,0x15,0x0c --spoil-header 2 --gap 480
dmp_idle_hailing_ARGS := +vectors=$(BUILD)/dmp_idle_hailing/vec +gap=480 +min_blocks=2 +min_headers=7
dmp_idle_hailing_RANDOM_INIT := $(DMP_INIT)

# Loss of lock between the header and the codeblock of a data block at the
# hailing rate, then three idle blocks, so the next data block reuses its tag
TESTS += dmp_idle_hailing_abort
dmp_idle_hailing_abort_TOP := tb_mg_dmp
dmp_idle_hailing_abort_FILES := dv/dmp_unit/tb_dmp.f
dmp_idle_hailing_abort_PRE := $(DMP_GEN) --out $(BUILD)/dmp_idle_hailing_abort/vec --mod bpsk --esn0 12 --seed 9 --headers 0x0c,0x01,0x0c,0x0c,0x0c,0x05,0x0c --lock-drop-header 1 --gap 480
dmp_idle_hailing_abort_ARGS := +vectors=$(BUILD)/dmp_idle_hailing_abort/vec +gap=480 +min_blocks=1 +min_headers=6
dmp_idle_hailing_abort_RANDOM_INIT := $(DMP_INIT)

# Data-aided estimate and carrier load with the loop held, in every modulation,
# against the estimate of the floating-point model over the same markers. Named
# modulation, offset in cycles per symbol, Es/N0 and the loads needed. Without
# mg_trk the offset stays after the load, so a coherent block that follows an
# idle one fails its marker check and the search loads again at the next idle
# block. Differential headers stay readable, so those streams load once.
DMP_LOADS := qpsk_0.02_60_3 bpsk_-0.03_60_3 qpsk_0.012_20_3 bpsk_-0.021_20_3 dqpsk_0.035_20_1 dbpsk_-0.04_20_1 qpsk_0.028_6_3 bpsk_0.006_3_3 qpsk_-0.045_3_3
define dmp_load_test
TESTS += dmp_load_$(1)
dmp_load_$(1)_TOP := tb_mg_dmp
dmp_load_$(1)_FILES := dv/dmp_unit/tb_dmp.f
dmp_load_$(1)_PRE := $(DMP_GEN) --out $(BUILD)/dmp_load_$(1)/vec --held --mod $(word 1,$(subst _, ,$(1))) --freq $(word 2,$(subst _, ,$(1))) --esn0 $(word 3,$(subst _, ,$(1))) --phase 0.3 --rotation 1 --seed 11 --flywheel 1 --headers 0x0c,1,0x0c,20,0x0c,6,0x0c,9
dmp_load_$(1)_ARGS := +vectors=$(BUILD)/dmp_load_$(1)/vec +held=1 +min_loads=$(word 4,$(subst _, ,$(1)))
dmp_load_$(1)_RANDOM_INIT := $(DMP_INIT)
endef
$(foreach r,$(DMP_LOADS),$(eval $(call dmp_load_test,$(r))))

# Loads at the hailing rate, where the estimate is ready before the first
# header symbol arrives
TESTS += dmp_load_hailing
dmp_load_hailing_TOP := tb_mg_dmp
dmp_load_hailing_FILES := dv/dmp_unit/tb_dmp.f
dmp_load_hailing_PRE := $(DMP_GEN) --out $(BUILD)/dmp_load_hailing/vec --held --mod bpsk --freq 0.017 --esn0 12 --phase 0.8 --seed 12 --flywheel 1 --headers 0x0c,5,0x0c,0x0c --gap 480
dmp_load_hailing_ARGS := +vectors=$(BUILD)/dmp_load_hailing/vec +held=1 +gap=480 +min_loads=1
dmp_load_hailing_RANDOM_INIT := $(DMP_INIT)

# A cut channel delivers exact zeros: a run of them from reset, in Search, and
# a run in marker lock that starts in the body of a data block. Neither may
# give a marker or a readable header, the lock must drop within one block,
# and the framer must lock again on the blocks that follow.
DMP_ZEROS := qpsk dbpsk
define dmp_zeros_test
TESTS += dmp_zeros_$(1)
dmp_zeros_$(1)_TOP := tb_mg_dmp
dmp_zeros_$(1)_FILES := dv/dmp_unit/tb_dmp.f
dmp_zeros_$(1)_PRE := $(DMP_GEN) --out $(BUILD)/dmp_zeros_$(1)/vec --mod $(1) --esn0 12 --seed 13 --lead 400 --headers 1,20,4,9,0,1,20,4,9,0,1 --zeros 0:300,$(2)
dmp_zeros_$(1)_ARGS := +vectors=$(BUILD)/dmp_zeros_$(1)/vec +min_blocks=4 +zeros=1
dmp_zeros_$(1)_RANDOM_INIT := $(DMP_INIT)
endef
$(eval $(call dmp_zeros_test,qpsk,1500:2600))
$(eval $(call dmp_zeros_test,dbpsk,2800:5000))

# The squarer of the marker metric against the product of the testbench and
# against the general multiplier that it replaced, clock for clock
TESTS += dmp_square
dmp_square_TOP := tb_mg_dmp_square
dmp_square_FILES := rtl/common/common.f rtl/dmp/mg_dmp_square.sv dv/dmp_unit/tb_mg_dmp_square.sv
dmp_square_SEEDS := 1 2

# Physical-layer reference and receive-chain tests

PHY_STREAM := python3 dv/phy/phy_stream.py
PHY_SHORT := --esn0 14 --cfo 100e3 --ppm 50 --rates 0,1 --blocks 4

# Receive chain, every block decodes at Es/N0 14 dB, 100 kHz and 50 ppm
TESTS += phy_rx_qpsk_25m
phy_rx_qpsk_25m_TOP := tb_mg_rxchain
phy_rx_qpsk_25m_FILES := dv/phy/rxchain_large.f
phy_rx_qpsk_25m_PRE := $(PHY_STREAM) --ratio 1 --modulation qpsk $(PHY_SHORT) --out $(BUILD)/phy_rx_qpsk_25m/stream
phy_rx_qpsk_25m_ARGS := +stream=$(BUILD)/phy_rx_qpsk_25m/stream

TESTS += phy_rx_bpsk_25m
phy_rx_bpsk_25m_TOP := tb_mg_rxchain
phy_rx_bpsk_25m_FILES := dv/phy/rxchain_large.f
phy_rx_bpsk_25m_PRE := $(PHY_STREAM) --ratio 1 --modulation bpsk $(PHY_SHORT) --out $(BUILD)/phy_rx_bpsk_25m/stream
phy_rx_bpsk_25m_ARGS := +stream=$(BUILD)/phy_rx_bpsk_25m/stream

TESTS += phy_rx_qpsk_1m
phy_rx_qpsk_1m_TOP := tb_mg_rxchain
phy_rx_qpsk_1m_FILES := dv/phy/rxchain_large.f
phy_rx_qpsk_1m_PRE := $(PHY_STREAM) --ratio 25 --modulation qpsk $(PHY_SHORT) --out $(BUILD)/phy_rx_qpsk_1m/stream
phy_rx_qpsk_1m_ARGS := +stream=$(BUILD)/phy_rx_qpsk_1m/stream

TESTS += phy_rx_bpsk_1m
phy_rx_bpsk_1m_TOP := tb_mg_rxchain
phy_rx_bpsk_1m_FILES := dv/phy/rxchain_large.f
phy_rx_bpsk_1m_PRE := $(PHY_STREAM) --ratio 25 --modulation bpsk $(PHY_SHORT) --out $(BUILD)/phy_rx_bpsk_1m/stream
phy_rx_bpsk_1m_ARGS := +stream=$(BUILD)/phy_rx_bpsk_1m/stream

# Small build at 4 Msym/s, QPSK after a lead-in, Es/N0 12 dB, 100 kHz and 50 ppm as
# in the top-level tests
PHY_SMALL := --build small --ratio 1 --esn0 12 --cfo 100e3 --ppm 50

TESTS += phy_rx_qpsk_4m_small
phy_rx_qpsk_4m_small_TOP := tb_mg_rxchain
phy_rx_qpsk_4m_small_FILES := dv/phy/rxchain_small.f
phy_rx_qpsk_4m_small_PRE := $(PHY_STREAM) $(PHY_SMALL) --modulation qpsk --rates 0,1 --blocks 4 --out $(BUILD)/phy_rx_qpsk_4m_small/stream
phy_rx_qpsk_4m_small_ARGS := +stream=$(BUILD)/phy_rx_qpsk_4m_small/stream

# Differential modulations at 25 Msym/s, every block decodes as in the tests above
TESTS += phy_rx_dbpsk_25m
phy_rx_dbpsk_25m_TOP := tb_mg_rxchain
phy_rx_dbpsk_25m_FILES := dv/phy/rxchain_large.f
phy_rx_dbpsk_25m_PRE := $(PHY_STREAM) --ratio 1 --modulation dbpsk $(PHY_SHORT) --out $(BUILD)/phy_rx_dbpsk_25m/stream
phy_rx_dbpsk_25m_ARGS := +stream=$(BUILD)/phy_rx_dbpsk_25m/stream

TESTS += phy_rx_dqpsk_25m
phy_rx_dqpsk_25m_TOP := tb_mg_rxchain
phy_rx_dqpsk_25m_FILES := dv/phy/rxchain_large.f
phy_rx_dqpsk_25m_PRE := $(PHY_STREAM) --ratio 1 --modulation dqpsk $(PHY_SHORT) --out $(BUILD)/phy_rx_dqpsk_25m/stream
phy_rx_dqpsk_25m_ARGS := +stream=$(BUILD)/phy_rx_dqpsk_25m/stream

# Channel events at 1 Msym/s, QPSK, Es/N0 14 dB. Data blocks take 560 (uncoded) and
# 1,072 symbols (rate 1/2). The jump and loss-of-lock tests send a lead-in of 15 idle
# blocks (4,560 symbols), so that the framer follows the blocks before the event, and
# leave out a burst that is not marker locked at the event.
PHY_EVENT_STREAM := $(PHY_STREAM) --ratio 25 --modulation qpsk --esn0 14 --cfo 100e3 --ppm 50
PHY_EVENT_LEAD := --lead 4000

# Quarter-turn phase jumps in mid-codeword of data blocks 1 (+90) and 3 (-90). Each costs
# its own block only and nothing restarts. Each jump is counted as one cycle slip, by the
# loop's slip detector or by the marker check that follows it.
PHY_SLIP_ARGS := +events +locked_at_event +slips_from_jumps +no_restart
TESTS += phy_rx_slip_rate12
phy_rx_slip_rate12_TOP := tb_mg_rxchain
phy_rx_slip_rate12_FILES := dv/phy/rxchain_large.f
phy_rx_slip_rate12_PRE := $(PHY_EVENT_STREAM) $(PHY_EVENT_LEAD) --rates 1 --blocks 5 --phase-jump 1:90,3:-90 --out $(BUILD)/phy_rx_slip_rate12/stream
phy_rx_slip_rate12_ARGS := +stream=$(BUILD)/phy_rx_slip_rate12/stream $(PHY_SLIP_ARGS)

TESTS += phy_rx_slip_uncoded
phy_rx_slip_uncoded_TOP := tb_mg_rxchain
phy_rx_slip_uncoded_FILES := dv/phy/rxchain_large.f
phy_rx_slip_uncoded_PRE := $(PHY_EVENT_STREAM) $(PHY_EVENT_LEAD) --rates 0 --blocks 5 --phase-jump 1:90,3:-90 --out $(BUILD)/phy_rx_slip_uncoded/stream
phy_rx_slip_uncoded_ARGS := +stream=$(BUILD)/phy_rx_slip_uncoded/stream $(PHY_SLIP_ARGS)

# Loss of lock in mid-stream: a dropout of 3,500 symbols from the middle of data block 2
# (symbol 6,400), longer than two lock windows, with data blocks and no lead-in after it.
# Every block that starts 1,500 symbols or more after the dropout must decode.
PHY_LOCK_LOSS := $(PHY_EVENT_LEAD) --rates 0,1 --blocks 14 --dropout 6400:3500
PHY_LOCK_LOSS_ARGS := +events +locked_at_event +lock_loss

TESTS += phy_rx_lock_loss
phy_rx_lock_loss_TOP := tb_mg_rxchain
phy_rx_lock_loss_FILES := dv/phy/rxchain_large.f
phy_rx_lock_loss_PRE := $(PHY_EVENT_STREAM) $(PHY_LOCK_LOSS) --out $(BUILD)/phy_rx_lock_loss/stream
phy_rx_lock_loss_ARGS := +stream=$(BUILD)/phy_rx_lock_loss/stream $(PHY_LOCK_LOSS_ARGS)

# Lead-in cut short by a dropout, after the hand-off to tracking (symbols 600 to 1,400)
# and during the frequency pull (symbols 100 to 1,100). Every block that starts 1,500
# symbols or more after the dropout must decode.
PHY_CUT_TRACKING := --rates 0,1 --blocks 8 --dropout 600:800
PHY_CUT_PULL := --rates 0,1 --blocks 8 --dropout 100:1000

TESTS += phy_rx_leadin_cut_tracking
phy_rx_leadin_cut_tracking_TOP := tb_mg_rxchain
phy_rx_leadin_cut_tracking_FILES := dv/phy/rxchain_large.f
phy_rx_leadin_cut_tracking_PRE := $(PHY_EVENT_STREAM) $(PHY_CUT_TRACKING) --out $(BUILD)/phy_rx_leadin_cut_tracking/stream
phy_rx_leadin_cut_tracking_ARGS := +stream=$(BUILD)/phy_rx_leadin_cut_tracking/stream +events

TESTS += phy_rx_leadin_cut_pull
phy_rx_leadin_cut_pull_TOP := tb_mg_rxchain
phy_rx_leadin_cut_pull_FILES := dv/phy/rxchain_large.f
phy_rx_leadin_cut_pull_PRE := $(PHY_EVENT_STREAM) $(PHY_CUT_PULL) --out $(BUILD)/phy_rx_leadin_cut_pull/stream
phy_rx_leadin_cut_pull_ARGS := +stream=$(BUILD)/phy_rx_leadin_cut_pull/stream +events

# Noise only after the burst has been acquired: a dropout of 16,000 symbols from symbol
# 2,500 at 25 Msym/s. Every hand-off in it that neither tracking nor the framer locks must
# end 2,048 symbols after it (or after the last lock), to within one power block.
TESTS += phy_rx_handoff_bound
phy_rx_handoff_bound_TOP := tb_mg_rxchain
phy_rx_handoff_bound_FILES := dv/phy/rxchain_large.f
phy_rx_handoff_bound_PRE := $(PHY_STREAM) --ratio 1 --modulation qpsk --esn0 14 --cfo 100e3 --ppm 50 --lead 2000 --rates 0 --blocks 40 --dropout 2500:16000 --out $(BUILD)/phy_rx_handoff_bound/stream
phy_rx_handoff_bound_ARGS := +stream=$(BUILD)/phy_rx_handoff_bound/stream +fer_max=1 +handoff_bound +min_bound_exits=3

# A hand-off far off the carrier at 25 Msym/s: 2.2 MHz (0.088 Rs) is beyond the pull-in of
# the carrier loop, while the marker search still finds markers now and then, so marker
# lock comes and goes and holds off the bound above. The hand-off must end 4,096 symbols
# after the start without carrier lock, and the burst must reach marker lock after it.
TESTS += phy_rx_carrier_bound
phy_rx_carrier_bound_TOP := tb_mg_rxchain
phy_rx_carrier_bound_FILES := dv/phy/rxchain_large.f
phy_rx_carrier_bound_PRE := $(PHY_STREAM) --ratio 1 --modulation qpsk --esn0 14 --cfo 2.2e6 --ppm 50 --lead 2000 --rates 0 --blocks 12 --out $(BUILD)/phy_rx_carrier_bound/stream
phy_rx_carrier_bound_ARGS := +stream=$(BUILD)/phy_rx_carrier_bound/stream +fer_max=1 +carrier_bound +min_carrier_exits=1

# Channel class against the Python channel model
TESTS += phy_channel
phy_channel_TOP := tb_mg_channel
phy_channel_FILES := dv/phy/mg_channel.sv dv/phy/tb_mg_channel.sv
phy_channel_PRE := $(PHY_STREAM) --channel-reference --out $(BUILD)/phy_channel/reference
phy_channel_ARGS := +reference=$(BUILD)/phy_channel/reference

# Acquisition at 1 Msym/s, Es/N0 3 dB, 1 MHz and 200 ppm. The short form passes when
# 6 of 8 bursts lock in time, which a receiver locking 95% of bursts does with
# probability 0.994.
PHY_ACQ_STREAM := $(PHY_STREAM) --transmit-only --ratio 25 --modulation qpsk --esn0 3 --cfo 1e6 --ppm 200 --blocks 0
PHY_ACQ_ARGS := +channel +stop_at_lock +lock_max=1500 +fer_max=1 +detect_ratio=4710 +settle_symbols=300

TESTS += phy_rx_acquisition_short
phy_rx_acquisition_short_TOP := tb_mg_rxchain
phy_rx_acquisition_short_FILES := dv/phy/rxchain_large.f
phy_rx_acquisition_short_PRE := $(PHY_ACQ_STREAM) --bursts 8 --out $(BUILD)/phy_rx_acquisition_short/stream
phy_rx_acquisition_short_ARGS := +stream=$(BUILD)/phy_rx_acquisition_short/stream $(PHY_ACQ_ARGS) +lock_fraction=0.75

# The same at 25 Msym/s, where tracking starts at detection without the FLL
PHY_ACQ_STREAM_25M := $(PHY_STREAM) --transmit-only --ratio 1 --modulation qpsk --esn0 3 --cfo 1e6 --ppm 200 --blocks 0

TESTS += phy_rx_acquisition_25m_short
phy_rx_acquisition_25m_short_TOP := tb_mg_rxchain
phy_rx_acquisition_25m_short_FILES := dv/phy/rxchain_large.f
phy_rx_acquisition_25m_short_PRE := $(PHY_ACQ_STREAM_25M) --bursts 8 --out $(BUILD)/phy_rx_acquisition_25m_short/stream
phy_rx_acquisition_25m_short_ARGS := +stream=$(BUILD)/phy_rx_acquisition_25m_short/stream $(PHY_ACQ_ARGS) +lock_fraction=0.75

# Hail replies in the small build: BPSK lead-ins at 4 Msym/s through the channel
# class under the rule of the acquisition target, marker lock within 1,500
# symbols in 6 of 8 bursts
TESTS += phy_rx_hail_4m_small
phy_rx_hail_4m_small_TOP := tb_mg_rxchain
phy_rx_hail_4m_small_FILES := dv/phy/rxchain_small.f
phy_rx_hail_4m_small_PRE := $(PHY_STREAM) --transmit-only $(PHY_SMALL) --modulation bpsk --blocks 0 --bursts 8 --out $(BUILD)/phy_rx_hail_4m_small/stream
phy_rx_hail_4m_small_ARGS := +stream=$(BUILD)/phy_rx_hail_4m_small/stream $(PHY_ACQ_ARGS) +lock_fraction=0.75

# Implementation loss at 25 Msym/s, QPSK rate 1/2, 1 MHz and 200 ppm. Each burst
# acquires at the test level on a lead-in of 4,000 symbols plus one block, with the
# settings for Es/N0 3 dB, and every sent block counts, also in a burst that never
# locks. The short form runs 40 blocks at the model's FER 1e-2 point plus 0.5 dB
# (PHY_LOSS_ESN0, from phy_fer.py --long) and allows 2 lost blocks, which a receiver at
# FER 1e-2 stays within with probability 0.99.
PHY_LOSS_ESN0 := 3.55
PHY_LOSS_STREAM := $(PHY_STREAM) --ratio 1 --modulation qpsk --rates 1 --cfo 1e6 --ppm 200 --lead 4000
PHY_LOSS_ARGS := +detect_ratio=4710 +settle_symbols=300

TESTS += phy_rx_implementation_loss_short
phy_rx_implementation_loss_short_TOP := tb_mg_rxchain
phy_rx_implementation_loss_short_FILES := dv/phy/rxchain_large.f
phy_rx_implementation_loss_short_PRE := $(PHY_LOSS_STREAM) --esn0 $(PHY_LOSS_ESN0) --blocks 40 --bursts 1 --seed 901 --out $(BUILD)/phy_rx_implementation_loss_short/stream
phy_rx_implementation_loss_short_ARGS := +stream=$(BUILD)/phy_rx_implementation_loss_short/stream +fer_max=0.05 $(PHY_LOSS_ARGS)

# Long forms, outside the per-landing set: make phy-long. Each 200-burst or 2,000-block
# measurement runs as PHY_PARTS tests of its own, NAME_0 to NAME_7, over consecutive burst
# numbers (the channel seed is the burst number plus one) or stream seeds, and
# phy_join.py adds up their RESULT lines and applies the target. A part that is missing,
# fails or prints no result fails the measurement, so every part has no target of its own.
PHY_PARTS := 0 1 2 3 4 5 6 7
PHY_JOIN := python3 dv/phy/phy_join.py --build $(BUILD)

# channel bursts: NAME, bursts per part, stream options, plusargs
define phy_channel_part
LONG_TESTS += $(1)_$(2)
PHY_PARTS_$(1) += $(1)_$(2)
$(1)_$(2)_TOP := tb_mg_rxchain
$(1)_$(2)_FILES := dv/phy/rxchain_large.f
$(1)_$(2)_PRE := $(PHY_STREAM) --transmit-only $(4) --bursts $(3) --out $(BUILD)/$(1)_$(2)/stream
$(1)_$(2)_ARGS := +stream=$(BUILD)/$(1)_$(2)/stream +first_burst=$(shell expr $(2) \* $(3)) $(5)
endef
phy_channel_parts = $(foreach part,$(PHY_PARTS),$(eval $(call phy_channel_part,$(1),$(part),$(2),$(3),$(4))))

PHY_ACQ_QPSK_1M := --ratio 25 --modulation qpsk --esn0 3 --cfo 1e6 --ppm 200 --blocks 0
PHY_ACQ_QPSK_25M := --ratio 1 --modulation qpsk --esn0 3 --cfo 1e6 --ppm 200 --blocks 0
PHY_ACQ_BPSK_1M := --ratio 25 --modulation bpsk --esn0 3 --cfo 1e6 --ppm 200 --blocks 0
PHY_ACQ_LONG_ARGS := $(PHY_ACQ_ARGS) +lock_fraction=0
PHY_SURVEY_ARGS := +channel +survey +lock_max=1500 +fer_max=1 +detect_ratio=4710 +settle_symbols=300 +lock_fraction=0
PHY_NOISE_ARGS := $(PHY_ACQ_LONG_ARGS) +noise_only

# First marker lock at a sent marker with the sent header, within 1,500 symbols, in 95%
# of 200 bursts: QPSK at 1 and 25 Msym/s, and BPSK at the hailing parameters
$(call phy_channel_parts,phy_rx_acquisition,25,$(PHY_ACQ_QPSK_1M),$(PHY_ACQ_LONG_ARGS))
$(call phy_channel_parts,phy_rx_acquisition_25m,25,$(PHY_ACQ_QPSK_25M),$(PHY_ACQ_LONG_ARGS))
$(call phy_channel_parts,phy_rx_acquisition_hail,25,$(PHY_ACQ_BPSK_1M),$(PHY_ACQ_LONG_ARGS))

# Search that never stops, QPSK, 200 bursts at each rate: at least 99.5% of the markers
# from 400 symbols after tracking starts found, a false find in at most 1% of lead-ins
$(call phy_channel_parts,phy_rx_marker_survey,25,$(PHY_ACQ_QPSK_1M),$(PHY_SURVEY_ARGS))
$(call phy_channel_parts,phy_rx_marker_survey_25m,25,$(PHY_ACQ_QPSK_25M),$(PHY_SURVEY_ARGS))

# Noise alone for the length of a QPSK lead-in burst: a false marker lock (a marker
# found and a header read) in at most 1% of runs, 200 runs at each rate
$(call phy_channel_parts,phy_rx_noise_lock,25,$(PHY_ACQ_QPSK_1M),$(PHY_NOISE_ARGS))
$(call phy_channel_parts,phy_rx_noise_lock_25m,25,$(PHY_ACQ_QPSK_25M),$(PHY_NOISE_ARGS))

# Implementation loss: the RTL at the model's FER 1e-2 point plus 0.5 dB, taken by
# phy-fer-model before the parts run, one burst of 250 blocks per part (stream seeds 1 to 8)
PHY_FER_POINT := $(BUILD)/phy_fer/model_esn0.txt

define phy_loss_part
LONG_TESTS += phy_rx_implementation_loss_$(1)
PHY_PARTS_phy_rx_implementation_loss += phy_rx_implementation_loss_$(1)
phy_rx_implementation_loss_$(1)_TOP := tb_mg_rxchain
phy_rx_implementation_loss_$(1)_FILES := dv/phy/rxchain_large.f
phy_rx_implementation_loss_$(1)_PRE := $(PHY_LOSS_STREAM) --esn0-file $(PHY_FER_POINT) --esn0-offset 0.5 --blocks 250 --bursts 1 --seed $(shell expr $(1) + 1) --out $(BUILD)/phy_rx_implementation_loss_$(1)/stream
phy_rx_implementation_loss_$(1)_ARGS := +stream=$(BUILD)/phy_rx_implementation_loss_$(1)/stream +fer_max=1 $(PHY_LOSS_ARGS)
endef
$(foreach part,$(PHY_PARTS),$(eval $(call phy_loss_part,$(part))))

# Acquisition of the floating-point model at Es/N0 3 dB, 1 MHz and 200 ppm, QPSK, large
# build, 200 bursts at 25 and at 1 Msym/s: marker lock, then the search that never stops
# for the per-marker rates, and the idle-payload check. It runs in the model alone, so it
# is a make target of its own rather than a simulator test, and takes about ten minutes.
PHY_MODEL := PYTHONPATH=dv/phy OMP_NUM_THREADS=1 python3 dv/phy/phy_acq.py --bursts 200

.PHONY: phy-model
phy-model:
	OMP_NUM_THREADS=1 python3 rtl/tx/gen_idle_payload.py --check --table rtl/tx/mg_tx_tables_pkg.sv
	$(PHY_MODEL) --ratio 1
	$(PHY_MODEL) --ratio 25
	$(PHY_MODEL) --ratio 1 --survey
	$(PHY_MODEL) --ratio 25 --survey --noise

# FER of the model against Es/N0 and its FER 1e-2 point, for the implementation loss
.PHONY: phy-fer-model
phy-fer-model:
	@mkdir -p $(BUILD)/phy_fer
	PYTHONPATH=dv/phy OMP_NUM_THREADS=1 python3 dv/phy/phy_fer.py --long --processes $(JOBS) \
	  --out $(PHY_FER_POINT) | tee $(BUILD)/phy_fer/model.log

# Recovery after the dropouts above over 20 seeded bursts each
LONG_TESTS += phy_rx_lock_loss_long
phy_rx_lock_loss_long_TOP := tb_mg_rxchain
phy_rx_lock_loss_long_FILES := dv/phy/rxchain_large.f
phy_rx_lock_loss_long_PRE := $(PHY_EVENT_STREAM) $(PHY_LOCK_LOSS) --bursts 20 --seed 101 --out $(BUILD)/phy_rx_lock_loss_long/stream
phy_rx_lock_loss_long_ARGS := +stream=$(BUILD)/phy_rx_lock_loss_long/stream $(PHY_LOCK_LOSS_ARGS)

LONG_TESTS += phy_rx_leadin_cut_tracking_long
phy_rx_leadin_cut_tracking_long_TOP := tb_mg_rxchain
phy_rx_leadin_cut_tracking_long_FILES := dv/phy/rxchain_large.f
phy_rx_leadin_cut_tracking_long_PRE := $(PHY_EVENT_STREAM) $(PHY_CUT_TRACKING) --bursts 20 --seed 201 --out $(BUILD)/phy_rx_leadin_cut_tracking_long/stream
phy_rx_leadin_cut_tracking_long_ARGS := +stream=$(BUILD)/phy_rx_leadin_cut_tracking_long/stream +events

LONG_TESTS += phy_rx_leadin_cut_pull_long
phy_rx_leadin_cut_pull_long_TOP := tb_mg_rxchain
phy_rx_leadin_cut_pull_long_FILES := dv/phy/rxchain_large.f
phy_rx_leadin_cut_pull_long_PRE := $(PHY_EVENT_STREAM) $(PHY_CUT_PULL) --bursts 20 --seed 301 --out $(BUILD)/phy_rx_leadin_cut_pull_long/stream
phy_rx_leadin_cut_pull_long_ARGS := +stream=$(BUILD)/phy_rx_leadin_cut_pull_long/stream +events

# Every long run, the model first, the simulator tests as parallel jobs, then the totals
# of each measurement. A failed test, part or target fails the target after every
# summary has been printed.
PHY_JOINS := phy-join-acquisition phy-join-survey phy-join-noise phy-join-loss

.PHONY: phy-long phy-join $(PHY_JOINS)
phy-long:
	@status=0; \
	$(MAKE) --no-print-directory phy-model || status=1; \
	$(MAKE) --no-print-directory phy-fer-model || status=1; \
	TEST_TIMEOUT=3600 $(MAKE) --no-print-directory test T="$(filter phy_%,$(LONG_TESTS))" || status=1; \
	$(MAKE) --no-print-directory -k phy-join || status=1; \
	exit $$status

phy-join: $(PHY_JOINS)

phy-join-acquisition:
	$(PHY_JOIN) --name phy_rx_acquisition --parts $(PHY_PARTS_phy_rx_acquisition) --at-least in_time:bursts:0.95
	$(PHY_JOIN) --name phy_rx_acquisition_25m --parts $(PHY_PARTS_phy_rx_acquisition_25m) --at-least in_time:bursts:0.95
	$(PHY_JOIN) --name phy_rx_acquisition_hail --parts $(PHY_PARTS_phy_rx_acquisition_hail) --at-least in_time:bursts:0.95

phy-join-survey:
	$(PHY_JOIN) --name phy_rx_marker_survey --parts $(PHY_PARTS_phy_rx_marker_survey) --at-least found:markers:0.995 --at-most alarmed:survey_bursts:0.01
	$(PHY_JOIN) --name phy_rx_marker_survey_25m --parts $(PHY_PARTS_phy_rx_marker_survey_25m) --at-least found:markers:0.995 --at-most alarmed:survey_bursts:0.01

phy-join-noise:
	$(PHY_JOIN) --name phy_rx_noise_lock --parts $(PHY_PARTS_phy_rx_noise_lock) --at-most locked:bursts:0.01
	$(PHY_JOIN) --name phy_rx_noise_lock_25m --parts $(PHY_PARTS_phy_rx_noise_lock_25m) --at-most locked:bursts:0.01

phy-join-loss:
	$(PHY_JOIN) --name phy_rx_implementation_loss --parts $(PHY_PARTS_phy_rx_implementation_loss) --at-most errors:blocks:0.01

# Uncoded QPSK at Es/N0 12 dB, 100 kHz and 50 ppm, the channel of the
# two-modem tests, in both builds at the highest symbol rate. Each burst
# acquires at 14 dB and steps to 12 dB 1,500 symbols before the data, as in
# the implementation-loss runs, so the figure is the steady-state block error
# rate. With Gray-mapped QPSK a bit is wrong with probability Q(sqrt(Es/N0)),
# so a block of 1,024 bits is lost with probability 0.0345 at 12 dB and
# 0.0838 at 11.5 dB. The limit is the latter, a loss of 0.5 dB against the
# ideal receiver. Run by name.
PHY_UNCODED_12DB := --modulation qpsk --rates 0 --esn0 12 --cfo 100e3 --ppm 50 --lead 4000 --acquire-esn0 14 \
                    --acquire-symbols 2500 --blocks 200 --bursts 2 --seed 1201

LONG_TESTS += phy_rx_uncoded_12db phy_rx_uncoded_12db_small
phy_rx_uncoded_12db_TOP := tb_mg_rxchain
phy_rx_uncoded_12db_FILES := dv/phy/rxchain_large.f
phy_rx_uncoded_12db_PRE := $(PHY_STREAM) --ratio 1 $(PHY_UNCODED_12DB) --out $(BUILD)/phy_rx_uncoded_12db/stream
phy_rx_uncoded_12db_ARGS := +stream=$(BUILD)/phy_rx_uncoded_12db/stream +fer_max=0.0838
phy_rx_uncoded_12db_small_TOP := tb_mg_rxchain
phy_rx_uncoded_12db_small_FILES := dv/phy/rxchain_small.f
phy_rx_uncoded_12db_small_PRE := $(PHY_STREAM) --build small --ratio 1 $(PHY_UNCODED_12DB) \
                                 --out $(BUILD)/phy_rx_uncoded_12db_small/stream
phy_rx_uncoded_12db_small_ARGS := +stream=$(BUILD)/phy_rx_uncoded_12db_small/stream +fer_max=0.0838

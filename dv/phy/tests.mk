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
PHY_ACQ_ARGS := +channel +stop_at_lock +lock_max=1500 +fer_max=1

TESTS += phy_rx_acquisition_short
phy_rx_acquisition_short_TOP := tb_mg_rxchain
phy_rx_acquisition_short_FILES := dv/phy/rxchain_large.f
phy_rx_acquisition_short_PRE := $(PHY_ACQ_STREAM) --bursts 8 --out $(BUILD)/phy_rx_acquisition_short/stream
phy_rx_acquisition_short_ARGS := +stream=$(BUILD)/phy_rx_acquisition_short/stream $(PHY_ACQ_ARGS) +lock_fraction=0.75

# The acquisition target is not met, see the known issues
KNOWN_FAILING += phy_rx_acquisition_short

# The first design's FLL at R = 1 hands over too far off on the fixed idle payload, see the
# known issues
KNOWN_FAILING += phy_rx_qpsk_25m phy_rx_implementation_loss_short phy_rx_implementation_loss

# Implementation loss at 25 Msym/s, QPSK rate 1/2, 1 MHz and 200 ppm. Each burst
# acquires at Es/N0 14 dB, and the noise steps up to the test level 1,500 symbols before
# the data. The short form runs 40 blocks at the model's FER 1e-2 point plus 0.5 dB
# (PHY_LOSS_ESN0, from phy_fer.py --long) and allows 2 lost blocks, which a receiver at
# FER 1e-2 stays within with probability 0.99.
PHY_LOSS_ESN0 := 3.50
PHY_LOSS_STREAM := $(PHY_STREAM) --ratio 1 --modulation qpsk --rates 1 --cfo 1e6 --ppm 200 --lead 4000 --acquire-esn0 14 --acquire-symbols 2500

TESTS += phy_rx_implementation_loss_short
phy_rx_implementation_loss_short_TOP := tb_mg_rxchain
phy_rx_implementation_loss_short_FILES := dv/phy/rxchain_large.f
phy_rx_implementation_loss_short_PRE := $(PHY_LOSS_STREAM) --esn0 $(PHY_LOSS_ESN0) --blocks 40 --bursts 1 --seed 901 --out $(BUILD)/phy_rx_implementation_loss_short/stream
phy_rx_implementation_loss_short_ARGS := +stream=$(BUILD)/phy_rx_implementation_loss_short/stream +fer_max=0.05

# Long forms, outside the per-landing set: make phy-long
LONG_TESTS += phy_rx_acquisition
phy_rx_acquisition_TOP := tb_mg_rxchain
phy_rx_acquisition_FILES := dv/phy/rxchain_large.f
phy_rx_acquisition_PRE := $(PHY_ACQ_STREAM) --bursts 200 --out $(BUILD)/phy_rx_acquisition/stream
phy_rx_acquisition_ARGS := +stream=$(BUILD)/phy_rx_acquisition/stream $(PHY_ACQ_ARGS) +lock_fraction=0.95

# Implementation loss: the RTL at the model's FER 1e-2 point plus 0.5 dB
LONG_TESTS += phy_rx_implementation_loss
phy_rx_implementation_loss_TOP := tb_mg_rxchain
phy_rx_implementation_loss_FILES := dv/phy/rxchain_large.f
phy_rx_implementation_loss_PRE := python3 dv/phy/phy_fer.py --long --out $(BUILD)/phy_rx_implementation_loss/model_esn0.txt && $(PHY_LOSS_STREAM) --esn0-file $(BUILD)/phy_rx_implementation_loss/model_esn0.txt --esn0-offset 0.5 --blocks 250 --bursts 8 --out $(BUILD)/phy_rx_implementation_loss/stream
phy_rx_implementation_loss_ARGS := +stream=$(BUILD)/phy_rx_implementation_loss/stream +fer_max=0.01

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

.PHONY: phy-long
phy-long: phy-model
	TEST_TIMEOUT=28800 $(MAKE) --no-print-directory test T="$(filter phy_%,$(LONG_TESTS))"

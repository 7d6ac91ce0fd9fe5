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

# The demapper's block-information assertion fires once per idle block at 1 Msym/s
KNOWN_FAILING += phy_rx_qpsk_1m phy_rx_bpsk_1m

# Channel class against the Python channel model
TESTS += phy_channel
phy_channel_TOP := tb_mg_channel
phy_channel_FILES := dv/phy/mg_channel.sv dv/phy/tb_mg_channel.sv
phy_channel_PRE := $(PHY_STREAM) --channel-reference --out $(BUILD)/phy_channel/reference
phy_channel_ARGS := +reference=$(BUILD)/phy_channel/reference

# Long forms, outside the per-landing set: make phy-long
LONG_TESTS += phy_rx_acquisition
phy_rx_acquisition_TOP := tb_mg_rxchain
phy_rx_acquisition_FILES := dv/phy/rxchain_large.f
phy_rx_acquisition_PRE := $(PHY_STREAM) --transmit-only --ratio 25 --modulation qpsk --esn0 3 --cfo 1e6 --ppm 200 --blocks 0 --bursts 200 --out $(BUILD)/phy_rx_acquisition/stream
phy_rx_acquisition_ARGS := +stream=$(BUILD)/phy_rx_acquisition/stream +channel +stop_at_lock +lock_max=1500 +lock_fraction=0.95 +fer_max=1

# Implementation loss: the RTL at the model's FER 1e-2 point plus 0.5 dB
LONG_TESTS += phy_rx_implementation_loss
phy_rx_implementation_loss_TOP := tb_mg_rxchain
phy_rx_implementation_loss_FILES := dv/phy/rxchain_large.f
phy_rx_implementation_loss_PRE := python3 dv/phy/phy_fer.py --long --out $(BUILD)/phy_rx_implementation_loss/model_esn0.txt && $(PHY_STREAM) --esn0-file $(BUILD)/phy_rx_implementation_loss/model_esn0.txt --esn0-offset 0.5 --ratio 1 --modulation qpsk --rates 1 --cfo 1e6 --ppm 200 --blocks 250 --bursts 8 --out $(BUILD)/phy_rx_implementation_loss/stream
phy_rx_implementation_loss_ARGS := +stream=$(BUILD)/phy_rx_implementation_loss/stream +fer_max=0.01

.PHONY: phy-long
phy-long:
	TEST_TIMEOUT=14400 $(MAKE) --no-print-directory test T="$(filter phy_%,$(LONG_TESTS))"

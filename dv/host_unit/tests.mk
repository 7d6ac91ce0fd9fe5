# Host interface unit tests

HOST_LARGE := dv/host_unit/host_large.f
HOST_SMALL := dv/host_unit/host_small.f
HOST_MODULES := mg_host mg_host_axil mg_host_regs mg_host_cfg mg_host_counters mg_host_snap \
                mg_host_ring mg_host_dma_rd mg_host_dma_wr mg_host_xfer mg_host_fetch \
                mg_host_track mg_host_rx

# Register reset values and access types, from the interface document
TESTS += host_regs
host_regs_TOP := tb_mg_host
host_regs_FILES := $(HOST_LARGE)
host_regs_PRE := python3 dv/host_unit/gen_reg_vectors.py --build large --out $(BUILD)/host_regs/regs.txt
host_regs_ARGS := +TEST=regs +vectors=$(BUILD)/host_regs/regs.txt

TESTS += host_regs_small
host_regs_small_TOP := tb_mg_host
host_regs_small_FILES := $(HOST_SMALL)
host_regs_small_PRE := python3 dv/host_unit/gen_reg_vectors.py --build small \
                       --out $(BUILD)/host_regs_small/regs.txt
host_regs_small_ARGS := +TEST=regs +vectors=$(BUILD)/host_regs_small/regs.txt

# Register header against the register map of the RTL
TESTS += host_regmap
host_regmap_TOP := tb_regs_header
host_regmap_FILES := dv/host_unit/tb_regs_header.sv
host_regmap_PRE := python3 dv/host_unit/check_regs_header.py --out $(BUILD)/host_regmap/result.txt
host_regmap_ARGS := +result=$(BUILD)/host_regmap/result.txt

# Shadow and live copies, apply points and parity
TESTS += host_cfg
host_cfg_TOP := tb_mg_host
host_cfg_FILES := $(HOST_LARGE)
host_cfg_ARGS := +TEST=cfg
host_cfg_SEEDS := 1 2

# Transmit fetch to the sender and completion write-back
TESTS += host_tx
host_tx_TOP := tb_mg_host
host_tx_FILES := $(HOST_LARGE)
host_tx_ARGS := +TEST=tx
host_tx_SEEDS := 1 2 3
host_tx_RANDOM_INIT := $(HOST_MODULES)

TESTS += host_tx_small
host_tx_small_TOP := tb_mg_host
host_tx_small_FILES := $(HOST_SMALL)
host_tx_small_ARGS := +TEST=tx
host_tx_small_SEEDS := 4

# Held frames fetched again after a double error
TESTS += host_refetch
host_refetch_TOP := tb_mg_host
host_refetch_FILES := $(HOST_LARGE)
host_refetch_ARGS := +TEST=refetch
host_refetch_SEEDS := 1 2

# Receive delivery, with double errors and no descriptor
TESTS += host_rx
host_rx_TOP := tb_mg_host
host_rx_FILES := $(HOST_LARGE)
host_rx_ARGS := +TEST=rx
host_rx_SEEDS := 1 2 3
host_rx_RANDOM_INIT := $(HOST_MODULES)

TESTS += host_rx_small
host_rx_small_TOP := tb_mg_host
host_rx_small_FILES := $(HOST_SMALL)
host_rx_small_ARGS := +TEST=rx
host_rx_small_SEEDS := 4

# AXI error responses stop the ring
TESTS += host_dma_error
host_dma_error_TOP := tb_mg_host
host_dma_error_FILES := $(HOST_LARGE)
host_dma_error_ARGS := +TEST=dma_error
host_dma_error_SEEDS := 1 2

# Counters, snapshot and status
TESTS += host_counters
host_counters_TOP := tb_mg_host
host_counters_FILES := $(HOST_LARGE)
host_counters_ARGS := +TEST=counters
host_counters_SEEDS := 1 2

# Reset in mid-traffic and an access in the first clock after reset
TESTS += host_reset
host_reset_TOP := tb_mg_host
host_reset_FILES := $(HOST_LARGE)
host_reset_ARGS := +TEST=reset
host_reset_SEEDS := 1 2 3
host_reset_RANDOM_INIT := $(HOST_MODULES)

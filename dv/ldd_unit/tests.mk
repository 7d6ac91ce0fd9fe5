# LDPC decoder unit tests

LDD_UNIT_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/ldd/ldd.f dv/ldd_unit/tb_mg_ldd_unit.sv
LDD_UNIT_SMALL_FILES := +define+MG_BUILD_SMALL $(LDD_UNIT_FILES)
LDD_UNIT_INIT := mg_ldd_input mg_ldd_ctrl mg_ldd_front mg_ldd_cnu mg_ldd_back mg_ldd_post_mem \
                 mg_ldd_output mg_ldd_rotate
ldd_vectors = python3 dv/ldd_unit/ldd_vectors.py --out $(BUILD)/$(1) --scenario $(2) $(3)

# Every rate, size class and modulation against the fixed-point model
TESTS += ldd_unit_smoke
ldd_unit_smoke_TOP := tb_mg_ldd_unit
ldd_unit_smoke_FILES := $(LDD_UNIT_FILES)
ldd_unit_smoke_PRE := $(call ldd_vectors,ldd_unit_smoke,smoke)
ldd_unit_smoke_ARGS := +vectors=$(BUILD)/ldd_unit_smoke +llr_gap=-1 +ready_pct=70
ldd_unit_smoke_SEEDS := 1 2
ldd_unit_smoke_RANDOM_INIT := $(LDD_UNIT_INIT)

TESTS += ldd_unit_smoke_small
ldd_unit_smoke_small_TOP := tb_mg_ldd_unit
ldd_unit_smoke_small_FILES := $(LDD_UNIT_SMALL_FILES)
ldd_unit_smoke_small_PRE := $(call ldd_vectors,ldd_unit_smoke_small,smoke)
ldd_unit_smoke_small_ARGS := +vectors=$(BUILD)/ldd_unit_smoke_small +llr_gap=-1 +ready_pct=70
ldd_unit_smoke_small_RANDOM_INIT := $(LDD_UNIT_INIT)

# Clocks per iteration and per block at 30 iterations, every class
TESTS += ldd_unit_cycles
ldd_unit_cycles_TOP := tb_mg_ldd_unit
ldd_unit_cycles_FILES := $(LDD_UNIT_FILES)
ldd_unit_cycles_PRE := $(call ldd_vectors,ldd_unit_cycles,cycles)
ldd_unit_cycles_ARGS := +vectors=$(BUILD)/ldd_unit_cycles +check_budget=1 +max_outstanding=1

TESTS += ldd_unit_cycles_small
ldd_unit_cycles_small_TOP := tb_mg_ldd_unit
ldd_unit_cycles_small_FILES := $(LDD_UNIT_SMALL_FILES)
ldd_unit_cycles_small_PRE := $(call ldd_vectors,ldd_unit_cycles_small,cycles)
ldd_unit_cycles_small_ARGS := +vectors=$(BUILD)/ldd_unit_cycles_small +check_budget=1 \
                              +max_outstanding=1

# Rate 1/2 K' = 1024 at 30 iterations, then uncoded K' = 512, at 25 Msym/s QPSK
TESTS += ldd_unit_budget
ldd_unit_budget_TOP := tb_mg_ldd_unit
ldd_unit_budget_FILES := $(LDD_UNIT_FILES)
ldd_unit_budget_PRE := $(call ldd_vectors,ldd_unit_budget,budget)
ldd_unit_budget_ARGS := +vectors=$(BUILD)/ldd_unit_budget +llr_gap=9 +hdr_gap=922 \
                        +max_outstanding=0 +check_budget=1

# LLRs at one per clock while the other buffer is read, so column writes meet
# codeword reads in decoding and in the read-out of uncoded blocks
TESTS += ldd_unit_port_share
ldd_unit_port_share_TOP := tb_mg_ldd_unit
ldd_unit_port_share_FILES := $(LDD_UNIT_FILES)
ldd_unit_port_share_PRE := $(call ldd_vectors,ldd_unit_port_share,share)
ldd_unit_port_share_ARGS := +vectors=$(BUILD)/ldd_unit_port_share +llr_gap=0 +hdr_gap=30 \
                            +max_outstanding=3 +min_holds=2

TESTS += ldd_unit_port_share_small
ldd_unit_port_share_small_TOP := tb_mg_ldd_unit
ldd_unit_port_share_small_FILES := $(LDD_UNIT_SMALL_FILES)
ldd_unit_port_share_small_PRE := $(call ldd_vectors,ldd_unit_port_share_small,share)
ldd_unit_port_share_small_ARGS := +vectors=$(BUILD)/ldd_unit_port_share_small +llr_gap=0 \
                                  +hdr_gap=30 +max_outstanding=3 +min_holds=1

# Single and double errors in the posterior memory and a codeword buffer
TESTS += ldd_unit_sec_post ldd_unit_ded_post ldd_unit_sec_cw ldd_unit_ded_cw
ldd_unit_sec_post_TOP := tb_mg_ldd_unit
ldd_unit_sec_post_FILES := $(LDD_UNIT_FILES)
ldd_unit_sec_post_PRE := $(call ldd_vectors,ldd_unit_sec_post,inject)
ldd_unit_sec_post_ARGS := +vectors=$(BUILD)/ldd_unit_sec_post +inject=1 +max_outstanding=0
ldd_unit_ded_post_TOP := tb_mg_ldd_unit
ldd_unit_ded_post_FILES := $(LDD_UNIT_FILES)
ldd_unit_ded_post_PRE := $(call ldd_vectors,ldd_unit_ded_post,inject)
ldd_unit_ded_post_ARGS := +vectors=$(BUILD)/ldd_unit_ded_post +inject=2 +max_outstanding=0
ldd_unit_sec_cw_TOP := tb_mg_ldd_unit
ldd_unit_sec_cw_FILES := $(LDD_UNIT_FILES)
ldd_unit_sec_cw_PRE := $(call ldd_vectors,ldd_unit_sec_cw,inject)
ldd_unit_sec_cw_ARGS := +vectors=$(BUILD)/ldd_unit_sec_cw +inject=3 +max_outstanding=0
ldd_unit_ded_cw_TOP := tb_mg_ldd_unit
ldd_unit_ded_cw_FILES := $(LDD_UNIT_FILES)
ldd_unit_ded_cw_PRE := $(call ldd_vectors,ldd_unit_ded_cw,inject)
ldd_unit_ded_cw_ARGS := +vectors=$(BUILD)/ldd_unit_ded_cw +inject=4 +max_outstanding=0

# Reset in mid-block, an abort, backpressure, from a random start state
TESTS += ldd_unit_reset
ldd_unit_reset_TOP := tb_mg_ldd_unit
ldd_unit_reset_FILES := $(LDD_UNIT_FILES)
ldd_unit_reset_PRE := $(call ldd_vectors,ldd_unit_reset,random,--count 14)
ldd_unit_reset_ARGS := +vectors=$(BUILD)/ldd_unit_reset +llr_gap=-1 +ready_pct=60 \
                       +reset_block=4 +abort_block=8
ldd_unit_reset_SEEDS := 1 2 3
ldd_unit_reset_RANDOM_INIT := $(LDD_UNIT_INIT)

# A header while both buffers hold blocks is dropped and counted
TESTS += ldd_unit_busy
ldd_unit_busy_TOP := tb_mg_ldd_unit
ldd_unit_busy_FILES := $(LDD_UNIT_FILES)
ldd_unit_busy_PRE := $(call ldd_vectors,ldd_unit_busy,busy)
ldd_unit_busy_ARGS := +vectors=$(BUILD)/ldd_unit_busy +busy_test=1 +ready_pct=0 \
                      +max_outstanding=0

# LDPC codec tests

TESTS += ldpc_enc
ldpc_enc_TOP := tb_mg_ldpc_enc
ldpc_enc_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/tx/tx.f dv/ldpc/tb_mg_ldpc_enc.sv
ldpc_enc_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_enc --seed 11 --count 3 --shuffle
ldpc_enc_ARGS := +vectors=$(BUILD)/ldpc_enc
ldpc_enc_SEEDS := 1 2 3 4
ldpc_enc_RANDOM_INIT := mg_ldpc_enc

LDD_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/ldd/ldd.f dv/ldpc/tb_mg_ldd.sv
LDD_MODULES := mg_ldd mg_ldd_input mg_ldd_front mg_ldd_cnu mg_ldd_back mg_ldd_ctrl mg_ldd_output \
               mg_ldd_post_mem mg_ldd_rotate

TESTS += ldpc_ldd_clean
ldpc_ldd_clean_TOP := tb_mg_ldd
ldpc_ldd_clean_FILES := $(LDD_FILES)
ldpc_ldd_clean_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_clean --seed 21 --count 2 \
                      --shuffle --esn0 8 --max-iter random
ldpc_ldd_clean_ARGS := +vectors=$(BUILD)/ldpc_ldd_clean +scenario=clean +timing=mixed +early +strays \
                       +backpressure +sent_bits
ldpc_ldd_clean_SEEDS := 1 2
ldpc_ldd_clean_RANDOM_INIT := $(LDD_MODULES)

TESTS += ldpc_ldd_waterfall
ldpc_ldd_waterfall_TOP := tb_mg_ldd
ldpc_ldd_waterfall_FILES := $(LDD_FILES)
ldpc_ldd_waterfall_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_waterfall --seed 31 \
                          --kinds 1:2:2@1.25,1:0:1@-1.5,2:1:2@3,3:2:2@4.75 --count 12 --shuffle
ldpc_ldd_waterfall_ARGS := +vectors=$(BUILD)/ldpc_ldd_waterfall +scenario=waterfall +timing=burst +backpressure

TESTS += ldpc_ldd_throughput
ldpc_ldd_throughput_TOP := tb_mg_ldd
ldpc_ldd_throughput_FILES := $(LDD_FILES)
THROUGHPUT_KINDS := "1:0:2 0:0:2 1:1:2 0:0:2 1:2:2 0:0:2 2:0:2 0:0:2 2:1:2 0:0:2 2:2:2 0:0:2 \
                    3:0:2 0:0:2 3:1:2 0:0:2 3:2:2 0:0:2 1:2:2 1:2:2 1:2:2 1:2:2 1:2:2"
ldpc_ldd_throughput_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_throughput --seed 41 \
                           --esn0 random --kinds $(THROUGHPUT_KINDS)
ldpc_ldd_throughput_ARGS := +vectors=$(BUILD)/ldpc_ldd_throughput +scenario=throughput

TESTS += ldpc_ldd_memory
ldpc_ldd_memory_TOP := tb_mg_ldd
ldpc_ldd_memory_FILES := +define+LDD_BACKDOOR $(LDD_FILES)
ldpc_ldd_memory_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_memory --seed 51 --esn0 random \
                       --kinds 1:2:2,1:2:2,1:2:2,1:2:2,1:2:2,1:2:2,3:2:2,3:2:2
ldpc_ldd_memory_ARGS := +vectors=$(BUILD)/ldpc_ldd_memory +scenario=memory

LONG_TESTS += ldpc_ldd_waterfall_long
ldpc_ldd_waterfall_long_TOP := tb_mg_ldd
ldpc_ldd_waterfall_long_FILES := $(LDD_FILES)
ldpc_ldd_waterfall_long_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_waterfall_long --seed 61 \
                               --kinds 1:2:2@1.5 --count 1000
ldpc_ldd_waterfall_long_ARGS := +vectors=$(BUILD)/ldpc_ldd_waterfall_long +scenario=waterfall +timing=burst

TESTS += ldpc_ldd_small
ldpc_ldd_small_TOP := tb_mg_ldd
ldpc_ldd_small_FILES := +define+MG_BUILD_SMALL $(LDD_FILES)
ldpc_ldd_small_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_small --seed 71 --count 1 --shuffle \
                      --esn0 8
ldpc_ldd_small_ARGS := +vectors=$(BUILD)/ldpc_ldd_small +scenario=clean +timing=burst +backpressure +sent_bits
ldpc_ldd_small_RANDOM_INIT := $(LDD_MODULES)

LONG_TESTS += ldpc_ldd_throughput_small
ldpc_ldd_throughput_small_TOP := tb_mg_ldd
ldpc_ldd_throughput_small_FILES := +define+MG_BUILD_SMALL $(LDD_FILES)
ldpc_ldd_throughput_small_PRE := python3 dv/ldpc/gen_vectors.py --out $(BUILD)/ldpc_ldd_throughput_small \
                                 --seed 41 --esn0 random --kinds $(THROUGHPUT_KINDS)
ldpc_ldd_throughput_small_ARGS := +vectors=$(BUILD)/ldpc_ldd_throughput_small +scenario=throughput

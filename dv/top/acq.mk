# Acquisition of bursts from a second transmitter

# Modem A hails at R = 1 in QPSK with a lead-in of 300 symbols, every receive
# setting at reset and nobody answering. After each hail burst a second
# transmitter, played from the NumPy model through the channel from B, sends
# five idle blocks, a control block of null words at rate 1/2 and an idle
# block, 0.5 to 1 MHz and 100 to 200 ppm off, with 2 LSB rms of noise. A
# must read the control block in all but one burst in eight. Both run on
# seed 4, because with the offsets of seeds 1 and 2 the large build misses
# too few bursts for the rule to catch a receiver that misses one in five.
#
# ACQ_BURST_OPTIONS="--replace-control idle" (or frame) on the make command
# line sends each burst without its control block. The tests must then fail.
ACQ_BURST_OPTIONS ?=
ACQ_BURST := PYTHONPATH=dv/phy python3 dv/top/gen_acq_burst.py $(ACQ_BURST_OPTIONS)

TOP_TESTS += top_large_hail_bursts
top_large_hail_bursts_TOP := tb_mg_top
top_large_hail_bursts_FILES := rtl/mg_large.f $(TOP_TB)
top_large_hail_bursts_PRE := $(ACQ_BURST) --build large --out $(BUILD)/top_large_hail_bursts
top_large_hail_bursts_ARGS := +test=hail_bursts +burst_dir=$(BUILD)/top_large_hail_bursts +bursts=8 +turn_10us=60 \
                              +cycle_limit=6000000
top_large_hail_bursts_SEEDS := 4

TOP_TESTS += top_small_hail_bursts
top_small_hail_bursts_TOP := tb_mg_top
top_small_hail_bursts_FILES := rtl/mg_small.f $(TOP_TB)
top_small_hail_bursts_PRE := $(ACQ_BURST) --build small --out $(BUILD)/top_small_hail_bursts
top_small_hail_bursts_ARGS := +test=hail_bursts +burst_dir=$(BUILD)/top_small_hail_bursts +bursts=8 +turn_10us=100 \
                              +cycle_limit=16000000
top_small_hail_bursts_SEEDS := 4

# The same caller with the blind pull and the carried hand-off off (lead-in
# 0 in CFG_ACQ1, settle 150 symbols), a lock window of 128 symbols with a
# threshold of 110 in CFG_TRK1, and a second transmitter with no carrier or
# clock offset that starts 200 symbols after each hail burst. Its burst has
# six idle blocks ahead of the control block. A must read every control
# block, because at this Es/N0 a clean burst behind a long lead-in must not
# be lost to a start on the noise before it. Seed 4 runs four bursts, and
# its noise is detected about 390 symbols ahead of the second.
TOP_TESTS += top_large_hail_bursts_detect
top_large_hail_bursts_detect_TOP := tb_mg_top
top_large_hail_bursts_detect_FILES := rtl/mg_large.f $(TOP_TB)
top_large_hail_bursts_detect_PRE := $(ACQ_BURST) --build large --leadin-blocks 6 \
                                    --out $(BUILD)/top_large_hail_bursts_detect
top_large_hail_bursts_detect_ARGS := +test=hail_bursts +burst_dir=$(BUILD)/top_large_hail_bursts_detect +bursts=4 \
                                     +turn_10us=60 +trigger=2 +acq_cfo_hz=0 +acq_ppm_tenths=0 +acq1=00000096 \
                                     +trk1=0080006E +misses=0 +cycle_limit=3000000
top_large_hail_bursts_detect_SEEDS := 4

# Top-level tests: two modems back to back

TOP_TB := dv/top/top.f
TOP_MODEL := dv/top/model.f

# Register package against the C header
TESTS += top_regs_header
top_regs_header_TOP := tb_mg_top_regs
top_regs_header_FILES := dv/top/mg_top_regs_pkg.sv dv/top/tb_mg_top_regs.sv
top_regs_header_PRE := python3 dv/top/gen_regs_list.py --out $(BUILD)/top_regs_header
top_regs_header_ARGS := +regs=$(BUILD)/top_regs_header/regs_list.txt

# Testbench self-tests on the host-side model of the modem
TESTS += top_selftest_loop
top_selftest_loop_TOP := tb_mg_top
top_selftest_loop_FILES := $(TOP_MODEL)
top_selftest_loop_ARGS := +test=model_loop +frames=60 +exp_frames=20
top_selftest_loop_SEEDS := 1 2

TESTS += top_selftest_faults
top_selftest_faults_TOP := tb_mg_top
top_selftest_faults_FILES := $(TOP_MODEL)
top_selftest_faults_ARGS := +test=model_faults

TESTS += top_selftest_reset
top_selftest_reset_TOP := tb_mg_top
top_selftest_reset_FILES := $(TOP_MODEL)
top_selftest_reset_ARGS := +test=model_reset
top_selftest_reset_SEEDS := 1 2

TESTS += top_selftest_axi_error
top_selftest_axi_error_TOP := tb_mg_top
top_selftest_axi_error_FILES := $(TOP_MODEL)
top_selftest_axi_error_ARGS := +test=model_axi_error

TESTS += top_selftest_copies
top_selftest_copies_TOP := tb_mg_top
top_selftest_copies_FILES := $(TOP_MODEL)
top_selftest_copies_ARGS := +test=model_copies

# Registers of both builds
TESTS += top_large_registers
top_large_registers_TOP := tb_mg_top
top_large_registers_FILES := rtl/mg_large.f $(TOP_TB)
top_large_registers_ARGS := +test=registers

TESTS += top_small_registers
top_small_registers_TOP := tb_mg_top
top_small_registers_FILES := rtl/mg_small.f $(TOP_TB)
top_small_registers_ARGS := +test=registers

# Session and traffic settings shared by the end-to-end tests. Hailing runs at
# the session rate to fit the CI budget; the long forms hail at the default
# 1 Msym/s. A bring-up that works needs about 1 M clocks. The large build
# uses the default lead-in of 1,500 symbols. Its turn timeout (default
# 100 ms) and recovery time (default 50 ms) are cut to 600 us, because the
# caller keeps silent for a recovery time before every hail and waits a turn
# timeout after every hail that is not heard, and the defaults would add
# 24 M and 48 M clocks to each. The recovery time still holds two
# acquisitions, because after a switch the responder waits to hear the
# caller before its own lead-in. The small build takes about 1,250 symbols
# to marker lock at 4 Msym/s, so its lead-in is 1,500 symbols, and its
# switch deadline also holds the three blocks that the transmitter queues
# ahead of the first confirm. Its bring-up needs about 4.3 M clocks.
TOP_CHANNEL := +esn0_tenths=120 +cfo_hz=100000 +ppm_tenths=500 +heartbeat=1000000
TOP_LARGE_HAIL := +hail_div=1 +leadin=1500 +turn_10us=60 +recovery_us=600 +session_limit=1500000
TOP_SMALL_HAIL := +hail_div=1 +leadin=1500 +turn_10us=150 +recovery_us=1000 +switch_deadline_us=3000 \
                  +session_limit=8000000

# Hailing to a full-duplex session at 25 Msym/s QPSK, then SEQ and EXP both
# ways, uncoded and at rate 1/2, with dropouts forcing go-back-n
TESTS += top_large_session
top_large_session_TOP := tb_mg_top
top_large_session_FILES := rtl/mg_large.f $(TOP_TB)
top_large_session_ARGS := +test=session $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +div=1 +window=64 \
                          +frames=6 +exp_frames=2 +max_len=400 +drops=2 +drop_spacing=40000

# The same at 4 Msym/s with a window of 8, with two receive descriptors so
# received frames also wait for the host. The stall limit counts from the
# start of the test, so it must hold the bring-up. The random dropout falls
# 50,000 to 100,000 clocks into a phase, while the transmitters can still
# be sending control blocks or an EXP frame, so it need not meet a SEQ
# frame. Each phase therefore also aims one dropout per direction at the
# start block of a SEQ frame found on air, and each sender must go back.
TESTS += top_small_session
top_small_session_TOP := tb_mg_top
top_small_session_FILES := rtl/mg_small.f $(TOP_TB)
top_small_session_ARGS := +test=session +stall_limit=8000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) +div=1 +window=8 \
                          +frames=3 +exp_frames=1 +max_len=120 +drops=1 +drop_spacing=100000 \
                          +aimed=1 +rx_supply=2
top_small_session_TIMEOUT := 3600

# A hailing reply is heard because its burst starts with a lead-in
TESTS += top_large_hail_reply
top_large_hail_reply_TOP := tb_mg_top
top_large_hail_reply_FILES := rtl/mg_large.f $(TOP_TB)
top_large_hail_reply_ARGS := +test=hail_reply $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

# Reset of one modem in mid-traffic and an access in the first clock after.
# After a responder reset the caller hears silence for a recovery time, is
# rejected, keeps silent for another and hails again, so the new session needs
# a longer limit (plusargs take their first value).
TOP_TESTS += top_large_reset
top_large_reset_TOP := tb_mg_top
top_large_reset_FILES := rtl/mg_large.f $(TOP_TB)
top_large_reset_ARGS := +test=reset +session_limit=3500000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=8 \
                        +max_len=300
top_large_reset_SEEDS := 1 2

# AXI read and write errors stop the rings, and enabling them again loses no frame
TOP_TESTS += top_large_dma_error
top_large_dma_error_TOP := tb_mg_top
top_large_dma_error_FILES := rtl/mg_large.f $(TOP_TB)
top_large_dma_error_ARGS := +test=dma_error $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=4 +max_len=300

# From random initial state of every register and memory of both modems
TESTS += top_large_random_init
top_large_random_init_TOP := tb_mg_top
top_large_random_init_FILES := rtl/mg_large.f $(TOP_TB)
top_large_random_init_ARGS := +test=session +random_start +rates=1 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=4 \
                              +exp_frames=1 +max_len=300 +drops=0
top_large_random_init_RANDOM_INIT := mg_modem

# Test groups of their own
include dv/top/session.mk dv/top/e2e.mk dv/top/periphery.mk dv/top/reneg.mk dv/top/netlist.mk \
        dv/top/ends.mk dv/top/turns.mk dv/top/lost.mk dv/top/acq.mk

# The two-modem tests outside CI. On a loaded machine some of them take more
# than the default half hour of wall time, so each seed gets two hours.
.PHONY: top
top:
	TEST_TIMEOUT=7200 $(MAKE) --no-print-directory test T="$(TOP_TESTS)"

# Longer forms, run by name outside CI
LONG_TESTS += top_large_session_long
top_large_session_long_TOP := tb_mg_top
top_large_session_long_FILES := rtl/mg_large.f $(TOP_TB)
top_large_session_long_ARGS := +test=session $(TOP_CHANNEL) +window=64 +frames=100 +exp_frames=20 \
                               +drops=6 +drop_spacing=2000000 +turn_10us=2000 +watchdog_us=200000
top_large_session_long_SEEDS := 1 2 3

LONG_TESTS += top_small_session_long
top_small_session_long_TOP := tb_mg_top
top_small_session_long_FILES := rtl/mg_small.f $(TOP_TB)
top_small_session_long_ARGS := +test=session $(TOP_CHANNEL) +window=8 +frames=40 +exp_frames=8 \
                               +drops=4 +drop_spacing=4000000 +turn_10us=2000 +watchdog_us=200000

LONG_TESTS += top_large_double_error
top_large_double_error_TOP := tb_mg_top
top_large_double_error_FILES := rtl/mg_large.f $(TOP_TB)
top_large_double_error_ARGS := +test=double_error $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=8

LONG_TESTS += top_large_hail_reply_1m
top_large_hail_reply_1m_TOP := tb_mg_top
top_large_hail_reply_1m_FILES := rtl/mg_large.f $(TOP_TB)
top_large_hail_reply_1m_ARGS := +test=hail_reply $(TOP_CHANNEL) +turn_10us=2000 +watchdog_us=200000 \
                                +session_limit=40000000

# Simulation speed, two modems or one with the other held in reset
LONG_TESTS += top_large_speed top_large_speed_one top_small_speed top_small_speed_one
top_large_speed_TOP := tb_mg_top
top_large_speed_FILES := rtl/mg_large.f $(TOP_TB)
top_large_speed_ARGS := +test=speed +modems=2 +clocks=1000000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL)
top_large_speed_one_TOP := tb_mg_top
top_large_speed_one_FILES := rtl/mg_large.f $(TOP_TB)
top_large_speed_one_ARGS := +test=speed +modems=1 +clocks=1000000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL)
top_small_speed_TOP := tb_mg_top
top_small_speed_FILES := rtl/mg_small.f $(TOP_TB)
top_small_speed_ARGS := +test=speed +modems=2 +clocks=1000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)
top_small_speed_one_TOP := tb_mg_top
top_small_speed_one_FILES := rtl/mg_small.f $(TOP_TB)
top_small_speed_one_ARGS := +test=speed +modems=1 +clocks=1000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)

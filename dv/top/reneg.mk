# Renegotiation tests

# Thresholds and channel plan shared by the renegotiation tests. The session
# comes up at Es/N0 16 dB both ways, which is neither low nor high; the
# receivers have been seen to read it up to 7 codes low. The forward channel
# then falls to 8 dB, which is low for QPSK and for BPSK at the session rate
# but not for BPSK at half of it, and later rises to 18 dB, which is high at
# both BPSK levels once the code rate is uncoded. The test works the levels
# out from these figures and stops if any comes within four codes of a
# threshold.
RENEG_PLAN := +esn0_tenths=160 +reneg_hold_ms=1 +adapt_down=80 +adapt_up=90 +down_forward_tenths=80 \
              +up_forward_tenths=180

# Renegotiation to a lower rate with 64 frames outstanding, then back up. The
# delay is raised by 4 ms each way once the session is up, so A holds a full
# window of one-block frames when it switches. At BPSK with R = 1 a frame
# and the control blocks around it were seen to take about 100 us, and with
# a 4 ms round trip A held only 43 frames at the second switch down. The
# timers hold the 8 ms round trip: the recovery time covers the silence
# after a switch (two one-way delays and an acquisition), the switch deadline
# four one-way delays and two lead-ins, and the sender timeout allowance one
# round trip.
# At the bottom of the ladder, BPSK with R = 2 (12.5 Msym/s), a control block
# takes 1,120 symbols (89.6 us) and a one-block frame of up to 72 bytes on
# air (K' = 768) 1,632 symbols (130.6 us). A frame and the control block
# before it then outlast the 200 us PLCW timer, so a PLCW waits at every
# frame boundary and A sends at most one frame per 220 us. A adds an EXP frame
# every 320,000 clocks (667 us), a third of that, because EXP frames go first
# at every frame boundary and the default of one every 208 us would hold every
# SEQ frame back.
RENEG_LARGE_DELAY := +extra_delay=480000 +recovery_us=10000 +switch_deadline_us=20000 +sender_timeout_us=9000 \
                     +watchdog_us=80000 +session_limit=6000000
LONG_TESTS += top_large_reneg_64
top_large_reneg_64_TOP := tb_mg_top
top_large_reneg_64_FILES := rtl/mg_large.f $(TOP_TB)
top_large_reneg_64_ARGS := +test=reneg_ladder $(RENEG_PLAN) $(RENEG_LARGE_DELAY) +div=1 +window=64 +fill_len=60 \
                           +backlog=96 +exp_period=320000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS)

# Both directions down two levels and back up, without the delay and the full
# window, so the reverse direction moves too
LONG_TESTS += top_large_reneg_both
top_large_reneg_both_TOP := tb_mg_top
top_large_reneg_both_FILES := rtl/mg_large.f $(TOP_TB)
top_large_reneg_both_ARGS := +test=reneg_ladder +require_full=0 +down_reverse_tenths=80 +up_reverse_tenths=180 \
                             $(RENEG_PLAN) +recovery_us=2000 +switch_deadline_us=3000 +watchdog_us=40000 \
                             +session_limit=3000000 +div=1 +fill_len=60 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS)

# The same fall of the channel with CFG_MODE bit 4 set, and separately with a
# hold of 0, gives no renegotiation
TOP_TESTS += top_large_reneg_pinned
top_large_reneg_pinned_TOP := tb_mg_top
top_large_reneg_pinned_FILES := rtl/mg_large.f $(TOP_TB)
top_large_reneg_pinned_ARGS := +test=reneg_still +pin=1 $(RENEG_PLAN) +div=1 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) \
                               $(E2E_PROGRESS)

LONG_TESTS += top_large_reneg_hold0
top_large_reneg_hold0_TOP := tb_mg_top
top_large_reneg_hold0_FILES := rtl/mg_large.f $(TOP_TB)
top_large_reneg_hold0_ARGS := +test=reneg_still +pin=0 +reneg_hold_ms=0 $(RENEG_PLAN) +div=1 $(TOP_CHANNEL) \
                              $(TOP_LARGE_HAIL) $(E2E_PROGRESS)

# Frames flow as soon as both sides have committed, and not only when the
# switch deadline has passed. The deadline is raised to 5 ms so the two
# differ by more than the one sender timeout allowed.
TOP_TESTS += top_large_commit_resume
top_large_commit_resume_TOP := tb_mg_top
top_large_commit_resume_FILES := rtl/mg_large.f $(TOP_TB)
top_large_commit_resume_ARGS := +test=reneg_resume +switch_deadline_us=5000 +div=1 +max_len=300 $(TOP_CHANNEL) \
                                $(TOP_LARGE_HAIL) $(E2E_PROGRESS)

# Small build, both directions down two levels and back up, without the
# full window. At BPSK with R = 2 each way the sender timeout in force is
# about 36 ms, which a switch with a full window would wait for. The recovery
# time and switch deadline hold two acquisitions at 2 Msym/s.
# There a one-block frame and the PLCW block before it take about 1.4 ms on
# air, so A adds an EXP frame every 4.2 ms and B a frame every 1.6 ms on
# average. EXP frames go first at every frame boundary, and the default of one
# every 208 us would keep EXP frames queued and hold every SEQ frame back.
LONG_TESTS += top_small_reneg_ladder
top_small_reneg_ladder_TOP := tb_mg_top
top_small_reneg_ladder_FILES := rtl/mg_small.f $(TOP_TB)
top_small_reneg_ladder_ARGS := +test=reneg_ladder +require_full=0 +down_reverse_tenths=80 +up_reverse_tenths=180 \
                               $(RENEG_PLAN) +recovery_us=3000 +switch_deadline_us=6000 +watchdog_us=60000 \
                               +div=1 +window=8 +fill_len=60 +exp_period=2000000 +reverse_period=1000000 \
                               $(TOP_CHANNEL) $(TOP_SMALL_HAIL) $(E2E_PROGRESS)

# A renegotiation down whose switch reverts: A's signal is cut from A's
# switch until the switch deadline of 1 ms has passed, and both sides go back
# to the committed parameters. The recovery time is raised above the cut, so
# silence does not move either side to the hailing parameters first, and the
# session limit holds the caller's silent recovery time before it hails.
LONG_TESTS += top_large_reneg_revert
top_large_reneg_revert_TOP := tb_mg_top
top_large_reneg_revert_FILES := rtl/mg_large.f $(TOP_TB)
top_large_reneg_revert_ARGS := +test=reneg_revert $(RENEG_PLAN) +recovery_us=4000 +switch_deadline_us=1000 \
                               +watchdog_us=40000 +session_limit=4000000 +div=1 +fill_len=60 $(TOP_CHANNEL) \
                               $(TOP_LARGE_HAIL) $(E2E_PROGRESS)

RENEG_LONG := top_large_reneg_64 top_large_reneg_both top_large_reneg_hold0 top_small_reneg_ladder \
              top_large_reneg_revert

.PHONY: reneg-long
reneg-long:
	TEST_TIMEOUT=7200 $(MAKE) --no-print-directory test JOBS=$(LONG_JOBS) T="$(RENEG_LONG)"

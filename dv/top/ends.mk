# Rejects and session ends, checked on air

# The caller's step 0 is refused: part 0 of every step 0 proposal leaves the
# caller with bit 2 rewritten, so the responder's build cannot convert its
# rate divisor and rejects it with cause 2. The caller must act on the
# reject, which carries the proposal's tag, and commit at step 1 (BPSK, R
# doubled) within the session limit, then SEQ frames flow both ways. The
# small build's step 1 runs at 2 Msym/s, where an acquisition takes about
# 1,250 symbols (625 us), so its recovery time and switch deadline are raised
# to hold two of them and the lead-in.
TOP_TESTS += top_large_refuse_step0
top_large_refuse_step0_TOP := tb_mg_top
top_large_refuse_step0_FILES := rtl/mg_large.f $(TOP_TB)
top_large_refuse_step0_ARGS := +test=refuse_step0 +session_limit=3000000 +frames=4 +max_len=400 \
                               $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

TOP_TESTS += top_small_refuse_step0
top_small_refuse_step0_TOP := tb_mg_top
top_small_refuse_step0_FILES := rtl/mg_small.f $(TOP_TB)
top_small_refuse_step0_ARGS := +test=refuse_step0 +session_limit=10000000 +recovery_us=2500 \
                               +switch_deadline_us=5000 +window=8 +frames=2 +max_len=120 \
                               +phase_limit=12000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)
# Its session commits after about 5.4 M clocks, which took 28 minutes on a
# machine at a load average of 25, so it has an hour per seed
top_small_refuse_step0_TIMEOUT := 3600

# A teardown written once the start block of a SEQ frame of 900 to 2,000
# bytes has left, by the caller (ender 0) or the responder (ender 1), in a
# full-duplex session at rate 1/2. The ending side's first burst of the next
# session must carry no block of that frame and no word of the ended session,
# and the caller's must follow one recovery time of silence.
TOP_TESTS += top_large_teardown_caller
top_large_teardown_caller_TOP := tb_mg_top
top_large_teardown_caller_FILES := rtl/mg_large.f $(TOP_TB)
top_large_teardown_caller_ARGS := +test=teardown_mid_frame +ender=0 +min_len=900 +max_len=2000 \
                                  $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

TOP_TESTS += top_large_teardown_responder
top_large_teardown_responder_TOP := tb_mg_top
top_large_teardown_responder_FILES := rtl/mg_large.f $(TOP_TB)
top_large_teardown_responder_ARGS := +test=teardown_mid_frame +ender=1 +min_len=900 +max_len=2000 \
                                     $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

TOP_TESTS += top_small_teardown_caller
top_small_teardown_caller_TOP := tb_mg_top
top_small_teardown_caller_FILES := rtl/mg_small.f $(TOP_TB)
top_small_teardown_caller_ARGS := +test=teardown_mid_frame +ender=0 +min_len=900 +max_len=2000 +window=8 \
                                  +rehail_limit=10000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)

TOP_TESTS += top_small_teardown_responder
top_small_teardown_responder_TOP := tb_mg_top
top_small_teardown_responder_FILES := rtl/mg_small.f $(TOP_TB)
top_small_teardown_responder_ARGS := +test=teardown_mid_frame +ender=1 +min_len=900 +max_len=2000 +window=8 \
                                     +rehail_limit=10000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)

# Half-duplex hailing at QPSK with a lead-in of 300 symbols, nobody
# answering, ended by the watchdog again and again. The first watchdog holds
# at least two hail bursts; the test measures their period and length and
# places the later ends across a hail burst. After each end only the
# teardown word of the ended session may go on air, and the next session's
# first hail burst must be a hail burst of its own after one recovery time
# of silence.
TOP_TESTS += top_large_hail_end
top_large_hail_end_TOP := tb_mg_top
top_large_hail_end_FILES := rtl/mg_large.f $(TOP_TB)
top_large_hail_end_ARGS := +test=hail_end +ends=5 +watchdog_us=700 +turn_10us=20 $(TOP_CHANNEL) \
                           $(TOP_LARGE_HAIL)

TOP_TESTS += top_small_hail_end
top_small_hail_end_TOP := tb_mg_top
top_small_hail_end_FILES := rtl/mg_small.f $(TOP_TB)
top_small_hail_end_ARGS := +test=hail_end +ends=4 +watchdog_us=2000 +turn_10us=50 $(TOP_CHANNEL) \
                           $(TOP_SMALL_HAIL)

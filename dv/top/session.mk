# Session bring-up tests

# The caller hears the responder's accept on the hailing parameters before the
# responder's transmitter switches, and both commit at the first attempt
TESTS += top_large_accept_heard
top_large_accept_heard_TOP := tb_mg_top
top_large_accept_heard_FILES := rtl/mg_large.f $(TOP_TB)
top_large_accept_heard_ARGS := +test=accept_heard $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

# The caller is silent for a recovery time after connect and after a teardown
TOP_TESTS += top_large_quiet_before_hail
top_large_quiet_before_hail_TOP := tb_mg_top
top_large_quiet_before_hail_FILES := rtl/mg_large.f $(TOP_TB)
top_large_quiet_before_hail_ARGS := +test=quiet_before_hail $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

# A pinned rate, the enable and CFG_MODE bit 2 written in a session take
# effect at the next report of the peer and at the end of the session
TOP_TESTS += top_large_session_controls
top_large_session_controls_TOP := tb_mg_top
top_large_session_controls_FILES := rtl/mg_large.f $(TOP_TB)
top_large_session_controls_ARGS := +test=session_controls +frames=4 +exp_frames=1 +max_len=200 $(TOP_CHANNEL) \
                                   $(TOP_LARGE_HAIL)

# Hailing that nobody answers ends at the watchdog with cause 3
TOP_TESTS += top_large_hail_watchdog
top_large_hail_watchdog_TOP := tb_mg_top
top_large_hail_watchdog_FILES := rtl/mg_large.f $(TOP_TB)
top_large_hail_watchdog_ARGS := +test=hail_watchdog +watchdog_us=1500 +turn_10us=20 $(TOP_CHANNEL) \
                                $(TOP_LARGE_HAIL)

# Recovery target: a dropout in mid-transfer takes the receiver out of lock,
# and SEQ delivery resumes within four sender timeouts of reacquisition. The
# recovery time is raised so the dropout and the reacquisition stay below it.
# Plusargs take their first value, so the test's own settings come first.
TOP_TESTS += top_large_recovery
top_large_recovery_TOP := tb_mg_top
top_large_recovery_FILES := rtl/mg_large.f $(TOP_TB)
top_large_recovery_ARGS := +test=recovery +recovery_us=1000 +frames=24 +max_len=400 +drop_samples=16000 \
                           $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

# The same in the small build. Its lock detector gives up after two windows
# of 1,024 symbols, so the dropout lasts 3,500 symbols (28,000 samples at
# 32 MS/s), as in the receive chain's loss-of-lock test. The recovery time
# holds the dropout, the reacquisition of about 1,250 symbols and a block
# before and after (about 1.5 ms in all). The sender timeout in force is
# 200 + 2 x 4,428 = 9,056 us, so the stall limit is raised above four of them.
# Run by name.
LONG_TESTS += top_small_recovery
top_small_recovery_TOP := tb_mg_top
top_small_recovery_FILES := rtl/mg_small.f $(TOP_TB)
top_small_recovery_ARGS := +test=recovery +recovery_us=3000 +stall_limit=20000000 +frames=24 +max_len=400 \
                           +drop_samples=28000 +window=8 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)

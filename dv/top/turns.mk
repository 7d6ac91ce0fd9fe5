# Bursts and turns on air

# A caller hailing in half duplex with nobody answering. Every hail burst is
# its lead-in, the hail, an idle block, the turn word and two blocks more.
# The turn timeout is cut so the hails repeat quickly.
TOP_TESTS += top_large_turn_hail_bpsk top_large_turn_hail_qpsk top_small_turn_hail_bpsk top_small_turn_hail_qpsk
top_large_turn_hail_bpsk_TOP := tb_mg_top
top_large_turn_hail_bpsk_FILES := rtl/mg_large.f $(TOP_TB)
top_large_turn_hail_bpsk_ARGS := +test=turn_hail +hail_mod=0 +bursts=3 +turn_10us=20 $(TOP_CHANNEL) $(TOP_LARGE_HAIL)
top_large_turn_hail_qpsk_TOP := tb_mg_top
top_large_turn_hail_qpsk_FILES := rtl/mg_large.f $(TOP_TB)
top_large_turn_hail_qpsk_ARGS := +test=turn_hail +hail_mod=1 +bursts=3 +turn_10us=20 +leadin=300 $(TOP_CHANNEL) \
                                 $(TOP_LARGE_HAIL)
top_small_turn_hail_bpsk_TOP := tb_mg_top
top_small_turn_hail_bpsk_FILES := rtl/mg_small.f $(TOP_TB)
top_small_turn_hail_bpsk_ARGS := +test=turn_hail +hail_mod=0 +bursts=2 +turn_10us=50 +leadin=300 $(TOP_CHANNEL) \
                                 $(TOP_SMALL_HAIL)
top_small_turn_hail_qpsk_TOP := tb_mg_top
top_small_turn_hail_qpsk_FILES := rtl/mg_small.f $(TOP_TB)
top_small_turn_hail_qpsk_ARGS := +test=turn_hail +hail_mod=1 +bursts=2 +turn_10us=50 +leadin=700 $(TOP_CHANNEL) \
                                 $(TOP_SMALL_HAIL)

# A committed half-duplex session with SEQ frames of 2,040 payload bytes (17
# blocks) both ways, on a channel that blanks each side's input while it
# transmits. Every frame arrives once, and no frame block follows a turn
# word. Bursts of the default 16 blocks, and of 5.
TOP_TURN_FRAMES := +test=turn_frames +full_duplex=0 +frames=2 +stall_limit=3000000 +phase_limit=12000000 \
                   $(TOP_CHANNEL) +div=1
TOP_TESTS += top_large_turn_frames top_large_turn_frames_short
top_large_turn_frames_TOP := tb_mg_top
top_large_turn_frames_FILES := rtl/mg_large.f $(TOP_TB)
top_large_turn_frames_ARGS := $(TOP_TURN_FRAMES) +burst_blocks=16 $(TOP_LARGE_HAIL)
top_large_turn_frames_short_TOP := tb_mg_top
top_large_turn_frames_short_FILES := rtl/mg_large.f $(TOP_TB)
top_large_turn_frames_short_ARGS := $(TOP_TURN_FRAMES) +burst_blocks=5 $(TOP_LARGE_HAIL)

# PLCWs in half duplex: SEQ frames both ways with the PLCW timer at 1 us, so
# the period in force is the floor of the transmit parameters (177 us in the
# large build, 1,107 us in the small one at 4 Msym/s) and PLCWs fall due
# while each side passes the turn. The test fails if none did on either side.
TOP_TESTS += top_large_turn_plcw
top_large_turn_plcw_TOP := tb_mg_top
top_large_turn_plcw_FILES := rtl/mg_large.f $(TOP_TB)
top_large_turn_plcw_ARGS := +test=turn_plcw +frames=6 +min_len=400 +max_len=1000 +plcw_timer_us=1 \
                            $(TOP_TURN_FRAMES) +burst_blocks=16 $(TOP_LARGE_HAIL)

# The same in the small build with bursts of 5 blocks and three short frames
# each way. It takes about 12 minutes, so it runs by name.
LONG_TESTS += top_small_turn_plcw
top_small_turn_plcw_TOP := tb_mg_top
top_small_turn_plcw_FILES := rtl/mg_small.f $(TOP_TB)
top_small_turn_plcw_ARGS := +test=turn_plcw +frames=3 +min_len=100 +max_len=240 +plcw_timer_us=1 \
                            +stall_limit=20000000 +phase_limit=40000000 +burst_blocks=5 $(TOP_CHANNEL) +div=1 \
                            $(TOP_SMALL_HAIL)

# The same with a lead-in of 2,500 symbols. The taker's lead-in starts about
# 1,180 symbols before the holder stops at the hailing parameters, and on
# this channel the holder hears only the rest of it, which must still cover
# the acquisition time of about 1,240 symbols. After a switch the caller
# confirms only once it has heard the responder, who waits to hear the
# caller, so the switch deadline must hold three lead-ins of nine QPSK idle
# blocks and the control blocks between them: up to six to each turn word in
# a burst of five blocks, then the three that the transmitter holds and the
# confirm. Run by name.
LONG_TESTS += top_small_turn_plcw_leadin
top_small_turn_plcw_leadin_TOP := tb_mg_top
top_small_turn_plcw_leadin_FILES := rtl/mg_small.f $(TOP_TB)
# 3 x 684 us + (6 + 6 + 3 + 1) x 140 us = 4,292 us, rounded up to 4,400 us for the hand-overs between the sides
top_small_turn_plcw_leadin_ARGS := +leadin=2500 +switch_deadline_us=4400 $(top_small_turn_plcw_ARGS)

# The same on a channel that lets each side hear while it transmits, so that
# the PLCWs around the turn are checked in the small build too. Run by name.
LONG_TESTS += top_small_turn_plcw_hearing
top_small_turn_plcw_hearing_TOP := tb_mg_top
top_small_turn_plcw_hearing_FILES := rtl/mg_small.f $(TOP_TB)
top_small_turn_plcw_hearing_ARGS := +deafen=0 $(top_small_turn_plcw_ARGS)

# Bursts of 5 blocks with a lead-in of 2,500 symbols. The holder sends two
# blocks after its turn word while the peer's lead-in has begun, and on this
# channel it hears only what is left of that lead-in. Run by name.
LONG_TESTS += top_large_turn_frames_short_leadin
top_large_turn_frames_short_leadin_TOP := tb_mg_top
top_large_turn_frames_short_leadin_FILES := rtl/mg_large.f $(TOP_TB)
top_large_turn_frames_short_leadin_ARGS := +leadin=2500 +session_limit=4000000 $(TOP_TURN_FRAMES) +burst_blocks=5 $(TOP_LARGE_HAIL)

# The same in the small build with bursts of 5 blocks and one frame each
# way. Bring-up takes about 4.3 M clocks and each block at 4 Msym/s about
# 100,000, so it runs by name.
LONG_TESTS += top_small_turn_frames_short
top_small_turn_frames_short_TOP := tb_mg_top
top_small_turn_frames_short_FILES := rtl/mg_small.f $(TOP_TB)
top_small_turn_frames_short_ARGS := +test=turn_frames +full_duplex=0 +frames=1 +stall_limit=20000000 \
                                    +phase_limit=40000000 +burst_blocks=5 $(TOP_CHANNEL) +div=1 $(TOP_SMALL_HAIL)


# End-to-end traffic tests

# Full-duplex traffic at the session rate of each build. The window phase of
# the long forms sends one-block frames over a one-way delay longer than half
# the window's airtime, so the window fills. The delay holds off the first
# block heard after a switch, so the switch deadline, recovery time, sender
# timeout and turn timeout are raised above the round trip, and the watchdog
# above three of each. The first of two equal plusargs counts, so settings
# that differ from the shared ones go ahead of them.
#
# The stall limit is raised to 25 ms. A stall with the peer present ends
# only at the retransmission limit (8), after nine go-backs that each resend
# the frames outstanding and wait a sender timeout. At 12 dB about a third
# of the uncoded frames fail their CRC, and a 2 KB head frame lost again and
# again held SEQ delivery from A for longer than the shared limit of 8.3 ms.
# The rates forms of both builds take their stall limit from that bound in
# full.
E2E_LARGE := rtl/mg_large.f $(TOP_TB)
E2E_SMALL := rtl/mg_small.f $(TOP_TB)
E2E_DELAY_TIMERS := +switch_deadline_us=5000 +recovery_us=4000 +sender_timeout_us=2000 +watchdog_us=60000 \
                    +turn_10us=500 +stall_limit=12000000
E2E_LARGE_FILL := +window=64 +delay=60000 +fill_len=60 $(E2E_DELAY_TIMERS) +session_limit=6000000
E2E_SMALL_FILL := +window=8 +delay=15000 +fill_len=60 $(E2E_DELAY_TIMERS) \
                  +session_limit=8000000
E2E_PROGRESS := +progress=1000000

# The checks themselves, on the host-side model of the modem: clean traffic
# passes, and each planted fault is caught by the link check
E2E_MODEL := dv/top/model_e2e.f
TESTS += top_model_e2e_duplex
top_model_e2e_duplex_TOP := tb_mg_top
top_model_e2e_duplex_FILES := $(E2E_MODEL)
top_model_e2e_duplex_ARGS := +test=e2e_duplex +rates=1 +fill=0 +full_duplex=0 +frames=90 +exp_frames=3 \
                             +drops=0 +poll_min=50 +poll_max=400
top_model_e2e_duplex_SEEDS := 1 2

TESTS += top_model_scenario
top_model_scenario_TOP := tb_mg_top
top_model_scenario_FILES := $(E2E_MODEL)
top_model_scenario_ARGS := +test=scenario +window=5 +rate=0 +mod=3 +poll_min=50 +poll_max=400

# One slice of the image, as make scenario sends it
TESTS += top_model_scenario_slice
top_model_scenario_slice_TOP := tb_mg_top
top_model_scenario_slice_FILES := $(E2E_MODEL)
top_model_scenario_slice_ARGS := $(top_model_scenario_ARGS) +first_frame=30 +slice_frames=9

E2E_FAULTS := duplicate corrupt swap ack_unsent
TESTS += $(E2E_FAULTS:%=top_model_e2e_fault_%)
$(foreach fault,$(E2E_FAULTS),$(eval top_model_e2e_fault_$(fault)_TOP := tb_mg_top))
$(foreach fault,$(E2E_FAULTS),$(eval top_model_e2e_fault_$(fault)_FILES := $(E2E_MODEL)))
$(foreach fault,$(E2E_FAULTS),$(eval top_model_e2e_fault_$(fault)_ARGS := +test=e2e_model_fault +fault=$(fault)))

# Per-landing set: uncoded and rate 4/5 with lengths 1 to 2,040 bytes (rate
# 4/5 and up to 600 bytes in the small build, whose blocks take six times
# longer). In each phase two dropouts per direction are aimed at SEQ frames,
# one at continuation blocks and one at a start block, in opposite order in
# the two directions, so that a test meets both kinds even when an aim meets
# a control block, and two random dropouts follow. The small build's longest frame
# takes five blocks, the fewest that leave room to aim past the blocks the
# transmitter may still hold, and a third frame follows it, so its loss shows
# as a gap rather than at the sender timeout. That timeout is 9,056 us in the
# small build at 4 Msym/s QPSK (4.35 M clocks), so the stall limit is raised
# above it and a resend. The large build runs at Es/N0 15 dB, because
# at 12 dB uncoded frames of 2 KB are lost often enough that sender timeouts
# of 1.6 ms each take most of the run; the long forms keep 12 dB. The window
# fills in the PLCW loss test; the long forms fill it over a delayed channel.
TOP_TESTS += top_large_e2e_duplex
top_large_e2e_duplex_TOP := tb_mg_top
top_large_e2e_duplex_FILES := $(E2E_LARGE)
top_large_e2e_duplex_ARGS := +test=e2e_duplex +esn0_tenths=150 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) \
                             +div=1 +window=64 +rates=9 +frames=6 +exp_frames=1 +aimed=2 +drops=2 +drop_spacing=60000 \
                             +fill=0

TOP_TESTS += top_small_e2e_duplex
top_small_e2e_duplex_TOP := tb_mg_top
top_small_e2e_duplex_FILES := $(E2E_SMALL)
top_small_e2e_duplex_ARGS := +test=e2e_duplex +stall_limit=6000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) $(E2E_PROGRESS) \
                             +div=1 +window=8 +rates=8 +frames=6 +exp_frames=1 +max_len=600 +aimed=2 +drops=2 \
                             +drop_spacing=100000 +fill=0

# PLCWs lost until the window is full, then restored. The recovery time is
# raised above the cut, and the caller also keeps silent for that time before
# its first hail, so the session takes longer to come up.
TOP_TESTS += top_large_e2e_plcw_loss
top_large_e2e_plcw_loss_TOP := tb_mg_top
top_large_e2e_plcw_loss_FILES := $(E2E_LARGE)
top_large_e2e_plcw_loss_ARGS := +test=e2e_plcw_loss +session_limit=4000000 +recovery_us=4000 $(TOP_CHANNEL) \
                                $(TOP_LARGE_HAIL) $(E2E_PROGRESS) +div=1 +window=64 +hold=50000

# Cycle slips in coherent QPSK at rate 1/2: a quarter and a half turn in
# each direction, aimed at continuation blocks of frames of 1,000 to 1,600
# bytes. A jump that meets a control block between them, or a block so late
# that the decoder corrects it, is aimed again at the next frame that goes out
# after the miss is known, which can be two frames on. Each jump is aimed up
# to five times, so each direction queues fourteen frames. The small build's
# form takes frames of five and six blocks and runs by name. A block at rate 1/2 lasts 268 us there, longer
# than the PLCW timer of 200 us, so nearly every other block would be a
# control block. Its PLCW timer is raised to 1 ms, so fewer jumps meet
# control blocks.
TOP_TESTS += top_large_cycle_slip
top_large_cycle_slip_TOP := tb_mg_top
top_large_cycle_slip_FILES := $(E2E_LARGE)
top_large_cycle_slip_ARGS := +test=e2e_cycle_slip $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) +div=1 \
                             +mod=1 +rate=1 +window=64 +frames=14 +exp_frames=1 +min_len=1000 +max_len=1600 \
                             +slips=2 +slip_attempts=5

LONG_TESTS += top_small_cycle_slip
top_small_cycle_slip_TOP := tb_mg_top
top_small_cycle_slip_FILES := $(E2E_SMALL)
top_small_cycle_slip_ARGS := +test=e2e_cycle_slip +stall_limit=6000000 +plcw_timer_us=1000 $(TOP_CHANNEL) \
                             $(TOP_SMALL_HAIL) $(E2E_PROGRESS) +div=1 +mod=1 +rate=1 +window=8 +frames=14 \
                             +exp_frames=1 +min_len=600 +max_len=700 +slips=2 +slip_attempts=5

# Long forms, outside the per-landing set: make e2e-long
#
# In the uncoded phase at Es/N0 12 dB up to about 6% of the blocks carry a
# bit error, so a frame of 2,040 bytes (17 blocks) fails its CRC on about
# two sends in three. With the default retransmission limit of 8, about one
# such frame in 55 is lost nine times in a row and ends the session with
# cause 2, as a frame of 1,738 bytes did with seed 1. The limit is raised to
# 24, which makes that about one in 70,000. Every phase runs QPSK at
# 25 Msym/s, where the sender timeout in force is T = 2,000 + 2 x 709 =
# 3,418 us. A stall with the peer present then ends only after 25 sender
# timeouts and 24 resends of at most 12 maximum frames at rate 1/2, each
# resend 12 x 709 us and a quarter more for control blocks, so the bound is
# 25 x 3,418 + 24 x 10,635 = 340,690 us (163.5 M clocks). The stall limit is
# set to that bound, ahead of the shared one, and the phase limit above it.
LONG_TESTS += top_large_e2e_rates
top_large_e2e_rates_TOP := tb_mg_top
top_large_e2e_rates_FILES := $(E2E_LARGE)
top_large_e2e_rates_ARGS := +test=e2e_duplex +retx_limit=24 +stall_limit=163531200 +phase_limit=300000000 \
                            $(E2E_LARGE_FILL) $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) \
                            +div=1 +rates=15 +frames=12 +exp_frames=4 +drops=2 +drop_spacing=150000
top_large_e2e_rates_SEEDS := 1 2

# In the small build every phase runs QPSK at 4 Msym/s, where the sender
# timeout in force is T = 2,000 + 2 x 4,428 = 10,856 us. With the peer
# present a stall ends only at the retransmission limit L = 8, after L + 1
# sender timeouts and L resends of the window between them. A resend of 8
# maximum frames at rate 1/2 takes at most 8 x 4,428 us, and a quarter more
# for the control blocks that the PLCW floor allows, so the bound is
# 9 x 10,856 + 8 x 44,280 = 451,944 us (216.9 M clocks). The stall limit is
# set to that bound, ahead of the shared one, and the phase and cycle limits
# above it.
LONG_TESTS += top_small_e2e_rates
top_small_e2e_rates_TOP := tb_mg_top
top_small_e2e_rates_FILES := $(E2E_SMALL)
top_small_e2e_rates_ARGS := +test=e2e_duplex +stall_limit=216933120 +phase_limit=400000000 \
                            +cycle_limit=1200000000 $(E2E_SMALL_FILL) \
                            $(TOP_CHANNEL) $(TOP_SMALL_HAIL) $(E2E_PROGRESS) \
                            +div=1 +rates=15 +frames=6 +exp_frames=2 +drops=2 +drop_spacing=400000

# Other modulations, uncoded and at rate 1/2. In the small build the sender
# timeout is 17,912 us (8.6 M clocks) in BPSK and DBPSK, and a lost frame
# with nothing behind it waits for it, so the stall limit is raised above a
# timeout and a resend. A BPSK block there lasts 280 us uncoded, so a
# dropout 50,000 to 100,000 clocks into a phase can fall before the first
# frame block is on air. The small BPSK and DBPSK forms therefore aim a
# dropout at the longest frame of each direction and move the random one 1
# to 2 ms into the phase. In the large build the one random dropout of a
# phase can meet an EXP frame or a control block and force no go-back, so
# the BPSK and DBPSK forms also aim a dropout at the longest SEQ frame of
# each direction.
E2E_MODULATIONS := bpsk dbpsk dqpsk
E2E_MOD_bpsk := 0
E2E_MOD_dbpsk := 2
E2E_MOD_dqpsk := 3
E2E_LARGE_HITS_bpsk := +aimed=1
E2E_LARGE_HITS_dbpsk := +aimed=1
E2E_SMALL_HITS_bpsk := +aimed=1 +drop_spacing=1000000
E2E_SMALL_HITS_dbpsk := +aimed=1 +drop_spacing=1000000
define e2e_modulation
LONG_TESTS += top_large_e2e_$(1) top_small_e2e_$(1)
top_large_e2e_$(1)_TOP := tb_mg_top
top_large_e2e_$(1)_FILES := $(E2E_LARGE)
top_large_e2e_$(1)_ARGS := +test=e2e_duplex $(E2E_LARGE_HITS_$(1)) $(TOP_CHANNEL) $(TOP_LARGE_HAIL) \
                           $(E2E_PROGRESS) +div=1 +mod=$(E2E_MOD_$(1)) +rates=3 +frames=6 +exp_frames=2 +drops=1 \
                           +fill=0
top_small_e2e_$(1)_TOP := tb_mg_top
top_small_e2e_$(1)_FILES := $(E2E_SMALL)
top_small_e2e_$(1)_ARGS := +test=e2e_duplex +stall_limit=12000000 $(E2E_SMALL_HITS_$(1)) $(TOP_CHANNEL) \
                           $(TOP_SMALL_HAIL) $(E2E_PROGRESS) +div=1 \
                           +mod=$(E2E_MOD_$(1)) +rates=3 +frames=3 +exp_frames=1 +max_len=600 +drops=1 \
                           +drop_spacing=100000 +fill=0
endef
$(foreach modulation,$(E2E_MODULATIONS),$(eval $(call e2e_modulation,$(modulation))))

# Corrupted control blocks and go-back-n, at 15 dB so that the hits rather
# than the noise corrupt the blocks. A hit on the last frame of a direction
# waits for the sender timeout, which is 9,056 us (4.35 M clocks) in the
# small build, so its stall limit covers two of them with their resends.
LONG_TESTS += top_large_e2e_control_hits top_small_e2e_control_hits
top_large_e2e_control_hits_TOP := tb_mg_top
top_large_e2e_control_hits_FILES := $(E2E_LARGE)
top_large_e2e_control_hits_ARGS := +test=e2e_control_hits +esn0_tenths=150 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) \
                                   +div=1 +frames=20 +exp_frames=4 +hit_spacing=40000
top_small_e2e_control_hits_TOP := tb_mg_top
top_small_e2e_control_hits_FILES := $(E2E_SMALL)
top_small_e2e_control_hits_ARGS := +test=e2e_control_hits +esn0_tenths=150 +stall_limit=12000000 $(TOP_CHANNEL) \
                                   $(TOP_SMALL_HAIL) $(E2E_PROGRESS) \
                                   +div=1 +frames=8 +exp_frames=2 +max_len=600 +hit_spacing=200000 \
                                   +hit_min=20 +hit_max=80

# Too few receive descriptors, so received frames wait for the host: one
# descriptor at a time, short frames that arrive faster than the host polls,
# and no interrupt to wake the host. A frame lost, or dropped for want of a
# buffer, with nothing behind it waits for the sender timeout, so the small
# build's stall limit is raised as in the control-hit test.
LONG_TESTS += top_large_e2e_rx_wait top_small_e2e_rx_wait
top_large_e2e_rx_wait_TOP := tb_mg_top
top_large_e2e_rx_wait_FILES := $(E2E_LARGE)
top_large_e2e_rx_wait_ARGS := +test=e2e_rx_wait $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) +div=1 \
                              +frames=24 +exp_frames=4 +max_len=100 +rx_supply=1 +poll_min=50000 \
                              +poll_max=100000
top_small_e2e_rx_wait_TOP := tb_mg_top
top_small_e2e_rx_wait_FILES := $(E2E_SMALL)
top_small_e2e_rx_wait_ARGS := +test=e2e_rx_wait +stall_limit=12000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) \
                              $(E2E_PROGRESS) +div=1 \
                              +frames=10 +exp_frames=2 +max_len=100 +rx_supply=1 +poll_min=300000 \
                              +poll_max=600000

# Half-duplex session with turns, and ramps long enough to tell from the
# filter's own rise
LONG_TESTS += top_large_e2e_half_duplex top_small_e2e_half_duplex
top_large_e2e_half_duplex_TOP := tb_mg_top
top_large_e2e_half_duplex_FILES := $(E2E_LARGE)
top_large_e2e_half_duplex_ARGS := +test=e2e_half_duplex $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) \
                                  +div=1 +frames=8 +exp_frames=2 +burst_blocks=16 +full_duplex=0 +ramp=64
top_small_e2e_half_duplex_TOP := tb_mg_top
top_small_e2e_half_duplex_FILES := $(E2E_SMALL)
top_small_e2e_half_duplex_ARGS := +test=e2e_half_duplex $(TOP_CHANNEL) $(TOP_SMALL_HAIL) $(E2E_PROGRESS) \
                                  +div=1 +frames=4 +exp_frames=1 +max_len=600 +burst_blocks=8 +full_duplex=0 +ramp=64

# Corner cases: PLCWs lost until the window fills, a go-back across
# sequence wrap, and maximum-length frames ending in a shortened block. In
# the small build a dropout shorter than a block can meet a control block
# alone. The wrap test drops 5,000 samples there, just over two uncoded
# blocks of 2,432 samples, which always meets a frame block. The PLCW loss
# test's stall limit holds a sender timeout of 9,056 us and a resend, because
# a frame lost after the return path is restored waits for that timeout.
LONG_TESTS += top_small_e2e_plcw_loss
top_small_e2e_plcw_loss_TOP := tb_mg_top
top_small_e2e_plcw_loss_FILES := $(E2E_SMALL)
top_small_e2e_plcw_loss_ARGS := +test=e2e_plcw_loss +session_limit=8000000 +recovery_us=4000 +stall_limit=10000000 \
                                $(TOP_CHANNEL) $(TOP_SMALL_HAIL) $(E2E_PROGRESS) +div=1 +window=8 +hold=100000

LONG_TESTS += top_large_e2e_seq_wrap top_small_e2e_seq_wrap
top_large_e2e_seq_wrap_TOP := tb_mg_top
top_large_e2e_seq_wrap_FILES := $(E2E_LARGE)
top_large_e2e_seq_wrap_ARGS := +test=e2e_seq_wrap $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) +div=1 \
                               +frames=300
top_small_e2e_seq_wrap_TOP := tb_mg_top
top_small_e2e_seq_wrap_FILES := $(E2E_SMALL)
top_small_e2e_seq_wrap_ARGS := +test=e2e_seq_wrap $(TOP_CHANNEL) $(TOP_SMALL_HAIL) $(E2E_PROGRESS) +div=1 \
                               +frames=280 +wrap_vs=0 +wrap_drop=5000

# At 12 dB about half of the uncoded maximum frames fail their CRC, and in
# the small build each loss of a frame with nothing behind it waits for the
# sender timeout of 9,056 us (4.35 M clocks), so the small build's stall
# limit covers two losses in a row with their resends.
LONG_TESTS += top_large_e2e_max_frame top_small_e2e_max_frame
top_large_e2e_max_frame_TOP := tb_mg_top
top_large_e2e_max_frame_FILES := $(E2E_LARGE)
top_large_e2e_max_frame_ARGS := +test=e2e_max_frame $(TOP_CHANNEL) $(TOP_LARGE_HAIL) $(E2E_PROGRESS) +div=1 \
                                +frames=3 +exp_frames=1
top_small_e2e_max_frame_TOP := tb_mg_top
top_small_e2e_max_frame_FILES := $(E2E_SMALL)
top_small_e2e_max_frame_ARGS := +test=e2e_max_frame +stall_limit=12000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) \
                                $(E2E_PROGRESS) +div=1 +frames=2 +exp_frames=1

# One loss with many frames in flight causes one go-back (design review DR-1)
LONG_TESTS += top_large_e2e_one_loss
top_large_e2e_one_loss_TOP := tb_mg_top
top_large_e2e_one_loss_FILES := $(E2E_LARGE)
top_large_e2e_one_loss_ARGS := +test=e2e_one_loss $(E2E_LARGE_FILL) $(TOP_CHANNEL) $(TOP_LARGE_HAIL) \
                               $(E2E_PROGRESS) +div=1 +frames=100 +loss_in_flight=30

E2E_LONG := $(foreach test,$(LONG_TESTS),$(if $(findstring _e2e_,$(test)),$(test))) top_small_cycle_slip

# Hailing at the default 1 Msym/s BPSK rate 1/2, then traffic: make e2e-hail.
# The small build keeps the recovery time and switch deadline of its other
# two-modem tests. Its receiver reaches marker lock about 1,240 symbols
# (310 us) into a 4 Msym/s burst, so a recovery time of 300 us would end the
# session before the first header after the switch.
#
# In the small build a SEQ frame lost with nothing behind it waits for the
# sender timeout T = 200 + 4,428 + 4,428 = 9,056 us (4.35 M clocks) at 4 Msym/s
# QPSK, longer than the shared stall limit of 4 M clocks, and at 12 dB an
# uncoded resend of 600 bytes can be lost again. A stall with the peer present
# ends at the retransmission limit L = 8, after L + 1 sender timeouts, each
# started when the frame on air (at most C = 4,428 us, a maximum frame at
# rate 1/2) has ended. The small form's stall limit is therefore
# (L + 2) (T + C) = 10 x 13,484 us = 134,840 us (64,723,200 clocks), one T + C
# above that bound to cover the completions after a session end.
E2E_HAIL := top_large_e2e_hail top_small_e2e_hail
LONG_TESTS += $(E2E_HAIL)
top_large_e2e_hail_TOP := tb_mg_top
top_large_e2e_hail_FILES := $(E2E_LARGE)
top_large_e2e_hail_ARGS := +test=e2e_duplex $(TOP_CHANNEL) $(E2E_PROGRESS) +div=1 +rates=3 +frames=4 \
                           +exp_frames=1 +drops=0 +fill=0 +turn_10us=2000 +watchdog_us=200000 \
                           +session_limit=40000000
top_small_e2e_hail_TOP := tb_mg_top
top_small_e2e_hail_FILES := $(E2E_SMALL)
top_small_e2e_hail_ARGS := +test=e2e_duplex +stall_limit=64723200 $(TOP_CHANNEL) $(E2E_PROGRESS) +div=1 +rates=3 +frames=2 \
                           +exp_frames=1 +max_len=600 +drops=0 +fill=0 +turn_10us=2000 +watchdog_us=200000 \
                           +recovery_us=1000 +switch_deadline_us=3000 +session_limit=60000000

# Reference scenario, uncoded and at rate 4/5: make scenario. Es/N0 12 dB at
# the receiver input, 500 kHz, 200 ppm, DQPSK at 25 Msym/s, window 5, and a
# 77,800-byte image in 39 frames of 2,000 bytes. The session is hailed at the
# session rate to save time, and the link counts start at reset. To fit the
# half-hour set, each code rate sends the image in contiguous slices of
# frames, each slice by EXP and by SEQ in a session of its own, and all
# slices run as parallel jobs. Uncoded takes four slices, because about two
# frames in three are lost, and a slice of ten frames takes 15 to 21 M clocks,
# twice as long as a rate 4/5 slice of twenty. Each job checks that its SEQ
# frames were delivered exactly once and prints its own counter rows.
# dv/top/scenario_sum.py then checks that the slices cover the image once in
# each direction and sums the rows of each code rate.
SCENARIO_ARGS := +test=scenario +session_limit=6000000 +esn0_tenths=120 +cfo_hz=500000 +ppm_tenths=2000 $(TOP_LARGE_HAIL) \
                 $(E2E_PROGRESS) +div=1 +mod=3 +window=5 +retx_limit=64 +image_bytes=77800 \
                 +frame_bytes=2000 +stall_limit=40000000 +phase_limit=200000000 +cycle_limit=400000000
SCENARIO_RATES := uncoded rate45
SCENARIO_RATE_uncoded := 0
SCENARIO_RATE_rate45 := 3

# Slices as first frame and frame count
SCENARIO_SLICES_uncoded := 0:10 10:10 20:10 30:9
SCENARIO_SLICES_rate45 := 0:20 20:19

define scenario_slice
SCENARIO_TESTS_$(1) += top_large_scenario_$(1)_$(2)
top_large_scenario_$(1)_$(2)_TOP := tb_mg_top
top_large_scenario_$(1)_$(2)_FILES := $(E2E_LARGE)
top_large_scenario_$(1)_$(2)_ARGS := $(SCENARIO_ARGS) +rate=$(SCENARIO_RATE_$(1)) +first_frame=$(2) \
                                      +slice_frames=$(3)
top_large_scenario_$(1)_$(2)_TIMEOUT := 3600
endef
$(foreach rate,$(SCENARIO_RATES),$(foreach slice,$(SCENARIO_SLICES_$(rate)), \
  $(eval $(call scenario_slice,$(rate),$(word 1,$(subst :, ,$(slice))),$(word 2,$(subst :, ,$(slice)))))))
SCENARIO_TESTS := $(foreach rate,$(SCENARIO_RATES),$(SCENARIO_TESTS_$(rate)))
SCENARIO_EMPTY :=
SCENARIO_SPACE := $(SCENARIO_EMPTY) $(SCENARIO_EMPTY)
SCENARIO_COMMA := ,
SCENARIO_GROUPS := $(foreach rate,$(SCENARIO_RATES),\
  $(rate)=$(subst $(SCENARIO_SPACE),$(SCENARIO_COMMA),$(strip $(SCENARIO_TESTS_$(rate)))))
LONG_TESTS += $(SCENARIO_TESTS)

# The whole image in one session per code rate, as the documents run it:
# make scenario-image, outside CI. Each job takes the slices' settings with
# no slice, so it sends all 39 frames. A stall with the peer present ends at
# the retransmission limit L: L + 1 sender timeouts T, each started when the
# frame on air (at most C, a maximum-length frame at rate 1/2) has ended,
# then the session ends and completes its frames. At DQPSK and R = 1 with the
# testbench's allowance of 200 us, T = 200 + 709 + 709 us and C = 709 us, so
# the stall limit is (L + 2) (T + C) clocks, one T + C more than the bound to
# cover the completions after the end. The wall-clock limit lets that stall
# limit act after the longest transfer the slices predict (21 M clocks per
# ten uncoded frames, 82 M for the image) at the slowest speed seen for a
# scenario job (20.9 M clocks in 3,431 s, about 6,100 clocks/s).
SCENARIO_IMAGE_RETX := $(patsubst +retx_limit=%,%,$(filter +retx_limit=%,$(SCENARIO_ARGS)))
SCENARIO_IMAGE_STALL := $(shell echo $$((($(SCENARIO_IMAGE_RETX) + 2) * (200 + 709 + 709 + 709) * 480)))
SCENARIO_IMAGE_WALL := $(shell echo $$(((82000000 + $(SCENARIO_IMAGE_STALL)) / 6100)))

define scenario_image
SCENARIO_IMAGE_TESTS += top_large_scenario_image_$(1)
top_large_scenario_image_$(1)_TOP := tb_mg_top
top_large_scenario_image_$(1)_FILES := $(E2E_LARGE)
top_large_scenario_image_$(1)_ARGS := +stall_limit=$(SCENARIO_IMAGE_STALL) $(SCENARIO_ARGS) +rate=$(SCENARIO_RATE_$(1))
top_large_scenario_image_$(1)_TIMEOUT := $(SCENARIO_IMAGE_WALL)
endef
$(foreach rate,$(SCENARIO_RATES),$(eval $(call scenario_image,$(rate))))
SCENARIO_IMAGE_GROUPS := $(foreach rate,$(SCENARIO_RATES),$(rate)=top_large_scenario_image_$(rate))
LONG_TESTS += $(SCENARIO_IMAGE_TESTS)

.PHONY: e2e-long e2e-hail scenario scenario-summary scenario-image
e2e-long:
	TEST_TIMEOUT=7200 $(MAKE) --no-print-directory test JOBS=$(LONG_JOBS) T="$(E2E_LONG)"

e2e-hail:
	TEST_TIMEOUT=7200 $(MAKE) --no-print-directory test JOBS=$(LONG_JOBS) T="$(E2E_HAIL)"

# Every slice at once, then the summary, which fails unless every job passed
scenario:
	@mkdir -p $(BUILD)
	@started=$$SECONDS; \
	$(MAKE) --no-print-directory test JOBS=$(words $(SCENARIO_TESTS)) T="$(SCENARIO_TESTS)" \
	  | tee $(BUILD)/scenario.log; \
	echo "scenario: $(words $(SCENARIO_TESTS)) jobs in $$((SECONDS - started)) s" | tee -a $(BUILD)/scenario.log; \
	$(MAKE) --no-print-directory scenario-summary

scenario-summary:
	@python3 dv/top/scenario_sum.py --build $(BUILD) --run-log $(BUILD)/scenario.log \
	  $(SCENARIO_GROUPS) \
	  | tee -a $(BUILD)/scenario.log; \
	[ $${PIPESTATUS[0]} -eq 0 ]

# Both sessions as two jobs, then the rows of each, which fail unless both
# jobs passed and printed every row
scenario-image:
	@mkdir -p $(BUILD)
	@started=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory test JOBS=$(words $(SCENARIO_IMAGE_TESTS)) T="$(SCENARIO_IMAGE_TESTS)" \
	  | tee $(BUILD)/scenario_image.log || status=1; \
	echo "scenario-image: $(words $(SCENARIO_IMAGE_TESTS)) jobs in $$((SECONDS - started)) s" \
	  | tee -a $(BUILD)/scenario_image.log; \
	python3 dv/top/scenario_sum.py --build $(BUILD) --run-log $(BUILD)/scenario_image.log \
	  $(SCENARIO_IMAGE_GROUPS) | tee -a $(BUILD)/scenario_image.log || status=1; \
	exit $$status


# Host periphery and error containment tests

# Without a session: the link is off or only hails
PERIPHERY_QUIET := scrub irq parity fetch_error reset_ports snapshot voted
PERIPHERY_QUIET_ARGS := $(TOP_CHANNEL) $(TOP_LARGE_HAIL)
PERIPHERY_QUIET_SMALL_ARGS := $(TOP_CHANNEL) $(TOP_SMALL_HAIL)

define periphery_test
PERIPHERY_TESTS += top_$(1)_$(2)
top_$(1)_$(2)_TOP := tb_mg_top
top_$(1)_$(2)_FILES := rtl/mg_$(1).f $(TOP_TB)
top_$(1)_$(2)_ARGS := +test=$(3) $(4)
endef

$(foreach test,$(PERIPHERY_QUIET),$(eval $(call periphery_test,large,$(test),$(test),$(PERIPHERY_QUIET_ARGS))))
$(foreach test,scrub irq parity fetch_error reset_ports snapshot voted,$(eval $(call periphery_test,small,$(test),$(test),$(PERIPHERY_QUIET_SMALL_ARGS))))
top_large_scrub_ARGS += +codewords=0
top_small_scrub_ARGS += +codewords=0

# Decoder codeword buffers upset while the caller hails
$(eval $(call periphery_test,large,scrub_codewords,scrub,$(PERIPHERY_QUIET_ARGS) +seq_frames=1))

# Scrub from random contents of every register and macro
$(eval $(call periphery_test,large,scrub_random_init,scrub,$(PERIPHERY_QUIET_ARGS) +random_macros=1 +codewords=0))
top_large_scrub_random_init_RANDOM_INIT := mg_modem
$(eval $(call periphery_test,small,reset_ports_random_init,reset_ports,$(PERIPHERY_QUIET_SMALL_ARGS)))
top_small_reset_ports_random_init_RANDOM_INIT := mg_modem

# In a session
$(eval $(call periphery_test,large,irq_session,irq,$(TOP_CHANNEL) $(TOP_LARGE_HAIL) +session=1 +rx_supply=2))
$(eval $(call periphery_test,large,parity_session,parity,$(TOP_CHANNEL) $(TOP_LARGE_HAIL) +session=1 +rounds=4))
$(eval $(call periphery_test,large,counters,counters,$(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=4 +exp_frames=1 +max_len=400 +drops=2 +drop_min=3000 +drop_max=6000 +snapshot_wait=100000))
$(eval $(call periphery_test,small,counters,counters,$(TOP_CHANNEL) $(TOP_SMALL_HAIL) +window=8 +frames=3 +exp_frames=1 +max_len=120 +drops=1))
$(eval $(call periphery_test,large,shadow_apply,shadow_apply,$(TOP_CHANNEL) $(TOP_LARGE_HAIL)))
$(eval $(call periphery_test,large,errors,errors,$(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=6 +exp_frames=2 +max_len=600 +hold_wait=60000))
$(eval $(call periphery_test,large,voted_session,voted,$(TOP_CHANNEL) $(TOP_LARGE_HAIL) +session=1 +frames=8 +max_len=400))
$(eval $(call periphery_test,large,adapt,adapt,$(TOP_CHANNEL) $(TOP_LARGE_HAIL) +max_len=400 +phase_clocks=2000000))
# After the responder's reset the caller waits a recovery time of silence,
# proposes at the hailing parameters, is rejected with cause 1, keeps silent
# for another recovery time and hails again. The responder's receiver
# restarted under the caller's signal, so the first proposal can go unheard,
# and each lost burst adds a turn timeout. The new session came 2.3 M clocks
# after the reset in seed 1, so the limit leaves room for several lost bursts.
$(eval $(call periphery_test,large,reset_each,reset_each,+session_limit=5000000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +frames=8 +max_len=300))
$(eval $(call periphery_test,large,teardown_host,teardown,+turn_10us=100 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +cause=1 +hold_clocks=100000 +max_len=400))
# A retransmission limit of 1 is reached at the second sender timeout (1,428 us
# each at 25 Msym/s QPSK with a 10 us allowance). The recovery time must be
# longer than the time from the cut to that timeout, or silence moves the
# caller to the hailing parameters first and no frame is sent again. In seed 1
# the limit came 4.0 ms after the cut, so the recovery time is 6 ms. It is
# also the caller's silent time before each hail, which the session limit
# covers, and the watchdog is raised above three switch deadlines and three
# recovery times. Plusargs take their first value, so these settings go ahead
# of the shared ones.
$(eval $(call periphery_test,large,teardown_retx,teardown,+turn_10us=100 +session_limit=6000000 +recovery_us=6000 +watchdog_us=25000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +cause=2 +retx_limit=1 +sender_timeout_us=10 +max_len=400))
$(eval $(call periphery_test,large,teardown_watchdog,teardown,+turn_10us=100 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +cause=3 +watchdog_us=4000 +max_len=400))
$(eval $(call periphery_test,large,teardown_refetch,teardown,+turn_10us=100 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +cause=4 +hold_clocks=100000 +max_len=400))
# Both directions cut in the small build. The watchdog also bounds the
# hailing of the next session, so it is set above the small build's bring-up
# of about 9 ms and above three switch deadlines and three recovery times.
$(eval $(call periphery_test,small,teardown_watchdog,teardown,+rehail_limit=8000000 +watchdog_us=13000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) +cause=3 +window=8 +max_len=200))
$(eval $(call periphery_test,small,teardown_host,teardown,+rehail_limit=8000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) +cause=1 +hold_clocks=100000 +window=8 +max_len=200))

# A few in CI, the rest by name or with make periphery
TESTS += top_large_scrub top_large_parity top_large_fetch_error top_small_irq top_small_reset_ports

.PHONY: periphery
periphery:
	@$(MAKE) --no-print-directory test T="$(PERIPHERY_TESTS)"

# A responder that lost its session

# Modem B is reset in a committed half-duplex session and listens for hails
# again. A hears nothing for its recovery time, proposes at the hailing
# parameters, must be rejected with cause 1 and end with cause 5, and hails
# the next session after one recovery time of silence. The large build's
# watchdog is cut to 8 ms, above three switch deadlines and three recovery
# times, so that a missing reject ends the session within the test's time.
TOP_TESTS += top_large_lost_session
top_large_lost_session_TOP := tb_mg_top
top_large_lost_session_FILES := rtl/mg_large.f $(TOP_TB)
top_large_lost_session_ARGS := +test=lost_session +watchdog_us=8000 $(TOP_CHANNEL) $(TOP_LARGE_HAIL)

# The small build runs 9.6 M clocks, with two bring-ups of about 4 M each,
# and takes 9 to 10 minutes of processor time, so it runs by name.
LONG_TESTS += top_small_lost_session
top_small_lost_session_TOP := tb_mg_top
top_small_lost_session_FILES := rtl/mg_small.f $(TOP_TB)
top_small_lost_session_ARGS := +test=lost_session +rehail_limit=12000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL)

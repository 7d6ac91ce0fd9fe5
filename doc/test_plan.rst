Test plan
=========

The modem is verified at three levels. Each hard unit has a testbench of its
own under ``dv/``, with expected values from a reference model or an
independent implementation (the link-layer model in SystemVerilog, the NumPy
model of the receive chain, py3gpp for the LDPC code and zlib for the CRC).
The receive-chain testbench (``dv/phy``) runs the units from the converter
samples to the decoded blocks against the NumPy model. The two-modem
testbench (``dv/top``) connects modems A and B through a channel model, drives
both hosts and checks delivery with a scoreboard. The protocol models, the
formal proofs and the drawn mutants sit beside the simulations.

Running the checks
------------------

Every target below is run from the top of the repository.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it checks
   * - ``make lint``
     - Both builds with Verilator ``-Wall`` and slang, every waiver with its reason.
   * - ``make test``
     - Every unit test declared in ``dv/*/tests.mk`` and the shorter two-modem tests, on their fixed seeds (``TESTS``). A test in ``KNOWN_FAILING`` still runs, and its failure is reported without failing the target.
   * - ``make top``
     - The longer two-modem tests (``TOP_TESTS``), outside CI, with a wall-clock limit of two hours a seed.
   * - ``make elab``
     - Both builds as synthesis reads them, and the voted registers after synthesis.
   * - ``make formal``
     - The proofs of ``mg_arq`` and ``mg_buf``.
   * - ``make formal-faults``
     - The buffer proofs of ``mg_arq`` on copies of the RTL with deliberate faults, each expected to fail.
   * - ``make mutants``
     - The drawn one-line faults against the test that must catch each.
   * - ``make coverage BUILD=build/cov``
     - Line and branch coverage of the RTL from the unit tests that ``dv/coverage/exclusions.txt`` does not leave out, and the cover points of the table below.
   * - ``make coverage-top BUILD=build/cov``
     - The same with the two-modem tests of ``make test`` and ``make top`` under the coverage simulator too, outside CI.
   * - ``make model``
     - The session and receive-pipeline protocol models, outside CI.

``.ci/run`` runs ``make ci``, which runs the jobs of ``make lint``, ``make test``,
``make elab``, ``make formal``, ``make formal-faults``, ``make mutants``,
``make coverage`` and ``make scenario`` as one pool on every core, longest first, and then reports
each of them as its own target does. The long runs (``make top``,
``make phy-long``, ``make e2e-long``, ``make e2e-hail``, ``make reneg-long``,
``make periphery``) are run by name.

The two-modem tests of ``make test`` are the register, header, self-test and
model tests, ``top_large_session``, ``top_small_session``,
``top_large_hail_reply``, ``top_large_accept_heard``,
``top_large_random_init`` and the periphery tests ``top_large_scrub``,
``top_large_parity``, ``top_large_fetch_error``, ``top_small_irq`` and
``top_small_reset_ports``. Every other two-modem test named in this plan runs
in ``make top`` or in one of the long runs, and each also runs alone with
``make test T=NAME``. ``make top`` holds ``top_large_reset``,
``top_large_dma_error``, ``top_large_quiet_before_hail``,
``top_large_session_controls``, ``top_large_hail_watchdog``,
``top_large_recovery``, ``top_large_e2e_duplex``, ``top_small_e2e_duplex``,
``top_large_e2e_plcw_loss``, ``top_large_cycle_slip``,
``top_large_reneg_pinned``, ``top_large_commit_resume``, the refusal,
teardown and hail-end tests of both builds (``top_*_refuse_step0``,
``top_*_teardown_caller``, ``top_*_teardown_responder``,
``top_*_hail_end``), the turn tests ``top_large_turn_hail_bpsk``,
``top_large_turn_hail_qpsk``, ``top_small_turn_hail_bpsk``,
``top_small_turn_hail_qpsk``, ``top_large_turn_frames``,
``top_large_turn_frames_short`` and ``top_large_turn_plcw``,
``top_large_lost_session`` and the hail-bursts tests
(``top_large_hail_bursts``, ``top_small_hail_bursts``,
``top_large_hail_bursts_detect``).

Reference scenario
------------------

``make scenario`` runs the reference scenario on the large build. Each modem
sends a 77,800-byte image once by EXP and once by SEQ, in 39 frames of
2,000 bytes, with a window of 5 and DQPSK at 25 Msym/s. The channel gives
Es/N0 12 dB at the receiver input, 500 kHz of carrier offset and 200 ppm of
clock offset. The scenario runs once uncoded and once at rate 4/5, and the
session is hailed at the session rate to save time.

The image is split into contiguous slices of frames. Each slice is sent by
EXP and by SEQ in a session of its own, and all slices run at once as
parallel jobs.

.. list-table::
   :header-rows: 1

   * - Code rate
     - Slices (first frame and count)
     - Tests
   * - uncoded
     - 0:10, 10:10, 20:10, 30:9
     - ``top_large_scenario_uncoded_0`` to ``top_large_scenario_uncoded_30``
   * - 4/5
     - 0:20, 20:19
     - ``top_large_scenario_rate45_0``, ``top_large_scenario_rate45_20``

Uncoded needs more slices because about two frames in three are lost at
12 dB. The image bytes are a hash of the sending modem and the byte's
position, so every slice sends its own part of the same image.

Each job checks that each SEQ frame of its slice was delivered exactly once
and in order, and that EXP frames went ahead of SEQ frames. Because
``mg_arq`` requests a SEQ frame only while no EXP frame is queued, at most
one SEQ frame from each modem (the one requested before its first EXP frame
was queued) may arrive ahead of that modem's last EXP frame. Each job then
prints its counter rows (the first eleven counters of
``doc/interface.rst``). ``dv/top/scenario_sum.py`` checks that the slices of
each code rate cover every frame of the image exactly once in each
direction, and prints the jobs and the rows summed per code rate. The target
fails when a job fails, or a log lacks a line the summary needs, one of the
eleven rows among them. The counts themselves are not compared. You find the
whole output in ``build/scenario.log`` and each job's log in
``build/<test>/seed_1.log``.

Note that the slices change what is counted. Every job brings up a session,
so the summed rows include six bring-ups. SEQ order is checked within a
slice, and EXP frames overtake SEQ frames only within a slice.

``make scenario-image`` runs the scenario as the requirements state it,
outside CI: the whole image in one session per code rate
(``top_large_scenario_image_uncoded`` and
``top_large_scenario_image_rate45``), as two parallel jobs with the slices'
settings, checked in the same way. Its output goes to
``build/scenario_image.log``. The stall limit is the link chapter's bound
for a stall with the peer present plus one step. With a retransmission limit
L of 64, a sender timeout T of 1,618 us and a frame on air C of at most
709 us, it is (L + 2) (T + C), 153.6 ms or 73.7 M clocks. The wall-clock
limit of each job lets that stall limit act after the longest transfer that
the slices predict.

Features and corner cases
-------------------------

Each row names the tests that exercise a feature and the cover points that
show the case was reached. A cover point is named by its module and label
(``cover property``) or by its covergroup and coverpoint. The corner cases
that the requirements name are marked as such.

The tests of rejects, session ends and turns judge what went on air. Their
monitor (``dv/top/tb_mg_top_air.svh``), which every two-modem test on the
RTL includes, takes each block that ``mg_cs`` hands to ``mg_tx`` with its
words or its frame, matches the blocks to the block events of ``mg_tx`` and
groups them into bursts by ``tx_on_o``, so a block counts as sent when its
last symbol has gone out. Lead-in and idle blocks come from the events
alone, and a block is lead-in when ``leadin_o`` is high for most of it.
Every burst is printed as it ends, and the caller's hail bursts are checked
against the Bursts and turns section of the link chapter, so a monitor that
loses or misreads a block fails.

.. list-table:: Features and corner cases
   :header-rows: 1
   :widths: 40 32 28

   * - Feature or corner case
     - Tests
     - Cover points
   * - SEQ frames reach the host exactly once and in order through lost frames and control words, with go-back-n and sender timeouts
     - ``link_arq``, ``arq_unit``, ``top_large_e2e_duplex``, ``top_small_e2e_duplex``
     - ``tb_mg_arq_side.sender_timeout``, ``corner_drop_cover.block``
   * - EXP frames go ahead of unacknowledged SEQ frames and are never sent again
     - ``link_arq``
     - ``tb_mg_arq_side.exp_ahead_of_held_seq``
   * - Corner case: control words lost until the window fills
     - ``link_arq``, ``top_large_e2e_plcw_loss``, ``top_small_e2e_plcw_loss``
     - ``tb_mg_arq.window_full_plcws_lost``, ``corner_plcw_cover.window``
   * - Corner case: a retransmission that spans the sequence wrap
     - ``link_arq``, ``top_large_e2e_seq_wrap``, ``top_small_e2e_seq_wrap``
     - ``tb_mg_arq_side.resend_across_wrap``, ``corner_wrap_cover.go_back``
   * - Corner case: a double error in a held frame, which is fetched again
     - ``link_arq``, ``top_large_double_error``, ``top_large_errors``
     - ``tb_mg_arq_side.double_error_held``, ``periphery_memory_cover.held_double``
   * - A double error in a queued EXP frame drops it
     - ``link_arq``
     - ``tb_mg_arq_side.double_error_exp_queued``
   * - Corner case: a maximum-length frame (2,040 payload bytes) whose last block is a K' = 512 block holding 4 bytes
     - ``link_cs``, ``top_large_e2e_max_frame``, ``top_small_e2e_max_frame``
     - ``tb_mg_cs.max_frame_sent``, ``tb_mg_cs.max_frame_received``, ``corner_max_frame_cover.rate``
   * - A frame that fails its CRC is dropped and counted
     - ``link_cs``
     - ``tb_mg_cs.crc_error_dropped``
   * - A control block that fails its CRC is dropped and counted
     - ``link_cs``
     - ``tb_mg_cs.control_block_bad``
   * - A received frame finds no free buffer
     - ``link_cs``
     - ``tb_mg_cs.no_receive_buffer``
   * - A double error read while a frame is sent aborts it
     - ``link_cs``
     - ``tb_mg_cs.frame_aborted_on_send``
   * - The frame store corrects a single error and reports a double error
     - ``link_buf``, ``link_buf_small``
     - ``tb_mg_buf.single_error_corrected``, ``tb_mg_buf.double_error_reported``
   * - The frame store refuses to send a buffer that reported a double error until it is fetched again
     - ``link_buf``, ``link_buf_small``, ``top_large_errors``
     - ``tb_mg_buf.send_held_for_fetch``, ``periphery_memory_cover.held_double``
   * - The frame store refuses an allocation beyond the quota of its class
     - ``link_buf``, ``link_buf_small``
     - ``tb_mg_buf.allocation_refused``
   * - The decoder flags a block it cannot correct in 30 iterations
     - ``ldd_unit_smoke``, ``ldd_unit_smoke_small``, ``ldd_unit_budget``
     - ``tb_mg_ldd_unit.block_uncorrectable``
   * - The decoder drops a block that arrives while both codeword buffers are busy
     - ``ldd_unit_busy``
     - ``ldd_drop_cover.dropped``
   * - SECDED on the decoder's codeword buffers
     - ``ldd_unit_sec_post``, ``ldd_unit_sec_cw``, ``ldd_unit_ded_post``, ``ldd_unit_ded_cw``
     - ``tb_mg_ldd_unit.buffer_single_error``, ``tb_mg_ldd_unit.buffer_double_error``
   * - Decoder throughput at 30 iterations within one codeword time
     - ``ldd_unit_cycles``, ``ldd_unit_cycles_small``, ``ldd_unit_budget``
     - ``ldd_budget_cover.full_iterations``
   * - Corner case: a cycle slip in mid-codeword in coherent QPSK
     - ``trk_slip``, ``top_large_cycle_slip``, ``top_small_cycle_slip``
     - ``tb_mg_trk.slip_detected``, ``corner_slip_cover.turn_by_go_back``
   * - Loss of lock restarts tracking alone
     - ``trk_loss``
     - ``tb_mg_trk.lock_lost``
   * - Burst detection, hand-off to tracking and search again after a lost lock
     - ``acq_unit_large``, ``acq_unit_small``, ``acq_search_large``, ``acq_search_small``
     - ``tb_mg_acq.handed_to_tracking``, ``tb_mg_acq.search_again_after_tracking``
   * - A detection after a blind start without lock starts the FLL again in the pull state, and tracking starts again at its hand-off
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A detection after a blind start under marker lock keeps the FLL and its start
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A marker found in the pull state before the start is ignored, and the first one after the start ends the FLL with FR held
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A marker found in the blind state before the start is ignored, and the first one after the start ends the FLL with FR held
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, a detection at the hailing rate waits 16 power blocks before tracking starts from it
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, a detection at R = 2 (large build) or R = 1 (small build) waits 16 power blocks before tracking starts from it
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, the lead-in timeout waits 16 power blocks and starts blind, and a later detection returns to the wait with FR at E and starts again
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A loss of lock during the wait carried from the last good frequency is ignored
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A loss of lock during the wait at R = 1 in the large build is ignored
     - ``acq_pull_large``
     - none
   * - Large build at R = 1: a detection that has gone by the end of its wait starts blind, and the burst detected after it starts tracking again
     - ``acq_pull_large``
     - none
   * - With the last good frequency valid, a detection waits past the 16th power block until the AGC reports a settled block, and a report before the 16th block does not end the wait
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, a settled report of the AGC at the 14th power block of the wait alone ends the wait at its 16th block, and one at the 12th and 13th blocks alone does not
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, a detection whose AGC never reports a settled block starts tracking at the 64th power block
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, the blind wait after the lead-in timeout waits past the 16th power block until the AGC reports a settled block
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, the blind wait on silence, where the AGC never settles, starts blind at the 64th power block
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - Large build at R = 1: the wait after a detection waits past the 16th power block until the AGC reports a settled block
     - ``acq_pull_large``
     - none
   * - Large build at R = 1: the wait after a detection whose AGC never settles starts tracking at the 64th power block
     - ``acq_pull_large``
     - none
   * - A marker found in the pull state before the start, while tracking runs from a start on a detected burst that a dropout has ended, moves to track with FR held and no new start
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A marker found in the blind state after the lead-in, while tracking runs from a start on a detected burst that a dropout has ended, moves to track with no new start
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A marker found in the pull state before the start, while tracking runs from a blind start, is ignored, and the pull still starts tracking
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, a detection on noise opens the wait and has gone before a burst is detected within it, and the wait begins again from the burst
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - With the last good frequency valid, a detection on noise lasts to the end of its wait, and a burst detected after a gap returns to the wait with FR at E and starts tracking again
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A detection on noise lasts to the end of its wait and then drops out for two power blocks, one fewer than a gap, and tracking keeps its start and the adjustment of FR (with the last good frequency valid, and at R = 1 in the large build)
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - Large build at R = 1: a detection on noise opens the wait and has gone before a burst is detected within it, and the wait begins again from the burst
     - ``acq_pull_large``
     - none
   * - Large build at R = 1: a detection on noise lasts to the end of its wait, and a burst detected after a gap returns to the wait with FR at E and starts tracking again
     - ``acq_pull_large``
     - none
   * - A detection after a gap in the pull state, before the start, starts the FLL again, so the settled time counts from it
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A detection after a gap in the pull started state without lock starts the FLL again, a marker before its new start is ignored, and tracking starts again at its hand-off
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A detection after a gap in the pull started state under marker lock keeps the FLL and its start
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A detection after a gap in the pull started state, or in the track state reached by a marker in the pull, after a marker lock that rose and fell again before the gap, keeps the run of tracking
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A detection after a gap in the track state reached by a marker in the pull starts the FLL again, a marker before its new start is ignored, and tracking starts again at its hand-off
     - ``acq_pull_large``, ``acq_pull_small``
     - none
   * - A burst that begins after tracking was started on noise is acquired. A caller hailing at R = 1 in QPSK with nobody answering must read the control block behind the five-block lead-in of a second transmitter (0.5 to 1 MHz and 100 to 200 ppm off, drawn once per run), sent after each hail burst either when the turn word has gone out or 200 symbols after the burst, in all but one burst in eight
     - ``top_large_hail_bursts``, ``top_small_hail_bursts``
     - none
   * - A burst that follows a wait begun on noise is acquired by its detection alone. A caller hailing at R = 1 in QPSK with nobody answering, with the acquisition lead-in 0 (no blind pull and no carried hand-off), settle 150 symbols and a lock window of 128 symbols with a threshold of 110, must read the control block behind the six-block lead-in of a second transmitter with no carrier or clock offset, sent 200 symbols after each hail burst, in every burst
     - ``top_large_hail_bursts_detect``
     - none
   * - Marker search, header decoding and loss of the marker
     - ``dmp_bad_header``, ``dmp_flywheel``, ``dmp_flywheel_search``, ``dmp_abort``
     - ``tb_mg_dmp.header_bad``, ``tb_mg_dmp.marker_lost``
   * - Matched filter at every roll-off
     - ``dfe_unit_large``, ``dfe_unit_small``
     - ``dfe_shape_cover.rolloff``
   * - The AGC settled flag of every block, low after reset and after a flush, and low while the gain falls from its top after silence to a burst
     - ``dfe_unit_large``, ``dfe_unit_small``
     - none
   * - Transmitter at every code rate, modulation and block size
     - ``tx_symbols``, ``tx_symbols_small``
     - ``tx_block_cover.rate``, ``tx_block_cover.size``, ``tx_air_cover.modulation``
   * - Acquisition within 1,500 symbols in 95% of bursts at Es/N0 3 dB, the first lock at a sent marker with the sent header
     - ``phy_rx_acquisition_short``, ``phy_rx_acquisition_25m_short``, ``phy_rx_acquisition_0``, ``phy_rx_acquisition_25m_0``, ``phy_rx_acquisition_hail_0`` and the other parts of ``make phy-long``
     - ``tb_mg_rxchain.lock_at_sent_marker``
   * - Markers found by a search that never stops in 99.5% of cases at Es/N0 3 dB, with a false find in at most 1% of lead-ins
     - ``phy_rx_marker_survey_0``, ``phy_rx_marker_survey_25m_0`` and the other parts of ``make phy-long``
     - ``tb_mg_rxchain.survey_marker_found``
   * - A false marker lock on noise alone in at most 1% of lead-ins
     - ``phy_rx_noise_lock_0``, ``phy_rx_noise_lock_25m_0`` and the other parts of ``make phy-long``
     - ``tb_mg_rxchain.noise_handed_to_tracking``
   * - Configuration parity on live and shadow copies, with and without a pending write
     - ``top_large_parity``, ``top_small_parity``, ``top_large_parity_session``
     - ``periphery_parity_cover.kind``, ``periphery_parity_cover.kind_by_pending``
   * - Scrub of the frame store and codeword buffers with single and double errors
     - ``top_large_scrub``, ``top_large_scrub_codewords``, ``top_large_errors``
     - ``periphery_memory_cover.error_bits``, ``periphery_memory_cover.memory_by_bits``
   * - Every interrupt bit raised, masked and unmasked
     - ``top_small_irq``, ``top_large_irq``, ``top_large_irq_session``
     - ``periphery_irq_cover.bit_by_enable``
   * - AXI errors stop the descriptor rings with their cause
     - ``top_large_fetch_error``, ``top_small_fetch_error``
     - ``periphery_ring_cover.cause``
   * - Reset of one modem while the other runs, in mid-traffic
     - ``top_small_reset_ports``, ``top_large_reset_ports``
     - ``periphery_reset_cover.modem``, ``periphery_reset_cover.busy``
   * - Single upsets in the voted registers of ``mg_arq`` and ``mg_mac``, each counted once in ``TMR_UPSET`` with its interrupt
     - ``common_tmr``, ``link_arq_upset``, ``mac_unit_upset``, ``host_counters``, ``top_large_voted``, ``top_small_voted``, ``top_large_voted_session``
     - ``periphery_voted_cover.unit``
   * - Adaptation of the code rate from the Es/N0 estimate, one rate at a time each way
     - ``top_large_adapt``
     - ``periphery_rate_cover.step``
   * - Hailing, negotiation, commit and revert, and teardown with its cause
     - ``mac_unit``, ``top_large_accept_heard``, ``top_large_quiet_before_hail``, ``top_large_hail_watchdog``, ``top_large_teardown_host``, ``top_large_teardown_retx``, ``top_large_teardown_watchdog``, ``top_large_teardown_refetch``, ``top_large_reset_each``, ``top_large_reneg_revert``
     - ``tb_mg_mac_unit.hail``, ``tb_mg_mac_unit.negotiate``, ``tb_mg_mac_unit.commit``, ``tb_mg_mac_unit.revert``, ``session_cover.revert``, ``tb_mg_mac_unit.teardown_host``, ``tb_mg_mac_unit.teardown_watchdog``, ``tb_mg_mac_unit.teardown_peer``, ``session_cover.hail``, ``session_cover.negotiate``, ``session_cover.commit``, ``session_cover.end_host``, ``session_cover.end_retx_limit``, ``session_cover.end_watchdog``, ``session_cover.end_refetch``, ``session_cover.end_peer``, ``session_cover.end_new_session``
   * - A reject carries the tag of the proposal it answers, with cause 2 for a rate divisor the responder's build cannot convert (tags 1 to 3) and with cause 1 for a session the responder does not hold
     - ``mac_unit``
     - none
   * - A responder that is committed (full and half duplex), waiting or switching rejects a proposal of another session with cause 1, with the proposal's tag and session, in its next turn, and its own session goes on unchanged. A reject due while listening is not sent in the first burst of a new session. The caller ends with cause 5 only at a cause-1 reject of its outstanding proposal.
     - ``mac_unit`` (cases 28 to 34)
     - none
   * - A responder that refuses the caller's step 0 with cause 2: the caller proposes step 1 and the session commits there, and SEQ frames then flow
     - ``top_large_refuse_step0``, ``top_small_refuse_step0``
     - none
   * - Teardown in mid-frame by the caller or the responder: the ending side's first burst of the next session carries no block of the torn-down frame and no word of the ended session, and the caller's follows one recovery time of silence
     - ``top_large_teardown_caller``, ``top_large_teardown_responder``, ``top_small_teardown_caller``, ``top_small_teardown_responder``
     - none
   * - Hailing ended by the watchdog at several points of a hail burst: after the end only the teardown word of the ended session, and the next session's first hail burst a burst of its own after one recovery time of silence
     - ``top_large_hail_end``, ``top_small_hail_end``
     - none
   * - A responder reset in a committed half-duplex session and listening for hails again: it rejects the caller's next proposal with cause 1, the proposal's tag and the caller's session, the caller ends with ``END_CAUSE`` 5 and hails the next session after one recovery time of silence, no word of the lost session but that reject goes on air after the reset, and neither side's first burst of the next session names it
     - ``top_large_lost_session``, ``top_small_lost_session``
     - none
   * - Bursts and turns in half duplex, watched on air block by block: a hail burst is its lead-in, the hail, an idle block, the turn word and two blocks more, in BPSK and QPSK, and frames of 2,040 bytes (17 blocks) cross a channel that blanks each side's input while it transmits, with bursts of 16 and of 5 blocks, every frame delivered once. The turn tests print the number of passes of the turn and the largest and smallest overlap of the two transmitters, from the taker's ``tx_on_o`` rising to the holder's falling, in symbols of the holder
     - ``top_large_turn_hail_bpsk``, ``top_large_turn_hail_qpsk``, ``top_small_turn_hail_bpsk``, ``top_small_turn_hail_qpsk``, ``top_large_turn_frames``, ``top_large_turn_frames_short``, ``top_large_turn_frames_short_leadin``, ``top_small_turn_frames_short``
     - none
   * - After the block with the turn word the holder sends exactly two blocks and stops, with no frame block and no word after the turn word in that burst. If the holder's session ends within the burst, the teardown word of that session may follow, and the burst then ends with the block that carries it (or within two blocks without one). The monitor checks every burst with a turn word, of both modems, in every two-modem test on the RTL
     - ``top_large_turn_plcw``, ``top_small_turn_plcw_hearing``, ``top_large_refuse_step0``, ``top_small_refuse_step0``, ``top_large_e2e_half_duplex``, ``top_small_e2e_half_duplex``, and every other two-modem test on the RTL
     - none
   * - PLCWs in a committed half-duplex session: SEQ frames both ways with the PLCW timer at 1 us, so that the period in force is the floor and PLCWs fall due while each side passes the turn. The test fails if no PLCW fell due in that time on either side
     - ``top_large_turn_plcw``, ``top_small_turn_plcw``, ``top_small_turn_plcw_leadin``, ``top_small_turn_plcw_hearing``
     - none
   * - Session controls written in a session: the code rate controls taken with the next report or header of the peer, the enable and ``CFG_MODE`` bit 2 read at the end of the session
     - ``mac_unit``, ``top_large_session_controls``
     - ``controls_cover.taken``
   * - Recovery of SEQ delivery within four sender timeouts after a forced loss of lock
     - ``top_large_recovery``, ``top_small_recovery``
     - ``recovery_cover.resumed``
   * - Renegotiation of symbol rate and modulation within a session, down and back up in each direction
     - ``mac_unit``, ``top_large_reneg_both``, ``top_small_reneg_ladder``
     - ``reneg_cover.forward_move``, ``reneg_cover.reverse_move``
   * - Corner case: renegotiation to a lower rate with 64 frames outstanding
     - ``top_large_reneg_64``
     - ``reneg_cover.forward_down_full``
   * - Corner case: a PLCW waiting at every block boundary, as from a PLCW timer shorter than one block on air after a renegotiation down
     - ``cs_loop_plcw_flood``, ``link_cs``, ``top_small_reneg_ladder``
     - ``tb_mg_cs_loop.plcw_every_boundary``
   * - A configuration write during a session applies at a frame boundary or while no transmit frame is in progress
     - ``host_cfg``, ``top_large_shadow_apply``, ``top_large_parity_session``, ``top_small_reneg_ladder``
     - ``periphery_apply_cover.at_once``, ``periphery_apply_cover.after_frame``

Cover points
------------

A cover point of a unit test is a ``cover property`` or a covergroup in its
testbench. ``make coverage`` runs the unit tests under the coverage simulator
and reads the hits from their coverage files. A covergroup's coverpoint is hit
when every bin is hit in the merged runs, and a cover property is hit when any
instance is.

In ``make coverage`` the two-modem tests run only in ``make test`` or
``make top``, and so do the unit tests that ``dv/coverage/exclusions.txt``
leaves out of the coverage run, because they cannot run under the coverage
simulator or because the runs that stay hit what they hit. The two-modem,
receive-chain, acquisition, framing and frame store testbenches print each cover
point at the end of the run as ``cover point NAME PERCENT``, and
``make coverage`` reads these lines from the logs that the last ``make test``
or ``make top`` left in ``COVERAGE_RESULTS`` (``build`` unless you set it). A log counts only
when its test passed and it is newer than every file under ``rtl/`` and
``dv/``. Such a cover point is hit when one run reaches 100%, because the
logs give no bins to merge. Each coverpoint of the two-modem testbench
therefore holds only bins that one test of its row reaches, and a case that
separate tests reach (each end cause, each direction of a renegotiation) has
a coverpoint of its own.

``make coverage-top`` runs the two-modem tests under the coverage simulator
as well, so their cover points come from their coverage files there, and the
bins of several tests are merged. Its two-modem session tests do not yet
finish within their time limits there (``doc/known_issues.rst``), so
``make coverage-top`` reports their cover points as not run, and only
``make coverage`` reads them, from the logs of ``make test``.

The report (``build/cov/coverage/coverage.txt``) gives each cover point of the
table one of these states:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - hit
     - A counted run of one of its tests hit it.
   * - missed
     - Every test of its row was counted and none hit it, or none declares it. The target fails.
   * - not run
     - It is not hit, and at least one test of its row was not counted (not part of the run, known failing, or without a fresh passing log).
   * - no point
     - The row has no cover point yet.

To add a cover point, declare it in the testbench and name it in the row of
its feature, with the tests that can reach it. A name that no counted test
declares fails the target, so a misspelt name is found.

Line and branch coverage
------------------------

``make coverage`` needs 90% of the RTL's lines and of its branches from the
unit tests. Code that cannot be reached is excluded in
``dv/coverage/exclusions.txt``, one entry a line with its reason, and the
report fails when an exclusion matches nothing or covers a line that ran.
``tools/README.rst`` describes how the points are counted.

Known issues
============

Each entry is a test that fails, a target that is not met or not yet
measured, or a feature that is not built yet. Failing tests named here stay in
the suite and are listed in ``KNOWN_FAILING``, so ``make test`` runs them and
reports them without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``phy_rx_acquisition_short``
     - At Es/N0 3 dB with 1 MHz and 200 ppm at 1 Msym/s, the receive chain locks to the marker within 1,500 symbols in 1 of 8 bursts. The RTL of ``mg_acq``, ``mg_trk`` and ``mg_dmp`` does not yet follow the sections on acquisition at low Es/N0 of their chapters (segment marker search, data-aided loads of the carrier loop, tracking from detection at 25 Msym/s), which the floating-point model meets with margin (``make phy-model``).
   * - ``phy_rx_qpsk_25m``, ``phy_rx_implementation_loss_short``, ``phy_rx_implementation_loss``
     - Since idle blocks carry the fixed idle payload, the receive chain finds no marker in ``phy_rx_qpsk_25m`` and no marker before the noise step in ``phy_rx_implementation_loss_short``. At R = 1 the FLL of the RTL hands over after three FLL blocks at gear 0, and on the new lead-in the floating-point model of that first design leaves 0.025 Rs (100 kHz at 14 dB), which the decision-directed carrier loop does not pull in. With the scrambler sequence as payload it happened to hand over close enough. The revised acquisition runs no FLL at R = 1. ``phy_rx_implementation_loss`` was not run, and its bursts acquire the same way as the short form.
   * - ``phy_rx_leadin_cut_pull`` (and its long form)
     - When a dropout blanks the lead-in while the FLL pulls (symbols 100 to 1,100 at 1 Msym/s), the FLL settles on the noise and hands over about 0.036 Rs off. The carrier loop never locks, so ``mg_trk`` never reports a loss, and the RTL of ``mg_acq`` then stays in track for the rest of the burst, so no block decodes. The section on acquisition at low Es/N0 of the acquisition chapter keeps the FLL running after the start until ``mg_dmp`` finds a marker and ends the pull after eight power blocks without detection. The floating-point model of that section decodes every block of this burst. The RTL does not follow that section yet.
   * - ``phy_rx_leadin_cut_tracking_long`` (outside ``make test``)
     - One burst of 20 (seed 203) never decodes a block, with or without the dropout. At Es/N0 14 dB and +100 kHz at 1 Msym/s the FLL of the RTL hands over 0.025 Rs off, the carrier loop does not pull in within the burst of 8,000 symbols, and ``mg_acq`` stays in track as above. The model of the revised acquisition decodes every block of this burst. The other 19 bursts decode every block from 1,500 symbols after the dropout on.
   * - ``top_small_session``
     - No session comes up within 4 M clocks. The responder hears the hail and replies, and the caller reaches marker lock on the reply about 1,240 symbols after the reply burst starts. The test sends a lead-in of 600 symbols (one BPSK block), so the block with the hail reply has passed by then, and the caller hails again after its turn timeout. In a hand run with the default acquisition time (``+leadin=1500``) the caller heard the reply, but the same plusarg also sets the blind-pull time of ``mg_acq``, so the responder, whose search started while the first hail was already on, pulled in only after that hail and answered the second one, and the session did not commit within 4 M clocks.
   * - ``top_small_e2e_duplex``, and the small build's long forms of ``make e2e-long``
     - No session comes up in the small build, as in ``top_small_session``, so each test stops at bring-up before its first frame.
   * - ``top_large_scenario_uncoded`` (``make scenario``)
     - Not yet run to the end. Its rate 4/5 twin passes in about 9 minutes, and at 12 dB uncoded frames of 2,000 bytes fail about two times in three, so the uncoded run is expected to take several times longer. With the earlier shared bring-up settings (a lead-in of 1,500 symbols and a recovery time of 300 us) no session came up at 200 ppm: both sides switched, the responder heard no readable block header for the recovery time and returned to state 5, and the same bring-up committed with 50 ppm. With the present settings (5,000 symbols, 600 us) it commits.
   * - ``top_large_e2e_control_hits``
     - Changed after its last run and not run since. It passed at 12 dB, where the noise alone corrupted the control blocks, and now runs at 15 dB with at least eight hits.
   * - ``top_large_e2e_rates``
     - Not yet run to the end with a session. It runs every code rate at 12 dB and then the window phase over the delayed channel, on two seeds, which takes well over half an hour.
   * - ``top_large_e2e_hail``, ``top_small_e2e_hail`` (``make e2e-hail``)
     - Not yet run with a session at the default hailing rate of 1 Msym/s.
   * - ``top_large_irq_session``, ``top_large_parity_session``, ``top_large_counters``, ``top_small_counters``, ``top_large_shadow_apply``, ``top_large_errors``, ``top_large_voted_session``, ``top_large_adapt``, ``top_large_reset_each``
     - No session comes up (see ``top_large_session``), so the interrupt bits of a session, parity upsets with a pending write, the counter rows against the scoreboard, the apply of a shadow write at a transmit frame boundary, double errors in received, held and queued EXP frames, voted-register upsets under traffic, code-rate adaptation and the reset of each modem in a session are not reached.
   * - ``top_large_teardown_host``, ``top_large_teardown_retx``, ``top_large_teardown_watchdog``, ``top_large_teardown_refetch``, ``top_small_teardown_host``
     - No session comes up, so no teardown by the host, the retransmission limit, the session watchdog or a read error while fetching again can be provoked.

Timing
------

``make synth`` meets the 2,083 ps clock on the full design at the slow corner
by the layout estimate, with 41 ps to spare in the large build and 186 ps in
the small build (``doc/timing.rst``). The latest path moves between units by
up to about 100 ps when the RTL changes elsewhere, so a later change can miss
the clock again without touching the named path. Two paths that came close
in the runs lie in the decoder and were left unchanged:

* ``u_ldd.u_front.s5_desc_q`` to ``u_ldd.u_front.pass_mag_o`` missed by 18 ps
  in one small-build run of ``make synth``, before it passed at 186 ps with
  no change to the decoder.
* ``u_ldd.u_ctrl.pos_q`` to the chip enables of the codeword buffer macros is
  the worst endpoint of the netlist timing in earlier runs (down to -703 ps
  in the large build), a wide net that waits for its buffers. Only layout
  shows whether it closes.

Only ``mg_cs``, ``mg_buf`` and ``mg_ldd`` have been placed and routed (large
build). The full design has not been laid out, and the equivalence check of
routed netlists has not been run. A synthesized netlist has been simulated
only for ``mg_arq`` and ``mg_mac`` alone, in their single-upset tests.

Targets
-------

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: met. The model's FER 1e-2 point is Es/N0 3.35 dB with 1 MHz and 200 ppm at 25 Msym/s, each burst acquired at 14 dB first, and the receive chain loses no block of 2,000 at 3.85 dB, measured with ``make test T=phy_rx_implementation_loss`` (part of ``make phy-long``). The figure holds for steady state only, because the receiver rarely acquires a burst with 1 MHz of offset at that Es/N0 (see the acquisition target).
* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm: not met. The receive chain locks within 1,500 symbols in 11 of 200 bursts (5.5%), measured with ``make test T=phy_rx_acquisition`` (part of ``make phy-long``), because its RTL still has the first design. The model of the revised acquisition meets the target at both 25 and 1 Msym/s (``make phy-model``, see the physical-layer README).
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock: met in the large build. A dropout of 16,000 samples from A in mid-transfer takes B out of lock, B has marker lock again 30 us later, and the next SEQ frame reaches B's host 513 us after that, 0.32 sender timeouts of 1,618 us, measured with ``make test T=top_large_recovery`` (seed 1, Es/N0 12 dB, 100 kHz, 50 ppm, QPSK uncoded at 25 Msym/s). The small build has not been measured.
* Decoder throughput at 30 iterations within one codeword time at 25 Msym/s at every rate: met, see the decoder chapter (``make test T=ldd_unit_cycles``).

Link layer not yet built
------------------------

* ``mg_mac`` does not renegotiate symbol rate or modulation when the code rate has stayed at its lowest or highest. Proposals come only from the programmed parameters and the steps after a failed switch.
* Only the protocol state of ``mg_mac`` is triplicated. Its configuration copy, the word unit's registers and its output pulses (943 flip-flops in the large build, counted by ``make elab``) are plain flip-flops, so an upset there can change a parameter in use or end a session. Every flip-flop of ``mg_arq`` is voted.
* Bursts, turns and lead-ins of ``mg_mac`` have run against ``mg_tx`` and ``mg_acq`` at the top level only up to a full-duplex session of the large build, hailing at 25 Msym/s. Half-duplex sessions, renegotiation within a session, a switch to another symbol rate and hailing at 1 Msym/s have not run at the top level. The waits that the session unit now bounds (a half-duplex session whose peer is gone, an ending state whose teardown word cannot leave) are covered by reasoning and by the unit test only, not by a top-level test.

Verification not yet built
--------------------------

* The bounded checks of the ``mg_arq`` proofs (``ack_only_sent``, ``free_only_held``, ``deliver_once`` and the receiver properties without the receiver assumptions) reach 12 clocks from reset, and do not reach sequence wrap, which takes 25 clocks for V(S) at 3-bit sequence numbers (``make formal``, task ``wrap``). Clock 13 does not fit the 600 s limit of a task. The same properties run as concurrent assertions through many wraps in ``formal_arq_progress``, but that test has no receive traffic.
* The testbench does not decode the air, so the rule that an EXP frame is never sent twice is checked through the counters (``EXP Tx`` equals the EXP descriptors completed as sent, and the peer's ``EXP Rx-ok`` stays below it) and through delivery at most once.
* The channel cannot aim at control blocks. ``top_*_e2e_control_hits`` hits random blocks with phase jumps and short dropouts until a receiver counts a failed control block, and fails if none does.
* The check that a SEQ frame is acknowledged only once it is in the peer's host memory is made when the sending host collects the completion, from the peer's receive ring in host memory.
* The link model check follows one commit of one session. Any later ``session_up``, including the commit that follows a renegotiation within the same session, stops it, and the stream checks of the scoreboard carry on alone. In ``top_large_e2e_half_duplex`` the session fell back to the hailing parameters and committed again three times, so the link check covered only the first part of that run. The cause was not analysed. Its bursts last about 600 us, longer than the recovery time of 300 us, but most bursts passed without a fall-back.
* The link model check is shown to catch duplicated, corrupted, swapped and unsent frames on the host-side model (``top_model_e2e_fault_*``). The checks of the window (frames in flight from ``ARQ_STATE``) and of EXP priority have not yet been seen to fail, because that model reports no go-back-n state and never holds an EXP frame back.
* The encoder's codeword buffers are not upset in the top-level tests. They are flip-flops, not macros, and the transmit chapter names no path to them, so only the frame store (``top_large_scrub``) and the decoder's codeword buffers (``top_large_scrub_codewords``) are upset.
* The snapshot is checked against the channel only for the frequency, which in lock must be within 0.1 Rs of the channel's carrier offset (the largest hand-off error that the acquisition chapter leaves to the tracking loops). The specification gives no bound for the AGC gain, the timing loop, the equalizer taps or the equalized symbols, so ``top_large_snapshot`` reports them and checks only that the window holds while captured and follows the modem once released.
* The voted-register upsets reach every ``mg_tmr_reg`` whose instance path contains ``u_arq`` or ``u_mac``. These names and the test hook ``upset_mask`` of each copy are not in the specification, and the upset test takes them from the unit testbench of the voted register.
* The link counters are compared with the scoreboard only in a session (``top_large_counters``), which does not yet come up. Without a session only ``SEC``, ``DED`` and ``PARITY`` are checked against the upsets made (``top_large_scrub``, ``top_large_scrub_codewords``, ``top_large_parity``), and the eleven frame rows are checked to stay at zero while the modems hail (``top_large_snapshot``).
* Coverage, the formal proofs and the long runs are not part of CI yet, because the two-modem tests do not pass. ``make coverage`` reaches 90.2% of the RTL's lines and 89.4% of its branches (goal 90% each); twelve unit tests do not yet build or pass under the coverage simulator, the RTL holds no cover points yet, and that simulator does not count a ``return`` inside a branch of a function, so the figures understate functions that return early.
* ``link_arq`` and ``link_arq_upset`` build under the coverage simulator, and every phase up to the reset in mid-traffic passes there with its checks, but after that reset the run stalls (B holds V(S) 64 with V(A) 0 until the stall bound) (``make coverage T=link_arq``). The same runs pass in the simulator of ``make test``. The cause has not been found. The testbench kills its framing and delivery workers at the reset and starts new ones, which is where the two simulators may differ.
* One drawn mutant (M25, a loop bound in the decoder's edge issue) is waived in ``dv/mutants/waivers.tsv``: the edge number it changes never reaches the table, which neither simulation nor the equivalence check can show.
* The single-upset tests on the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``link_arq_netlist``, ``mac_unit_netlist``) are not part of ``make test``, because each synthesizes its unit first. Run them by name, for example ``make test T=link_arq_netlist``. ``link_arq_netlist`` runs the short sequence of ``link_arq`` (the first three phases and the reset in mid-traffic) to keep the gate-level run to a few minutes, and it upsets 400 of the 14,268 voted flip-flops, drawn once by the generator's seed.
* The large-build two-modem tests program a lead-in of 5,000 symbols, well above the 1,500 symbols of the acquisition target, and a recovery time of 600 us, because the receive chain's acquisition RTL still has its first design. During bring-up, marker lock at Es/N0 12 dB came up to 4,304 symbols into a hailing burst where the first FLL pull landed 0.028 Rs off the carrier (``make test T=top_large_accept_heard`` prints the figure per burst). With the specified lead-in the first exchange of a session is not reliably heard, and the protocol then depends on repeated bursts.
* The session bring-up tests run seed 1 only, so their margins against the channel draws are not known. ``top_large_session`` passed in 188 s to 297 s and the other bring-up tests in 90 s to 240 s of wall time on a loaded machine, against the budget of two to three minutes.
* The last good frequency of ``mg_acq`` lags the carrier loop, because ``mg_trk`` moves its frequency to the NCO by one quantum per 16 symbols at most. A carried hand-off from a last good frequency taken soon after the first lock can therefore fail, and then costs 2,048 symbols before the FLL runs.

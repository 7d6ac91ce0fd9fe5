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
     - At Es/N0 3 dB with 1 MHz and 200 ppm at 1 Msym/s, the receive chain locks to the marker within 1,500 symbols in 1 of 8 bursts. The RTL of ``mg_dmp`` does not yet follow the section on acquisition at low Es/N0 of its chapter (segment marker search, data-aided estimate over the marker and the load of the carrier loop), which the floating-point model meets with margin (``make phy-model``).
   * - ``phy_rx_qpsk_25m``, ``phy_rx_implementation_loss_short``, ``phy_rx_implementation_loss``
     - Since idle blocks carry the fixed idle payload, the receive chain finds no marker in ``phy_rx_qpsk_25m`` and no marker before the noise step in ``phy_rx_implementation_loss_short``. At R = 1 the FLL of the RTL hands over after three FLL blocks at gear 0, and on the new lead-in the floating-point model of that first design leaves 0.025 Rs (100 kHz at 14 dB), which the decision-directed carrier loop does not pull in. With the scrambler sequence as payload it happened to hand over close enough. The revised acquisition runs no FLL at R = 1. ``phy_rx_implementation_loss`` was not run, and its bursts acquire the same way as the short form.
   * - ``phy_rx_leadin_cut_pull`` (and its long form)
     - When a dropout blanks the lead-in while the FLL pulls (symbols 100 to 1,100 at 1 Msym/s), the FLL settles on the noise and hands over about 0.036 Rs off. The carrier loop never locks, so ``mg_trk`` never reports a loss, and the RTL of ``mg_acq`` then stays in track for the rest of the burst, so no block decodes. The section on acquisition at low Es/N0 of the acquisition chapter keeps the FLL running after the start until ``mg_dmp`` finds a marker and ends the pull after eight power blocks without detection. The floating-point model of that section decodes every block of this burst. The RTL does not follow that section yet.
   * - ``phy_rx_leadin_cut_tracking_long`` (outside ``make test``)
     - One burst of 20 (seed 203) never decodes a block, with or without the dropout. At Es/N0 14 dB and +100 kHz at 1 Msym/s the FLL of the RTL hands over 0.025 Rs off, the carrier loop does not pull in within the burst of 8,000 symbols, and ``mg_acq`` stays in track as above. The model of the revised acquisition decodes every block of this burst. The other 19 bursts decode every block from 1,500 symbols after the dropout on.
   * - ``top_small_e2e_duplex``, ``top_large_e2e_plcw_loss``
     - The small test stopped at bring-up before its first frame with a lead-in of 600 symbols. The small-build settings now give a lead-in of 1,500 symbols, with which ``top_small_session`` forms a session, but ``top_small_e2e_duplex`` has not been run with them. The large test has not yet been run with a session.
   * - The long forms of ``make e2e-long`` (``top_large_e2e_rates``, ``top_small_e2e_rates``, the ``bpsk``, ``dbpsk``, ``dqpsk``, ``control_hits``, ``rx_wait``, ``half_duplex``, ``seq_wrap`` and ``max_frame`` tests of both builds, ``top_small_e2e_plcw_loss`` and ``top_large_e2e_one_loss``)
     - No session comes up, so each stops at bring-up. Their traffic checks have run only on the testbench's host-side model of the modem (``top_model_e2e_duplex``).
   * - ``top_large_e2e_hail``, ``top_small_e2e_hail`` (``make e2e-hail``)
     - No session comes up at the default hailing rate of 1 Msym/s either.
   * - ``top_large_scenario_uncoded``, ``top_large_scenario_rate45`` (``make scenario``)
     - No session comes up, so the reference scenario has not yet printed its counter rows.
   * - ``top_large_reset_each``
     - The reset of the caller in mid-traffic passes. After the responder's reset, the caller loses contact, proposes again, is rejected and ends its session with cause 5, then hails again as the link chapter says, but no new session forms within 1.5 M clocks (seed 1). The caller stays in the hailing state.
   * - ``top_large_teardown_retx``
     - To reach the retransmission limit before the caller moves to the hailing parameters, ``CFG_RECOVERY`` must outlast two sender timeouts (at least 1.42 ms each at 25 Msym/s), so the test sets it to 4 ms. With that setting no session forms within 4 M clocks of reset (seed 1): the caller hails and proposes but never commits.
   * - ``top_small_counters``, ``top_small_teardown_host``
     - No session comes up in the small build within 4 M clocks (seed 1), as in ``top_small_session``.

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

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: not measured against the current model. With the revised acquisition the model's FER 1e-2 point is Es/N0 3.02 dB (``phy_fer.py --long``), so the receive chain must reach FER 1e-2 at 3.52 dB. It lost no block of 2,000 at 3.85 dB against the first design's model point of 3.35 dB (``make test T=phy_rx_implementation_loss``, part of ``make phy-long``), and that run now fails to acquire (see ``phy_rx_implementation_loss`` above).
* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm: not met. The receive chain locks within 1,500 symbols in 11 of 200 bursts (5.5%), measured with ``make test T=phy_rx_acquisition`` (part of ``make phy-long``), because its RTL still has the first design. The model of the revised acquisition meets the target at both 25 and 1 Msym/s (``make phy-model``, see the physical-layer README).
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock: met in the large build. A dropout of 16,000 samples from A in mid-transfer takes B out of lock, B has marker lock again 30 us later, and the next SEQ frame reaches B's host 513 us after that, 0.32 sender timeouts of 1,618 us, measured with ``make test T=top_large_recovery`` (seed 1, Es/N0 12 dB, 100 kHz, 50 ppm, QPSK uncoded at 25 Msym/s). The small build has not been measured.
* Decoder throughput at 30 iterations within one codeword time at 25 Msym/s at every rate: met, see the decoder chapter (``make test T=ldd_unit_cycles``).

Link layer not yet built
------------------------

* ``mg_mac`` does not renegotiate symbol rate or modulation when the code rate has stayed at its lowest or highest. Proposals come only from the programmed parameters and the steps after a failed switch.
* Every flip-flop of ``mg_mac`` is voted, but the enable, ``CFG_MODE`` bit 2 and the code rate controls still follow the configuration registers during a session (link chapter, Voted state of mg_mac).
* Bursts, turns and lead-ins of ``mg_mac`` have run against ``mg_tx`` and ``mg_acq`` at the top level only up to a full-duplex session of the large build, hailing at 25 Msym/s, and of the small build, hailing at 4 Msym/s (``top_small_session``). Half-duplex sessions, renegotiation within a session, a switch to another symbol rate and hailing at 1 Msym/s have not run at the top level. The waits that the session unit now bounds (a half-duplex session whose peer is gone, an ending state whose teardown word cannot leave) are covered by reasoning and by the unit test only, not by a top-level test.

Verification not yet built
--------------------------

* The bounded checks of the ``mg_arq`` proofs (``ack_only_sent``, ``free_only_held``, ``deliver_once`` and the receiver properties without the receiver assumptions) reach 12 clocks from reset, and do not reach sequence wrap, which takes 25 clocks for V(S) at 3-bit sequence numbers (``make formal``, task ``wrap``). Clock 13 does not fit the 600 s limit of a task. The same properties run as concurrent assertions through many wraps in ``formal_arq_progress``, but that test has no receive traffic.
* The testbench does not decode the air, so the rule that an EXP frame is never sent twice is checked through the counters (``EXP Tx`` equals the EXP descriptors completed as sent, and the peer's ``EXP Rx-ok`` stays below it) and through delivery at most once.
* The channel cannot aim at control blocks. ``top_*_e2e_control_hits`` hits random blocks with phase jumps and short dropouts until a receiver counts a failed control block, and fails if none does.
* The check that a SEQ frame is acknowledged only once it is in the peer's host memory is made when the sending host collects the completion, from the peer's receive ring in host memory.
* The link model check is shown to catch duplicated, corrupted, swapped and unsent frames on the host-side model (``top_model_e2e_fault_*``). The checks of the window (frames in flight from ``ARQ_STATE``) and of EXP priority have not yet been seen to fail, because that model reports no go-back-n state and never holds an EXP frame back.
* The encoder's codeword buffers are not upset in the top-level tests. They are flip-flops, not macros, and the transmit chapter names no path to them, so only the frame store (``top_large_scrub``) and the decoder's codeword buffers (``top_large_scrub_codewords``) are upset.
* The snapshot is checked against the channel only for the frequency, which in lock must be within 0.1 Rs of the channel's carrier offset (the largest hand-off error that the acquisition chapter leaves to the tracking loops). The specification gives no bound for the AGC gain, the timing loop, the equalizer taps or the equalized symbols, so ``top_large_snapshot`` reports them and checks only that the window holds while captured and follows the modem once released.
* The voted-register upsets reach every ``mg_tmr_reg`` whose instance path contains ``u_arq`` or ``u_mac``. These names and the test hook ``upset_mask`` of each copy are not in the specification, and the upset test takes them from the unit testbench of the voted register.
* The periphery tests in a session take 3 to 6 minutes each, so only the tests without a session run in ``make test``. ``make periphery`` runs every one of them.
* Coverage, the formal proofs and the long runs are not part of CI yet, because the two-modem tests do not pass. ``make coverage`` reaches 90.2% of the RTL's lines and 89.4% of its branches (goal 90% each); twelve unit tests do not yet build or pass under the coverage simulator, the RTL holds no cover points yet, and that simulator does not count a ``return`` inside a branch of a function, so the figures understate functions that return early.
* ``link_arq`` and ``link_arq_upset`` build under the coverage simulator, and every phase up to the reset in mid-traffic passes there with its checks, but after that reset the run stalls (B holds V(S) 64 with V(A) 0 until the stall bound) (``make coverage T=link_arq``). The same runs pass in the simulator of ``make test``. The cause has not been found. The testbench kills its framing and delivery workers at the reset and starts new ones, which is where the two simulators may differ.
* One drawn mutant (M25, a loop bound in the decoder's edge issue) is waived in ``dv/mutants/waivers.tsv``: the edge number it changes never reaches the table, which neither simulation nor the equivalence check can show.
* The single-upset tests on the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``link_arq_netlist``, ``mac_unit_netlist``) are not part of ``make test``, because each synthesizes its unit first. Run them by name, for example ``make test T=link_arq_netlist``. ``link_arq_netlist`` runs the short sequence of ``link_arq`` (the first three phases and the reset in mid-traffic) to keep the gate-level run to a few minutes, and it upsets 400 of the 14,268 voted flip-flops, drawn once by the generator's seed.
* The large-build two-modem tests program a lead-in of 5,000 symbols, well above the 1,500 symbols of the acquisition target, and a recovery time of 600 us, because the receive chain's acquisition RTL still has its first design. During bring-up, marker lock at Es/N0 12 dB came up to 4,304 symbols into a hailing burst where the first FLL pull landed 0.028 Rs off the carrier (``make test T=top_large_accept_heard`` prints the figure per burst). With the specified lead-in the first exchange of a session is not reliably heard, and the protocol then depends on repeated bursts.
* The small-build two-modem tests program a lead-in of 1,500 symbols, a recovery time of 1,000 us and a switch deadline of 3,000 us, and ``top_small_session`` commits only after 4.3 M clocks (9 ms), because the caller reaches marker lock about 1,240 symbols into a burst at 4 Msym/s and the bring-up takes several bursts. The test also raises the testbench's stall limit to 8 M clocks, because that limit counts from the start of the test, not from the commit. Only seed 1 was run.
* The session bring-up tests run seed 1 only, so their margins against the channel draws are not known. ``top_large_session`` passed in 188 s to 297 s and the other bring-up tests in 90 s to 240 s of wall time on a loaded machine, against the budget of two to three minutes.
* The last good frequency of ``mg_acq`` lags the carrier loop, because ``mg_trk`` moves its frequency to the NCO by one quantum per 16 symbols at most. A carried hand-off from a last good frequency taken soon after the first lock can therefore fail, and then costs 2,048 symbols before the FLL runs.
* Tracking without the FLL at R = 1 is tested in ``mg_acq`` alone (``acq_early_large``, and the blind start with a detection after it in ``acq_pull_large``), not yet with ``mg_trk`` and ``mg_dmp`` in the receive chain.
* The drawn mutant M22 (the count of good symbols set to all ones at ``start_i`` in the lock detector of ``mg_trk``) now survives its tests (``make mutants``). A load clears the count before the detector counts again, and the loop counts only once it is directed, which needs a load, so the value set at the start is never read and the mutant has become equivalent. It has no proof in the equivalence table.
* At R = 1 ``mg_trk`` takes the second carrier estimate one symbol later than the floating-point model (after symbol n_L + W + 2 instead of n_L + W + 1, see the tracking chapter), because the estimate takes 57 clocks. The model was run by hand with that delay (``REFINE_DELAY`` 3 set from outside the model, 60 bursts, otherwise as ``make phy-model`` at R = 1): marker lock in 60 of 60 bursts within 1,500 symbols, and an idle-block estimate with a standard deviation of 8e-5 Rs and at most 2.5e-4 Rs. The receive chain has not yet run with loads from ``mg_dmp``.

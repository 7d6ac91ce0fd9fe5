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
   * - ``link_arq_long`` (seed 13, outside ``make test``)
     - The phase "timeouts racing PLCWs" ends without a sender timeout on side A, so its check that a timeout was reached fails. The run checks every delivery and acknowledgment without error. The stimulus of that phase (5% frame loss one way, 50% PLCW loss the other) does not force a timeout on every seed.
   * - ``phy_rx_acquisition_short``
     - At Es/N0 3 dB with 1 MHz and 200 ppm at 1 Msym/s, the receive chain locks to the marker within 1,500 symbols in 1 of 8 bursts. The RTL of ``mg_acq``, ``mg_trk`` and ``mg_dmp`` does not yet follow the sections on acquisition at low Es/N0 of their chapters (segment marker search, data-aided loads of the carrier loop, tracking from detection at 25 Msym/s), which the floating-point model meets with margin (``make phy-model``).
   * - ``phy_rx_qpsk_25m``, ``phy_rx_implementation_loss_short``, ``phy_rx_implementation_loss``
     - Since idle blocks carry the fixed idle payload, the receive chain finds no marker in ``phy_rx_qpsk_25m`` and no marker before the noise step in ``phy_rx_implementation_loss_short``. At R = 1 the FLL of the RTL hands over after three FLL blocks at gear 0, and on the new lead-in the floating-point model of that first design leaves 0.025 Rs (100 kHz at 14 dB), which the decision-directed carrier loop does not pull in. With the scrambler sequence as payload it happened to hand over close enough. The revised acquisition runs no FLL at R = 1. ``phy_rx_implementation_loss`` was not run, and its bursts acquire the same way as the short form.
   * - ``top_large_session``, ``top_large_hail_reply``, ``top_large_reset``, ``top_large_dma_error``, ``top_large_random_init``
     - No session comes up. The caller takes the hail reply and proposes, and the responder accepts and switches, but the caller never gets marker lock on the accept burst and never switches. The responder returns to the hailing parameters about 260 us after its switch. The caller also transmits during its silent time after connect.
   * - ``top_small_session``
     - No session comes up. The responder hears the hail and replies, but the caller gets no timing or marker lock on the reply and hails again after its turn timeout.
   * - ``top_small_e2e_duplex``, and the small build's long forms of ``make e2e-long``
     - No session comes up in the small build, as in ``top_small_session``, so each test stops at bring-up before its first frame.
   * - ``top_large_scenario_uncoded``, ``top_large_scenario_rate45`` (``make scenario``)
     - No session comes up with 200 ppm of clock offset. Both sides switch to the session parameters (``STATUS`` state 6), the responder hears no readable block header for the recovery time and returns to state 5, and the caller proposes again, over and over. In QPSK the same bring-up commits with 500 kHz and 50 ppm but fails with 500 kHz or 100 kHz and 200 ppm, so the clock offset is the cause. The reference scenario has therefore not yet printed its counter rows.
   * - The large build's long forms of ``make e2e-long`` other than ``top_large_e2e_dqpsk``
     - Not yet run with a session: the large session first came up after the last changes to the acquisition path, and these runs were not repeated since.
   * - ``top_large_e2e_hail``, ``top_small_e2e_hail`` (``make e2e-hail``)
     - Not yet run with a session at the default hailing rate of 1 Msym/s.

Timing
------

``make synth`` misses the 2,083 ps clock on the full design by 132 ps in the
large build and 41 ps in the small build (slow corner, layout estimate). The
worst path in both runs the frame length of ``mg_cs``'s transmit half through
the CRC byte selection into the CRC register; registering the frame's layout
when the frame is taken should remove it. The named worst path moves between
units by about 100 ps with small RTL changes, and ``mg_acq``'s frequency
register (43 to 46 cells deep) has failed in some runs. Each unit alone meets
the clock (``make synth-unit U=<unit>``). Only ``mg_cs``, ``mg_buf`` and ``mg_ldd``
have been placed and routed (large build). The equivalence check of routed netlists and the
simulation of a synthesized netlist have not been run.

Targets
-------

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: met. The model's FER 1e-2 point is Es/N0 3.35 dB with 1 MHz and 200 ppm at 25 Msym/s, each burst acquired at 14 dB first, and the receive chain loses no block of 2,000 at 3.85 dB, measured with ``make test T=phy_rx_implementation_loss`` (part of ``make phy-long``). The figure holds for steady state only, because the receiver rarely acquires a burst with 1 MHz of offset at that Es/N0 (see the acquisition target).
* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm: not met. The receive chain locks within 1,500 symbols in 11 of 200 bursts (5.5%), measured with ``make test T=phy_rx_acquisition`` (part of ``make phy-long``), because its RTL still has the first design. The model of the revised acquisition meets the target at both 25 and 1 Msym/s (``make phy-model``, see the physical-layer README).
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock: not measured, because no two-modem session comes up yet.
* Decoder throughput at 30 iterations within one codeword time at 25 Msym/s at every rate: met, see the decoder chapter (``make test T=ldd_unit_cycles``).

Link layer not yet built
------------------------

* ``mg_mac`` does not renegotiate symbol rate or modulation when the code rate has stayed at its lowest or highest. Proposals come only from the programmed parameters and the steps after a failed switch.
* Only the protocol state of ``mg_mac`` is triplicated. Its configuration copy, the word unit's registers and its output pulses (943 flip-flops in the large build, counted by ``make elab``) are plain flip-flops, so an upset there can change a parameter in use or end a session. Every flip-flop of ``mg_arq`` is voted.
* Bursts, turns and lead-ins of ``mg_mac`` have run only against the channel model of its unit test, not against ``mg_tx`` and ``mg_acq``.

Verification not yet built
--------------------------

* The testbench does not decode the air, so the rule that an EXP frame is never sent twice is checked through the counters (``EXP Tx`` equals the EXP descriptors completed as sent, and the peer's ``EXP Rx-ok`` stays below it) and through delivery at most once.
* The channel cannot aim at control blocks. ``top_*_e2e_control_hits`` hits random blocks with phase jumps and short dropouts until a receiver counts a failed control block, and fails if none does.
* The check that a SEQ frame is acknowledged only once it is in the peer's host memory is made when the sending host collects the completion, from the peer's receive ring in host memory.
* The link model check is shown to catch duplicated, corrupted, swapped and unsent frames on the host-side model (``top_model_e2e_fault_*``). The checks of the window (frames in flight from ``ARQ_STATE``) and of EXP priority have not yet been seen to fail, because that model reports no go-back-n state and never holds an EXP frame back.
* The ``mg_arq`` proofs use 8-bit sequence numbers with the window held at 4, not 3-bit sequence numbers, because the unit has no parameter for the sequence width or the window maximum. The unbounded proofs cover sequence wrap at 8 bits, but the bounded buffer checks (12 clocks) do not reach it.
* Coverage, the formal proofs and the long runs are not part of CI yet, because the two-modem tests do not pass. ``make coverage`` reaches 90.2% of the RTL's lines and 89.4% of its branches (goal 90% each); twelve unit tests do not yet build or pass under the coverage simulator, the RTL holds no cover points yet, and that simulator does not count a ``return`` inside a branch of a function, so the figures understate functions that return early.
* One drawn mutant (M25, a loop bound in the decoder's edge issue) is waived in ``dv/mutants/waivers.tsv``: the edge number it changes never reaches the table, which neither simulation nor the equivalence check can show.
* The triplication check counts three flip-flops per voted bit in the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``make elab``), but the single-upset test has not been repeated on a netlist.
* The idle block sends the scrambler sequence from its seed in every block. Its first 512 bits hold 37% ones, so a lead-in carries a spectral line 13 dB below the signal, and the frequency loop settles about 0.011 Rs off on it.

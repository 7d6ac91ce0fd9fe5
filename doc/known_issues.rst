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

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: not measured against the current model. With the revised acquisition the model's FER 1e-2 point is Es/N0 3.02 dB (``phy_fer.py --long``), so the receive chain must reach FER 1e-2 at 3.52 dB. It lost no block of 2,000 at 3.85 dB against the first design's model point of 3.35 dB (``make test T=phy_rx_implementation_loss``, part of ``make phy-long``), and that run now fails to acquire (see ``phy_rx_implementation_loss`` above).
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

* The reference scenario (a 77.8 KB image by EXP and by SEQ, DQPSK uncoded and at rate 4/5) is not written.
* The ``mg_arq`` proofs use 8-bit sequence numbers with the window held at 4, not 3-bit sequence numbers, because the unit has no parameter for the sequence width or the window maximum. The unbounded proofs cover sequence wrap at 8 bits, but the bounded buffer checks (12 clocks) do not reach it.
* Coverage, the formal proofs and the long runs are not part of CI yet, because the two-modem tests do not pass. ``make coverage`` reaches 90.2% of the RTL's lines and 89.4% of its branches (goal 90% each); twelve unit tests do not yet build or pass under the coverage simulator, the RTL holds no cover points yet, and that simulator does not count a ``return`` inside a branch of a function, so the figures understate functions that return early.
* One drawn mutant (M25, a loop bound in the decoder's edge issue) is waived in ``dv/mutants/waivers.tsv``: the edge number it changes never reaches the table, which neither simulation nor the equivalence check can show.
* The triplication check counts three flip-flops per voted bit in the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``make elab``), but the single-upset test has not been repeated on a netlist.
* The idle block sends the scrambler sequence from its seed in every block. Its first 512 bits hold 37% ones, so a lead-in carries a spectral line 13 dB below the signal, and the frequency loop settles about 0.011 Rs off on it.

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
     - At Es/N0 3 dB with 1 MHz and 200 ppm at 1 Msym/s, the receive chain locks to the marker within 1,500 symbols in 1 of 8 bursts. The floating-point model of the specified loops does as badly, so the loops of the acquisition and tracking chapters fall short rather than the RTL. The FLL hands over about 0.03 Rs off, and the QPSK carrier loop at its specified gains pulls in only about 0.005 Rs within 5,000 symbols at 3 dB.
   * - ``phy_rx_leadin_cut_pull`` (and its long form)
     - When a dropout blanks the lead-in while the FLL pulls (symbols 100 to 1,100 at 1 Msym/s), the FLL settles on the noise and hands over about 0.036 Rs off. The carrier loop never locks, so ``mg_trk`` never reports a loss, and after a hand-off by the FLL the track state of ``mg_acq`` has no other exit. No block of the burst decodes. The floating-point model does the same, so the acquisition chapter rather than the RTL lacks a way out, such as the lock timeout that it already gives the carried hand-off.
   * - ``phy_rx_leadin_cut_tracking_long`` (outside ``make test``)
     - One burst of 20 (seed 203) never decodes a block, and it fails the same way without the dropout. At Es/N0 14 dB and +100 kHz at 1 Msym/s the FLL hands over 0.025 Rs off, the carrier loop does not pull in within the burst of 8,000 symbols, and ``mg_acq`` stays in track for the reason above. The model does the same on this burst. The other 19 bursts decode every block from 1,500 symbols after the dropout on.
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

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: met. The model's FER 1e-2 point is Es/N0 3.35 dB with 1 MHz and 200 ppm at 25 Msym/s, each burst acquired at 14 dB first, and the receive chain loses no block of 2,000 at 3.85 dB, measured with ``make test T=phy_rx_implementation_loss`` (part of ``make phy-long``). The figure holds for steady state only, because the receiver rarely acquires a burst with 1 MHz of offset at that Es/N0 (see the acquisition target).
* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm: not met. The receive chain locks within 1,500 symbols in 11 of 200 bursts (5.5%), measured with ``make test T=phy_rx_acquisition`` (part of ``make phy-long``). The model of the specified loops locks in 14 of 200.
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

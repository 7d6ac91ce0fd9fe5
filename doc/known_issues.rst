Known issues
============

Each entry is a test that fails, a target that is not met or not yet
measured, a feature that is not built yet, or a weakness of the checks. A
failing test named here stays in the suite and is listed in
``KNOWN_FAILING``, so ``make test`` (or the make target named) runs it and
reports it without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_large_e2e_duplex``, ``top_small_e2e_duplex``
     - Both sessions come up and every SEQ frame is delivered exactly once and acknowledged, but the dropouts of seed 1 hit the EXP frame that goes first, control blocks or idle blocks and never a SEQ frame, so the test's check that a go-back was exercised fails. ``top_large_e2e_duplex`` passed before the receive chain's revised acquisition moved the timing of the run. The dropouts need to be aimed at a SEQ frame.
   * - ``top_small_counters``
     - The small-build session comes up after about 4.2 M clocks and every frame is delivered, but A's PLCW Rx count ends above B's PLCW Tx count (as ``top_large_counters`` once did, see below), and the dropouts of seed 1 force no go-back, so the check that retransmission was exercised fails too.
   * - ``top_large_reset_each``
     - The reset of the caller in mid-traffic passes. After the responder's reset, the caller loses contact, proposes again, is refused and ends its session with cause 5, then hails again, but no new session forms within 1.5 M clocks.
   * - ``top_large_teardown_retx``
     - To reach the retransmission limit before the caller moves to the hailing parameters, ``CFG_RECOVERY`` is set to 4 ms, above two sender timeouts. With that setting no session forms within 4 M clocks.
   * - ``top_large_e2e_rates``, ``top_large_e2e_control_hits``, ``top_large_scenario_uncoded``, ``top_large_e2e_hail``, ``top_small_e2e_hail`` and the small-build long forms of ``make e2e-long``
     - Not yet run to the end with a session. ``top_large_e2e_rates`` runs every code rate and the window phase over a delayed channel and takes well over half an hour. ``top_large_e2e_control_hits`` passed at 12 dB and was changed to 15 dB with at least eight hits. At 12 dB uncoded 2,000-byte frames fail about two times in three, so the uncoded scenario is long. The hailing forms hail at the default 1 Msym/s.

Targets
-------

* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm, QPSK: met. The receive chain locks to the marker within 1,500 symbols in 195 of 200 bursts at 25 Msym/s (97.5%, ``make test T=phy_rx_acquisition_25m``) and in 200 of 200 at 1 Msym/s (``make test T=phy_rx_acquisition``), both part of ``make phy-long``. The harness counts a burst when the framer reaches marker lock, and it does not check that the lock is at the marker's true position.
* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: met. The model's FER 1e-2 point is Es/N0 3.02 dB, and the receive chain loses 3 of 2,000 blocks (FER 1.5e-3) at 3.52 dB (``make test T=phy_rx_implementation_loss``, part of ``make phy-long``). The run still lets each burst acquire at 14 dB before the noise steps to the test level, although bursts now acquire at 3 dB.
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock: met in the large build: the first SEQ delivery comes 274 us after reacquisition, 0.17 sender timeouts of 1,618 us (``make test T=top_large_recovery``, seed 1, Es/N0 12 dB). Not measured in the small build.
* Decoder throughput at 30 iterations within one codeword time at 25 Msym/s at every rate: met (``make test T=ldd_unit_cycles``).
* Timing: ``make synth`` meets the 2,083 ps clock by the layout estimate with 99 ps to spare in the large build and 21 ps in the small build (``doc/timing.rst``). In the same large-build run the paths between the copies of the voted transfer request of ``mg_arq`` are listed at -42 ps and -38 ps with no cell on the side of the top, which the run's worst slack does not count; the two figures have not been reconciled. The latest path moves between units by about 100 ps when the RTL changes elsewhere, so a later change can miss again without touching the named path. Only ``mg_cs``, ``mg_buf`` and ``mg_ldd`` have been placed and routed (large build). The full design has not been laid out, the equivalence check of routed netlists has not been run, and a synthesized netlist has been simulated only for ``mg_arq`` and ``mg_mac`` alone.

Features not yet built
----------------------

* Renegotiation of symbol rate and modulation is checked between two session units back to back (``make test T=mac_unit``, cases 7 to 19), with no frames in flight. It has no top-level test yet, so renegotiation to a lower rate with 64 frames outstanding has no test.
* The enable, ``CFG_MODE`` bit 2 and the code-rate controls of ``mg_mac`` follow the configuration registers during a session. Every other parameter in use is held in the voted state.
* Half-duplex sessions have run at the top level only in the large build (``top_large_e2e_half_duplex``), where the session fell back to the hailing parameters and committed again three times, with the cause not analysed.

Settings that differ from the specified defaults
------------------------------------------------

* The large-build two-modem tests program a lead-in of 5,000 symbols, a recovery time of 600 us and a turn timeout of 600 us, chosen during bring-up before the receive chain followed the revised acquisition, when marker lock came up to 4,304 symbols into a burst. They have not been run again at the default lead-in of 1,500 symbols.
* The small-build two-modem tests program a recovery time of 1,000 us, a switch deadline of 3,000 us and a turn timeout of 1,500 us, and a session commits after about 4.2 M clocks (9 ms), because the caller reaches marker lock about 1,240 symbols into a 4 Msym/s burst and the bring-up takes several bursts.
* The two-modem tests of ``make test`` hail at the session rate. Hailing at the default 1 Msym/s BPSK rate 1/2 with the default lead-in brings up a session in the large build (``make test T=top_large_hail_reply_1m``, 14.1 M clocks, run by name). ``make e2e-hail`` (traffic after hailing at 1 Msym/s, both builds) has not been run with a session, so the small build has not hailed at 1 Msym/s.
* The acquisition runs at 3 dB use ``detect_ratio`` 4,710 and ``settle_symbols`` 300, the settings for Es/N0 3 dB of the acquisition chapter, not the register defaults.

Weaknesses of the checks
------------------------

* The top-level tests run seed 1 only, so their margins against the channel draws are not known. In a full run on a loaded machine ``top_large_counters`` once reported a PLCW Rx count above the peer's PLCW Tx count (37 against 35), and passed in other runs, and ``top_small_counters`` reported the same. The cause has not been found, so a PLCW may be counted twice on receipt, or the two counters may count different things.
* The bound that ends a hand-off which neither tracking nor the framer locks within 2,048 symbols covers every hand-off of ``mg_acq``. Its directed test (``phy_rx_handoff_bound``) reaches it only through carried hand-offs at 25 Msym/s in the large build, and not after a pull or in the small build.
* The bounded checks of the ``mg_arq`` proofs (``ack_only_sent``, ``free_only_held``, ``deliver_once``) reach 12 clocks from reset and do not reach sequence wrap, which takes 25 clocks for V(S) at 3-bit sequence numbers (``make formal``, task ``wrap``). The same properties run as concurrent assertions through many wraps in ``formal_arq_progress``.
* The testbench does not decode the air, so the rule that an EXP frame is never sent twice is checked through the counters and through delivery at most once. The channel cannot aim at control blocks, so ``top_*_e2e_control_hits`` hits random blocks until a receiver counts a failed control block.
* The window and EXP-priority checks of the link model check have not been seen to fail, because the testbench's host-side model reports no go-back-n state and never holds an EXP frame back.
* The encoder's codeword buffers are flip-flops that the transmit chapter names no path to, so the top-level tests upset only the frame store and the decoder's codeword buffers. The shared macro backdoor (``dv/link/mg_macro_backdoor.sv``) reads and writes 64 bits, so the periphery tests use a probe of their own for wider macros.
* The snapshot is checked against the channel only for the frequency (within 0.1 Rs of the carrier offset in lock). The specification gives no bound for the AGC gain, the timing loop, the equalizer taps or the equalized symbols.
* The voted-register upsets reach every ``mg_tmr_reg`` whose instance path contains ``u_arq`` or ``u_mac``, through the test hook of each copy, which the specification does not name.
* The single-upset tests on the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``link_arq_netlist``, ``mac_unit_netlist``) synthesize their unit first and run by name, outside ``make test``.
* ``make coverage`` runs in CI. In the CI run of the revision that added it, the unit tests covered 94.8% of the RTL's lines (6,974 of 7,359) and 94.3% of its branches (2,494 of 2,646), against a goal of 90% each, and the target still failed. Seven tests failed under the coverage simulator and were not counted, and three cover points of the test plan were missed. Since then ``arq_unit`` and ``formal_arq_props`` count their events only out of reset, the three cover points were redeclared where the tests reach them (a dropped EXP frame, the decoder's busy drop as a covergroup, and the transmitter's modulation on air), and the other five tests are left out of the coverage run. ``make coverage`` then passed from a clean clone of the changed revision, with 94.8% of lines (6,978 of 7,359), 94.4% of branches (2,499 of 2,646), 126 passing tests, and 18 cover points hit, none missed and 21 not run, because that clone held no logs of ``make test``.
* Twenty-one unit tests are left out of the coverage run because they fail under the coverage simulator while they pass in ``make test``. ``dv/coverage/exclusions.txt`` names each one with its reason. For the five ``acq_*`` tests of ``tb_mg_acq`` (no burst is detected), ``common_angle`` (wrong angles), the ten ``dmp_load_*`` tests (no block after the marker load) and ``mac_unit`` (case 7), the cause has not been found. In ``link_buf``, ``link_buf_small`` and ``link_cs`` the macro backdoor's ref port is bound to a copy of the array, and ``link_arq_upset`` needs an upset in the release registers that this simulator's random stream never makes. Lines that only these tests reach count as missed. The cover points of the framing and frame store tests are read from the logs of ``make test``.
* The cover points of the two-modem tests are read from the passing logs of ``make test`` that are newer than the sources, and such a point is hit only when one test covers every bin, because the logs give no bins to merge. Where a point's tests are not all part of ``make test`` (``periphery_irq_cover.bit_by_enable``, ``periphery_parity_cover.kind_by_pending``, ``periphery_reset_cover.busy`` and others), ``make coverage`` in CI reports it as not run. ``periphery_ring_cover.cause`` has a bin for cause 2, which the fetch-error test never expects (an AXI error 2 must stop the ring with cause 1), and ``periphery_memory_cover.memory_by_bits`` has bins for the encoder's codeword buffers, which no test upsets, so neither point can be hit as declared. Five rows of the test plan have no cover point yet.
* ``CYCLE_SLIP`` counts changes of rotation at the marker, not decision steps, so a half-turn jump in QPSK counts once, and two jumps between the same two markers that cancel are not counted. The slip tests inject quarter turns only (``phy_rx_slip_rate12``, ``phy_rx_slip_uncoded``, ``dmp_slip``), and the rule that a slip of the carrier loop is not counted again at the marker is tested in the demapper unit only (``dmp_slip_trk``), with a pulse of ``trk_slip_i`` from the testbench.
* The long runs (``make phy-long``, ``make e2e-long``, ``make scenario``, ``make periphery``) are not part of CI. Their last results are the ones this list and the README give.
* Two drawn mutants are waived in ``dv/mutants/waivers.tsv``: M25, a loop bound in the decoder's edge issue whose extra edge never reaches the table, and M22, the lock count written at a start of ``mg_trk``, which the held mode clears before it is read. Neither has an equivalence proof.

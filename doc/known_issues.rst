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
   * - ``top_small_e2e_rates``
     - Stalls in its uncoded phase at 25.8 M clocks (``make test T=top_small_e2e_rates``, seed 1), with 1 of 6 SEQ frames from A and 2 of 6 from B delivered and the session still up. At Es/N0 12 dB most uncoded frames of up to 2,040 bytes fail their CRC, and each repeated loss of a held frame waits a sender timeout of 10,856 us, as the link chapter allows, so no frame was delivered for the test's stall limit of 15 M clocks. Shorter frames (600 bytes, as in ``top_small_e2e_duplex``) or 15 dB for the uncoded phase would fit the test to the small build, and neither has been tried.

Targets
-------

* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm, QPSK: met. The receive chain locks to the marker within 1,500 symbols in 195 of 200 bursts at 25 Msym/s (97.5%, ``make test T=phy_rx_acquisition_25m``) and in 200 of 200 at 1 Msym/s (``make test T=phy_rx_acquisition``), both part of ``make phy-long``. The harness counts a burst when the framer reaches marker lock, and it does not check that the lock is at the marker's true position.
* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: met. The model's FER 1e-2 point is Es/N0 3.02 dB, and the receive chain loses 3 of 2,000 blocks (FER 1.5e-3) at 3.52 dB (``make test T=phy_rx_implementation_loss``, part of ``make phy-long``). The run still lets each burst acquire at 14 dB before the noise steps to the test level, although bursts now acquire at 3 dB.
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock: met in the large build: the first SEQ delivery comes 400 us after reacquisition, 0.25 sender timeouts of 1,618 us (``make test T=top_large_recovery``, seed 1, Es/N0 12 dB). Not measured in the small build.
* Decoder throughput at 30 iterations within one codeword time at 25 Msym/s at every rate: met (``make test T=ldd_unit_cycles``).
* Timing: not met in the large build. ``make synth`` on commit ``0c5a609`` misses the 2,083 ps clock by 9 ps by the layout estimate in the large build, from ``u_acq.step_size_q[0]`` to ``u_acq.next_magnitude_q[31]``, and meets it with 65 ps to spare in the small build (``doc/timing.rst``). ``mg_acq`` was being changed elsewhere in this round, so the path was not fixed, and ``mg_acq`` has not been laid out. The latest path moves between units by about 100 ps when the RTL changes elsewhere, so a later change can miss again without touching the named path. The rows that ``report.txt`` marks ``(border)``, between copies of a voted register, are register-to-register paths through the voter of the next copy, and ``report.txt`` gives only the share of the period between the guessed borders, not their slack. In both builds they fill all four register rows, so the report lists no other register path of the top. The layouts of ``mg_arq`` and ``mg_mac`` (previous RTL) met setup as a whole, but these paths were not listed one by one, and the next layouts of those units must do so. The netlist slack with an ideal clock is -434 ps (large) and -190 ps (small). Of its ten worst endpoints per build, those in ``mg_dfe``, ``mg_trk`` and ``mg_tx`` (small build) meet the clock once routed. So do the ten of the large build, all in ``mg_ldd`` (617 ps or more). Five of the small build (``u_ldd.u_front.pass_mag_o``) were not timed in a layout, and they are deep logic (39 cells) that the estimate puts at 65 ps and that has not been pipelined.
* Layout: ``make pnr`` passes for ``mg_cs``, ``mg_dfe``, ``mg_trk``, ``mg_dmp``, ``mg_tx`` and ``mg_ldd`` of the large build and ``mg_dfe``, ``mg_trk`` and ``mg_tx`` of the small build, each with its routed netlist proved equal to the RTL (``syn/README.rst``). It fails for the small-build ``mg_ldd`` (``make pnr PNR_BUILD=small PNR_TOPS=mg_ldd``): the router ends with 416 violations, almost all around the three ``fakeregfile_128x64`` macros of the Q FIFO, and extraction stops on 6 nets that touch another net. A halo of 5 um around each macro did not help (759 violations, 17 nets touching another net). The unit has therefore no sign-off figures and no equivalence proof. ``mg_acq`` and ``mg_host`` have not been laid out, ``mg_arq``, ``mg_mac`` and ``mg_buf`` only in the large build on earlier RTL, and the full design has not been laid out as one block. Every proof ran with ``golden_x: dont_care``, because each unit reads arrays past their end somewhere (``tools/README.rst``), so an x of the RTL may take any value in the netlist.
* The synthesized large-build netlist leaves reset from X with every control output known for 10,000 clocks (``make netlist-xstart``), with the host and DMA inputs idle and noise at the converter. No register was written, no frame was sent, and the small-build netlist was not run. A two-modem test with a netlist as one modem has not been built. The simulation took 189 s and the synthesis before it 15 minutes on the shared machine.

Features not yet built
----------------------

* The enable, ``CFG_MODE`` bit 2 and the code-rate controls of ``mg_mac`` follow the configuration registers during a session. Every other parameter in use is held in the voted state.

Settings that differ from the specified defaults
------------------------------------------------

* The large-build two-modem tests program the default lead-in of 1,500 symbols, and a recovery time and turn timeout of 600 us instead of 50 ms and 100 ms, because the caller keeps silent for a recovery time before every hail and waits a turn timeout after each unheard hail. The large-build tests of ``make test`` pass with these settings (seed 1). In ``top_large_accept_heard`` the slowest marker lock at the hailing parameters came 1,792 symbols into a burst, within the 1,824 symbols of the lead-in (three BPSK idle blocks), so one more missed marker would lose the block after the lead-in. The long forms of ``make e2e-long``, ``make reneg-long`` and ``make scenario`` were last run at a lead-in of 5,000 symbols, except where this list says otherwise.
* The small-build two-modem tests program a recovery time of 1,000 us, a switch deadline of 3,000 us and a turn timeout of 1,500 us, and a session commits after about 4.2 M clocks (9 ms), because the caller reaches marker lock about 1,240 symbols into a 4 Msym/s burst and the bring-up takes several bursts.
* The two-modem tests of ``make test`` hail at the session rate. Hailing at the default 1 Msym/s BPSK rate 1/2 with the default lead-in brings up a session, and traffic follows, in both builds (``make e2e-hail``, seed 1): after 14.0 M clocks in the large build and 14.9 M clocks (31.0 ms) in the small build.
* The acquisition runs at 3 dB use ``detect_ratio`` 4,710 and ``settle_symbols`` 300, the settings for Es/N0 3 dB of the acquisition chapter, not the register defaults.

Weaknesses of the checks
------------------------

* The top-level tests run seed 1 only, so their margins against the channel draws are not known.
* Half-duplex sessions pass at the top level in both builds (``top_large_e2e_half_duplex``, ``top_small_e2e_half_duplex`` of ``make e2e-long``, seed 1). In the large build the session stays committed with one commit on each side, also with a recovery time of 300 us, so the earlier fall-backs to the hailing parameters were not seen again. Its sender timeout in force (1,618 us) is not much longer than a turn cycle of two bursts, so frames are resent across turns, which the receivers count as repeats and do not deliver. Each timeout was not traced.
* A window of exact zeros, which the testbench's cut of a channel delivers, finds no marker and reads no header (``make test T="dmp_zeros_qpsk dmp_zeros_dbpsk"``). The teardown tests check from ``PHY_IN_USE`` that a side that hears nothing for its recovery time moves to the hailing parameters within its session, and that a side whose session ends sooner keeps its parameters. With both directions cut, A and B moved 581 us and 602 us after the cut (``make test T=top_large_teardown_watchdog``, recovery time 600 us) and 873 us and 1,011 us (``make test T=top_small_teardown_watchdog``, 1,000 us). In the other teardown tests the session ends inside the recovery time, so no session has been ended by the host or by a read error after the move.
* In one run of ``top_large_teardown_retx`` with a recovery time of 600 us (seed 1, before the test's recovery time took effect), the responder also reached its retransmission limit in the session after the first teardown, a third session formed, and the scoreboard reported three SEQ frames from the responder acknowledged but never delivered. The likely cause is the scoreboard fault that also failed ``top_large_reset_each``. A SEQ frame completed as unconfirmed, or lost in a reset, is queued again as a copy with the same payload, and the scoreboard matched the delivery of the copy to the undelivered first frame, which left the copy acknowledged but never delivered. The scoreboard now closes those frames when the receiver's next session comes up, and a later delivery of the payload is matched to the copy. The same test with ``+recovery_us=6000`` taken out of its arguments, so that the shared 600 us applies, passes after the change (seed 1), but no third session formed in that run, so the reported case was not reproduced.
* A frame closed by that rule that the receiver still delivered, after its next session came up, would be counted for its copy. This is reported as a repeated delivery if the copy arrives too, but not if the copy was acknowledged without delivery.
* The counters tests aim their dropouts at the first block of a SEQ frame, which the testbench finds by taking the frame requests of ``mg_arq`` in order at each frame's first block on air. A frame request that ended before its first block went on air would move the aim to the next frame. The counters tests abort no frame.
* The bound that ends a hand-off which neither tracking nor the framer locks within 2,048 symbols covers every hand-off of ``mg_acq``. Its directed test (``phy_rx_handoff_bound``) reaches it only through carried hand-offs at 25 Msym/s in the large build, and not after a pull or in the small build.
* The hand-off bound of ``mg_acq`` is held off while the framer has marker lock, even when the carrier loop's lock detector fails every window, so such a hand-off keeps the receiver in track until the burst ends. This was seen in ``top_large_e2e_max_frame`` before a carried hand-off at R = 1 waited for the gain to settle (``make test T=acq_carry_large``), when the tracking unit was loaded far off the carrier and failed four lock windows while the framer held marker lock. With the wait, the test brings its session up after 1.07 M clocks (seed 1).
* The bounded checks of the ``mg_arq`` proofs (``ack_only_sent``, ``free_only_held``, ``deliver_once``) reach sequence wrap only after a lead-in of lossless traffic, with 10 free clocks around the wrap of V(S), V(A) and V(C) and 10 around the wrap of N(R) (``make formal``, tasks ``lead_bounded``, ``lead_rx_bounded`` and their covers). From reset with free inputs they reach 12 clocks. No property checks that every buffer given to ``mg_arq`` is freed, and a planted completion that names the buffer of the previous frame at the wrap of V(C) was not caught. The same properties run as concurrent assertions through many wraps in ``formal_arq_progress``.
* The testbench does not decode the air, so the rule that an EXP frame is never sent twice is checked through the counters and through delivery at most once. The channel cannot aim at control blocks, so ``top_*_e2e_control_hits`` hits random blocks until a receiver counts a failed control block.
* The aimed hits of ``top_*_e2e_duplex`` and ``top_*_cycle_slip`` find a SEQ frame on air from the sender's V(S) in ``ARQ_STATE`` and the block airtimes of the on-air format, not from the air itself. A hit aimed at continuation blocks falls where the transmitter's two codeword buffers and one control block ahead of the frame leave only the frame's own blocks, but a control block between two of them can still take it, and the decoder corrects a phase jump in the last part of a block. The cycle-slip tests then aim again at the next frame, up to three times, so the jump is in mid-codeword only in the blocks that were lost. The start block is aimed where it falls with the transmitter full, which is an estimate. The dropout cover counts a start block where a coded block failed its syndrome with no frame dropped and no bad control block, or where the aimed frame is missing at the settle time with no frame cut short. In the coded phase of ``top_large_e2e_duplex`` the start aim still lands on a continuation block or a control block, so the start bin is reached through the uncoded phase only. With seed 1 both ``top_*_e2e_duplex`` tests reach both bins.
* The aimed dropouts count a partial drop at the receiver as a hit on the SEQ frame aimed at, but that counter also counts EXP frames. In ``top_small_e2e_bpsk`` a dropout aimed at a frame from B was reported as a hit while B made no go-back and lost an EXP frame.
* The long forms of ``make e2e-long`` all ran to the end in both builds (seed 1, ``top_large_e2e_rates`` also seed 2), but on two designs. ``top_small_e2e_plcw_loss``, ``_seq_wrap``, ``_max_frame``, ``_hail`` and ``_rates`` and every large-build long form ran before the PLCW period got its floor and the large-build tests their default lead-in, and the other small-build forms after the floor. The delayed-channel forms stop on a stall of 25 ms (31 ms in the small build), below the nine go-backs and sender timeouts after which the retransmission limit ends a session whose peer is present.
* The window and EXP-priority checks of the link model check have not been seen to fail, because the testbench's host-side model reports no go-back-n state and never holds an EXP frame back.
* The encoder's codeword buffers are flip-flops that the transmit chapter names no path to, so the top-level tests upset only the frame store and the decoder's codeword buffers. The shared macro backdoor (``dv/link/mg_macro_backdoor.sv``) reads and writes 64 bits, so the periphery tests use a probe of their own for wider macros.
* The snapshot is checked against the channel only for the frequency (within 0.1 Rs of the carrier offset in lock). The specification gives no bound for the AGC gain, the timing loop, the equalizer taps or the equalized symbols.
* The voted-register upsets reach every ``mg_tmr_reg`` whose instance path contains ``u_arq`` or ``u_mac``, through the test hook of each copy, which the specification does not name.
* The single-upset tests on the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``link_arq_netlist``, ``mac_unit_netlist``) synthesize their unit first and run by name, outside ``make test``.
* ``make coverage`` runs in CI. In the last ``.ci/run`` from a clean clone it covered 96.5% of the RTL's lines (7,138 of 7,400) and 95.8% of its branches (2,562 of 2,674) from 148 unit tests, against a goal of 90% each, with 50 cover points of the test plan hit, none missed and 17 not run, because their tests run only outside ``make test``.
* Four unit tests are left out of the coverage run, and ``dv/coverage/exclusions.txt`` names each with its reason. In ``link_buf``, ``link_buf_small`` and ``link_cs`` the macro backdoor's ref port is bound to a copy of the array under the coverage simulator, and ``link_arq_upset`` needs an upset in the release registers that this simulator's random stream never makes. Lines that only these tests reach count as missed. The cover points of the framing and frame store tests are read from the logs of ``make test``. The acquisition, angle, marker-load and ``mac_unit`` tests failed under the coverage simulator through faults of their testbenches (two nonblocking writes of one signal in one time step, checks run past ``$finish``, and a code-rate model not restarted with a new session), and run there again.
* The cover points of the two-modem tests are read from the passing logs of ``make test`` that are newer than the sources, and such a point is hit only when one test covers every bin, because the logs give no bins to merge. Where a point's tests are not all part of ``make test`` (the periphery, session-end, corner-case and renegotiation points of the long runs), ``make coverage`` in CI reports it as not run. ``periphery_end_cover.cause`` (one end cause a test) and ``periphery_parity_cover.kind_by_pending`` (62.5% in ``top_large_parity_session``) cannot reach 100% in one run. ``session_cover.revert`` is reached by no two-modem test, so the plan names ``tb_mg_mac_unit.revert`` for it, and ``reneg_cover.reverse_down_full`` is printed but not named in the plan, because no test fills the reverse window at a switch.
* The renegotiation tests read the frames in flight at a switch from ``ARQ_STATE`` when ``STATUS`` first shows the switching state, polled every 1,000 clocks. No frame moves while a side is switching, so the figure is the one at the switch. Their Es/N0 plan keeps every code at least 4 codes from its threshold by the ideal code round(4 (Es/N0 + 8)), and the receivers were seen to read 16 dB up to 7 codes low, so the thresholds sit on the side that such an error does not cross. The delivery gap bound (n switch deadlines and n + 2 sender timeouts in force for a gap across n commits) is loose, and ``top_large_reneg_64`` reaches an 8 ms round trip by adding 4 ms of silence to both channels after the bring-up, which the receivers take as one dropout. It requires the full window of 64 frames at the first switch down only. At the second switch down A held 63, because B's last PLCW before its own switch freed a place that A had no time to fill, which the link chapter allows. It offers an EXP frame from A every 667 us, a third of what BPSK at R = 2 carries with a PLCW at every frame boundary, because a heavier EXP load holds SEQ frames back as the EXP priority allows. ``top_large_reneg_64`` passed on the design with the PLCW floor but at the lead-in of 5,000 symbols (``make test T=top_large_reneg_64``, seed 1, 77.6 M clocks). ``top_large_reneg_both`` and ``top_large_reneg_hold0`` passed before the floor, on the design that sends a frame block after every control block.
* ``CYCLE_SLIP`` counts changes of rotation at the marker, not decision steps, so a half-turn jump in QPSK counts once, and two jumps between the same two markers that cancel are not counted. The receive-chain and demapper slip tests inject quarter turns only (``phy_rx_slip_rate12``, ``phy_rx_slip_uncoded``, ``dmp_slip``), ``top_large_cycle_slip`` injects quarter and half turns in both directions of a session and expects each to count once, and the rule that a slip of the carrier loop is not counted again at the marker is tested in the demapper unit only (``dmp_slip_trk``), with a pulse of ``trk_slip_i`` from the testbench. A jump that makes a block header unreadable sends the framer to Search, where a found marker is not a marker check, so that slip is not counted. The top-level slip tests then accept a count of zero, which was seen once in the small build (a half turn at 4 Msym/s).
* The PLCW period in force has a floor of C(tx) R(tx) / 4 microseconds, about four blocks on air at the transmit parameters in use, so PLCWs from the timer alone take at most about one block in five at any symbol rate (``make test T=link_arq_plcw_period``). Because EXP frames go first at every frame boundary, an EXP load above what the link carries starves SEQ frames, as the EXP priority allows. ``top_small_reneg_ladder`` therefore offers EXP frames from A every 2,000,000 clocks and frames from B every 500,000 to 1,000,000 clocks, where the large-build tests use 100,000. With the floor and the lighter load it passes (``make test T=top_small_reneg_ladder``, seed 1): the longest SEQ delivery gap is 7,354 us from A and 3,920 us from B, and the first EXP frame from A comes at most 2,733 us after a commit, against a bound of 9,342 us. With the default EXP load it still fails: after the second commit down the first EXP frame came 2,240 us after both modems committed, against a bound of 1,426 us whose 1 ms airtime term does not follow the symbol rate, and A delivered no SEQ frame for 60.6 ms while its EXP frames went first. While no frames flow, the floor also slows the peer's Es/N0 reports at low rates (one every 70 ms at BPSK with R = 32 in the small build).
* The long runs (``make phy-long``, ``make e2e-long``, ``make e2e-hail``, ``make reneg-long`` and ``make periphery``) are not part of CI, and ``.ci/run`` took 37 minutes against an aim of half an hour. Their last results are the ones this list and the README give. ``make periphery`` ran 31 tests in 66.5 minutes with two jobs on a loaded machine, and 30 passed. The one that failed, ``top_large_errors``, had flipped a word in a buffer that the receiver had already freed after a frame lost on the channel, where the specification ignores a double error. It now resends the received frames until none is lost, up to five times, and fails plainly when no written word can be flipped. It passes with seeds 1 and 2 (``make test T=top_large_errors``). In a run with seed 4 B's scrub read a buffer that had not been written since the test's mark 606 times in 137,000 clocks of an idle link, which was not explained.
* ``make scenario`` sends the image in six slices (four uncoded and two at rate 4/5), each by EXP and by SEQ in a session of its own, as parallel jobs. SEQ delivery exactly once is checked over the whole image, but SEQ order and EXP frames going ahead of SEQ frames are checked within each slice, and the summed counter rows include six bring-ups. In the last ``.ci/run`` the six jobs took 689 s. On a machine shared with about 15 simulations they took 3,431 s, and the longest job (20.9 M clocks) finished 169 s inside its limit of 3,600 s, so a busier machine can fail it on time.
* Two drawn mutants are waived in ``dv/mutants/waivers.tsv``: M25, a loop bound in the decoder's edge issue whose extra edge never reaches the table, and M22, the lock count written at a start of ``mg_trk``, which the held mode clears before it is read. Neither has an equivalence proof.

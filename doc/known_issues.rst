Known issues
============

Each entry is a test that fails, a target that is not met or not yet
measured, a feature that is not built yet, or a weakness of the checks. A
failing test named here stays in the suite and is listed in
``KNOWN_FAILING``, so ``make test`` (or the make target named) runs it and
reports it without failing.

Failing tests
-------------

* ``phy_rx_leadin_cut_tracking_long`` (``make phy-long``) loses block 3 of burst 2 (stream seed 203), 1 of 120 blocks that count, on the current RTL (commit ``b06b312``). Each burst of a generated stream now starts at a carrier phase and a symbol timing drawn from its seed, and this burst (phase 150.8 degrees) passed at phase 0. Marker lock holds through the dropout, drops at symbol 1,851 and returns with a slip at the marker, drops again at 2,444 and returns at 3,500. Carrier lock follows only at 4,544, and at 4,597 ``mg_trk`` is started again, which drops both locks over block 3. The start at 4,597 fits the bound of 4,096 symbols without carrier lock counted from the entry to tracking at about symbol 347, but the cause of the late carrier lock has not been traced. The same burst alone fails the same way (``make test T=phy_rx_leadin_cut_tracking PHY_CUT_TRACKING="--rates 0,1 --blocks 8 --dropout 600:800 --seed 203"``). The test is in ``KNOWN_FAILING``.
* ``top_large_errors`` (``make periphery``, seed 1) fails on the current RTL (commit ``b06b312``), after passing on earlier RTL. Every one of the five receive attempts ended with a CRC error at B before three frames arrived without loss, so no double error was made in a received frame, and after the double flip in A's held frame (clock 10,088,707) no frame was delivered for the test's stall limit of 4 M clocks. The refetch refusals (78 ``TX_ABORT``, one DED) match the refetch of the frame store chapter, B counted 21 CRC errors against 30 good frames (at least 4.6% of its blocks lost, uncoded at 12 dB), and about five whole sends of the 2,032-byte held frame fit in the stall window, so five losses in a row are likely at that loss rate. A stall with the peer present may last up to (L + 1)(T + C), 20.9 ms here, against the test's 8.3 ms. The failure is therefore taken to be a limit of the test against channel losses and not a fault of the design, but the log holds no record of each send, so a hang after the refetch is not excluded. A rerun with ``+trace_words=1`` and the stall limit at the link chapter's bound would settle it and takes about two hours. The test is in ``KNOWN_FAILING``.
* ``top_small_reneg_ladder`` (``make reneg-long``, seed 1) fails twice on the current RTL, after passing on the RTL of commit ``38baa32``, whose ``mg_mac`` and ``mg_arq`` are those of the current RTL. B still sent at code rate 1 2,083.9 us after ``CFG_MODE`` pinned rate 0, with the write applied (live ``CFG_MODE`` 0x129). The link chapter takes the pin at the next Es/N0 report from the peer, and with no frames to acknowledge A sent PLCWs only on its timer, every 4,428 us at BPSK with R = 2, so the test's wait of 1 M clocks is shorter than the chapter allows, and B took the pin later. After the fifth commit no EXP frame from A arrived, because the test stops offering EXP frames 2,018 us after that commit, and A's next one was due later (10 sent, 10 delivered). Both are taken to be limits of the test, which has not been changed. The trace of the PLCWs that B received would settle the first and takes about two hours. The test is in ``KNOWN_FAILING``.
* ``top_small_e2e_control_hits`` (``make e2e-long``, seed 1) fails on the current RTL. Five control blocks failed under the hits and every frame was delivered once each way, but no hit forced a go-back or a sender timeout, so the test's own check that retransmission was exercised fails. The hits are aimed by the testbench at control blocks, and with the timing of the current receive chain none fell where a lost PLCW held a sender back. This is a miss of the stimulus, not of the design, and the test has not been changed. It is in ``KNOWN_FAILING``.

Targets
-------

* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm: met. A burst counts only when its first marker lock is at a sent marker and the header read behind it is the sent one. QPSK locks so in 195 of 200 bursts at 25 Msym/s (97.5%, ``phy_rx_acquisition_25m``) and in 198 of 200 at 1 Msym/s (99.0%, ``phy_rx_acquisition``). BPSK at the hailing parameters (1 Msym/s, large build) locks so in 197 of 200 bursts (98.5%, ``phy_rx_acquisition_hail``). All three are part of ``make phy-long`` and ran on the current RTL (commit ``b06b312``), with the same counts as on the RTL of commit ``7334807``. At 25 Msym/s two bursts never locked and three locked later than 1,500 symbols (worst 1,568). The two misses at 1 Msym/s and the three with BPSK are first locks at the right marker with a misread header (see the weaknesses below).
* Markers found by a search that never stops in at least 99.5% of cases at Es/N0 3 dB: met at 1 Msym/s (566 of 568, ``phy_rx_marker_survey``) and not met at 25 Msym/s, where 749 of 795 markers are found (94.2%, ``phy_rx_marker_survey_25m``, current RTL, commit ``b06b312``), so ``make phy-long`` fails on that target. That is a hair below the 752 of 798 (94.24% against 94.21%) of the RTL before the rule that begins the hand-off again after a gap, and above the 747 of 795 of the RTL of commit ``7334807``. The misses fall early in the burst. Of the markers that end near symbols 639, 943, 1,247 and 1,551, the search finds 166 of 195, 188 of 200, 195 of 200 and 198 of 200, and 143 of 200 of those near symbol 335, before the counted window. In 29 of the 33 bursts with a miss the missed markers are the first ones counted. The survey testbench holds neither marker lock nor carrier lock, so a gap of three power blocks in the detection inside a burst begins the hand-off again, which happened in bursts 154 and 158 (new starts at symbols 952 and 925) and lost the marker near 943. The model finds 789 of 794 in the same window (99.4%, ``make phy-model``, which fails that target). Each of its five misses follows a start of tracking made in mid-burst by the rule for a detection after a gap or after a blind start (``phy_acq.py --ratio 1 --survey --trace``). The survey holds neither lock, so such a detection begins the hand-off again, and the start at its end resets the timing loop of ``mg_trk``. One missed marker was cut by such a start, and the other four fell 34 to 338 symbols after one, while the timing loop was still pulling in. Every one of the 755 counted markers with no later start before them is found, because the survey counts from 400 symbols after the first start but not after later ones. The RTL's misses fall on the first counted markers, which the model does not reproduce, so they need a trace of their own. The acquisition target is still met because a later marker is found. Neither survey found a marker at a place where none was sent (0 of 200 lead-ins at each rate, against at most 1%).
* A false marker lock on noise alone in at most 1% of lead-ins: met, 0 of 200 runs at 1 Msym/s (``phy_rx_noise_lock``) and 0 of 200 at 25 Msym/s (``phy_rx_noise_lock_25m``, the parts of ``make phy-long`` on commit ``b06b312``). With 200 runs a rate of 1% is seen as 0 to 5 locks, so these runs show only that the rate is not far above 1%.
* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2: met. Both acquire at the test level on a lead-in of 4,000 symbols, with the settings for Es/N0 3 dB, and count every sent block. The model's FER 1e-2 point is Es/N0 3.06 dB (``make phy-fer-model`` on the current model, no burst failed to lock at any point). At 3.56 dB the receive chain loses 5 of 2,000 blocks (FER 2.5e-3), and every one of its 8 bursts locked (``phy_rx_implementation_loss``, the parts of ``make phy-long`` and ``make phy-join-loss``, run by name on commit ``b06b312`` with a carrier phase and timing drawn for each burst, where the same run at phase 0 lost 2).
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock: met in both builds at Es/N0 12 dB. In the large build the first SEQ delivery came 2,727.5 us, 332.5 us and 320.3 us after reacquisition with seeds 1, 2 and 3, which is 1.69, 0.21 and 0.20 sender timeouts of 1,618 us (``make test T=top_large_recovery top_large_recovery_SEEDS="1 2 3"``). In seed 1 B lost lock 114 us into the dropout and regained marker lock 35 us later. Why seed 1 waited eight times longer than seeds 2 and 3 was not traced. In the small build it came 2,380.6 us after reacquisition, 0.26 sender timeouts of 9,056 us (``make test T=top_small_recovery``, seed 1). There a dropout of 3,500 symbols took B out of lock 496 us into it, and B regained marker lock 452 us later. The small-build test runs by name, outside ``make test``.
* Uncoded block error rate of the two builds: no requirement names one. At Es/N0 12 dB with 100 kHz and 50 ppm, the receive chain lost 11 of 400 uncoded QPSK blocks of 1,024 bits in the large build at 25 Msym/s and 26 of 400 in the small build at 4 Msym/s (``make test T="phy_rx_uncoded_12db phy_rx_uncoded_12db_small"``, run by name on commit ``b06b312`` with a carrier phase and timing drawn for each burst). An ideal receiver with Gray-mapped QPSK loses 0.0345 of such blocks at 12 dB. With 400 blocks the 95% interval of a count of 11 spans 0.014 to 0.049 and that of 26 spans 0.043 to 0.094, so neither build is shown to differ from the ideal receiver. Before each burst drew its own phase the same tests lost 24 and 19 of 400. Almost every lost block has one wrong bit.
* Decoder throughput at 30 iterations within one codeword time at 25 Msym/s at every rate: met (``make test T=ldd_unit_cycles``).
* Timing: met in both builds by the layout estimate. ``make synth`` on commit ``084b4bd`` (RTL of ``b06b312``) meets the 2,083 ps clock with 86 ps to spare in the large build, from ``u_cs.u_tx.ctrl_fed_q[0]`` into ``u_cs.u_tx.u_ctrl_crc.state_q[19]``, and with 69 ps in the small build, from ``u_dmp.u_search.u_old_re_sq.p_o[2]`` into ``u_dmp.u_search.energy_old_q[32]``. Synthesis builds every path for 1,979 ps, and the slack is taken at the full period (``doc/timing.rst``). That run, from a clean clone with an empty ``HOME``, gave the netlists of the run on commit ``fb66cfb`` byte for byte, and with the aim taken out of a copy of the synthesis script the small build failed at -87 ps. Another draw of the gate order under the same aim moved the estimate by 16 ps (large) and 30 ps (small), so margins of that size can change with no change to the design. Every unit synthesized alone for its layout in ``make pnr`` (commit ``084b4bd``) meets the estimate too, by 69 ps or more (large ``mg_trk``). The rows that ``report.txt`` marks ``(border)``, between copies of a voted register, give only the share of the period between the guessed borders. ``make timing-voted`` times these paths in the routed ``mg_arq`` and ``mg_mac`` of ``make pnr`` on commit ``084b4bd``. Every voter path and every path from a peer copy meets the clock in both builds, the closest with 512 ps (large ``mg_mac``, from a peer copy as laid out), and every copy bit is reached by a voter path (``doc/timing.rst``). The release of the reset synchronizer meets recovery at the slow corner with 1,768 ps (large) and 1,777 ps (small) and removal at the fast corner with 92 ps and 99 ps (``make synth`` on commit ``084b4bd``), but only on the netlist with its nets buffered before placement and an ideal clock, because the full design has not been laid out. Clock skew and the wire of a reset tree across the die are not in these figures, and removal has the smaller margin. The netlist slack with an ideal clock is -148 ps (large) and -147 ps (small), and ``make timing-endpoints`` has not been run on the current netlists. ``u_ldd.u_front.pass_mag_o`` stays deep logic (39 cells) that has not been pipelined. The routed ``mg_ldd`` meets setup at ``WC`` with 174 ps (large) and 261 ps (small, ``make pnr`` on commit ``084b4bd``).
* Layout: met in both builds. ``make pnr`` on commit ``084b4bd``, from a clean clone with an empty ``HOME``, laid out every unit of both builds, each from its own netlist of the RTL of ``b06b312``, and passed. All 22 layouts have setup, hold, recovery and removal met at both corners, no unrouted net, no DRC violation and each routed netlist proved equal to its RTL with ``no_guess`` (``make pnr-table``). The least setup slack is 14 ps (small ``mg_dfe``, ``WC``) and the least hold slack 14 ps (``mg_dmp``, ``BC``), and the reset release meets recovery by 358 ps or more (large ``mg_ldd``, ``WC``) and removal by 30 ps or more (``mg_cs``, ``BC``). ``mg_cs`` and ``mg_dmp`` synthesize to the same netlist in both builds, and their layouts gave the same figures in both. The configuration gives every macro 10 um on its pin side, places the register files in columns with their pins towards the rows and moves each column so that its pin edge lies 8 nm left of an M3 track (``syn/macro_place.tcl``), because the router could not reach their pins otherwise (``syn/README.rst``). The large-build ``mg_ldd`` and ``mg_host`` and the small-build ``mg_ldd`` have register files. Each unit takes its ``rst_ni`` as the output of the reset synchronizer with the unit budget (417 ps late, 20 ps early). The timing-driven floorplan repair and global placement do not see recovery and removal, because the reset net is unbuffered until the resizer buffers it after placement. Every step from there on and sign-off check them. Every proof but those of the large-build ``mg_mac`` and the small-build ``mg_arq`` and ``mg_mac`` ran with ``golden_x: dont_care``, because these units read arrays past their end somewhere (``tools/README.rst``), so an x of the RTL may take any value in the netlist. The limits of these checks are listed under Weaknesses of the checks.
* The netlists of ``make synth`` on commit ``084b4bd`` (760,009 cells in the large build and 661,249 in the small one) leave reset from X with every control output known for 10,000 clocks (``make netlist-xstart`` and ``make netlist-xstart NETLIST_BUILD=small``, run by ``make pnr``, 57 s and 46 s of wall time), with the host and DMA inputs idle and noise at the converter at each build's rate, and in each build a copy with unreset DMA read flip-flops fails the check as it must.
* The synthesized large-build netlist passes one top-level test. ``make netlist-top`` (``top_large_netlist_e2e``) runs the short duplex end-to-end test, uncoded, with three SEQ frames and one EXP frame each way under the scoreboard and the link check, with the large-build netlist as modem A and the RTL as modem B, both started from X. With the netlist of ``make synth`` on commit ``084b4bd`` it passed in 903,434 clocks and 3,353 s of wall time (3,550 s of processor time), run by ``make pnr`` beside the layouts, with every frame delivered once each way. The same test with the RTL, renamed, in the netlist's place (``make test T=top_large_netlist_e2e_rtl``) passes in 220 s, which checks the testbench's netlist path. With ``NETLIST_BUILD=small`` the test takes about 4.36 M clocks, five times as many, and its RTL form passes in 386 s (``make test T=top_small_netlist_e2e_rtl NETLIST_BUILD=small``), but the small-build netlist has not been run in it, and ``make pnr`` runs the large build only.
* With a netlist as modem A, the testbench leaves out the session, periphery and renegotiation test groups (define ``MG_TOP_NETLIST_A``), because they read signals inside each modem (MAC state, restarts, marker lock, PLCWs, the counter port and the scrub reads). The probes bound into ``mg_host``, ``mg_tmr_reg`` and ``mg_tmr_copy`` find no such module in modem A, so the configuration parity and voted-register upset tests cannot run on it. The macro backdoor still binds to the macro models of the netlist. The end-to-end test uses none of these, and its scoreboard and link checks run in full on both modems. The netlist is placed by a generate branch in a wrapper (``dv/top/tb_mg_top_netlist.sv``), because a SystemVerilog configuration that bound the one instance to it made the simulator grow past 16 GB while elaborating.


Settings that differ from the specified defaults
------------------------------------------------

* The large-build two-modem tests program the default lead-in of 1,500 symbols, and a recovery time and turn timeout of 600 us instead of 50 ms and 100 ms, because the caller keeps silent for a recovery time before every hail and waits a turn timeout after each unheard hail. The large-build tests of ``make test`` pass with these settings (seed 1). In ``top_large_accept_heard`` the slowest marker lock at the hailing parameters came 1,792 symbols into a burst, within the 1,824 symbols of the lead-in (three BPSK idle blocks), so one more missed marker would lose the block after the lead-in. The long forms of ``make e2e-long``, ``make reneg-long`` and ``make scenario`` were last run at a lead-in of 5,000 symbols, except where this list says otherwise.
* The small-build two-modem tests program a recovery time of 1,000 us, a switch deadline of 3,000 us and a turn timeout of 1,500 us, and a session commits after about 4.2 M clocks (9 ms), because the caller reaches marker lock about 1,240 symbols into a 4 Msym/s burst and the bring-up takes several bursts.
* The two-modem tests of ``make test`` hail at the session rate. Hailing at the default 1 Msym/s BPSK rate 1/2 with the default lead-in brings up a session, and traffic follows, in both builds (``make e2e-hail``, seed 1): after 14.0 M clocks in the large build and 14.9 M clocks (31.0 ms) in the small build.
* The acquisition and implementation-loss runs use ``detect_ratio`` 4,710 and ``settle_symbols`` 300, the settings for Es/N0 3 dB of the acquisition chapter, not the register defaults.

Weaknesses of the checks
------------------------

* The top-level logic of ``mg_modem`` (the reset synchronizer, the microsecond counter and the glue between the units) is in no layout, because ``make pnr`` lays out the units alone and the full design has not been laid out as one block. Its setup and hold after layout, and the reset tree from the synchronizer to the units, are timed only by ``make synth`` before placement, with an ideal clock and no hold check.
* The DRC count of each layout is read after detailed routing, before the filler cells are inserted, and the final database is not checked for DRC again.
* The unrouted count of sign-off catches only nets with no wire. A net that is partly routed is caught by the flow's own routing check, not by sign-off.
* The memory macros have one typical library, which both corners use, and one extraction serves both corners, so neither the macros nor the wires are timed at a corner of their own.
* ``PNR_TOPS`` or ``PNR_BUILDS`` set in the environment narrows a plain ``make pnr`` and skips its netlist runs, as on the command line. Clear both before a sign-off run.
* ``make pnr-table`` lists only units with a ``row.json``, so a unit that failed before sign-off is missing from it. Read the ``FAIL pnr`` lines of ``make pnr`` for such a unit.
* The small-build netlist is not run in ``make netlist-top``, which ``make pnr`` runs for the large build only.

* The tests of session ends (``top_large_hail_end``, ``top_small_hail_end`` and the four teardown tests) count the silence before the next session's first burst from the clock in which ``tx_on_o`` falls to the clock in which it rises, and accept it up to 1 us below the recovery time, because the timers count ticks of one microsecond. The responder's silence after its own teardown is not checked, because the chapter asks it of a caller only.

* At Es/N0 3 dB the framer read the idle block's header as another readable word in 4 of the 600 first locks of the acquisition runs (1 of 200 QPSK bursts at 1 Msym/s, 3 of 200 BPSK bursts), each time at the right marker. Those bursts count as missed. What the framer does with the misread block and whether it keeps the lock afterwards was not checked.
* A marker event counts at a sent marker from 2.5 symbols before the model's delay of 12.5 symbols to 2.5 symbols plus 128 clocks after it. The 128 clocks allow for the pipeline, which the unit chapters give as 75 clocks without the equalizer. The first locks came 4.1 symbols late at 25 Msym/s (79 clocks) and within half a symbol at 1 Msym/s. A lock misplaced by less than the window is caught only by its header.
* The survey of the receive chain restarts ``mg_dmp`` after every find, before the header. Unlike the model's survey, each find still pulses ``found_o``, which ends the FLL at 1 Msym/s, and the carrier loop is never loaded. Its per-marker figures therefore describe a receiver whose carrier loop stays held, and they are not compared with the model marker by marker.
* Which markers the 25 Msym/s survey finds in a burst depends on the power block at which ``mg_trk`` starts. With every wait of the hand-off held at exactly 17 or 18 power blocks instead of 16 (a scratch change of ``mg_acq``, ``phy_rx_marker_survey_25m``), the counted finds change in 64 and 72 of the 200 bursts, and the total is 746 of 798 both times. A difference of a few markers between two versions of the RTL therefore shows no more than that some starts moved. At commit ``c8cf99c`` a single unsettled report of the AGC held the start back by one or two power blocks in 6 bursts, and 748 markers were found. Such a report no longer holds the start.
* The two-modem tests of ``make test`` and ``make top`` run on seed 1 only, except ``top_large_reset`` (seeds 1 and 2). The tests below were also run with seeds 2 and 3 by setting each test's ``_SEEDS`` on the command line, such as ``make test T=top_large_session top_large_session_SEEDS="2 3" JOBS=2``. The seven tests listed ahead of ``top_large_random_init``, and ``top_large_hail_reply``, ran on commit ``2ca20c1``, and the others on ``174752c``, whose testbench differs only in the random-start exemption of the next entry. Each passed with both seeds: ``top_large_registers``, ``top_small_registers``, ``top_large_parity``, ``top_small_irq``, ``top_small_reset_ports``, ``top_large_fetch_error``, ``top_large_scrub``, ``top_large_random_init`` (seeds 1 to 3 after the change below), ``top_large_accept_heard``, ``top_large_hail_reply``, ``top_large_quiet_before_hail``, ``top_large_hail_watchdog``, ``top_large_commit_resume``, ``top_large_dma_error``, ``top_large_reneg_pinned``, ``top_large_session`` and ``top_large_e2e_plcw_loss``. In ``top_large_accept_heard`` the slowest marker lock at the hailing parameters came 1,793 symbols (seed 2) and 1,792 symbols (seed 3) into a burst, within the 1,824 symbols of the lead-in, as with seed 1. On the current RTL (commit ``b06b312``) ``top_large_reset`` passed with seeds 3 and 4, and ``top_large_e2e_duplex`` and ``top_large_cycle_slip`` with seeds 2 and 3, every SEQ frame delivered once each way. ``top_small_e2e_duplex`` failed with seed 2 on its stall limit of 6 M clocks, and seed 3 did not run. Both head frames were lost again after a go-back, so each sender held its window until its sender timeout of 9,056 us (4.35 M clocks), which came about 7.2 M clocks after the last delivery, and the run passes with the limit raised (6 of 6 SEQ frames each way). The link chapter allows that stall, so the limit of the test is too tight, as for the long forms of the small build below, and it has not been changed. ``top_small_session``, ``top_large_recovery`` (seeds 4 and 5), ``top_large_e2e_plcw_loss``, ``top_large_session``, ``top_large_session_controls``, ``top_large_commit_resume`` and ``top_large_random_init`` were not run with more seeds on the current RTL. ``top_large_recovery`` was run with seeds 2 and 3 before (see Targets), and ``top_large_errors`` with seed 4.
* ``top_large_random_init`` failed with seed 3 on commit ``2ca20c1``. Modem B had its transmitter on and outputs of both AXI ports active at the first clock edge, although ``rst_ni`` had been low since a quarter period before it, and every output was quiet from the second edge on. From a random start an internal reset that begins asserted has no falling edge, so the registers behind it take reset at the first clock edge and not at once, as they would in hardware. A reset that falls between two clock edges in mid-traffic is checked at the next edge by ``top_small_reset_ports``. The interface checks of quiet outputs in reset therefore skip the first clock edge of a run started with ``+random_start``, which only this test sets, and it passes with seeds 1 to 3. The first clock edge after a random start is not checked.
* Half-duplex sessions pass at the top level in both builds (``top_large_e2e_half_duplex``, ``top_small_e2e_half_duplex`` of ``make e2e-long``, seed 1). In the large build the session stays committed with one commit on each side, also with a recovery time of 300 us, so the earlier fall-backs to the hailing parameters were not seen again. Its sender timeout in force (1,618 us) is not much longer than a turn cycle of two bursts, so frames are resent across turns, which the receivers count as repeats and do not deliver. Each timeout was not traced.
* A window of exact zeros, which the testbench's cut of a channel delivers, finds no marker and reads no header (``make test T="dmp_zeros_qpsk dmp_zeros_dbpsk"``). The teardown tests check from ``PHY_IN_USE`` that a side that hears nothing for its recovery time moves to the hailing parameters within its session, and that a side whose session ends sooner keeps its parameters. With both directions cut, A and B moved 581 us and 602 us after the cut (``make test T=top_large_teardown_watchdog``, recovery time 600 us) and 873 us and 1,011 us (``make test T=top_small_teardown_watchdog``, 1,000 us). In the other teardown tests the session ends inside the recovery time, so no session has been ended by the host or by a read error after the move.
* In one run of ``top_large_teardown_retx`` with a recovery time of 600 us (seed 1, before the test's recovery time took effect), the responder also reached its retransmission limit in the session after the first teardown, a third session formed, and the scoreboard reported three SEQ frames from the responder acknowledged but never delivered. The likely cause is the scoreboard fault that also failed ``top_large_reset_each``. A SEQ frame completed as unconfirmed, or lost in a reset, is queued again as a copy with the same payload, and the scoreboard matched the delivery of the copy to the undelivered first frame, which left the copy acknowledged but never delivered. The scoreboard now closes those frames when the receiver's next session comes up, and a later delivery of the payload is matched to the copy. The same test with ``+recovery_us=6000`` taken out of its arguments, so that the shared 600 us applies, passes after the change (seed 1), but no third session formed in that run, so the reported case was not reproduced.
* A frame closed by that rule that the receiver still delivered, after its next session came up, would be counted for its copy. This is reported as a repeated delivery if the copy arrives too, but not if the copy was acknowledged without delivery.
* The counters tests aim their dropouts at the first block of a SEQ frame, which the testbench finds by taking the frame requests of ``mg_arq`` in order at each frame's first block on air. A frame request that ended before its first block went on air would move the aim to the next frame. The counters tests abort no frame.
* The bound that ends a hand-off which neither tracking nor the framer locks within 2,048 symbols covers every hand-off of ``mg_acq``. Its directed test (``phy_rx_handoff_bound``) reaches it only through carried hand-offs at 25 Msym/s in the large build, and not after a pull or in the small build.
* Marker lock holds the hand-off bound of ``mg_acq`` off for four lock windows at most. Tracking that has not locked within 4,096 symbols starts again from the last good frequency, or without one ends as at the bound of 2,048 symbols. This was first seen in ``top_large_e2e_max_frame``, before a carried hand-off at R = 1 waited for the gain to settle, when the tracking unit was loaded far off the carrier and failed four lock windows while the framer held marker lock. ``phy_rx_carrier_bound`` reaches the rule only without a last good frequency, at 25 Msym/s in the large build, where a hand-off 2.2 MHz off the carrier ended after 4,100 symbols and the FLL then pulled the carrier in (``make test T=phy_rx_carrier_bound``). The start again from the last good frequency is reached only in the unit testbench (``make test T=acq_pull_large``, both paths at R = 1 in the large build), and neither path has been run in the small build or below the hailing rate.
* The hail-bursts tests (``top_*_hail_bursts``, ``top_large_hail_bursts_detect``) count a burst as read when the decoder of the receiving modem delivers a control block at rate 1/2 whose words equal the sent ones, after the sent block has reached it, and fail when such a block comes early, when ``BLK_OK`` does not step for it or ``CTRL_BAD`` steps, or when their count differs from the framer's good control blocks. With an idle or a frame block in place of the control block (``ACQ_BURST_OPTIONS=--replace-control idle`` or ``frame``), ``top_large_hail_bursts_detect`` reads 0 of 4 bursts and fails, where the earlier check by ``BLK_OK`` alone passed with the frame block. In the small build ``BLK_OK`` steps twice in some bursts (seed 4, burst 3), the second time for an uncoded frame continuation block one block length after the burst's last idle block, so the receiver reads a block on the noise after a burst. Uncoded blocks have no syndrome, so such a block always counts in ``BLK_OK``. ``HDR_BAD`` steps in many bursts of both builds that are read.
* The floating-point model of acquisition (``dv/phy/mgphy/acquisition.py``) has no blanked input and no hand-off bounds of 2,048 and 4,096 symbols. It notes tracking lock only in its track state, and in the blind started state it starts the FLL again on a detection whatever the locks, where ``mg_acq`` keeps the pull under marker lock. Its acquisition figures (``make phy-model``) therefore say nothing of those paths.
* The buffer checks of ``mg_arq`` (``ack_only_sent``, ``free_only_held``, ``deliver_once``, ``buffer_not_doubled``, ``completion_once``, ``free_after_completion``, ``free_after_answer``) are proved unbounded at 3-bit sequence numbers and a window of 4 in the small build (``make formal``, task ``buffers``). ``buffer_not_lost`` is proved too. These are safety properties, so they show that a held buffer always has a place from which the unit frees it, not that the unit gets there. The simulations that bind the property module run the same checks as concurrent assertions (``make test T="formal_arq_progress formal_arq_props"``). They passed before the sender held a second EXP frame back while the first one's completion waits, so their traffic never met the case that ``lost_exp`` found.
* The frame store's ownership proofs run in the small build only. In the large build the induction of ``core_large`` ended undecided after 221 s at depth 2 and after 176 s at depth 3, and with range checks on the free-list entries added it had no answer within 600 s at depth 2. ``ownership_large`` had no answer within 600 s (``formal/mg_buf.sby``, outside ``make formal``).
* The testbench does not decode the air, so the rule that an EXP frame is never sent twice is checked through the counters and through delivery at most once. The channel cannot aim at control blocks, so ``top_*_e2e_control_hits`` hits random blocks until a receiver counts a failed control block.
* The aimed hits of ``top_*_e2e_duplex`` and ``top_*_cycle_slip`` find a SEQ frame on air from the sender's V(S) in ``ARQ_STATE`` and the block airtimes of the on-air format, not from the air itself. A hit aimed at continuation blocks falls where the transmitter's two codeword buffers and one control block ahead of the frame leave only the frame's own blocks, but a control block between two of them can still take it, and the decoder corrects a phase jump in the last part of a block. The cycle-slip tests then aim again at the next frame, up to three times, so the jump is in mid-codeword only in the blocks that were lost. The start block is aimed where it falls with the transmitter full, which is an estimate. The dropout cover counts a start block where a coded block failed its syndrome with no frame dropped and no bad control block, or where the aimed frame is missing at the settle time with no frame cut short. In the coded phase of ``top_large_e2e_duplex`` the start aim still lands on a continuation block or a control block, so the start bin is reached through the uncoded phase only. With seed 1 both ``top_*_e2e_duplex`` tests reach both bins.
* The aimed dropouts count a partial drop at the receiver as a hit on the SEQ frame aimed at, but that counter also counts EXP frames. In ``top_small_e2e_bpsk`` a dropout aimed at a frame from B was reported as a hit while B made no go-back and lost an EXP frame.
* The long runs ran in most part on the current RTL (commit ``b06b312``), seed 1, by name and in parallel on a shared machine. All 32 tests of ``make periphery`` ran: 31 passed and ``top_large_errors`` failed (see Failing tests). Of ``make reneg-long``, ``top_large_reneg_revert``, ``top_large_reneg_both`` and ``top_large_reneg_hold0`` passed, ``top_small_reneg_ladder`` failed (see Failing tests), and ``top_large_reneg_64`` was stopped after 1,693 s of wall time without an error, because its 77.6 M clocks need several hours of a free core. Of the 21 forms of ``make e2e-long``, 16 passed (``top_large_e2e_bpsk``, ``_dbpsk``, ``_dqpsk``, ``_half_duplex``, ``_control_hits``, ``_rx_wait``, ``_seq_wrap``, ``_max_frame`` and ``_one_loss``, and ``top_small_e2e_bpsk``, ``_dbpsk``, ``_dqpsk``, ``_half_duplex``, ``_plcw_loss``, ``_rx_wait`` and ``_seq_wrap``), ``top_small_e2e_control_hits`` failed (see Failing tests), and four were stopped unfinished without an error: ``top_large_e2e_rates`` and ``top_small_e2e_rates`` after 2,740 s, whose 26 M and 78 M clocks need more hours of a free core than were available, and ``top_small_e2e_max_frame`` and ``top_small_cycle_slip`` at 33.3 ms and 27.3 ms of simulated time. ``make e2e-hail`` did not run. On earlier RTL ``top_large_reneg_64`` passed on commit ``38baa32`` at a lead-in of 5,000 symbols (77.6 M clocks), and ``top_large_e2e_rates`` (seeds 1 and 2) and ``top_small_e2e_rates`` (seed 1) on commit ``7334807``, every SEQ frame delivered and no session ended. The small rates form keeps the retransmission limit of 8, which an uncoded frame of about 2 KB at 12 dB can reach. The 31 two-modem tests of ``make top`` were part of ``make test`` in the continuous-integration run of the current RTL, which passed. The turn tests run by name (``top_small_turn_plcw``, ``top_small_turn_plcw_leadin``, ``top_small_turn_plcw_hearing``, ``top_large_turn_frames_short_leadin``, ``top_small_turn_frames_short``) last passed on the RTL of commit ``7334807``, and ``top_small_turn_plcw`` also on the current RTL. Every long form of the small build but ``top_small_e2e_hail`` and ``top_small_e2e_rates`` stops on a stall shorter than the link chapter's bound (8.3 ms to 25 ms), so a stall that the link chapter allows can fail them.
* The window and EXP-priority checks of the link model check have not been seen to fail, because the testbench's host-side model reports no go-back-n state and never holds an EXP frame back.
* The encoder's codeword buffers are flip-flops that the transmit chapter names no path to, so the top-level tests upset only the frame store and the decoder's codeword buffers. The shared macro backdoor (``dv/link/mg_macro_backdoor.sv``) reads and writes 64 bits, so the periphery tests use a probe of their own for wider macros.
* The snapshot is checked against the channel only for the frequency (within 0.1 Rs of the carrier offset in lock). The specification gives no bound for the AGC gain, the timing loop, the equalizer taps or the equalized symbols.
* The top-level voted-register upsets reach every ``mg_tmr_reg`` whose instance path contains ``u_arq`` or ``u_mac``, through a testbench module bound into each copy (``dv/common/mg_tmr_upset.sv``). It deposits the inverted value 1 ps after a clock edge with a force that is released at once, and relies on the simulator keeping a released variable until its next write, which poppy does in ``common_tmr``. Verilator, which runs the unit tests for ``make coverage``, was tried with it on one 8-bit register outside the project, and ``make coverage`` has not been run since.
* The interrupt cover point ``periphery_irq_cover.bit_index`` has bins for bits 0 to 9 only. Bit 10 (``tmr_upset``) is raised, masked, enabled and cleared in ``top_*_voted`` and ``host_counters``, not in the interrupt tests.
* The first stage of the upset reporting (``u_tmr_gather`` in each module of ``mg_arq`` and ``mg_mac``) is not voted, so an upset in one of its 23 flip-flops adds a count to ``TMR_UPSET`` without a corrected upset, or loses the count of an upset corrected in the same clock. No test upsets those flip-flops.
* The points at which ``mg_mac`` takes its code rate controls in a session are checked through the renegotiation hold (``mac_unit`` case 25) and the pinned rate (``top_large_session_controls``). The thresholds and the hold of reports share that take in the RTL, but no test writes one of them and back between two reports, so a take of those fields alone that went wrong would not be seen. The two-modem test checks only the large build, and only a responder's enable and a caller's ``CFG_MODE`` bit 2.
* The single-upset tests on the synthesized netlists of ``mg_arq`` and ``mg_mac`` (``link_arq_netlist``, ``mac_unit_netlist``) synthesize their unit first and run by name, outside ``make test``. On commit ``fb66cfb`` both passed on the large-build netlists (375 s and 1,535 s of processor time). They were not run again on ``084b4bd``, whose RTL and synthesis settings are those of ``fb66cfb``.
* ``make coverage`` runs in CI on 60 of the 156 unit tests. Run alone on 2 job slots (``make coverage BUILD=build/cov JOBS=2``, commit ``ddd7293``) it covered 96.8% of the RTL's lines (7,383 of 7,629) and 96.0% of its branches (2,674 of 2,784), against a goal of 90% each, with 29 cover points of the test plan hit from the coverage files and none missed. That run had no logs of the simulator, so the points read from them were reported as not run. Over every unit test that runs under the coverage simulator, ``dv/coverage/pick_tests.py`` counts 96.9% of lines and 96.3% of branches from the same kind of files.
* Ninety-six unit tests are left out of the coverage run, and ``dv/coverage/exclusions.txt`` names each with its reason. Four cannot run under the coverage simulator. In ``link_buf``, ``link_buf_small`` and ``link_cs`` the macro backdoor's ref port is bound to a copy of the array under the coverage simulator, and ``link_arq_upset`` needs an upset in the release registers that this simulator's random stream never makes. The other 92 were left out to save time. ``dv/coverage/pick_tests.py`` chose the 60 runs that stay by a greedy cover by processor seconds over the coverage files of a full run (commit ``619485b``, with the acquisition tests, ``link_arq``, ``formal_arq_props`` and the transmit tests run again on the current RTL), keeping every test that the test plan names for a covergroup or cover property of a unit testbench. Of those left out, 69 hit nothing that the runs that stay miss, and 23 add 15 lines and 10 branches together, most of them receive-chain tests that took 129 to 547 s each. Every test left out still runs under the simulator in ``make test``. The cover points of the framing, frame store, acquisition and receive-chain tests are read from the logs of ``make test``. The acquisition, angle, marker-load and ``mac_unit`` tests failed under the coverage simulator through faults of their testbenches (two nonblocking writes of one signal in one time step, checks run past ``$finish``, and a code-rate model not restarted with a new session), and run there again.
* The cover points of the two-modem tests are read from the passing logs of ``make test`` or ``make top`` that are newer than the sources, and such a point is hit only when one test covers every bin, because the logs give no bins to merge. Where a point's tests are not all part of ``make test`` (the periphery, session-end, corner-case and renegotiation points of the long runs, and the points of the tests that run in ``make top``), ``make coverage`` in CI reports it as not run unless a test that ran hits it. ``recovery_cover.resumed`` is named for ``top_large_recovery`` alone, so CI now reports it as not run. How many of the 55 points that CI hit before are hit now was not known when this was written, because the 2-core run below had not ended. ``periphery_end_cover.cause`` (one end cause a test) and ``periphery_parity_cover.kind_by_pending`` (62.5% in ``top_large_parity_session``) cannot reach 100% in one run. ``session_cover.revert`` is reached by ``top_large_reneg_revert``, a long form of ``make reneg-long``, so CI reports it as not run, and ``reneg_cover.reverse_down_full`` is printed but not named in the plan, because no test fills the reverse window at a switch.
* The renegotiation tests read the frames in flight at a switch from ``ARQ_STATE`` when ``STATUS`` first shows the switching state, polled every 1,000 clocks. No frame moves while a side is switching, so the figure is the one at the switch. Their Es/N0 plan keeps every code at least 4 codes from its threshold by the ideal code round(4 (Es/N0 + 8)), and the receivers were seen to read 16 dB up to 7 codes low, so the thresholds sit on the side that such an error does not cross. The delivery gap bound (n switch deadlines and n + 2 sender timeouts in force for a gap across n commits) is loose, and ``top_large_reneg_64`` reaches an 8 ms round trip by adding 4 ms of silence to both channels after the bring-up, which the receivers take as one dropout. It requires the full window of 64 frames at the first switch down only. At the second switch down A held 63, because B's last PLCW before its own switch freed a place that A had no time to fill, which the link chapter allows. It offers an EXP frame from A every 667 us, a third of what BPSK at R = 2 carries with a PLCW at every frame boundary, because a heavier EXP load holds SEQ frames back as the EXP priority allows. ``top_large_reneg_64`` passed on the design with the PLCW floor but at the lead-in of 5,000 symbols (``make test T=top_large_reneg_64``, seed 1, 77.6 M clocks). ``top_large_reneg_both`` and ``top_large_reneg_hold0`` passed before the floor, on the design that sends a frame block after every control block.
* ``top_large_reneg_revert`` passes (``make test T=top_large_reneg_revert``, seed 1, 6.5 M clocks). The forward channel falls from 16 dB to 8 dB, and when A enters its switch its signal is cut for its switch deadline of 1,000 us and 208 us more. B, which had switched about 44 us earlier, and A each reverted to the committed parameters about 1,000 us after its own switch, as far as ``STATUS`` and ``PHY_IN_USE`` polled every 1,000 clocks show, and both showed the committed QPSK parameters when the cut ended. The next two renegotiations took the forward direction down to BPSK with R = 2 and committed, the session did not end, and the scoreboard found every SEQ frame delivered once and in order (65 from A, 26 from B). Seven of 25 EXP frames from A never arrived, which the EXP service allows. The test covers a switch that fails because one direction is silent. A switch that fails because the confirms are lost while both sides hear lead-ins, and a revert in the small build, are not tested at the top level. Until this test, the session cover took any switch that ended with the transmit parameters it had switched to for a commit, so a revert by a side whose transmit parameters the renegotiation left alone counted as a commit. It now compares both directions.
* ``CYCLE_SLIP`` counts changes of rotation at the marker, not decision steps, so a half-turn jump in QPSK counts once, and two jumps between the same two markers that cancel are not counted. The receive-chain and demapper slip tests inject quarter turns only (``phy_rx_slip_rate12``, ``phy_rx_slip_uncoded``, ``dmp_slip``), ``top_large_cycle_slip`` injects quarter and half turns in both directions of a session and expects each to count once, and the rule that a slip of the carrier loop is not counted again at the marker is tested in the demapper unit only (``dmp_slip_trk``), with a pulse of ``trk_slip_i`` from the testbench. A jump that makes a block header unreadable sends the framer to Search, where a found marker is not a marker check, so that slip is not counted. The top-level slip tests then accept a count of zero, which was seen once in the small build (a half turn at 4 Msym/s).
* The PLCW period in force has a floor of C(tx) R(tx) / 4 microseconds, about four blocks on air at the transmit parameters in use, so PLCWs from the timer alone take at most about one block in five at any symbol rate (``make test T=link_arq_plcw_period``). Because EXP frames go first at every frame boundary, an EXP load above what the link carries starves SEQ frames, as the EXP priority allows. ``top_small_reneg_ladder`` therefore offers EXP frames from A every 2,000,000 clocks and frames from B every 500,000 to 1,000,000 clocks, where the large-build tests use 100,000. With the floor and the lighter load it passed on the RTL of commit ``38baa32`` (``make test T=top_small_reneg_ladder``, seed 1): the longest SEQ delivery gap was 7,354 us from A and 3,920 us from B, and the first EXP frame from A came at most 2,733 us after a commit, against a bound of 9,342 us. On the current RTL it fails (see Failing tests), with SEQ gaps of at most 4,527 us and 3,920 us against a bound of 112,872 us. With the default EXP load it still fails: after the second commit down the first EXP frame came 2,240 us after both modems committed, against a bound of 1,426 us whose 1 ms airtime term does not follow the symbol rate, and A delivered no SEQ frame for 60.6 ms while its EXP frames went first. While no frames flow, the floor also slows the peer's Es/N0 reports at low rates (one every 70 ms at BPSK with R = 32 in the small build).
* ``make phy-long`` has not run whole on the current RTL (commit ``b06b312``). Its parts, the three 20-burst dropout tests, the two uncoded tests, ``make phy-model``, ``make phy-fer-model`` and the joins ran by name. The acquisition, survey and noise-lock parts ran before the stimulus generator drew a carrier phase and timing for each burst, which they do not use. The implementation-loss parts, the dropout tests and the uncoded tests ran after it. ``make phy-model`` stops at its first failing step, the survey at 25 Msym/s, so its survey at 1 Msym/s ran alone (``phy_acq.py --ratio 25 --survey --noise``: 552 of 553 markers, 6 false marker locks in 1,000 runs on noise, passed). ``phy_rx_lock_loss_long`` passes, but its first good block starts 1,188 symbols after the dropout in every burst. Block 7 begins about 116 symbols after the dropout and is lost in each, because the carried wait of 16 power blocks that follows the loss of carrier lock starts ``mg_trk`` over it and clears the marker lock found on it, so the figure moves only by whole blocks. That recovery time was given as 170 symbols on earlier RTL, which was not run again here.
* The long runs (``make phy-long``, ``make e2e-long``, ``make e2e-hail``, ``make reneg-long`` and ``make periphery``) are not part of CI. Their last results are the ones this list and the README give.

  An earlier run with seed 4 was reported to have B's scrub read a buffer not written since the test's mark 606 times in 137,000 clocks of an idle link. That count came from the macro access log, which does not tell scrub reads from DMA and transmit reads, and the run was not kept. By the frame store chapter the scrub visits every buffer that is queued, held or awaiting delivery, however long ago it was written, and starts it again at word 0 on each pass of the walk, so repeated reads of such a buffer are expected. The test now takes the scrub reads of B from the frame store's own grant in each receive attempt, prints them by buffer with the owner and whether the buffer was written since the mark, and fails on a read of a buffer that was not queued, held or awaiting delivery at its step, a word past ceil(len/8), a read out of order, or a buffer started again before the walk could have passed every other buffer. These checks have not been run against a planted fault. With seed 4 on the current design (``make test T=top_large_errors top_large_errors_SEEDS=4``) the scrub made 2,028 reads in the 302,127 clocks of the clean attempt and the wait for the double error, all in the three buffers written since the mark and awaiting delivery (1,251, 665 and 112 reads in 14, 5 and 1 passes), and none broke a rule. With seeds 1 and 2 the scrub made 1,278 and 1,452 reads (seed 1) and 1,788 and 1,059 reads (seed 2) in the two receive attempts, again all in buffers written since the mark, with no rule broken. The reported case was not reproduced. That run also showed that the fixed wait of 300,000 clocks in each attempt was shorter than three frames of up to 1,500 bytes with their control blocks (about 390,000 clocks), so two attempts ended with two of three frames accepted and nothing lost, and all five attempts failed. Each attempt now waits until three frames are accepted or a loss is counted, for up to 600,000 clocks. With that change seed 1 stalled in the later held-frame phase, for two reasons. The frame that met the double error was requested again at once after each abort, and its new send set the sending flag a few clocks after the last one ended, so the transfer of the buffer to ``OWN_REFETCH`` was refused 13,258 times over 252,000 clocks. The frame store now refuses ``BUF_OP_SEND_BEGIN`` for a buffer that has reported a double error under its present owner (see the frame store chapter). Then the fetched frame went out five times in 4 M clocks without being delivered, and the stall limit of 4 M clocks ended the test. That trace did not take B's CRCs per send. A trace of the design with the new rule (a monitor bound to ``mg_cs_tx`` and ``mg_cs_rx`` in a copy of the testbench, not kept) shows such losses to be bit errors of the uncoded channel at Es/N0 12 dB, and not a corrupted frame. The held frame of 2,032 bytes aborted at its double error, 75 sends were refused in the 377 clocks of the fetch, and four whole sends followed, one sender timeout apart, each with the same payload. B received the right CRC field in all four, computed a different CRC in each of the first three, and accepted the fourth. In that trace, frames of 500 to 1,000 bytes were lost at B in 6 of 14 receptions. With the new rule seed 1 passes (``make test T=top_large_errors``, 16.6 M clocks in 1,119 s). The run and the trace took the same course. The double flip was made at clock 11,364,442 in word 177 of buffer 35, the next whole send began 381 clocks after the abort, and the held-frame phase ended with the frame delivered once 2.6 M clocks after the flip. Channel losses leave this test with little margin. With seed 1 the receive phase needed four of its five attempts before three frames arrived without loss.
* ``make scenario`` sends the image in six slices (four uncoded and two at rate 4/5), each by EXP and by SEQ in a session of its own, as parallel jobs. SEQ delivery exactly once is checked over the whole image, but SEQ order and EXP frames going ahead of SEQ frames are checked within each slice, and the summed counter rows include six bring-ups. In the last ``.ci/run`` the six jobs took 689 s. On a machine shared with about 15 simulations they took 3,431 s, and the longest job (20.9 M clocks) finished 169 s inside its limit of 3,600 s, so a busier machine can fail it on time.
* ``make scenario-image`` sends the whole image in one session per code rate, as two jobs outside CI. It ran once, at commit ``e31332b`` with ``SIM_THREADS=1``, on a machine shared with other simulations (load average 25 to 75). While both jobs ran, the simulator fell back to slower modes (``tools/README.rst``) and reached 1,000 to 6,000 clocks per second. The rate 4/5 job passed in 3,789 s of wall time (1,805 s of processor time, 19.1 M clocks), and the uncoded job passed in 6,528 s (4,155 s of processor time, 56.6 M clocks), at up to 17,000 clocks per second once it ran alone. The wall-clock limit of each job (25,527 s) assumes 6,100 clocks per second, the slowest speed seen for a passing slice, so the uncoded job can fail on time on a machine as busy as this one.
* Each scenario job allows one SEQ frame from a modem to arrive ahead of that modem's last EXP frame (test plan). In ``make scenario-image`` the rate 4/5 job met this bound exactly in both directions, with one SEQ frame each way delivered within the first 1.1 M clocks of the transfer, and the uncoded job met it exactly from B to A. A second SEQ frame sent before the EXP frames, for example behind a first EXP fetch slower than a whole frame on air, would fail it. The six slices of ``make scenario`` carry the same check but have not been run with it.
* No drawn mutant is waived. M22 and M25, the two that were, count as equivalent on proofs that SymbiYosys runs on the mutated copy in ``make mutants`` (``dv/mutants/equiv/M22.sby``, ``M25.sby``), not on an eqy equivalence check. M22 writes all ones into the lock count of ``mg_trk_carrier`` at a start, and its proof shows that the value a start writes is never read before a hold or a load clears it. eqy with its sby strategy (depth 10) proved 149 of the unit's 150 partitions but not the lock count, because a partition cannot carry the rule that the two copies differ only while the loop is held. M25 adds a pass for edge number 103 to the sign read of ``mg_ldd_front``, and its proof shows, with the sequencer ``mg_ldd_ctrl`` feeding the front end and every other input free, that an active pass holds only edges below 103. eqy with its sat strategy (depth 5) on ``mg_ldd_front`` did not finish partitioning within 15 minutes, and its cut at the issue registers would leave the edge number free. That a value never read, or a loop pass that never matches, leaves the outputs unchanged was checked by reading the RTL, not by a tool.
* ``make ci`` misses its time aim of 80 minutes on 2 cores (90 at most), which has not been met in any run. On 8 cores a ``.ci/run`` of commit ``985bfd0`` from a fresh clone with an empty ``HOME``, on an otherwise idle machine, passed in 1,677 s, inside the 30-minute aim, and one on 3 cores (``taskset -c 5-7``) of commit ``95f7884``, beside layouts on the other 5, passed in 3,739 s. CI now runs 25 two-modem tests (about 1,050 s of processor time by ``.ci/job_seconds.txt``) besides the scenario slices, the other 31 run with ``make top``, and the coverage step runs 60 unit tests on 24 models. A 2-core ``.ci/run`` of commit ``ddd7293`` from a fresh clone (``taskset -c 6,7 env HOME= .ci/run``, from 17:55 UTC, other simulations on the machine, some not pinned to their cores) was stopped unfinished after 100 minutes, when the shell that ran it ended. After 86 minutes the coverage step had ended (1,244 s of processor time for the models and 879 s for the runs, 2,565 s of wall time), with lint, elab, the TMR checks, 25 unit tests, 2 proofs and three scenario slices (1,541 s, 2,008 s and 2,046 s of processor time), and nothing had failed. At that rate the six slices need about 10,000 s of processor time, 83 minutes of 2 cores on their own, so the 2-core aims cannot be met while the slices run in CI as they are. The jobs not yet ended needed about 6,800 s more by ``.ci/job_seconds.txt``, which puts the run near 140 minutes on 2 cores, past the two hours at which CI stops a run (an estimate). A fourth slice passed after 1,755 s before the run was stopped. On two free cores of an earlier run five slices took 765 to 1,421 s each, so a quiet 2-core machine would need less, but no complete 2-core run has been made.
* A two-modem bring-up takes about 0.9 M clocks in the large build, of which the caller's silent recovery time before its first hail is 0.29 M, and 94 to 158 s on a free core, and every two-modem test and scenario slice has its own. In the three uncoded scenario slices that ended, the transfer itself took 9.5 to 19.8 M clocks, because about two frames in three are lost at 12 dB and go-back-n resends them. The coverage run of ``formal_arq_props`` takes 218 s of processor time under the coverage simulator against 9 s under the simulator of ``make test``.
* ``make job-seconds`` records the processor seconds of each test and coverage model and run, the wall-clock seconds of each proof, of the deliberate faults and of the mutants, and drops the entries of jobs that no longer exist. ``.ci/job_seconds.txt`` was written from the unfinished 2-core run above where its jobs had ended, and keeps the older entries of the rest. Its coverage models took 0.9 to 10.6 times the processor time of the older entries, which appear to come from a run whose compile cache was already warm.
* The simulator's threads burn no processor time on busy cores (``tools/README.rst``), so they were left at their default. A compile cache shared between tests would save a few processor minutes at most, so each test keeps its own. The yices engine of ``mg_arq.lead_rx_wrap`` was run beside bitwuzla and boolector on the shared machine. It passed in 502 s of wall time (179 s of processor time), close to the limit below, while the other two were behind it after five minutes and were stopped, so it stays.
* Every formal proof has a wall-clock limit of 600 s. In ``make formal JOBS=4`` on the shared machine (load average about 24) ``mg_arq.lead_rx_wrap`` reached that limit, and ``mg_arq.lead_rx_bounded`` passed after 593 s, while the eleven proofs together took 448 s of processor time. On a busy or small CI machine a proof can therefore fail on time, not on a fault.
* The acquisition row of the test plan names ``tb_mg_rxchain.marker_lock_within_limit``, which the receive-chain testbench does not declare yet. Until it does, ``make coverage`` reports it missed and fails.
* ``make coverage-top`` does not yet give the coverage of the two-modem tests, because its session tests do not finish under the coverage simulator. It was run once (``make coverage-top BUILD=build/cov JOBS=2`` with ``T`` set to the 37 two-modem tests of ``make test``) on the shared machine at a load average of about 30. The large build's model was built in 974 s (557 s to verilate, 417 s to compile and link at ``-O0`` on two job slots). The small build's model did not build, because Verilator found no bound ``mg_tmr_upset`` from the method of the class in ``mg_top_tmr_probe`` that called it by a hierarchical name. The probe now finds each upset injector by its instance path, ``top_large_voted`` and ``top_small_voted`` pass under poppy with it, and the small build's model was then built in 1,105 s (692 s and 413 s) by ``make coverage-run-top_small_registers``. ``top_large_hail_reply`` reached its limit of 1,800 s after 13 minutes of processor time (poppy runs the whole test in 125 s), and ``top_large_session`` was stopped after 27 minutes. The remaining large-build tests were then not started, because at that rate none would finish within its limit, except ``top_large_fetch_error`` (passed in 535 s) and ``top_large_parity``, which were run by their ``coverage-run-NAME`` targets. ``top_small_session``, ``top_small_e2e_duplex``, ``top_small_irq`` and ``top_small_reset_ports`` were not run with the rebuilt model. Sixteen tests passed: the model tests, the self-tests, ``top_regs_header``, both ``registers`` tests and ``top_large_fetch_error``. ``make coverage-report`` over the 37 tests gives 52.0% of the RTL's lines (3,860 of 7,427) and 48.7% of its branches (1,309 of 2,690), with ``mg_modem``'s own 10 lines and 4 branches all hit. Of the test plan's 76 cover points, ``periphery_ring_cover.cause`` was hit in the coverage run, ``periphery_voted_cover.unit`` was read from the poppy logs of the two ``voted`` tests, none was missed and 74 were not run. The unit tests were not part of this run, so these figures are not merged with those of ``make coverage``.
* ``top_large_parity`` fails under the coverage simulator and passes under poppy. Under Verilator A's upset of a live configuration bit is handled, and then B's parity upset of register 0x068 leaves ``PARITY`` unchanged, so the test stops. ``mg_top_cfg_probe`` deposits each upset by a force released in the same step, which Verilator may not keep. The cause was not traced.
* In half duplex a side takes the turn as soon as it reads the turn word and starts its lead-in, while the holder still sends the two blocks after the turn word. A radio that cannot hear while it transmits then misses that part of the peer's lead-in, so on such a channel the lead-in must cover the acquisition time plus this overlap, as the Bursts and turns section says. The turn tests measured an overlap of up to 536 symbols in a large-build session at 25 Msym/s and 1,145 symbols at its hailing parameters (``top_large_turn_frames``), and up to 575 symbols in a small-build session at 4 Msym/s and 1,184 symbols at its hailing parameters (``top_small_turn_plcw``). On the deafening channel of the turn tests, with the acquisition unit leaving every state but its search while the converter input is blanked, ``top_large_turn_frames_short`` (``make top``), ``top_large_turn_frames_short_leadin``, ``top_small_turn_frames_short``, ``top_small_turn_plcw`` (lead-in 1,500 symbols) and ``top_small_turn_plcw_leadin`` (lead-in 2,500 symbols) pass (seed 1, all but the first by name). In ``top_large_turn_frames_short`` and ``top_small_turn_frames_short`` each side sent each of its frames once. ``top_small_turn_plcw_leadin`` needs a switch deadline of 4,400 us instead of the 3,000 us of the other small-build tests, because after a switch the caller confirms only once it has heard the responder, who waits to hear the caller, so the deadline must hold three lead-ins and the blocks between them. The link chapter gives no rule for that exchange. A taker that waits two block times of the holder before its burst would remove the overlap. It was tried and left out, because it broke the timing assumptions of ``mac_unit`` and ``top_small_e2e_half_duplex``.
* The acquisition time at 1 MHz and 200 ppm has been measured in the large build only (``make phy-long``), and the silence that a receiver needs before a burst has been measured in neither build, so the lead-in paragraph of the link chapter gives no figure for them.

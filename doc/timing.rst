Timing
======

The modem runs on one clock, ``clk_i``, at 480 MHz (2,083 ps). You synthesize
both builds at the ASAP7 slow corner with ``make synth``, which writes each
build to ``build/synth/<build>/mg_modem/`` (see ``syn/README.rst``).
Synthesis builds every path for 95 % of the period (1,979 ps), and the
constraints, the checks of ``make synth`` and the slacks that they read stay
at the full 2,083 ps. The figure that decides is the worst setup slack by the
layout estimate, the row ``worst slack, estimate`` of ``report.txt``. It
times the netlist with the wires, buffers and clock tree that layout will
add. The netlist slack beside it takes an ideal clock and unbuffered nets, so
it is negative wherever a wide net still waits for its buffers.

The constraints are those of ``syn/mg_modem.sdc``. The clock is not relaxed,
and the only timing exception is the cut from the reset port to the two
flip-flops of the reset synchronizer. Every asynchronous clear behind the
synchronizer is timed for recovery and removal, and ``make synth`` reports
both (see Reset release below).

Results
-------

Both builds of the current RTL (commit ``b06b312``) meet the clock by the
layout estimate, and ``make synth`` passes (commit ``084b4bd``, from a clean
clone with an empty ``HOME``, whose netlists are those of commit ``fb66cfb``
byte for byte). The large build has 86 ps to
spare, on a path from ``u_cs.u_tx.ctrl_fed_q[0]`` into the CRC that the
transmitter of ``mg_cs`` keeps for control blocks
(``u_cs.u_tx.u_ctrl_crc.state_q[19]``). The small build has 69 ps to spare,
on a path in the marker search of ``mg_dmp`` from the square of a symbol
that leaves the window (``u_dmp.u_search.u_old_re_sq.p_o[2]``) into its
energy (``u_dmp.u_search.energy_old_q[32]``). Each path lies inside one
unit. The release of the reset meets recovery and removal in both builds
(see Reset release below).

The first two rows of the table are the current flow. The others are
history, synthesized at the full period on the current and on earlier RTL,
all by ``make synth`` except the rows of ``619485b``, which come from its
synthesis step run one build at a time (``make synth-run-small.mg_modem`` for
the small build).

.. list-table:: Full design, ``make synth``
   :header-rows: 1

   * - Build
     - RTL
     - Built for
     - Estimate slack
     - Netlist slack
     - Cells
     - Registers
     - Macros
   * - large
     - ``b06b312``
     - 1,979 ps
     - 86 ps
     - -148 ps
     - 760,009
     - 162,086
     - 45
   * - small
     - ``b06b312``
     - 1,979 ps
     - 69 ps
     - -147 ps
     - 661,249
     - 147,832
     - 10
   * - large
     - ``2ca20c1``
     - 2,083 ps
     - 18 ps
     - -452 ps
     - 769,082
     - 161,558
     - 45
   * - large
     - ``caf8dbd``
     - 2,083 ps
     - 35 ps
     - -358 ps
     - 768,546
     - 161,562
     - 45
   * - large
     - ``96425c6``
     - 2,083 ps
     - 17 ps
     - -252 ps
     - 769,683
     - 161,657
     - 45
   * - large
     - ``c8cf99c``
     - 2,083 ps
     - -19 ps
     - -242 ps
     - 771,236
     - 161,660
     - 45
   * - large
     - ``9c42884``
     - 2,083 ps
     - 51 ps
     - -338 ps
     - 769,134
     - 162,023
     - 45
   * - large
     - ``7334807``
     - 2,083 ps
     - -145 ps
     - -235 ps
     - 768,656
     - 162,085
     - 45
   * - large
     - ``619485b``
     - 2,083 ps
     - -103 ps
     - -371 ps
     - 769,402
     - 162,085
     - 45
   * - large
     - ``b06b312``
     - 2,083 ps
     - -72 ps
     - -207 ps
     - 765,987
     - 162,087
     - 45
   * - small
     - ``2ca20c1``
     - 2,083 ps
     - -125 ps
     - -266 ps
     - 662,197
     - 147,311
     - 10
   * - small
     - ``caf8dbd``
     - 2,083 ps
     - -73 ps
     - -356 ps
     - 663,239
     - 147,376
     - 10
   * - small
     - ``96425c6``
     - 2,083 ps
     - -12 ps
     - -313 ps
     - 663,905
     - 147,408
     - 10
   * - small
     - ``c8cf99c``
     - 2,083 ps
     - -75 ps
     - -186 ps
     - 664,016
     - 147,413
     - 10
   * - small
     - ``9c42884``
     - 2,083 ps
     - 10 ps
     - -268 ps
     - 663,016
     - 147,769
     - 10
   * - small
     - ``7334807``
     - 2,083 ps
     - -49 ps
     - -350 ps
     - 664,764
     - 147,831
     - 10
   * - small
     - ``619485b``
     - 2,083 ps
     - -5 ps
     - -163 ps
     - 664,080
     - 147,831
     - 10
   * - small
     - ``b06b312``
     - 2,083 ps
     - -87 ps
     - -256 ps
     - 664,129
     - 147,833
     - 10

Synthesis trades any time that its own estimate of a path leaves for area,
so every path ends just fast enough by that estimate. The timing of the
whole design, with the longer wires of its die, then finds less time on
such paths. Built for the full period, the current RTL had its latest paths
at 23 ps to 34 ps by the estimate of each path, while the whole design
missed the clock in both builds, in the large build from
``u_trk.u_carrier.waiting_q`` to ``u_trk.u_carrier.freq_q[31]`` and in the
small build from ``u_cs.u_tx.pf_head_q[0]`` to
``u_cs.u_tx.u_crc.state_q[19]``. The loss falls on paths that move with
changes far from them. From ``619485b`` to ``b06b312`` only one register of
``mg_acq`` changed, and the estimate moved by 31 ps (large) and 82 ps
(small), to latest paths in ``mg_trk`` and ``mg_cs``, which had not changed.
Over the history rows it moved by up to 200 ps. Building for 1,979 ps keeps
104 ps of the period for that loss wherever it falls. Synthesis gives the
same netlist from the same sources and settings, and the runs of ``2ca20c1``
and ``9c42884`` each gave the same figures twice.

Three other settings were tried on the current RTL, by ``make synth`` once
each, and not taken. Another draw of the gate order, built for the same
1,979 ps, moved the estimate by 16 ps (large) and 30 ps (small), so a single
run can move that far with no change to the design. The higher synthesis
effort, built for the full period, met the clock only just in the large
build and missed it in the small build. A die margin, which keeps up to 10 %
of the period free as the wires across the die grow, met the clock in both
builds with less to spare than the current flow. ``tools/README.rst`` names
the settings.

.. list-table:: Settings tried on ``b06b312``, ``make synth``
   :header-rows: 1

   * - Setting
     - Build
     - Estimate slack
     - Netlist slack
     - Cells
   * - built for 1,979 ps, another gate order
     - large
     - 102 ps
     - -209 ps
     - 760,637
   * - built for 1,979 ps, another gate order
     - small
     - 99 ps
     - -290 ps
     - 662,434
   * - higher effort, built for 2,083 ps
     - large
     - 2 ps
     - -330 ps
     - 755,917
   * - higher effort, built for 2,083 ps
     - small
     - -33 ps
     - -321 ps
     - 650,271
   * - die margin, built for 2,083 ps
     - large
     - 11 ps
     - -11 ps
     - 769,148
   * - die margin, built for 2,083 ps
     - small
     - 53 ps
     - -144 ps
     - 666,883

With two jobs of two threads on the shared machine, ``make synth`` took
about 7 minutes for both builds, against about 4 minutes when built for the
full period.

The unit layouts in this document come from ``make pnr`` on commit
``084b4bd``, in which every unit was synthesized alone for 1,979 ps
(``syn/README.rst``). Only the routed endpoints of the runs of ``2ca20c1``
and ``caf8dbd`` (see Worst netlist endpoints) come from older layouts.

Reset release
-------------

``mg_rst_sync`` in ``mg_modem`` asserts the reset at once and releases it two
clock edges after ``rst_ni`` rises. In the synthesized netlist of
``619485b`` its second flip-flop drives, through one inverter, the
asynchronous clears of 41,882 flip-flops and the presets of 646 in the large
build (29,102 and 642 in the small build), and the three ready outputs of
the register port. The release
must reach each clear after the removal time that follows one clock edge and
before the recovery time that precedes the next.

``make synth`` times this net after synthesis. The netlist leaves it
unbuffered, so the router's repair first gives every net buffers for load and
slew, with no cell placed and wires from the wire load model. The worst
recovery path is then timed with the slow-corner cells (``WC``) and the worst
removal path with the fast-corner cells (``BC``), both with an ideal clock.
The figures below are from the current runs of ``make synth`` (see Results).
Both slacks are the same as in the runs built for the full period.

.. list-table:: Reset release, ``make synth`` on commit ``084b4bd`` (RTL of ``b06b312``)
   :header-rows: 1

   * - Build
     - Recovery slack, ``WC``
     - Latest clear
     - Removal slack, ``BC``
     - Earliest clear
     - Cells added by the repair
   * - large
     - 1,768 ps
     - ``u_host.u_cfg.g_reg[12].live_par_q`` (preset)
     - 92 ps
     - ``tick_count_q[1]``
     - 4,353
   * - small
     - 1,777 ps
     - ``u_host.u_cfg.g_reg[17].shadow_par_q`` (preset)
     - 99 ps
     - ``tick_count_q[0]``
     - 3,657

Both builds meet both checks. In the run of ``c8cf99c`` the large build's latest release passed
the inverter and four buffers and arrived 296 ps after the clock edge, so
recovery has most of the period to spare. The earliest arrived 116 ps after
the edge at the fast corner, through the inverter and three buffers, against
a removal time of 22 ps. Removal is the closer check, and these figures leave
out what decides it in silicon: the skew of the clock tree, which takes its
removal slack from a clear that the synchronizer reaches early, and the wire
of a reset tree that spans the die.
They come from the netlist of the whole design, which has not been laid out
as one block. In the layout of a unit the reset port stands for the
synchronizer, and ``make pnr`` times recovery and removal there with the
routed clock and reset trees (``syn/README.rst``).

Worst paths
-----------

``report.txt`` lists the ten latest paths of the top by the layout estimate
(four between registers, four to outputs and two from inputs). In the run of
the RTL of commit ``0c5a609`` the four rows between registers were border
rows between voted copies (see below): bits 88 to 91 of
``u_arq.u_xfer.u_request`` from copy 1 to copy 0 at 19 and 20 ps in the
large build, and bits 44, 45, 46 and 51 of ``u_arq.u_rx.u_release`` from
copy 1 to copy 0 at 16 ps in the small build.
The output rows started at 426 ps (large) and 405 ps (small), and the input
rows at 1,195 ps.

In the current run (``b06b312``) no register row is a border row. In the
large build they end in the step search of ``mg_acq`` (``u_acq.entry_q[0]``
to ``u_acq.u_step.best_freq_q[31]``, 29 ps), in the reference phase of the
carrier loop (``u_trk.u_carrier.ref_q[0]`` to ``ref_q[31]`` and
``ref_q[30]``, 36 ps and 38 ps) and in a product of the marker search
(``u_dmp.u_search.pair_add_q[11]`` to ``prod_re_q[1][11][16]``, 50 ps). In
the small build two run from the decoder's output beat into the receive CRC
of ``mg_cs`` (``u_ldd.u_output.beat_q[0]`` to ``u_cs.u_rx.u_crc.state_q[18]``
and ``state_q[5]``, 8 ps and 11 ps), one from
``u_trk.u_refine.modulation_q[0]`` into ``u_dmp.u_carrier.half_span_q[31]``
(10 ps), which cross units, and one through the reference phase of the
carrier loop (10 ps). The output rows start at 450 ps (large) and 437 ps
(small), and the input rows at 1,118 ps and 1,106 ps.

These rows come from the estimate of each path, which synthesis takes
against the period it builds for, and ``estimate.txt`` gives the time that
this leaves unused, about 91 ps in both builds. Their slack therefore reads
about 91 ps lower than against the full period. The list need not hold the
path that the row ``worst slack, estimate`` names, and in the current run it
does not in either build. Read the row and the path that it names.

Worst netlist endpoints
-----------------------

``report.txt`` also lists the ten worst endpoints of each netlist with an
ideal clock and unbuffered nets. In the runs of ``2ca20c1`` and ``caf8dbd``
each was timed again in the routed layout of its unit at the slow corner
with ``syn/endpoints.tcl``, run on the unit as ``make timing-endpoints`` runs
it, because the target stops when any unit of the list has no finished
layout. The layouts were made on the RTL of the tables from netlists built
for the full period, by ``make pnr`` narrowed to the unit (as in
``make pnr PNR_BUILDS=large PNR_TOPS=mg_dfe``, and with
``PNR_BUILDS=small`` for ``mg_trk``). The unit was synthesized alone for its
layout, so the gates of the routed path differ from those of the top netlist
and only the registers match. The estimate gives its slack for the latest
path of the design only, so the column gives the bound that this puts on
every other path. ``mg_dmp`` synthesizes to the same netlist in both builds,
so its large-build layout stands for the small build, and the search
multipliers of the endpoints of the run of ``2ca20c1`` are unchanged in it.
In a unit layout the latest path to an endpoint often starts at an input of
the unit, which has the unit budget of 417 ps, so the routed figure is at
most the slack of the register path of the top netlist.

.. list-table:: Large build, RTL of commit ``2ca20c1``
   :header-rows: 1

   * - Endpoint
     - Netlist slack
     - Estimate
     - Routed slack
     - Unit layout
     - Verdict
     - Fix
   * - ``u_dfe.u_agc.u_power_mult.high_q[22]``
     - -452 ps
     - 18 ps or more
     - 36 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[23]``
     - -397 ps
     - 18 ps or more
     - 76 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[21]``
     - -385 ps
     - 18 ps or more
     - 132 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.low_q[22]``
     - -358 ps
     - 18 ps or more
     - 224 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[20]``
     - -307 ps
     - 18 ps or more
     - 178 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[19]``
     - -283 ps
     - 18 ps or more
     - 230 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_matched.g_rail[1].g_slot[0].u_mult.high_q[22]``
     - -279 ps
     - 18 ps or more
     - 402 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.low_q[23]``
     - -274 ps
     - 18 ps or more
     - 260 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_matched.g_rail[0].g_slot[0].u_mult.high_q[22]``
     - -269 ps
     - 18 ps or more
     - 402 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.low_q[21]``
     - -264 ps
     - 18 ps or more
     - 297 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed

.. list-table:: Small build, RTL of commit ``2ca20c1``
   :header-rows: 1

   * - Endpoint
     - Netlist slack
     - Estimate
     - Routed slack
     - Unit layout
     - Verdict
     - Fix
   * - ``u_trk.u_engine.u_mul_a.ii_hi_q[25]``
     - -266 ps
     - -125 ps or more
     - 274 ps
     - ``mg_trk``, small build
     - net that layout buffers
     - none needed
   * - ``u_trk.u_engine.u_mul_a.ri_hi_q[25]``
     - -250 ps
     - -125 ps or more
     - 248 ps
     - ``mg_trk``, small build
     - net that layout buffers
     - none needed
   * - ``u_trk.u_engine.u_mul_a.ri_hi_q[26]``
     - -226 ps
     - -125 ps or more
     - 313 ps
     - ``mg_trk``, small build
     - net that layout buffers
     - none needed
   * - ``u_trk.u_engine.u_mul_a.rr_hi_q[25]``
     - -195 ps
     - -125 ps or more
     - 291 ps
     - ``mg_trk``, small build
     - net that layout buffers
     - none needed
   * - ``u_trk.u_engine.u_mul_a.ii_hi_q[26]``
     - -184 ps
     - -125 ps or more
     - 340 ps
     - ``mg_trk``, small build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.u_im_sin.low_q[22]``
     - -183 ps
     - -125 ps or more
     - 82 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.u_re_sin.low_q[22]``
     - -180 ps
     - -125 ps or more
     - 77 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_trk.u_engine.u_mul_a.ri_hi_q[24]``
     - -177 ps
     - -125 ps or more
     - 321 ps
     - ``mg_trk``, small build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.u_im_cos.low_q[22]``
     - -175 ps
     - -125 ps or more
     - 85 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.u_im_sin.low_q[23]``
     - -173 ps
     - -125 ps or more
     - 87 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed

.. list-table:: Large build, RTL of commit ``caf8dbd``
   :header-rows: 1

   * - Endpoint
     - Netlist slack
     - Estimate
     - Routed slack
     - Unit layout
     - Verdict
     - Fix
   * - ``u_dfe.u_agc.u_power_mult.high_q[22]``
     - -358 ps
     - 35 ps or more
     - 36 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[23]``
     - -343 ps
     - 35 ps or more
     - 76 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[21]``
     - -334 ps
     - 35 ps or more
     - 132 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.low_q[22]``
     - -304 ps
     - 35 ps or more
     - 224 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.high_q[20]``
     - -251 ps
     - 35 ps or more
     - 178 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.low_q[23]``
     - -219 ps
     - 35 ps or more
     - 260 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_dfe.u_agc.u_power_mult.low_q[21]``
     - -209 ps
     - 35 ps or more
     - 297 ps
     - ``mg_dfe``, large build
     - net that layout buffers
     - none needed
   * - ``u_cs.u_rx.u_crc.state_q[17]``
     - -208 ps
     - 35 ps or more
     - 304 ps
     - ``mg_cs``, large build
     - net that layout buffers
     - none needed
   * - ``u_cs.u_rx.u_crc.state_q[6]``
     - -200 ps
     - 35 ps or more
     - 297 ps
     - ``mg_cs``, large build
     - net that layout buffers
     - none needed
   * - ``u_cs.u_rx.u_crc.state_q[23]``
     - -184 ps
     - 35 ps or more
     - 311 ps
     - ``mg_cs``, large build
     - net that layout buffers
     - none needed

.. list-table:: Small build, RTL of commit ``caf8dbd``
   :header-rows: 1

   * - Endpoint
     - Netlist slack
     - Estimate
     - Routed slack
     - Unit layout
     - Verdict
     - Fix
   * - ``u_dmp.u_search.prod_re_q[2][5][16]``
     - -356 ps
     - -73 ps or more
     - 346 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_re_q[2][5][15]``
     - -331 ps
     - -73 ps or more
     - 385 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_im_q[0][5][16]``
     - -329 ps
     - -73 ps or more
     - 365 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_re_q[2][5][17]``
     - -327 ps
     - -73 ps or more
     - 360 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_re_q[0][5][16]``
     - -304 ps
     - -73 ps or more
     - 360 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_re_q[0][5][17]``
     - -303 ps
     - -73 ps or more
     - 386 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_im_q[0][5][17]``
     - -278 ps
     - -73 ps or more
     - 376 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_im_q[2][5][16]``
     - -276 ps
     - -73 ps or more
     - 395 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_im_q[2][5][17]``
     - -257 ps
     - -73 ps or more
     - 409 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed
   * - ``u_dmp.u_search.prod_im_q[0][5][15]``
     - -251 ps
     - -73 ps or more
     - 399 ps
     - ``mg_dmp``, large build
     - net that layout buffers
     - none needed

Every endpoint of the four tables meets the clock once routed, the closest
with 36 ps (``u_dfe.u_agc.u_power_mult.high_q[22]``). The latest path to each
of them in the netlist drives a net with a fan-out of 31 to 142 that has no
buffer yet, and the cells that drive such nets take 430 to 820 ps of the
path. None of them is deep logic, so none was changed. In the ``mg_dfe``
paths the step register of the AGC (``u_dfe.u_agc.step_q``) drives 33 loads
and the inverter after it 28, and these two cells alone take 567 ps. In the
small build of ``caf8dbd`` the step register of the marker search
(``u_dmp.u_search.step_q[0]``) drives 142 loads. The paths into
``u_cs.u_rx.u_crc`` start in ``mg_ldd`` at ``u_ldd.u_output.beat_q[1]`` and
cross into ``mg_cs``, so a unit layout times them from its input port with
the unit budget of 417 ps, not as one path.

The worst endpoints of the current netlists (commit ``b06b312``) lie at
-148 ps to -107 ps in the large build. Two are in the halfband multipliers
of ``mg_dfe`` (``u_dfe.u_halfband``), three in the CRC of the control blocks
of ``mg_cs`` behind ``u_cs.u_tx.ctrl_fed_q[1]``, one in the carrier frequency
register of ``mg_trk`` (``u_trk.u_carrier.freq_q[31]``, behind
``u_trk.u_carrier.ready_q``), one in a multiplier of the lag correlator of
the carrier estimate in ``mg_dmp`` (``u_dmp.u_carrier.u_lag``), and three in
the free list of ``mg_buf`` (``u_buf.u_free_list``) behind
``u_cs.u_rx.state_q[2]``, on paths that cross from ``mg_cs``. In the small
build they lie at -147 ps to -94 ps. Two are in the mixer multiplier of
``mg_dfe`` (``u_dfe.u_mixer.u_mult``), five in the multipliers of the
tracking engine (``u_trk.u_engine.u_mul_a`` and ``u_mul_b``) and one in the
interpolator (``u_trk.u_farrow``) of ``mg_trk``, one in the gain multiplier
of the transmit upconverter (``u_tx.u_upconv.u_mul_gain``) and one in the
rotator of ``mg_dmp`` (``u_dmp.u_turn``). None of these endpoints has been
timed in routed units, and ``make timing-endpoints`` was not run.

The front end of the decoder (``u_ldd.u_front.pass_mag_o``) filled five of
the ten small-build rows in the run of commit ``0c5a609``, where the ten
large-build endpoints were ``u_ldd.u_ctrl.credit_q``, ``rd_ptr_q`` and
``wb_left_q`` of ``mg_ldd``, behind one unbuffered net with a fan-out of 27.
Those ten met the clock with 617 ps or more in the routed large-build
``mg_ldd``. The front end has not been pipelined. It remains deep logic of
39 cells, which the estimate of each path put at 30 ps to 65 ps in the runs
built for the full period, and it is in neither list of the current run. It
meets the clock in the routed small-build ``mg_ldd``, whose worst setup slack
at ``WC`` is 261 ps (``make pnr`` on commit ``084b4bd``, ``syn/README.rst``).

Paths between voted copies
--------------------------

Each copy of a voted register (``mg_tmr_copy``) is kept as a module of its
own, so that the three copies survive synthesis, and synthesis times it apart
from the top against border times that it guesses. The top lists the wire
from ``value_o`` of one copy to ``peer_a_i`` or ``peer_b_i`` of another,
marked ``(border)`` in ``report.txt``, and the figure of such a row runs
between two guessed border times. In silicon the wire is part of a
register-to-register path: the flip-flop of one copy, the wire, the voter and
the enable multiplexer of the next copy, and that copy's flip-flop. In the
synthesis run of the layouts below, the four register rows of ``mg_arq`` were
such rows, from copy 2 to copy 1 of ``u_edge``, at -10 ps to 3 ps.

``make timing-voted`` times these paths in the routed layouts of ``mg_arq``
and ``mg_mac`` at the slow corner (see ``syn/README.rst``). Every voted
register has its enable tied high, and each copy keeps the tie cell, so the
voter's output never reaches the flip-flop and the timer drops the path. As
laid out, the latest paths from the two other copies into a copy run through
the vote of the whole register and the next-state logic. With every tie cell
of the enables inverted by case analysis, the voter paths are timed instead,
and each starts at the same bit of a peer copy. The search for a copy's tie
cell passes over the buffers that layout adds for hold, because a bit whose
next value comes straight from an input port can have several of them
between the voter and the flip-flop. Both sets meet the clock in both builds
(``make timing-voted`` on the layouts of ``make pnr`` on commit ``084b4bd``,
the rows of ``mg_arq`` and ``mg_mac`` in the results table of
``syn/README.rst``).

.. list-table:: Setup slack at ``WC``, ``make timing-voted``
   :header-rows: 1

   * - Build
     - Unit
     - Copy bits
     - Latest peer path as laid out
     - Latest voter path
     - Enable pins inverted
   * - large
     - ``mg_arq``
     - 14,343
     - 553 ps, ``u_tx.u_state`` copy 1 bit 119 to copy 2 bit 121
     - 1,503 ps, ``u_edge`` copy 0 bit 118 to copy 1 bit 118
     - 28,701
   * - large
     - ``mg_mac``
     - 4,722
     - 512 ps, ``u_words.u_airtime`` copy 0 bit 70 to copy 1 bit 44
     - 1,653 ps, ``u_ladder.u_state`` copy 0 bit 50 to copy 1 bit 50
     - 9,498
   * - small
     - ``mg_arq``
     - 3,795
     - 602 ps, ``u_edge`` copy 2 bit 127 to copy 1 bit 89
     - 1,603 ps, ``u_edge`` copy 0 bit 147 to copy 2 bit 147
     - 7,605
   * - small
     - ``mg_mac``
     - 4,722
     - 518 ps, ``u_words.u_airtime`` copy 0 bit 70 to copy 2 bit 45
     - 1,758 ps, ``u_cfg`` copy 0 bit 52 to copy 1 bit 52
     - 9,486

The voter paths reach every copy bit of both units in both builds. As laid
out, 13,071 of the 14,343 copy bits of the large ``mg_arq``, 3,147 of the
3,795 of the small one and 4,503 of the 4,722 of ``mg_mac`` in each build
have a path from a peer copy. ``u_rx.u_release`` and ``u_xfer.u_request`` of
``mg_arq`` have none, because their next state does not depend on their own
value.

Layout of the voted units
-------------------------

``mg_arq`` and ``mg_mac`` hold every voted register of the design. Each is
synthesized alone and placed and routed at both corners with ``make pnr``,
and the layout times the flat netlist, with no guessed borders between the
copies. The figures below are those of the results table of
``syn/README.rst`` (``make pnr`` on commit ``084b4bd``). Both units meet setup
and hold at both corners in both builds with no DRC violation, and each
routed netlist was proved equal to its RTL.

.. list-table:: Routed voted units, ``make pnr`` on commit ``084b4bd``
   :header-rows: 1

   * - Build
     - Unit
     - Cells after layout
     - Setup slack WC
     - Hold slack WC
     - Setup slack BC
     - Hold slack BC

   * - large
     - ``mg_arq``
     - 135,457
     - 543 ps
     - 110 ps
     - 964 ps
     - 42 ps
   * - large
     - ``mg_mac``
     - 50,322
     - 482 ps
     - 85 ps
     - 1,074 ps
     - 30 ps
   * - small
     - ``mg_arq``
     - 35,870
     - 602 ps
     - 93 ps
     - 1,056 ps
     - 32 ps
   * - small
     - ``mg_mac``
     - 49,974
     - 497 ps
     - 79 ps
     - 1,058 ps
     - 26 ps

Reset release in the unit layouts
---------------------------------

Each unit laid out alone takes its ``rst_ni`` as the output of the reset
synchronizer, with the unit budget of 417 ps late and 20 ps early. Sign-off
checks every asynchronous clear of the unit for recovery before the next
clock edge and for removal after the edge that launched the release, at both
corners (``syn/README.rst``). Where both are met, every register of the unit
leaves reset at the same clock edge. The three copies of a voted register in
``mg_arq`` and ``mg_mac`` therefore agree from the first clock on, and the
register port of ``mg_host``, whose three ready outputs are gated by the
reset net, raises them in the clock in which the write path behind them
leaves reset. The path from the reset net through those gates to the ready
outputs is timed for setup and hold like any other.

Removal is the closer check, because the clock reaches each flip-flop
through the clock tree (380 ps after the edge at the flip-flop of the worst
removal path of the large-build ``mg_ldd`` at ``WC``), while the early release
leaves the port 20 ps after the edge. Hold repair after the clock tree mends
this with delay buffers at the root of the reset tree. In the large-build
``mg_ldd`` the worst removal path at ``WC`` reaches its clear at 771 ps,
against a required 421 ps, through 21 such buffers, and the delay buffers of
its reset tree leave recovery met by 358 ps, the least of any unit.
``reset_release.txt`` in each unit's reports folder holds the worst recovery
and removal path at each corner.

.. list-table:: Reset release in the routed units, ``make pnr`` on commit ``084b4bd``
   :header-rows: 1

   * - Build
     - Unit
     - Recovery ``WC``
     - Removal ``WC``
     - Recovery ``BC``
     - Removal ``BC``

   * - large
     - ``mg_acq``
     - 1,250 ps
     - 90 ps
     - 1,477 ps
     - 40 ps
   * - large
     - ``mg_arq``
     - 698 ps
     - 189 ps
     - 1,209 ps
     - 82 ps
   * - large
     - ``mg_buf``
     - 470 ps
     - 285 ps
     - 1,112 ps
     - 128 ps
   * - large
     - ``mg_cs``
     - 1,201 ps
     - 71 ps
     - 1,448 ps
     - 30 ps
   * - large
     - ``mg_dfe``
     - 1,096 ps
     - 143 ps
     - 1,406 ps
     - 62 ps
   * - large
     - ``mg_dmp``
     - 1,113 ps
     - 219 ps
     - 1,419 ps
     - 92 ps
   * - large
     - ``mg_host``
     - 800 ps
     - 110 ps
     - 1,230 ps
     - 46 ps
   * - large
     - ``mg_ldd``
     - 358 ps
     - 350 ps
     - 1,057 ps
     - 143 ps
   * - large
     - ``mg_mac``
     - 1,060 ps
     - 92 ps
     - 1,397 ps
     - 36 ps
   * - large
     - ``mg_trk``
     - 768 ps
     - 216 ps
     - 1,250 ps
     - 92 ps
   * - large
     - ``mg_tx``
     - 1,113 ps
     - 160 ps
     - 1,415 ps
     - 68 ps
   * - small
     - ``mg_acq``
     - 1,195 ps
     - 98 ps
     - 1,452 ps
     - 45 ps
   * - small
     - ``mg_arq``
     - 945 ps
     - 132 ps
     - 1,330 ps
     - 55 ps
   * - small
     - ``mg_buf``
     - 860 ps
     - 184 ps
     - 1,296 ps
     - 88 ps
   * - small
     - ``mg_cs``
     - 1,201 ps
     - 71 ps
     - 1,448 ps
     - 30 ps
   * - small
     - ``mg_dfe``
     - 1,023 ps
     - 134 ps
     - 1,376 ps
     - 60 ps
   * - small
     - ``mg_dmp``
     - 1,113 ps
     - 219 ps
     - 1,419 ps
     - 92 ps
   * - small
     - ``mg_host``
     - 706 ps
     - 134 ps
     - 1,233 ps
     - 52 ps
   * - small
     - ``mg_ldd``
     - 520 ps
     - 350 ps
     - 1,094 ps
     - 157 ps
   * - small
     - ``mg_mac``
     - 940 ps
     - 107 ps
     - 1,336 ps
     - 44 ps
   * - small
     - ``mg_trk``
     - 1,014 ps
     - 149 ps
     - 1,354 ps
     - 64 ps
   * - small
     - ``mg_tx``
     - 1,081 ps
     - 189 ps
     - 1,403 ps
     - 84 ps

The least recovery slack is 358 ps (large ``mg_ldd``, ``WC``) and the least
removal slack 30 ps (``mg_cs``, ``BC``). Every unit is of the RTL of commit
``b06b312``, laid out as ``syn/README.rst`` gives.

What has not been run
---------------------

The full design has not been placed and routed as one block. ``make pnr``
lays out every unit of both builds on its own (``syn/README.rst``), so the
logic of ``mg_modem`` itself and the reset tree from the synchronizer to the
units are timed only by ``make synth``, before placement. The latest paths of
the current estimate lie inside ``mg_cs`` (large) and ``mg_dmp`` (small).
The routed units meet setup by 261 ps (``mg_cs``) and 252 ps (``mg_dmp``),
but each was synthesized alone, so its gates differ from those of the top
netlist, and neither path was timed by name in it. Nor were the worst netlist
endpoints of the current run, because ``make timing-endpoints`` was not run.
A path that crosses units, such as those of the small build from
``mg_ldd`` into the receive CRC of ``mg_cs``, has not been timed as one
routed path. The units' own layouts time each part of it from or to a port
with the unit budget of 417 ps. The settings tried beside the current one
were run once each and not repeated, and the front end of the decoder has
not been pipelined.

Keeping paths short
-------------------

At the slow corner a 32-bit adder that synthesis builds as a ripple chain
takes about 2 ns, which is the whole period. A path that puts a comparison, a
table read or a multiplexer ahead of or behind such an adder misses the clock
in the estimate, although the netlist timing alone may pass. The fixes below
follow these rules, and you should follow them in new RTL.

* Start every multiplier from flops. Pick the operands a clock ahead, or
  register the value that a queue or a multiplexer gives before it enters the
  multiplier.
* Give a wide adder its clock alone. Compare an increment with the room left
  to a limit, formed a clock ahead, instead of comparing the sum with the
  limit. Split an adder wider than about 24 bits into halves with a registered
  carry where the result is needed only later.
* Register values that change only with the configuration or once per block
  (frame layouts, table reads, limits) where they are formed, not where they
  are used.
* Where a registered value is formed from operands that must not change in
  the clock before it is used, state that with an assertion.

Paths fixed in the RTL
----------------------

The paths below were shortened in the RTL after earlier misses:

* The marker search squares its three bin metrics with a squarer of the
  unsigned 24-bit metric (``mg_dmp_square``) in three clocks, with its final
  sum split in halves, in place of a signed multiplier whose last sum missed
  by 19 ps in the large build on ``c8cf99c``. The search also reads its
  window group and reference signs a clock ahead from the next modulation,
  its four rotor multipliers take three clocks, the front end of ``mg_dmp``
  registers its pair sums as each symbol arrives, and the carrier estimate
  registers its segment offset and lag count and forms the phase at the
  load in three clocks. Every decision of the search is unchanged, and the
  step schedule keeps its 14 steps.

* The bound of the marker search (threshold times window power,
  ``u_dmp.u_search.u_bound``) is formed in four clocks. With ``STAGES`` set to
  4, ``mg_mult`` adds the low halves of its two partial products first and the
  high halves with the registered carry a clock later, so no carry chain is
  longer than 24 bits (it had been 44 bits, and missed by 125 ps in the small
  build). The power is complete at step 5 of a search and the bound now at
  step 9, still ahead of the compare at step 12, so no other operand was
  delayed and the search finds the same markers at the same symbols. In the
  routed ``mg_dmp`` the two new stages meet the clock with 599 ps or more.
  The test ``trk_mult`` checks the four-clock multiplier against the exact
  product at the widths of the bound and at an odd width.
* The front end of ``mg_dmp`` halves and saturates each of the seven
  candidate differences of the pair metrics beside the comparisons, which
  then pick one, so no saturation waits for a comparison (the large build
  had missed by 145 ps on ``7334807``). The values are unchanged.
* The carrier phase of ``mg_trk`` adds both refine estimates before choosing
  between them, so the late flag no longer leads the carry chain (it had
  missed by 38 ps).
* ``mg_acq`` applies a tracking adjustment of the NCO frequency one clock
  after its sum, so the sum and its saturation no longer share a clock (it
  had missed by 41 ps in the small build).
* The angle unit iterates on the top 22 bits of the normalized vector only,
  which shortens each iteration's adders from 32 to 26 bits (a stage had
  missed by 162 ps in the small build, and ``mg_trk`` alone went from -4 ps
  to 0 ps by ``make synth-unit U=trk``).

The unit tests of the demapper, the tracking loops, the decoder and the LDPC
code, the receive-chain tests, ``top_large_session`` and ``top_small_session``
passed on the RTL with these fixes (``make test``). On the shared machine the
two-modem tests needed more than the default limit of 1,800 s of wall time
(``TEST_TIMEOUT=2700``), with 439 s and 706 s of processor time.

The table lists the paths fixed in the RTL by unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Change
   * - ``mg_cs``
     - frame length through the CRC byte selection into the CRC register
     - frame layout registered a clock after the frame is taken, the first
       payload read waits for it
   * - ``mg_cs``
     - ``air_word_q`` through the header selection into the CRC register
     - header beat flagged in a register of its own
   * - ``mg_acq``
     - search step (magnitude plus step plus entry) into ``freq_q``
     - step chosen at the end of a dwell, frequency formed and taken two
       clocks later
   * - ``mg_acq``
     - FLL step through the limit comparisons into ``freq_q``
     - bounds and the room left to them formed in halves a clock ahead
   * - ``mg_acq``
     - locate candidates into ``freq_q``
     - candidate sums registered, one clock of wait after each move
   * - ``mg_acq``
     - search magnitude against the span, tracking correction into ``freq_q``
     - span less one step registered, saturation taken from the top bits
   * - ``mg_acq``
     - band-edge tail step and accumulator carries into the squaring
       multipliers
     - operands picked a clock ahead, low-half carries registered
   * - ``mg_acq``
     - power count through the floor shift into the level
     - floor shift registered
   * - ``mg_dfe``
     - rate through the CIC shift table into the rounding register
     - CIC shift registered
   * - ``mg_trk``
     - carrier integrator limit, slip deviation
     - increment compared with the room to the limits, deviation formed in
       halves
   * - ``mg_dmp``
     - pair metrics through the maxima into the differential outputs,
       queue read into the LLR scaling multiplier
     - candidate differences formed and saturated beside the comparisons,
       queued value registered with the LLR pipe one stage longer
   * - ``mg_tx``
     - upconverter token into the shared multiplier, transmit NCO phase
     - operands loaded a clock ahead, phase advanced in two halves with the
       table index read a clock later
   * - ``mg_dmp``
     - sine operand into the high partial product of the turned segment sums
       (carrier estimate), segment sums through the magnitude into the metric
     - three-stage multiplier for the 21-bit segment sums, parts ordered a
       clock ahead of the magnitude (the marker decision now comes 15 clocks
       after the symbol)
   * - ``mg_dfe``
     - NCO phase accumulator of the mixer (small build)
     - phase advanced in two 16-bit halves, the high half a clock later with
       the carry registered
   * - ``mg_angle``
     - rounding of the angle into the refine multipliers of ``mg_trk`` (large
       build)
     - half an output step added in the last CORDIC stage, so the angle
       leaves from a register with unchanged latency and value
   * - ``mg_dmp``
     - window power times threshold, the 48-bit sum of the bound multiplier
       of the marker search (small build)
     - final sum split in halves over two clocks (``mg_mult`` with
       ``STAGES`` 4), the bound ready at step 9 for the compare at step 12
   * - ``mg_dmp``
     - squares of the bin metrics of the marker search, phase at the load of
       the carrier estimate (large build)
     - squarer of the unsigned metric with its final sum in halves, window
       group and reference signs looked up a clock ahead, load phase formed
       in three clocks

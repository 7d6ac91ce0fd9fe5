Timing
======

The modem runs on one clock, ``clk_i``, at 480 MHz (2,083 ps). You synthesize
both builds at the ASAP7 slow corner with ``make synth``, which writes each
build to ``build/synth/<build>/mg_modem/`` (see ``syn/README.rst``). The figure
that decides is the worst setup slack by the layout estimate, the row
``worst slack, estimate`` of ``report.txt``. It times the netlist with the
wires, buffers and clock tree that layout will add. The netlist slack beside
it takes an ideal clock and unbuffered nets, so it is negative wherever a wide
net still waits for its buffers.

The constraints are those of ``syn/mg_modem.sdc``. The clock is not relaxed,
and the only timing exception is the cut from the reset port to the two
flip-flops of the reset synchronizer. Every asynchronous clear behind the
synchronizer is timed for recovery and removal, and ``make synth`` reports
both (see Reset release below).

Results
-------

The figures below are from ``make synth`` on eight commits: ``2ca20c1``,
just before the bound multiplier of the marker search took four clocks,
``caf8dbd``, with that change and the constraints that time the reset
release, ``96425c6``, ``c8cf99c``, ``9c42884``, whose RTL is that of main
(``d3f8fd7``), ``7334807``, ``619485b`` and ``b06b312``, the current RTL.
The run of ``2ca20c1`` gave the same figures as the run before it on the same
RTL, so synthesis repeats itself on unchanged sources. Between ``caf8dbd``
and ``96425c6`` the RTL of ``mg_acq``, ``mg_cs``, ``mg_mac``, ``mg_tx`` and the
top changed in function, and from ``96425c6`` to ``c8cf99c`` that of
``mg_acq``, ``mg_dfe`` and the top. No path was changed for timing in either
step. From ``c8cf99c`` to ``9c42884`` only ``mg_dmp`` changed, for timing
alone. The run of ``9c42884`` was made twice and gave the same figures, and
the large build of ``d3f8fd7`` gave them again. From ``9c42884`` to
``7334807`` the RTL of ``mg_acq``, ``mg_dfe`` and the top changed in
function, and from ``7334807`` to ``619485b`` only the front end of
``mg_dmp``, for timing alone. The rows of ``619485b`` come from the synthesis
step that ``make synth`` runs for each build, run for one build at a time
(``make synth-run-small.mg_modem`` for the small build). From ``619485b`` to
``b06b312`` only ``mg_acq`` changed, by one register that keeps a run of
tracking that has locked, and both builds of ``b06b312`` ran in one ``make
synth SYNTH_JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Build
     - RTL
     - Estimate slack
     - Netlist slack
     - Cells
     - Registers
     - Macros
   * - large
     - ``2ca20c1``
     - 18 ps
     - -452 ps
     - 769,082
     - 161,558
     - 45
   * - large
     - ``caf8dbd``
     - 35 ps
     - -358 ps
     - 768,546
     - 161,562
     - 45
   * - large
     - ``96425c6``
     - 17 ps
     - -252 ps
     - 769,683
     - 161,657
     - 45
   * - large
     - ``c8cf99c``
     - -19 ps
     - -242 ps
     - 771,236
     - 161,660
     - 45
   * - large
     - ``9c42884``
     - 51 ps
     - -338 ps
     - 769,134
     - 162,023
     - 45
   * - large
     - ``7334807``
     - -145 ps
     - -235 ps
     - 768,656
     - 162,085
     - 45
   * - large
     - ``619485b``
     - -103 ps
     - -371 ps
     - 769,402
     - 162,085
     - 45
   * - large
     - ``b06b312``
     - -72 ps
     - -207 ps
     - 765,987
     - 162,087
     - 45
   * - small
     - ``2ca20c1``
     - -125 ps
     - -266 ps
     - 662,197
     - 147,311
     - 10
   * - small
     - ``caf8dbd``
     - -73 ps
     - -356 ps
     - 663,239
     - 147,376
     - 10
   * - small
     - ``96425c6``
     - -12 ps
     - -313 ps
     - 663,905
     - 147,408
     - 10
   * - small
     - ``c8cf99c``
     - -75 ps
     - -186 ps
     - 664,016
     - 147,413
     - 10
   * - small
     - ``9c42884``
     - 10 ps
     - -268 ps
     - 663,016
     - 147,769
     - 10
   * - small
     - ``7334807``
     - -49 ps
     - -350 ps
     - 664,764
     - 147,831
     - 10
   * - small
     - ``619485b``
     - -5 ps
     - -163 ps
     - 664,080
     - 147,831
     - 10
   * - small
     - ``b06b312``
     - -87 ps
     - -256 ps
     - 664,129
     - 147,833
     - 10

On the current RTL (``b06b312``) neither build meets the clock by the layout
estimate, so ``make synth`` fails. The large build misses by 72 ps from
``u_trk.u_carrier.waiting_q`` to ``u_trk.u_carrier.freq_q[31]``, the carrier
frequency register of ``mg_trk``, and the small build by 87 ps from
``u_cs.u_tx.pf_head_q[0]`` into the transmit CRC of ``mg_cs``
(``u_cs.u_tx.u_crc.state_q[19]``). Neither ``mg_trk`` nor ``mg_cs`` changed
from ``619485b``, which differs from ``b06b312`` only by one register and a
few gates of ``mg_acq``, and there the large build missed by 103 ps on a path
from the decoder's output beat into the receive CRC of ``mg_cs``
(``u_ldd.u_output.beat_q[1]`` to ``u_cs.u_rx.u_crc.state_q[19]``) and the
small build by 5 ps on the reference phase of the carrier loop
(``u_trk.u_carrier.ref_q[0]`` to ``ref_q[31]``). These are figures of a
timing of the whole design, which moves by up to 200 ps with changes far from
the path it names: the large build of main met the clock with 51 ps on the
same tools (``9c42884`` and ``d3f8fd7``). A change that registers each whole
word ahead of the CRC sum in ``mg_crc32``, tried on a side branch and passing
the six CRC and control-sublayer loop tests, gave -4 ps in the large build on
``u_trk.u_carrier.ref_q[0]`` to ``ref_q[30]``. It is not part of the current
RTL, because the two-modem tests and the layout of ``mg_cs`` have not run on
it. Both paths of the current RTL lie inside one unit. A path that crosses
units, such as that of ``619485b`` from ``mg_ldd`` into ``mg_cs``, has not
been timed as one routed path, because the full design has not been laid
out. The units' own layouts time each part of it from or to a port with the
unit budget of 417 ps.

On ``7334807`` the large build missed by 145 ps from
``u_dmp.u_front.m1_q[2]`` to ``u_dmp.u_front.diff1_o[14]``, where the
saturation of a difference of two pair metrics waited for the comparison that
picked it. ``619485b`` saturates every candidate difference beside the
comparisons (see the fixes below), and in the routed ``mg_dmp`` of that
commit the outputs ``u_front.diff0_o`` and ``u_front.diff1_o`` meet the clock
with 464 ps or more, timed with ``syn/endpoints.tcl`` on the layout of
``make pnr PNR_TOPS=mg_dmp``.

On the RTL of main (``9c42884``) both builds met the clock, the large build
with 51 ps and the small build with 10 ps. The large build's latest path ran
from ``u_dmp.u_carrier.fine_o[0]`` into ``u_dmp.load_phase_q[31]``, the phase
that the carrier estimate over the marker loads into the carrier loop, and
the small build's from ``u_acq.freq_q[0]`` to ``u_acq.freq_q[31]``, the NCO
frequency register of ``mg_acq``. In the routed ``mg_acq`` of ``c8cf99c``,
whose RTL is that of main, the latest path to ``freq_q[31]`` also started at
``freq_q[0]`` and met the clock with 272 ps in the small build and 255 ps in
the large one (``syn/endpoints.tcl``). On ``c8cf99c`` the large build missed
by 19 ps in the final sum of a squaring multiplier of the marker search
(``u_dmp.u_search.g_square[1].u_square.low_q[12]`` to ``p_o[48]``), and the
small build by 75 ps on the path of ``mg_acq`` above.

On ``96425c6`` the large build met the clock with 17 ps, its latest path
running from ``u_trk.u_refine.modulation_q[0]`` into ``u_dmp.load_span_q[31]``,
and the small build missed it by 12 ps in the phase accumulator of the
carrier loop in ``mg_trk`` (``u_trk.u_carrier.phase_q[0]`` to
``u_trk.u_carrier.phase_q[30]``, a ripple adder of 30 full adders). On
``caf8dbd`` the small build missed by 73 ps in the carrier frequency register
of ``mg_trk`` (``u_trk.u_engine.stage_q[18]`` to
``u_trk.u_carrier.freq_q[31]``). In the routed small-build ``mg_trk``
(``make pnr PNR_BUILD=small PNR_TOPS=mg_trk``) the latest path to
``u_trk.u_carrier.freq_q[31]`` starts at ``u_carrier.ready_q`` and meets the
clock with 236 ps, timed with ``syn/endpoints.tcl``. The phase register has
not been timed in that layout. None of these paths is among the ten latest
paths of the current ``report.txt``. Over the earlier runs on RTL that
differed elsewhere the small build's estimate moved between +127 ps and
-162 ps, and its latest path between the lag correlator's angle, ``mg_acq``'s
frequency register, the bound multiplier and the carrier frequency register
of ``mg_trk``.

Note that the list of latest paths in ``report.txt`` does not always agree
with the row ``worst slack, estimate``. In the run of ``619485b`` it listed
no negative slack in either build, the closest path at 77 ps (large) and
43 ps (small), in the run of ``b06b312`` the closest path is at 29 ps (large)
and 23 ps (small), and in the run of ``2ca20c1`` it did not list the bound
multiplier at all. Read the row and the path that it names.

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

Synthesis spends the time it has to spare on area, so most paths end close to
zero slack, and a small slack shows no margin by itself. The estimate of the
whole moves by up to about 200 ps, and its latest path between units, when
the RTL changes elsewhere, so read the estimate of every run and not only the
named path.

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
The figures below are from the synthesis runs of commit ``b06b312`` in the
results above.

.. list-table:: Reset release, ``make synth`` on commit ``b06b312``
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
     - 4,283
   * - small
     - 1,777 ps
     - ``u_host.u_cfg.g_reg[17].shadow_par_q`` (preset)
     - 99 ps
     - ``u_arq.u_edge.g_copy[2].u_copy.value_q[10]``
     - 3,721

Both builds meet both checks. In the run of ``c8cf99c`` the large build's latest release passed
the inverter and four buffers and arrived 296 ps after the clock edge, so
recovery has most of the period to spare. The earliest arrived 116 ps after
the edge at the fast corner, through the inverter and three buffers, against
a removal time of 22 ps. Removal is the closer check, and these figures leave
out what decides it in silicon: the skew of the clock tree, of which 94 ps
between the synchronizer and a clear that it reaches early would use up
most of the large build's slack, and the wire of a reset tree that spans the die.
They come from the netlist of the whole design, which has not been laid out
as one block. In the layout of a unit the reset port stands for the
synchronizer, and ``make pnr`` times recovery and removal there with the
routed clock and reset trees (``syn/README.rst``).

Worst paths
-----------

``report.txt`` lists the ten latest paths of the top by the layout estimate
(four between registers, four to outputs and two from inputs). In the run of
the RTL of commit ``0c5a609``, before the changes above, the four rows
between registers were border rows between voted copies (see
below): bits 88 to 91 of ``u_arq.u_xfer.u_request`` from copy 1 to copy 0 at
19 and 20 ps in the large build, and bits 44, 45, 46 and 51 of
``u_arq.u_rx.u_release`` from copy 1 to copy 0 at 16 ps in the small build.
The output rows started at 426 ps (large) and 405 ps (small), and the input
rows at 1,195 ps.

On the current RTL (``b06b312``) no register row is a border row. In the
large build they end in the reference phase of the carrier loop
(``u_trk.u_carrier.ref_q[0]`` to ``ref_q[31]``, 29 ps), in
``u_ldd.u_back.iter_ok_q`` behind a read of the register-file FIFO of the
decoder's back end (``u_ldd.u_back.u_fifo``, 29 ps), in ``u_dmp.u_carrier.half_span_q[31]`` behind
``u_trk.u_refine.modulation_q[0]`` (34 ps, the one row that crosses units)
and in ``u_trk.u_engine.sector_q[13]`` (34 ps). In the small build the same
row from ``u_trk.u_refine.modulation_q[0]`` comes first (23 ps), and the
other three end in the decoder front end's ``u_ldd.u_front.pass_mag_o``
(30 ps to 31 ps). The output rows start at 442 ps (large) and 472 ps
(small), and the input rows at 963 ps and 1,194 ps.

In the run of ``619485b`` no register row was a border row either. In the
large build they ended in the CRC register of ``u_cs.u_tx``
behind ``u_cs.u_tx.pf_head_q[0]`` (77 ps), in
``u_dmp.u_carrier.half_span_q[31]`` behind
``u_trk.u_refine.modulation_q[0]`` (79 ps, the one row that crosses units),
and in the step search of ``mg_acq``, into
``u_acq.u_step.next_magnitude_q[31]`` (91 ps) and
``u_acq.u_step.step_freq_q[30]`` (92 ps). In the small build two ended in the
decoder front end's ``u_ldd.u_front.pass_mag_o`` (43 and 69 ps), one in a
refine multiplier of ``mg_trk``
(``u_trk.u_refine.u_three_eighths_mult.low_q[24]``, 57 ps) and one in
``u_trk.u_engine.sector_q[13]`` (68 ps). The output rows started at 448 ps
(large) and 536 ps (small), and the input rows at 1,192 ps and 1,205 ps.

Worst netlist endpoints
-----------------------

``report.txt`` also lists the ten worst endpoints of each netlist with an
ideal clock and unbuffered nets. Each was timed again in the routed layout of
its unit at the slow corner with ``syn/endpoints.tcl``, run on the unit as
``make timing-endpoints`` runs it, because the target stops when any unit of
the list has no finished layout. The unit was synthesized alone for its
layout, so the gates of the routed path differ from those of the top netlist
and only the registers match. The estimate gives its slack for the latest
path of the design only, so the column gives the bound that this puts on
every other path. The layouts were made by ``make pnr PNR_TOPS=mg_x`` (``PNR_BUILD=small``
for ``mg_trk``) on the RTL of the tables. ``mg_dmp`` synthesizes to the same
netlist in both builds, so its large-build layout stands for the small build,
and the search multipliers of the endpoints of the run of ``2ca20c1`` are
unchanged in it. In a unit layout the latest path to an endpoint often starts
at an input of the unit, which has the unit budget of 417 ps, so the routed
figure is at most the slack of the register path of the top netlist.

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
-207 ps to -170 ps in the large build: six in the multipliers of the matched
filter of ``mg_dfe`` (``u_dfe.u_matched.g_rail[*].g_slot[0].u_mult``), two
in a refine multiplier of ``mg_trk``
(``u_trk.u_refine.u_three_eighths_mult``) behind the angle of the lag
correlator, one in a band-edge multiplier of ``mg_acq`` and one in the
power level of ``mg_acq`` (``u_acq.u_power.level_q[18]``). In the small
build they lie at -256 ps to -171 ps: four in the credit counter of the
decoder sequencer (``u_ldd.u_ctrl.credit_q``), two in the halfband
multipliers and one each in the matched filter and the AGC power multiplier
of ``mg_dfe``, one in a multiplier of the lag correlator of ``u_trk.u_refine``
and one in the interpolation multiplier of the transmit upconverter
(``u_tx.u_upconv.u_mul_interp``). In the run of ``619485b`` all ten
large-build endpoints were bits of the receive CRC register of ``mg_cs``
behind ``u_ldd.u_output.beat_q[0]`` (-371 ps to -319 ps). None of these
endpoints has been timed in routed units, and ``make timing-endpoints`` was
not run.

The front end of the decoder (``u_ldd.u_front.pass_mag_o``) filled five of
the ten small-build rows in the run of commit ``0c5a609``, where the ten
large-build endpoints were ``u_ldd.u_ctrl.credit_q``, ``rd_ptr_q`` and
``wb_left_q`` of ``mg_ldd``, behind one unbuffered net with a fan-out of 27.
Those ten met the clock with 617 ps or more in the routed large-build
``mg_ldd``. The front end is in neither list of ``619485b`` or ``b06b312``,
and it has not been pipelined. It remains deep logic of 39 cells, which the
estimate put at 65 ps in the run of ``0c5a609``, at 43 ps in that of
``619485b`` and at 30 ps in that of ``b06b312``. It meets the clock in the
routed small-build ``mg_ldd``, whose worst setup slack at ``WC`` is 253 ps
(``syn/README.rst``).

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
(``make timing-voted`` and ``make timing-voted PNR_BUILD=small``). They were
timed on the layouts of ``mg_mac`` in the results table of ``syn/README.rst``,
from commit ``38baa32``, and on layouts of ``mg_arq`` from commit
``dc3ecfc``. The RTL of ``mg_arq`` in that commit is the one of its rows in
that table, and these layouts gave the same cell counts and slacks.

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
     - 559 ps, ``u_tx.u_state`` copy 2 bit 127 to copy 0 bit 59
     - 1,663 ps, ``u_rx.u_state`` copy 1 bit 106 to copy 2 bit 106
     - 28,703
   * - large
     - ``mg_mac``
     - 4,722
     - 485 ps, ``u_words.u_airtime`` copy 0 bit 80 to copy 2 bit 67
     - 1,646 ps, ``u_ladder.u_state`` copy 1 bit 53 to copy 0 bit 53
     - 9,498
   * - small
     - ``mg_arq``
     - 3,795
     - 599 ps, ``u_edge`` copy 1 bit 127 to copy 2 bit 98
     - 1,602 ps, ``u_edge`` copy 0 bit 134 to copy 2 bit 134
     - 7,605
   * - small
     - ``mg_mac``
     - 4,722
     - 433 ps, ``u_words.u_airtime`` copy 0 bit 70 to copy 1 bit 45
     - 1,716 ps, ``u_words.u_collect`` copy 2 bit 84 to copy 1 bit 84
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
``syn/README.rst``, where ``mg_arq`` is of the RTL of commit ``e0b9cfc`` and
``mg_mac`` of ``38baa32``. Both units meet setup and hold at both corners in
both builds with no DRC violation, and each routed netlist was proved equal
to its RTL.

.. list-table:: Routed voted units, ``make pnr`` and ``make pnr PNR_BUILD=small``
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
     - 135,631
     - 519 ps
     - 138 ps
     - 942 ps
     - 60 ps
   * - large
     - ``mg_mac``
     - 50,038
     - 452 ps
     - 80 ps
     - 1,040 ps
     - 23 ps
   * - small
     - ``mg_arq``
     - 35,826
     - 599 ps
     - 104 ps
     - 1,067 ps
     - 36 ps
   * - small
     - ``mg_mac``
     - 50,101
     - 409 ps
     - 87 ps
     - 1,050 ps
     - 33 ps

An earlier large-build layout of both units on the RTL of commit ``2ca20c1``
gave 198 ps (``mg_arq``, 105,669 cells) and 136 ps (``mg_mac``, 37,489
cells) by the layout estimate before layout.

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
through the clock tree (365 ps after the edge at the flip-flop of the worst
removal path of the large-build ``mg_ldd`` at ``WC``), while the early release
leaves the port 20 ps after the edge. Hold repair after the
clock tree mends this with delay buffers at the root of the reset tree. In
the large-build ``mg_ldd`` the worst removal path at ``WC`` reaches its clear
at 827 ps, against a required 404 ps, and recovery is still met by 731 ps.
``reset_release.txt`` in each unit's reports folder holds the worst recovery
and removal path at each corner.

.. list-table:: Reset release in the routed units, ``make pnr``
   :header-rows: 1

   * - Build
     - Unit
     - Recovery ``WC``
     - Removal ``WC``
     - Recovery ``BC``
     - Removal ``BC``
   * - large
     - ``mg_acq``
     - 1,204 ps
     - 87 ps
     - 1,458 ps
     - 42 ps
   * - large
     - ``mg_arq``
     - 606 ps
     - 257 ps
     - 1,170 ps
     - 113 ps
   * - large
     - ``mg_buf``
     - 634 ps
     - 331 ps
     - 1,186 ps
     - 139 ps
   * - large
     - ``mg_cs``
     - 1,242 ps
     - 78 ps
     - 1,476 ps
     - 29 ps
   * - large
     - ``mg_dfe``
     - 952 ps
     - 177 ps
     - 1,328 ps
     - 83 ps
   * - large
     - ``mg_dmp``
     - 732 ps
     - 283 ps
     - 1,226 ps
     - 129 ps
   * - large
     - ``mg_host``
     - 790 ps
     - 90 ps
     - 1,252 ps
     - 40 ps
   * - large
     - ``mg_ldd``
     - 731 ps
     - 422 ps
     - 1,233 ps
     - 186 ps
   * - large
     - ``mg_mac``
     - 1,056 ps
     - 80 ps
     - 1,392 ps
     - 26 ps
   * - large
     - ``mg_trk``
     - 1,016 ps
     - 148 ps
     - 1,364 ps
     - 64 ps
   * - large
     - ``mg_tx``
     - 934 ps
     - 198 ps
     - 1,318 ps
     - 89 ps
   * - small
     - ``mg_acq``
     - 1,246 ps
     - 87 ps
     - 1,470 ps
     - 37 ps
   * - small
     - ``mg_arq``
     - 1,007 ps
     - 128 ps
     - 1,366 ps
     - 56 ps
   * - small
     - ``mg_buf``
     - 1,000 ps
     - 181 ps
     - 1,342 ps
     - 85 ps
   * - small
     - ``mg_dfe``
     - 1,014 ps
     - 139 ps
     - 1,367 ps
     - 65 ps
   * - small
     - ``mg_host``
     - 927 ps
     - 88 ps
     - 1,332 ps
     - 36 ps
   * - small
     - ``mg_ldd``
     - 791 ps
     - 362 ps
     - 1,280 ps
     - 158 ps
   * - small
     - ``mg_mac``
     - 1,169 ps
     - 87 ps
     - 1,442 ps
     - 38 ps
   * - small
     - ``mg_trk``
     - 938 ps
     - 186 ps
     - 1,325 ps
     - 85 ps
   * - small
     - ``mg_tx``
     - 1,158 ps
     - 178 ps
     - 1,433 ps
     - 74 ps

The least recovery slack is 606 ps (large ``mg_arq``, ``WC``) and the least
removal slack 26 ps (large ``mg_mac``, ``BC``). ``mg_tx`` is of the RTL of
commit ``7d9ba71``, ``mg_cs`` of ``dc3ecfc``, ``mg_mac`` of ``38baa32``,
``mg_dfe`` of ``7334807`` (the RTL of ``619485b``), ``mg_dmp``
of ``619485b``, ``mg_acq`` of ``b06b312`` and the other units of ``e0b9cfc``, laid out as
``syn/README.rst`` gives.

What has not been run
---------------------

The full design has not been placed and routed as one block. Of the units,
every unit of both builds is laid out on its own (``syn/README.rst``). The
voter paths were timed in the routed ``mg_arq`` and ``mg_mac`` of both builds
(``make timing-voted``). The latest paths of the current estimate, into
the carrier frequency register of ``mg_trk`` in the large build and into the
transmit CRC of ``mg_cs`` in the small build, each lie inside one unit. The
routed large-build ``mg_trk`` and the routed ``mg_cs`` meet setup at ``WC``
with 199 ps and 142 ps over all their paths, but they come from synthesis
runs of the unit alone, and neither path has been timed on its own in them.
No change to the RTL or to the synthesis effort has been made for these
paths. The worst netlist endpoints of the current RTL have not been timed in
the routed units, and the front end of the decoder has not been pipelined.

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

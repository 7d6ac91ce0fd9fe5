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
and the cut of the reset port remains the only timing exception.

Results
-------

The figures below are from ``make synth`` on the RTL with the upset
reporting of ``mg_arq`` and ``mg_mac``, the voted session controls, the
restructured ``mg_acq``, the held EXP completion, the frame store's send rule
for a buffer with a double error, and the three timing fixes below.

.. list-table::
   :header-rows: 1

   * - Build
     - Estimate slack
     - Netlist slack
     - Cells
     - Registers
     - Macros
   * - large
     - 18 ps
     - -452 ps
     - 769,082
     - 161,558
     - 45
   * - small
     - -125 ps
     - -266 ps
     - 662,197
     - 147,311
     - 10

The large build meets the clock by the layout estimate, with its latest path
from a read port of a decoder register file into ``u_ldd.u_back.iter_ok_q``.
The small build misses it by 125 ps, from ``u_dmp.u_search.u_bound.low_q[4]``
to ``u_dmp.u_search.u_bound.p_o[45]``, a multiplier of the marker search that
no change of this RTL touched. The small build's estimate moved between
+127 ps and -162 ps over five runs on RTL that differed elsewhere, and its
latest path moved between the lag correlator's angle, ``mg_acq``'s frequency
register and this multiplier. The three fixes were:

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

Synthesis spends the time it has to spare on area, so most paths end close to
zero slack, and a small slack shows no margin by itself. The latest path moves
between units by up to about 100 ps when the RTL changes elsewhere, so read the
estimate of every run and not only the named path.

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
rows at 1,195 ps. In the run of the results above the register rows are
paths inside the units, with the latest ones named there.

Worst netlist endpoints
-----------------------

On the RTL of commit ``0c5a609``, ``report.txt`` also listed the ten worst endpoints of each netlist with an
ideal clock and unbuffered nets. Those in a unit with a finished layout were
timed again in the routed layout at the slow corner. ``make timing-endpoints``
gave the large-build figures, and it fails on the small build because the
small-build ``mg_ldd`` has no finished layout, so the other small-build
figures come from ``syn/endpoints.tcl`` run on each unit as the target runs
it. The unit
was synthesized alone for its layout, so the gates of the routed path differ
from those of the top netlist, and only the registers match.

.. list-table:: Large build
   :header-rows: 1

   * - Netlist slack
     - End
     - Routed slack
     - Unit layout
   * - -434 ps
     - ``u_ldd.u_ctrl.credit_q[5]``
     - 680 ps
     - ``mg_ldd``, large build
   * - -393 ps
     - ``u_ldd.u_ctrl.credit_q[6]``
     - 617 ps
     - ``mg_ldd``, large build
   * - -310 ps
     - ``u_ldd.u_ctrl.credit_q[4]``
     - 682 ps
     - ``mg_ldd``, large build
   * - -281 ps
     - ``u_ldd.u_back.rd_ptr_q[2]``
     - 1,092 ps
     - ``mg_ldd``, large build
   * - -217 ps
     - ``u_ldd.u_back.rd_ptr_q[4]``
     - 1,092 ps
     - ``mg_ldd``, large build
   * - -206 ps
     - ``u_ldd.u_back.rd_ptr_q[1]``
     - 1,102 ps
     - ``mg_ldd``, large build
   * - -203 ps
     - ``u_ldd.u_ctrl.credit_q[3]``
     - 682 ps
     - ``mg_ldd``, large build
   * - -169 ps
     - ``u_ldd.u_back.wb_left_q[1]``
     - 1,243 ps
     - ``mg_ldd``, large build
   * - -169 ps
     - ``u_ldd.u_back.wb_left_q[2]``
     - 1,318 ps
     - ``mg_ldd``, large build
   * - -169 ps
     - ``u_ldd.u_back.wb_left_q[3]``
     - 1,240 ps
     - ``mg_ldd``, large build

All ten paths start at ``u_ldd.u_ctrl.done_iter_q[0]`` and pass one net with a
fan-out of 27, driven by an ``AND3x1`` cell with 124 fF of load. That cell
takes 828 ps and the inverter after it 520 ps, because the net has no buffer
yet (1,745 ps of slew), and the path without those two cells arrives at
1,148 ps. This is a net that layout buffers, not deep logic, and the routed
large-build ``mg_ldd`` (``make pnr PNR_TOPS=mg_ldd``) meets each endpoint
with 617 ps or more.

.. list-table:: Small build
   :header-rows: 1

   * - Netlist slack
     - End
     - Routed slack
     - Unit layout
   * - -190 ps
     - ``u_dfe.u_halfband.g_rail[1].g_slot[0].u_mult.high_q[23]``
     - 358 ps
     - ``mg_dfe``, small build
   * - -185 ps
     - ``u_ldd.u_front.pass_mag_o[70]``
     - not timed
     - ``mg_ldd``, small build
   * - -179 ps
     - ``u_tx.u_upconv.u_mul_gain.high_q[21]``
     - 308 ps
     - ``mg_tx``, small build
   * - -172 ps
     - ``u_trk.u_refine.u_lag.u_angle.y_q[7][31]``
     - 268 ps
     - ``mg_trk``, small build
   * - -169 ps
     - ``u_ldd.u_front.pass_mag_o[66]``
     - not timed
     - ``mg_ldd``, small build
   * - -169 ps
     - ``u_ldd.u_front.pass_mag_o[69]``
     - not timed
     - ``mg_ldd``, small build
   * - -169 ps
     - ``u_ldd.u_front.pass_mag_o[68]``
     - not timed
     - ``mg_ldd``, small build
   * - -169 ps
     - ``u_ldd.u_front.pass_mag_o[67]``
     - not timed
     - ``mg_ldd``, small build
   * - -167 ps
     - ``u_trk.u_engine.u_mul_a.ir_hi_q[25]``
     - 264 ps
     - ``mg_trk``, small build
   * - -162 ps
     - ``u_tx.u_upconv.u_mul_gain.high_q[20]``
     - 340 ps
     - ``mg_tx``, small build

The endpoints in ``mg_dfe``, ``mg_tx`` and ``mg_trk`` meet the clock with
264 ps or more once routed, so layout buffering clears them. Their netlist
paths drive nets with fan-outs of 12 to 38 that have no buffers yet. The five
endpoints in ``mg_ldd`` (``pass_mag_o`` of the front end) are deep logic: 39
cells from ``u_ldd.u_front.s5_desc_q[10]`` arrive at 2,238 ps, of which the
cells that drive the unbuffered nets (fan-outs of 14 to 276) take about
510 ps. The layout
estimate of the small top puts the latest of them at 65 ps, the latest path
of the whole design. They were not timed in a layout, because the small-build
``mg_ldd`` did not route without violations (``doc/known_issues.rst``), and
the path has not been pipelined.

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
and each starts at the same bit of a peer copy. Both sets meet the clock.

.. list-table:: Setup slack at ``WC``, ``make timing-voted``
   :header-rows: 1

   * - Unit
     - Copy bits
     - Latest peer path as laid out
     - Latest voter path
     - Enable pins inverted
   * - ``mg_arq``
     - 14,343
     - 587 ps, ``u_tx.u_state`` copy 2 bit 127 to copy 0 bit 59
     - 1,726 ps, ``u_tx.u_state`` copy 2 bit 28 to copy 1 bit 28
     - 28,703
   * - ``mg_mac``
     - 4,692
     - 502 ps, ``u_state`` copy 0 bit 28 to copy 1 bit 321
     - 1,606 ps, ``u_ladder.u_state`` copy 1 bit 73 to copy 0 bit 73
     - 9,436

The five registers of each unit with the latest voter paths are listed
below, each with its latest copy.

.. list-table:: Latest voter paths at ``WC``, ``make timing-voted``
   :header-rows: 1

   * - Unit
     - Register
     - Copy
     - Setup slack
   * - ``mg_arq``
     - ``u_tx.u_state``
     - 1
     - 1,726 ps
   * - ``mg_arq``
     - ``u_rx.u_state``
     - 0
     - 1,740 ps
   * - ``mg_arq``
     - ``u_tx.u_seq_table``
     - 1
     - 1,753 ps
   * - ``mg_arq``
     - ``u_edge``
     - 1
     - 1,753 ps
   * - ``mg_arq``
     - ``u_rx.u_exp_table``
     - 1
     - 1,763 ps
   * - ``mg_mac``
     - ``u_ladder.u_state``
     - 0
     - 1,606 ps
   * - ``mg_mac``
     - ``u_state``
     - 0
     - 1,748 ps
   * - ``mg_mac``
     - ``u_turn.u_state``
     - 2
     - 1,757 ps
   * - ``mg_mac``
     - ``u_words.u_airtime``
     - 1
     - 1,760 ps
   * - ``mg_mac``
     - ``u_cfg``
     - 1
     - 1,765 ps

The voter paths reach every copy bit of both units from its peers. As laid
out, 13,071 of the 14,343 copy bits of ``mg_arq`` and 4,473 of the 4,692 of
``mg_mac`` have a path from a peer copy. ``u_rx.u_release`` and
``u_xfer.u_request`` of ``mg_arq`` have none, because their next state does
not depend on their own value. The voter paths of ``u_edge`` in ``mg_arq``,
which held the border rows above, have 1,753 ps or more. The latest voter
path, bit 73 of ``u_ladder.u_state`` from copy 1 to copy 0 in ``mg_mac``,
arrives at 596 ps and passes four buffers that layout added for hold.

Layout of the voted units
-------------------------

``mg_arq`` and ``mg_mac`` hold every voted register of the design. Each was
synthesized alone and placed and routed at both corners with ``make pnr``
(large build) on the RTL of commit ``2ca20c1``. Both meet setup and hold at
both corners with no DRC violation, and each routed netlist was proved equal
to its RTL. The layout times the flat netlist, with no guessed borders between
the copies.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Setup slack WC
     - Hold slack WC
     - Setup slack BC
     - Hold slack BC
     - Make target
   * - ``mg_arq``
     - 135,710
     - 533 ps
     - 143 ps
     - 956 ps
     - 65 ps
     - ``make pnr PNR_TOPS=mg_arq``
   * - ``mg_mac``
     - 50,058
     - 478 ps
     - 90 ps
     - 1,120 ps
     - 34 ps
     - ``make pnr PNR_TOPS=mg_mac``

Before layout, the same runs gave 198 ps (``mg_arq``, 105,669 cells) and
136 ps (``mg_mac``, 37,489 cells) by the layout estimate.

What has not been run
---------------------

The full design has not been placed and routed as one block. Of the units,
the small-build ``mg_acq``, ``mg_arq``, ``mg_mac``, ``mg_buf`` and
``mg_host`` are laid out apart from this chapter (``syn/README.rst`` gives the
units that were). The voter paths were timed in the large build only. No RTL
was changed for this chapter, so no unit test was run again.

Keeping paths short
-------------------

At the slow corner a 32-bit adder that synthesis builds as a ripple chain
takes about 2 ns, which is the whole period. A path that puts a comparison, a
table read or a multiplexer ahead of or behind such an adder misses the clock
in the estimate, although the netlist timing alone may pass. The rules below
kept the full design within the clock, and you should follow them in new RTL.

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
     - candidate differences formed beside the comparisons, queued value
       registered with the LLR pipe one stage longer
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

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

The figures below are from ``make synth`` on the full design with the
renegotiation (``mg_mac`` split into ``mg_mac``, ``mg_mac_turn``,
``mg_mac_rate`` and ``mg_mac_ladder``), the shared lag correlator, the
cycle-slip count of ``mg_dmp``, the frame block after every control block and
the configuration apply between frames in place, and with the two fixes at the
end of the table of fixes below.

.. list-table::
   :header-rows: 1

   * - Build
     - Estimate slack
     - Netlist slack
     - Cells
     - Registers
     - Macros
   * - large
     - 43 ps
     - -491 ps
     - 740,469
     - 161,757
     - 45
   * - small
     - 81 ps
     - -226 ps
     - 656,339
     - 147,516
     - 10

Synthesis spends the time it has to spare on area, so most paths end close to
zero slack, and a small slack shows no margin by itself. The latest path moves
between units by up to about 100 ps when the RTL changes elsewhere, so read the
estimate of every run and not only the named path. The first run on these RTL
changes, before the two fixes, gave 28 ps in the large build and missed by
2 ps in the small build, in the NCO phase of ``mg_dfe``. With that path fixed,
the next run gave 14 ps in the small build and missed by 30 ps in the large
build, from the rounding of the angle in the lag correlator of ``mg_trk`` into
the refine multipliers. Neither unit had changed.

``make synth-unit`` on the two units that had not been synthesized since
their changes gave the figures below (large build, layout estimate). Neither
unit contains the RTL changed by the two fixes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Estimate slack
     - Netlist slack
     - Cells
     - Latest path
   * - ``mg_cs`` (``U=cs``)
     - 79 ps
     - 46 ps
     - 11,102
     - ``u_tx.pf_head_q[0]`` to ``u_tx.u_crc.state_q[23]``
   * - ``mg_host`` (``U=host``)
     - 17 ps
     - 29 ps
     - 46,752
     - ``u_track.u_wb.g_flops.rd_ptr_q`` to ``u_track.sum_low_q[27]``

Worst paths
-----------

The tables below come from the run that the results above give. Each one lists
the ten latest paths of the top by the layout estimate as ``report.txt`` gives
them (four between registers, four to outputs and two from inputs). The cell
count leaves out the register or macro that launches a path. In the large
build the first row is also the latest path of the whole design. In the small
build the latest path of the whole design (81 ps) runs from
``u_dmp.u_carrier.u_lag.u_angle.y_q[10][31]`` to ``y_q[11][31]`` of the same
angle unit, and it is not among the rows, because the four rows between
registers are all wires between voted register copies (see below).
``report.txt`` also lists the ten worst endpoints of the netlist with an ideal
clock, which are negative where a wide net still waits for its buffers.

.. list-table:: Large build
   :header-rows: 1

   * - Slack (ps)
     - Cells
     - Start
     - End
   * - 43
     - 41
     - ``u_trk.u_refine.modulation_q[0]$_DFF_PN0_/QN``
     - ``u_dmp.load_span_q[31]$_DFFE_PP_/D``
   * - 47
     - 37
     - ``u_dmp.u_carrier.u_lag.u_angle.y_q[6][31]$_DFFE_PN0P_/QN``
     - ``u_dmp.u_carrier.u_lag.u_angle.y_q[7][31]$_DFFE_PN0P_/D``
   * - 49
     - 36
     - ``u_trk.u_carrier.extra_q$_DFFE_PN0P_/QN``
     - ``u_trk.u_carrier.phase_q[30]$_DFFE_PN0P_/D``
   * - 53
     - 40
     - ``u_trk.u_refine.modulation_q[0]$_DFF_PN0_/QN``
     - ``u_dmp.load_span_q[30]$_DFFE_PP_/D``
   * - 452
     - 4
     - ``u_acq.mant_q[15]$_DFF_PN0_/QN``
     - ``m_axi_rready_o``
   * - 620
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_wready_o``
   * - 621
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_arready_o``
   * - 621
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_awready_o``
   * - 1179
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[9]$_DFFE_PN0P_/D``
   * - 1179
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[6]$_DFFE_PN0P_/D``

.. list-table:: Small build
   :header-rows: 1

   * - Slack (ps)
     - Cells
     - Start
     - End
   * - 16
     - 1
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/value_o[44]``
     - ``u_arq.u_rx.u_release.g_copy[0].u_copy/peer_a_i[44]``
   * - 16
     - 1
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/value_o[45]``
     - ``u_arq.u_rx.u_release.g_copy[0].u_copy/peer_a_i[45]``
   * - 16
     - 1
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/value_o[46]``
     - ``u_arq.u_rx.u_release.g_copy[0].u_copy/peer_a_i[46]``
   * - 16
     - 1
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/value_o[51]``
     - ``u_arq.u_rx.u_release.g_copy[0].u_copy/peer_a_i[51]``
   * - 514
     - 2
     - ``u_acq.mant_q[15]$_DFF_PN0_/QN``
     - ``m_axi_rready_o``
   * - 515
     - 2
     - ``u_acq.mant_q[15]$_DFF_PN0_/QN``
     - ``m_axi_bready_o``
   * - 639
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_wready_o``
   * - 686
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_awready_o``
   * - 1198
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[10]$_DFFE_PN0P_/D``
   * - 1198
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[8]$_DFFE_PN0P_/D``

Paths between voted copies
--------------------------

Each copy of a voted register (``mg_tmr_copy``) is kept as a module of its
own, so that the three copies survive synthesis, and synthesis times it apart
from the top against border times that it guesses. The top then still lists
the wire from ``value_o`` of one copy to ``peer_a_i`` of the next, marked
``(border)`` in ``report.txt``. Its slack runs from the guessed output time to
the guessed input time and shows only how the period was shared between the
two modules. The single cell is the fan-out buffer that the estimate adds.

These rows are not register paths. Every ``mg_tmr_reg`` of the design has
``en_i`` tied high, so each copy loads ``d_i`` every clock and its vote of the
two peers is never selected. An upset copy is outvoted at ``q_o`` and
reloaded from ``d_i`` at the next clock. The worst slack of the run is taken
from a timing of the whole design across the module borders, in which the
peer inputs lie on no path, so the border rows do not count in it. The RTL of
the earlier large-build run, which listed rows of ``u_arq.u_xfer.u_request``
at -42 ps and -38 ps beside a worst slack of 99 ps, had ``en_i`` tied high in
the same way. In the first run on the current RTL the large build listed one
such row at 5 ps while the worst slack was 28 ps, and in the next run rows at
-25 ps while the worst slack (-30 ps) came from another path.

On the netlists of the run above, timing from the flip-flop of one copy to the
same bit of the next found no path in either build (bit 97 of
``u_arq.u_xfer.u_request``, copy 1 to copy 0, in the large build, and bit 44
of ``u_arq.u_rx.u_release`` in the small build). The latest path from that
large-build flip-flop ends in ``u_arq.u_xfer.u_lengths`` after 732 ps with an
ideal clock. ``tools/README.rst`` gives the command. A border row can still
crowd real register paths out of the four that ``report.txt`` lists, as in the
small build above.

Layout of the voted units
-------------------------

``mg_arq`` and ``mg_mac`` hold every voted register of the design. Each was
synthesized alone and placed and routed at both corners with ``make pnr``
(large build), on the current RTL. Both meet setup and hold with no DRC
violation. The layout times the flat netlist, with no guessed borders between
the copies.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Setup slack
     - Hold slack
     - DRC violations
     - Make target
   * - ``mg_arq``
     - 117,224
     - 561 ps
     - 61 ps
     - 0
     - ``make pnr PNR_TOPS=mg_arq``
   * - ``mg_mac``
     - 44,662
     - 534 ps
     - 22 ps
     - 0
     - ``make pnr PNR_TOPS=mg_mac``

Before layout, the same runs gave 215 ps (``mg_arq``, 88,017 cells) and
245 ps (``mg_mac``, 32,465 cells) by the layout estimate. These layouts
predate the upset reporting of the link chapter, which brought the units to
105,762 and 37,570 cells before layout, and have not been run again.

What has not been run
---------------------

The full design has not been placed and routed, and neither have ``mg_dfe``,
``mg_acq``, ``mg_trk``, ``mg_dmp``, ``mg_tx`` and ``mg_host`` alone. No
equivalence check of a synthesized or routed netlist against the RTL has been
run. The netlist slack of both builds stays negative (see Results) and has not
been checked path by path. After the two fixes, the unit tests of the changed
modules were run (``dfe_unit_large``, ``dfe_unit_small``, ``acq_unit_large``,
``acq_unit_small``, ``acq_pull_small``, ``common_angle``, ``trk_refine_qpsk``,
``trk_refine_bpsk``, ``trk_refine_noisy``, ``trk_small_refine``,
``trk_qpsk_track``, ``dmp_load_qpsk_0.02_60_3``, ``dmp_load_hailing``,
``dmp_slip``, ``phy_rx_qpsk_25m`` and ``phy_rx_qpsk_4m_small``) and passed. The
two-modem tests were not run again.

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

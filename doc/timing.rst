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

The figures below are from the last run of ``make synth`` on the full design,
with the receive chain's revised acquisition (segment marker search and
data-aided carrier loads) in place.

.. list-table::
   :header-rows: 1

   * - Build
     - Estimate slack
     - Netlist slack
     - Cells
     - Registers
     - Macros
   * - large
     - 99 ps
     - -252 ps
     - 744,070
     - 161,431
     - 45
   * - small
     - 21 ps
     - -183 ps
     - 656,069
     - 147,183
     - 10

Synthesis spends the time it has to spare on area, so most paths end close to
zero slack, and a small slack shows no margin by itself. The latest path moves
between units by up to about 100 ps when the RTL changes elsewhere, so read the
estimate of every run and not only the named path.

Worst paths
-----------

The tables below come from the last run, which the results above give. The
two ``mg_dmp`` paths at the end of the table of fixes had missed by 206 ps and
3 ps in the runs before it. In that run the four paths of the large build
between the copies of the voted transfer request of ``mg_arq`` show -42 ps and
-38 ps, with no cell on the side of the top, while the worst slack of the run
by the estimate is 99 ps. The two figures have not been reconciled, so these
paths stand in the known issues until a layout of ``mg_arq`` (or the full
design) times them. Each table gives the latest path of the whole design
first, with the slack of the run, and then the ten latest paths of the top by the layout estimate as
``report.txt`` lists them (four between registers, four to outputs and two
from inputs), all from the same run of ``make synth``. The cell count leaves
out the register or macro that launches a path, and the run gives none for
the whole design. The four paths between registers end at the inputs of a
voted register copy, which synthesis builds apart from the top, so they hold
no cell on the side of the top. ``report.txt`` also lists the ten worst
endpoints of the netlist with an ideal clock, which are negative where a wide
net still waits for its buffers.

.. list-table:: Large build
   :header-rows: 1

   * - Slack (ps)
     - Cells
     - Start
     - End
   * - 99
     - 
     - ``u_trk.u_refine.u_angle.y_q[8][31]$_DFFE_PN0P_/QN``
     - ``u_trk.u_refine.u_angle.y_q[9][31]$_DFFE_PN0P_/D``
   * - -42
     - 0
     - ``u_arq.u_xfer.u_request.g_copy[1].u_copy/value_o[90]``
     - ``u_arq.u_xfer.u_request.g_copy[0].u_copy/peer_a_i[90]``
   * - -42
     - 0
     - ``u_arq.u_xfer.u_request.g_copy[1].u_copy/value_o[89]``
     - ``u_arq.u_xfer.u_request.g_copy[0].u_copy/peer_a_i[89]``
   * - -38
     - 0
     - ``u_arq.u_xfer.u_request.g_copy[1].u_copy/value_o[91]``
     - ``u_arq.u_xfer.u_request.g_copy[0].u_copy/peer_a_i[91]``
   * - -38
     - 0
     - ``u_arq.u_xfer.u_request.g_copy[1].u_copy/value_o[88]``
     - ``u_arq.u_xfer.u_request.g_copy[0].u_copy/peer_a_i[88]``
   * - 552
     - 2
     - ``u_acq.mant_q[15]$_DFF_PN0_/QN``
     - ``m_axi_bready_o``
   * - 613
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_awready_o``
   * - 614
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_wready_o``
   * - 621
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_arready_o``
   * - 1208
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[9]$_DFFE_PN0P_/D``
   * - 1208
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[5]$_DFFE_PN0P_/D``

.. list-table:: Small build
   :header-rows: 1

   * - Slack (ps)
     - Cells
     - Start
     - End
   * - 21
     - 
     - ``u_trk.u_carrier.waiting_q$_DFFE_PN0P_/QN``
     - ``u_trk.u_carrier.freq_q[31]$_DFFE_PN0P_/D``
   * - 16
     - 0
     - ``u_arq.u_rx.u_release.g_copy[2].u_copy/value_o[44]``
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/peer_a_i[44]``
   * - 16
     - 0
     - ``u_arq.u_rx.u_release.g_copy[2].u_copy/value_o[45]``
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/peer_a_i[45]``
   * - 16
     - 0
     - ``u_arq.u_rx.u_release.g_copy[2].u_copy/value_o[46]``
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/peer_a_i[46]``
   * - 16
     - 0
     - ``u_arq.u_rx.u_release.g_copy[2].u_copy/value_o[51]``
     - ``u_arq.u_rx.u_release.g_copy[1].u_copy/peer_a_i[51]``
   * - 340
     - 4
     - ``u_acq.mant_q[15]$_DFF_PN0_/QN``
     - ``m_axi_bready_o``
   * - 436
     - 4
     - ``u_acq.mant_q[15]$_DFF_PN0_/QN``
     - ``m_axi_rready_o``
   * - 536
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_wready_o``
   * - 558
     - 2
     - ``u_rst_sync.sync_q[1]$_DFF_PN0_/QN``
     - ``s_axil_arready_o``
   * - 1195
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[9]$_DFFE_PN0P_/D``
   * - 1195
     - 3
     - ``adc_valid_i``
     - ``u_dfe.in_q[11]$_DFFE_PN0P_/D``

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

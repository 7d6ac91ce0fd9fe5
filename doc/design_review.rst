Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below gives the failing case, its
severity, the fix taken into the specification and the test or run that
covers it. A test named here that fails, or a run not built yet, is carried
in the known-issues list.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One lost SEQ frame with about 30 frames in flight makes every later frame a gap. Each gap sends a flagged PLCW, the sender goes back about 30 times and the retransmission limit ends the session.
     - serious
     - Retransmit flag set once per gap episode and repeated only on the PLCW timer. The sender acts once per resume point, and one go-back is one retransmission.
     - ``make model`` (session model); ``arq_unit`` and ``link_arq``, one lost frame with many in flight; ``top_large_e2e_one_loss`` at the top level (``make e2e-long``)
   * - DR-2
     - Without a lead-in the first block of every burst is lost while the receiver acquires, so a one-block hail reply or turn pass is never heard.
     - serious
     - Every burst and every transmission after a parameter switch starts with a lead-in of uncoded K' = 512 idle blocks lasting at least the acquisition time.
     - ``tx_symbols`` (lead-in length at every burst start and restart); two-modem hailing test ``top_large_hail_reply``
   * - DR-3
     - After a renegotiation only one direction works. One side falls back, the other commits, and neither hears the other again.
     - serious
     - Commit only after hearing valid blocks and receiving the peer's confirmation, revert at the deadline otherwise, and move to the hailing parameters after silence.
     - ``make model`` (session model with one-way loss, and renegotiations whose switch fails one way or both); ``mac_unit`` case 4 (a switch that fails one way only) and case 20 (reverted renegotiations)
   * - DR-4
     - The scrub reads a word with one flipped bit, the DMA writes new data to it, and the scrub writes the corrected old word back.
     - serious
     - Scrub read, correction and write-back hold the macro pair with no write between them, and the scrub visits only written words of queued, held or delivery buffers.
     - ``link_buf`` (writes that meet a scrub write-back on one word); ``no_write_during_scrub`` assertion
   * - DR-5
     - Random SRAM contents decode as double errors, so the scrub flags held frames again and again.
     - serious
     - The frame store and the codeword buffers are written with valid zero codewords after reset before any request is accepted.
     - every macro model starts random; ``link_buf`` initialization case expects no double-error report
   * - DR-6
     - Frames 20 to 24 accepted and awaiting DMA, double error in 23, V(R) rewound to N(R) = 20: frames 20 to 22 are delivered twice.
     - serious
     - V(R) is set to the bad frame's sequence number, dropping only it and later accepted frames. A bad frame under DMA is not completed and N(R) does not pass it.
     - ``make model`` (receive pipeline model); ``link_arq`` double errors behind others and under DMA; ``arq_unit``
   * - DR-7
     - An acknowledgment arrives while a held frame is being fetched again, the release is refused and the buffer leaks. A DMA error during the fetch stalls the sender without bound.
     - serious
     - Release deferred to the end of the fetch. A DMA error during the fetch ends the session with its own cause.
     - ``link_buf`` (release deferred during a fetch again); ``host_refetch`` (acknowledgment during a fetch, read error ends the session)
   * - DR-8
     - A posterior memory in single-port macros needs a load pass and too many accesses, so 30 iterations miss the two-buffer deadline.
     - serious
     - Posterior and check-message memories are banked register arrays, and the first iteration reads the codeword buffer. Deadline restated as 6,759 clocks. The two codeword buffers share one single-port array, where a column write holds a codeword read for one clock.
     - ``ldd_unit_budget``, ``ldpc_ldd_throughput`` (rate 1/2 K' = 1024 at 30 iterations, then uncoded K' = 512 at 25 Msym/s timing, no drop), ``ldd_unit_cycles`` (clocks per rate and size class) and ``ldd_unit_port_share`` (column writes at one LLR per clock during codeword reads)
   * - DR-9
     - A FER of 1e-2 through two full modems needs hours per point.
     - serious
     - Measured on the receive chain alone; passes when the RTL FER at the model's 1e-2 point plus 0.5 dB is at most 1e-2.
     - ``phy_rx_implementation_loss_short``; the full run is ``make phy-long``
   * - DR-10
     - 200 acquisition bursts at 1 Msym/s cost about 160 M clocks at top level.
     - serious
     - Receive-chain harness, each burst ending at marker lock.
     - ``phy_rx_acquisition_short``; the full run is ``make phy-long``
   * - DR-11
     - The reference scenario could exceed the half-hour set, and differentially coherent detection at 12 dB would lose most uncoded frames.
     - serious
     - SNR is Es/N0 at the receiver input. Detection is coherent with differential decoding, and the scenario runs at 25 Msym/s as parallel jobs.
     - ``make scenario``, in CI: the image in four uncoded and two rate 4/5 slices as six parallel jobs, each a session of its own, with every SEQ frame delivered exactly once over the whole image
   * - DR-12
     - After renegotiation from 25 to 1 Msym/s one frame lasts longer than the sender timeout, so every frame is resent until the limit.
     - serious
     - The sender timeout in force is derived at each switch from the programmed allowance plus the airtime of a maximum-length frame in each direction.
     - ``mac_unit`` case 1 and every switch of cases 7 to 19 (airtime terms of the sender timeout after each renegotiation); ``top_large_reneg_64`` (renegotiation down and up with 64 frames outstanding, ``make reneg-long``), see the known issues for its result
   * - DR-13
     - A go-back resends a frame whose acknowledgment then arrives, and the buffer is freed and refilled while ``mg_cs`` still reads it.
     - minor
     - Sending flag in ``mg_buf``. The release takes effect when the read ends.
     - ``link_buf`` (release deferred while sending); ``link_arq``
   * - DR-14
     - A live parity upset reloads a pending shadow value mid-session and changes a parameter in use.
     - minor
     - Parameters in use live in voted ``mg_mac`` state. The reload from the shadow happens only when no write is pending.
     - ``host_cfg`` (live parity errors with and without a pending write)
   * - DR-15
     - An EXP frame with a double error is fetched again from memory the host may have reused.
     - minor
     - EXP frames with a double error are dropped and counted.
     - ``host_refetch`` (EXP frames are not fetched again); ``link_arq``
   * - DR-16
     - Reset with AXI bursts outstanding leaves stale responses in the interconnect.
     - minor
     - ``rst_ni`` resets both AXI interfaces and the testbench resets its AXI models with it.
     - ``host_reset`` (reset in mid-traffic, access in the first clock after); ``top_large_reset`` (``make top``)
   * - DR-17
     - The last frame before a full window is accepted while its DMA is in flight, the PLCW carries the old N(R) and the window stays shut until the PLCW timer.
     - minor
     - A PLCW is also requested whenever N(R) advances.
     - ``link_arq`` (PLCW when N(R) advances with a full window)
   * - DR-18
     - The symbol rates form the grids 25/R and 4/R, so the builds share only 1/k Msym/s.
     - minor
     - No change. The matched filter needs a fixed oversampling, and both builds share the hailing rate.
     - none
   * - DR-19
     - Below about 0.73 Msym/s the band-edge loop cannot pull in 1 MHz and the CIC aliases signals far off the NCO.
     - minor
     - Stepped NCO search around the carried-over frequency below the hailing rate, and on a detection a scan of the neighbouring steps by band-edge power before the FLL starts.
     - ``acq_search_large``, ``acq_search_small`` (0.25 and 0.125 Msym/s with offsets up to 0.9 MHz)
   * - DR-20
     - Traffic and window figures were off.
     - minor
     - Figures corrected (22 MB/s, user rate about 10% under 40 Mb/s).
     - none

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Only one modem resets. Its new session uses the old session number, the peer drops the new frames as repeats and acknowledges frames its host never received.
     - serious
     - New-session hails carry a mark. On one, the responder ends any old session and clears its go-back-n state before it accepts. A proposal from an unknown session is refused.
     - ``make model`` (session model, caller reset); ``mac_unit`` case 5
   * - R2-2
     - Synthesis merges the three copies of a triplicated register, and every functional check still passes.
     - serious
     - Each copy sits in a module of its own with keep attributes, and the elaboration flow counts three flip-flops per voted bit in the synthesized netlist.
     - ``make elab`` (triplication check of ``mg_arq`` and ``mg_mac`` in their synthesized netlists)
   * - R2-3
     - Hailing works but the proposed parameters do not. Both sides revert, contact returns, the watchdog never expires and the same proposal repeats forever.
     - serious
     - After a failed switch the caller proposes a more robust set. Only a committed switch restarts the session watchdog during negotiation.
     - ``make model`` (step rule); ``mac_unit`` cases 3 and 4
   * - R2-4
     - EXP traffic keeps a lost SEQ frame from being resent, yet every sender timeout counts as a retransmission, so the limit ends a healthy session.
     - serious
     - A retransmission counts only when the restarted frame is sent, and its timeout starts then.
     - ``make model``; ``link_arq`` (EXP traffic holding back a lost SEQ frame)
   * - R2-5
     - With unequal symbol rates the peer's PLCW timer is far longer than the sender timeout, so one lost PLCW ends a healthy session.
     - serious
     - Link timers count microseconds, a repeated SEQ frame also requests a PLCW, and the sender timeout in force covers the airtime of a maximum-length frame in each direction.
     - ``link_arq`` (unequal rates with a lost PLCW); ``mac_unit`` case 1 (airtime terms)

Review of the revised acquisition
---------------------------------

The section on acquisition at low Es/N0 was reviewed again after the first
design missed its target. The reviewer worked the cases with small numerical
models of its own. The receive-chain RTL follows the revised rules, and the
known-issues list gives the targets that it meets and misses.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AQ-1
     - At Es/N0 3 dB even an ideal band-edge estimate over 700 symbols spreads about 0.012 Rs, so a hand-off within ±0.01 Rs in 99% of bursts holds in only about 58%.
     - serious
     - The FLL gives a coarse estimate only (±0.05 Rs in 99%), and the fine estimate is data-aided over known symbols.
     - ``make phy-model`` (hand-off error per burst at 25 and 1 Msym/s); ``phy_rx_acquisition`` in ``make phy-long``
   * - AQ-2
     - Without a lead-in (a loss of lock in mid-transfer, or a lead-in cut by a dropout) the decision-directed loop must pull in from the FLL's residual, which fails in 20% to 68% of attempts at 3 dB.
     - serious
     - The carrier loop is loaded from a data-aided estimate over each marker, and re-entry starts from the last good frequency without the FLL.
     - ``phy_rx_lock_loss``, ``phy_rx_leadin_cut_tracking``, ``phy_rx_leadin_cut_pull``; ``top_large_recovery`` (``make top``)
   * - AQ-3
     - Differential marker correlation over 32 QPSK symbols finds about 89% of markers at 3 dB at a false-lock rate of 1% per lead-in, and a fixed threshold only about 26%.
     - serious
     - Coherent correlation over segments of eight symbols, segment magnitudes summed and compared with the window's own power, on symbols before differential decoding in every modulation.
     - ``make phy-model`` (per-marker detection and false alarms on lead-ins and noise)
   * - AQ-4
     - With hand-off at about 700 symbols, short QPSK blocks leave one or two markers before 1,500 symbols, so 97% per burst fails the 200-burst gate about one time in five.
     - serious
     - Timing recovery and the marker search start at burst detection when the raw offset is within the search tolerance (R = 1 in the large build), and at least 99.5% of markers are found.
     - ``make phy-model`` (symbol of lock per burst); ``phy_rx_acquisition`` in ``make phy-long``
   * - AQ-5
     - An idle pattern balanced for QPSK at one roll-off still biases DQPSK and the other roll-offs by up to 0.008 Rs, and its correlation with the marker can false-lock at one offset in every burst.
     - minor
     - The idle payload is chosen against QPSK and DQPSK at every roll-off, with a cap on the marker-search metric at every offset.
     - ``python3 rtl/tx/gen_idle_payload.py --check`` (run by ``make phy-model``)
   * - AQ-6
     - The on-air format still said idle blocks carry the scrambled zero pattern, so a transmitter built from it sends the wrong known symbols.
     - minor
     - The on-air format and the transmitter chapter name the fixed idle payload.
     - ``tx_symbols``, ``tx_symbols_small`` (idle codeblock against the model)
   * - AQ-7
     - After a loss of lock the framer stays in its flywheel and searches again only after several missed markers.
     - minor
     - A loss of lock also restarts the marker search.
     - ``phy_rx_lock_loss`` (framer back to search within 64 clocks of the loss)

Host interface (mg_host)
========================

``mg_host`` connects the modem to the flight computer. It serves the
register port (AXI4-Lite), keeps the configuration in shadow and live copies,
moves frames between host memory and the frame store through an AXI4 manager,
raises the interrupt, counts link events and holds the snapshot window. The
register map, descriptor layout and interrupt bits are those of the interface
document. This chapter gives the timing and the rules behind them.

The unit is built from the blocks below.

.. list-table::
   :header-rows: 1

   * - Block
     - File
     - Function
   * - Register port
     - ``mg_host_axil.sv``
     - AXI4-Lite handshakes, one write and one read at a time
   * - Register decode
     - ``mg_host_regs.sv``
     - address decode, ``CMD``, ``STATUS``, interrupt, read pipeline
   * - Configuration
     - ``mg_host_cfg.sv``
     - shadow and live copies with parity, apply rules, unit configuration
   * - Counters
     - ``mg_host_counters.sv``
     - the 28 link counters
   * - Snapshot
     - ``mg_host_snap.sv``
     - scalars and the ring of 64 equalized symbols
   * - Ring
     - ``mg_host_ring.sv``
     - one per ring: ring registers, pointers, descriptor prefetch, completion slots
   * - Read engine
     - ``mg_host_dma_rd.sv``
     - AR arbitration and R routing by ID
   * - Write engine
     - ``mg_host_dma_wr.sv``
     - AW arbitration, W data in address order, B routing by ID
   * - Ownership port
     - ``mg_host_xfer.sv``
     - requests to the frame store, one at a time
   * - Transmit fetch
     - ``mg_host_fetch.sv``
     - allocation, payload reads, hand-over to ``mg_arq``, fetching again
   * - Transmit table
     - ``mg_host_track.sv``
     - buffer table, completions, double errors in held frames
   * - Receive delivery
     - ``mg_host_rx.sv``
     - frame store reads, payload and descriptor writes
   * - Top
     - ``mg_host.sv``
     - the blocks above and the frame store port arbiter

Register port
-------------

The port takes an address and a data beat in any order. A write is carried
out in the clock after both have been taken, and ``bvalid`` rises in the
clock after that. The port takes the next address and data while the
response waits, and carries the next write out once the response has been
taken. A read samples every register in the clock after its address was
taken, and ``rvalid`` rises three clocks later. The next read address is taken
once the data has been taken. All responses are ``OKAY``.

The ready outputs are low in reset and rise in the first clock after it,
so a request waiting at the release is taken at the first rising edge of
``clk_i`` with ``rst_ni`` high. They are gated by ``rst_ni`` itself, which
``mg_modem`` takes from its reset synchronizer flop, and every register behind
the port is out of reset in that clock. The synchronizer adds the two clocks
of the interface document.

``CMD`` bits act in the clock after the write is carried out: ``connect_o``
and ``teardown_o`` pulse for one clock, the counters clear, and the snapshot
is captured or released.

``PHY_IN_USE`` shows the rate divisor and modulation of ``tx_phy_i`` and
``rx_phy_i``, the parameters ``mg_mac`` has in use, and
``session_i.committed``. Channel and roll-off are not shown.

Configuration
-------------

Each ``CFG_*`` register has a shadow copy, a live copy, an even parity bit
for each (the XOR of the 32 stored bits and the parity bit is zero) and a
pending flag. A host write merges the byte strobes into the shadow, clears
bits outside the register's fields, writes the shadow parity and sets
pending.

In every clock, for every register:

#. The register applies when ``frame_boundary_i`` or ``session_start_i`` is
   high, or ``tx_frame_active_i`` or ``session_i.active`` is low.
#. If the shadow fails its parity check, nothing is copied.
#. Otherwise the shadow is copied to the live copy (with its parity bit) when
   the register applies and is pending, or at once when the live copy fails
   its parity check and nothing is pending. A copy clears pending.
#. A write in the clock of a copy leaves the register pending, so its new
   value is copied at the next apply. The copy itself takes the old shadow.

A live copy that fails its check while a write is pending keeps its faulty
value until the pending value is copied. A shadow that fails its check stays
in error, and is never copied, until it is written again. Each copy raises
its interrupt bit (``live_parity`` or ``shadow_parity``) and counts once in
``PARITY`` when it enters the error state. It counts again only after it has
left that state (repaired or written) and failed once more. The interrupt
bits and the count appear two clocks after the faulty value.

The live copies drive the unit configuration without a register stage.

.. list-table::
   :header-rows: 1

   * - Output field
     - Live register field
   * - ``dfe_cfg_o.agc_target``, ``agc_step``, ``dc_shift``
     - ``CFG_DFE`` [15:0], [19:16], [23:20]
   * - ``acq_cfg_o.detect_ratio``, ``fll_gain``
     - ``CFG_ACQ0`` [15:0], [31:16]
   * - ``acq_cfg_o.settle_symbols``, ``leadin_symbols``
     - ``CFG_ACQ1`` [15:0], [31:16]
   * - ``trk_cfg_o`` six gains
     - ``CFG_TRK0`` [3:0] to [23:20], in the order of the interface document
   * - ``trk_cfg_o.lock_threshold``, ``lock_symbols``
     - ``CFG_TRK1`` [15:0], [31:16]
   * - ``dmp_cfg_o.marker_threshold``, ``flywheel_misses``
     - ``CFG_RX`` [3:0] times 4, [7:4]
   * - ``ldd_cfg_o.max_iter``
     - ``CFG_RX`` [12:8]
   * - ``tx_cfg_o.leadin_symbols``, ``ramp_symbols``
     - ``CFG_TX0`` [15:0], [23:16]
   * - ``tx_cfg_o.tx_gain``
     - ``CFG_TX1`` [11:0]
   * - ``arq_cfg_o.window``, ``retx_limit``
     - ``CFG_ARQ`` [6:0], [15:8]
   * - ``arq_cfg_o.sender_timeout_us``, ``plcw_timer_us``
     - ``CFG_SENDER_TIMEOUT`` [23:0], ``CFG_PLCW_TIMER`` [23:0]
   * - ``mac_cfg_o.enable``, ``caller``, ``auto_rehail``, ``full_duplex``, ``pin_params``, ``pin_code_rate``, ``pinned_code_rate``
     - ``CFG_MODE`` [0], [1], [2], [3], [4], [5], [7:6]
   * - ``scrub_enable_o``
     - ``CFG_MODE`` [8]
   * - ``mac_cfg_o.local_addr``, ``peer_addr``
     - ``CFG_ADDR`` [15:0], [31:16]
   * - ``mac_cfg_o.proposal_fwd``, ``proposal_rev``, ``hail_phy``
     - ``CFG_*_FREQ`` as ``chan_freq``, ``CFG_*_PHY`` [7:0] ``rate_div``, [9:8] ``modulation``, [11:10] ``rolloff``
   * - ``mac_cfg_o.recovery_us``, ``watchdog_us``, ``switch_deadline_us``
     - ``CFG_RECOVERY``, ``CFG_WATCHDOG``, ``CFG_SWITCH_DEADLINE`` [23:0]
   * - ``mac_cfg_o.turn_timeout_us``
     - ``CFG_TURN`` [15:0] times 10
   * - ``mac_cfg_o.burst_blocks``
     - ``CFG_TURN`` [31:16]
   * - ``mac_cfg_o.adapt_up_esn0``, ``adapt_down_esn0``, ``adapt_hold_blocks``, ``reneg_hold_ms``
     - ``CFG_ADAPT`` [7:0], [15:8], [19:16], [31:24]

Backdoor
~~~~~~~~

A testbench reaches every copy through the hierarchical names below, where
``i`` is (offset - 0x040) / 4 of the register (0 for ``CFG_ADDR``, 23 for
``CFG_TX1``) and the path starts at the ``mg_host`` instance. Each is a whole
variable, so you can ``force`` it and ``release`` it in the same time step
between clock edges. The variable then keeps the forced value until the
design writes it again.

.. list-table::
   :header-rows: 1

   * - Path
     - Content
   * - ``u_cfg.g_reg[i].shadow_q``
     - shadow copy, 32 bits
   * - ``u_cfg.g_reg[i].shadow_par_q``
     - shadow parity bit
   * - ``u_cfg.g_reg[i].live_q``
     - live copy, 32 bits
   * - ``u_cfg.g_reg[i].live_par_q``
     - live parity bit
   * - ``u_cfg.g_reg[i].pending_q``
     - a write waits for the next apply

Interrupt
---------

``IRQ_STATUS`` takes the events below and ``irq_o`` is registered, one clock
after the status and enable bits that set it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - ``seq_done``, ``exp_done``, ``rx_done``
     - ``TAIL`` of that ring moves
   * - ``session_up``
     - ``session_start_i``
   * - ``session_end``
     - ``session_end_i``, which also loads ``END_CAUSE`` from ``end_cause_i``
   * - ``dma_error``
     - a ring enters the stopped state
   * - ``live_parity``, ``shadow_parity``
     - a copy enters its error state
   * - ``double_error``
     - ``ded_valid_i``, whatever the owner
   * - ``rx_waiting``
     - ``rxq_valid_i`` is high while delivery is idle and the receive ring offers no descriptor, once per such wait
   * - ``tmr_upset``
     - ``arq_evt_i.tmr_upset`` or ``mac_upset_i``, the corrected-upset events of the link chapter

AXI4 manager
------------

Every transfer is an INCR burst of 8-byte beats (``size`` 3) of at most 256
beats that never crosses a 4 KiB boundary. Each stream has its own ID, so
responses of one stream come in order and the streams overlap freely.

.. list-table::
   :header-rows: 1

   * - ID
     - Reads
     - Writes
   * - 0
     - SEQ descriptors, 2 beats
     - SEQ completions, 1 beat
   * - 1
     - EXP descriptors, 2 beats
     - EXP completions, 1 beat
   * - 2
     - receive descriptors, 2 beats
     - receive completions, 1 beat
   * - 3
     - transmit payload and fetching again
     - receive payload

The read engine takes one request per clock by round robin into the AR
register and has no limit on bursts in flight. Read data enters a two-entry
buffer, so ``rready`` comes from a register, and is routed by ``rid``. The
descriptor streams reserve room for everything they ask for. Payload beats
wait in the buffer while the frame store port is behind, which holds up the
beats behind them for a few clocks at most. The write engine also takes
requests by round robin, issues AW without waiting for data, and sends W data
in the order of the addresses, the payload beats as the receive side supplies
them. Up to four bursts can have their AW issued ahead of their data. Write
responses enter a two-entry buffer and are routed by ``bid``. The engines
neither wait for a response before the next request nor reorder requests of
one ID.

A completion is one beat at descriptor + 8 with strobes ``0x0F``, so only
bytes 8 to 11 are written.

Rings
-----

Each ring keeps three pointers, all modulo the ring size.

* The fetch pointer is the next descriptor to read. Descriptors are read
  ahead, each as one 2-beat burst, up to four per ring in flight or queued.
  Reading stops at ``HEAD``, and stops while fetch pointer - ``TAIL`` is at
  least the number of completion slots - 1 (128 SEQ and 16 EXP in the large
  build, 32 SEQ and 16 EXP in the small, 16 receive).
* The hand-over pointer is one past the last descriptor whose frame the
  modem has taken. A transmit descriptor is taken when its buffer is
  allocated, a receive descriptor when delivery of a frame into it starts.
* ``TAIL`` is one past the last completed descriptor.

Prefetch runs only while the ring is enabled and not stopped, the frame store
has finished its initialization (``buf_init_done_i``) and the unit is out of
reset. Each descriptor read computes base + 16 idx in two clocks (low 29 bits,
then the carry into the upper 16), so a ring starts at most one read every
four clocks.

The descriptor at the head of the queue is checked before it is offered. A
read error stops the ring with cause 1, a clear owner bit with cause 3, and a
transmit length above 2,040 with cause 4. The ring then stops at that
descriptor: the queue is flushed and the fetch pointer returns to the
hand-over pointer. Reads already in flight are dropped when they return,
because each read carries the flush count it was started in.

A stop, a disable and a rewind all flush the queue. Enabling the ring again
restarts reading at the hand-over pointer. Completions keep their own slots,
one flag per descriptor modulo the number of slots, and ``TAIL`` moves by one
per clock while the flag at ``TAIL`` is set. Transmit completions therefore
can arrive in any order.

Transmit fetch
--------------

For each SEQ or EXP descriptor the unit:

#. takes the descriptor from the queue into the slot of its ring, which
   advances the hand-over pointer;
#. asks ``mg_buf`` for a buffer (``BUF_OP_ALLOC``, class ``CLASS_SEQ`` or
   ``CLASS_EXP``, to ``OWN_HOST_FILL``, with the length). When both slots
   hold a descriptor the EXP slot goes first. A refused request waits 16
   clocks in that class while the other class may go ahead, and is never
   dropped;
#. writes word 0 of the buffer as zero, reads the payload, ceil(len / 8)
   words, as one burst or two when it crosses a 4 KiB page, and writes it to
   words 1 to ceil(len / 8) of the buffer. Bytes past the length in the last
   word are written as zero. A frame of length 0 reads nothing. Word 0 is
   cleared because ``mg_cs`` never reads it but the scrub does, and a double
   error left there would start fetching again after every fetch;
#. once the frame store has taken the last word, transfers the buffer from
   ``OWN_HOST_FILL`` to ``OWN_SEQ_QUEUE`` or ``OWN_EXP_QUEUE``, enters it in
   the transmit table (ring, index, host address, length) and queues
   ``txq_o`` {buffer, type, length}.

At most three new frames are between allocation and hand-over to
``mg_arq``, and at most four frames (new ones and fetches again) are between
allocation and the final transfer. Frames of both rings share one pipeline
in allocation order.

A read error on a payload stops that ring with cause 1 at the failed
descriptor, whose buffer and those of later frames of the same ring already
in the pipeline are freed (``OWN_HOST_FILL`` to ``OWN_FREE``). The ring
fetches nothing until those frames have left the pipeline, and after it is
enabled again it fetches the failed descriptor first, so no frame is sent
twice or out of order.

Transmit completion
-------------------

A ``tx_done_i`` {buffer, status} is taken into a one-entry register
(``tx_done_ready_o`` is low while it is full). The table gives the ring, the
index and the length. The entry is cleared, and a completion write with
{owner 0, status, length} goes to the descriptor. When its write response
arrives, the slot of that index is set and ``TAIL`` moves past every
completed descriptor in order. Up to eight completion writes per ring can
wait for their responses.

``mg_arq`` must not hand the buffer to anyone else before the ``tx_done``
handshake (it frees it at or after the handshake), and it must send
``tx_done`` only for a buffer handed over on ``txq``. The RTL checks both by
assertion. SEQ completions come in ring order by the link protocol. A write
error on a completion stops the ring with cause 2, and the slot is still set.

Fetching again
--------------

A ``ded_valid_i`` whose owner is ``OWN_SEQ_QUEUE`` or ``OWN_HELD`` marks the
buffer for fetching again, noting that owner. A double error with any other
owner is left to ``mg_arq``, but it still sets ``double_error``. One marked
buffer is served at a time, the lowest number first:

#. If the buffer is no longer in the transmit table (its frame completed),
   the mark is dropped.
#. The unit transfers the buffer from the noted owner to ``OWN_REFETCH``.
   When this is refused (the buffer is being sent, or ``mg_arq`` moved it
   between ``OWN_SEQ_QUEUE`` and ``OWN_HELD``) it waits 16 clocks, tries the
   other of the two owners, and goes on trying while the frame is in the
   table.
#. It clears word 0 and reads the frame again from the host address of the
   table into words 1 on, as for a new frame, and transfers the buffer from
   ``OWN_REFETCH`` back to the owner it came from.

A read error during this pulses ``refetch_error_o`` for one clock, and the
buffer is still transferred back. ``mg_mac`` ends the session. The ring is
not stopped. A completion for a buffer that is being fetched again is
written back at once. The buffer itself leaves the fetch through the
release pending in ``mg_buf``.

Receive delivery
----------------

For each ``rxq_i`` {buffer, type, sequence, length}, in the order
``mg_arq`` offers them, the unit:

#. takes the frame when the receive ring offers a descriptor (the frame
   waits otherwise), which advances the hand-over pointer;
#. reads buffer words 0 to ceil(len / 8) through the memory port, with
   reads pipelined and at most eight words read and not yet sent. Word 0
   gives the session number;
#. writes words 1 on to the host buffer as one INCR burst, or two when the
   buffer crosses a 4 KiB page, with the byte strobes of the length on the
   last beat;
#. when every write response of the frame has arrived, writes the
   descriptor {owner 0, status 0, type, session, sequence, length};
#. when that write response arrives, advances ``TAIL`` and pulses
   ``rx_delivered_o`` {buffer, ok 1} in the first clock in which ``TAIL``
   reads the new value.

The next frame is read while earlier frames wait for their responses, up to
two frames ahead. Every frame taken is answered on ``rx_delivered_o`` exactly
once and in order.

If a read of the frame store returns a double error, the frame still
completes its payload bursts (the data is meaningless), its descriptor is
given back (the hand-over pointer returns to it, so the next frame uses it)
and the answer is ok 0. A write error on the payload or the descriptor stops
the ring with cause 2 at that descriptor, and the answer is ok 0. Frames
already taken behind it are answered ok 0 too and their descriptors are not
completed. ``mg_arq`` frees receive buffers after every answer.

Frame store port
----------------

The memory port carries the payload writes of the transmit fetch and the
reads of the receive delivery. A one-entry register holds the request until
``mem_req_ready_i``, and the two sources take turns when both wait. Every
read response (``mem_rsp_valid_i``) belongs to the receive delivery, in
order. The unit needs no fixed response latency, but its read-ahead limit
of eight words assumes at most eight reads outstanding.

Counters
--------

The events are registered on entry and counted one clock later. A counter
adds every event of a clock, so a row fed by several sources can step by
more than one.

.. list-table::
   :header-rows: 1

   * - Counter
     - Events
   * - ``EXP_TX``, ``SEQ_TX``, ``SEQ_RETX``
     - ``arq_evt.exp_tx``, ``seq_tx``, ``seq_retx``
   * - ``TOTAL_TX``
     - ``arq_evt.exp_tx`` + ``seq_tx`` + ``seq_retx``
   * - ``EXP_RX_OK``, ``SEQ_RX_OK``, ``SEQ_RX_GAP``, ``SEQ_RX_REP``
     - ``arq_evt.exp_rx_ok``, ``seq_rx_ok``, ``seq_rx_gap``, ``seq_rx_rep``
   * - ``TOTAL_RX``
     - ``cs_evt.rx_frame_ok``
   * - ``PLCW_TX``, ``PLCW_RX``
     - ``arq_evt.plcw_tx``, ``plcw_rx``
   * - ``BLK_OK``, ``BLK_UNCORRECTABLE``, ``BLK_DROPPED_BUSY``
     - ``ldd_evt.blk_ok``, ``blk_uncorrectable``, ``blk_dropped_busy``
   * - ``HDR_BAD``
     - ``dmp_evt.hdr_bad``
   * - ``CRC_ERROR``, ``LEN_ERROR``, ``PARTIAL_DROP``, ``CTRL_BAD``, ``NO_BUFFER``, ``ADDR_MISMATCH``
     - ``cs_evt.rx_crc_error``, ``rx_len_error``, ``rx_partial_drop``, ``rx_ctrl_bad``, ``rx_no_buffer``, ``rx_addr_mismatch``
   * - ``SEC``
     - ``ldd_evt.sec_corrected`` + ``buf_evt.sec_corrected`` + ``tx_evt.cw_sec``
   * - ``DED``
     - ``ldd_evt.ded_detected`` + ``buf_evt.ded_detected`` + ``tx_evt.cw_abort``
   * - ``TX_ABORT``
     - ``cs_evt.tx_frame_abort``
   * - ``GO_BACK``, ``TIMEOUT``
     - ``arq_evt.go_back``, ``timeout``
   * - ``MARKER_LOST``
     - ``dmp_evt.marker_lost``
   * - ``PARITY``
     - configuration copies entering their error state
   * - ``TMR_UPSET``
     - ``arq_evt.tmr_upset`` + ``mac_upset``

``CMD.clear_counters`` zeroes every counter in the clock after the write is
carried out, and the events of that clock are lost.

Snapshot
--------

While released, the scalar registers load ``dfe_snap_i`` and ``trk_snap_i``
every clock, and every ``sym_valid_i`` writes ``{sym_i.im, sym_i.re}`` into a
ring of 64 entries. The capture pulse stops both at the end of its clock, so
the window holds the sources of the clock after the ``CMD`` write is carried
out, and the ring ends with the last symbol of that clock. ``SNAP_SYM[k]``
reads entry (next + k) mod 64, where next is the entry the next symbol would
take, so k = 0 is the oldest. The ring resets to zeros.

Reset
-----

Every register of the unit resets with ``rst_ni``. In reset every ready and
valid output is low. The register port is ready from the first clock after
reset, as described above. The DMA manager outputs, the frame store
requests and the interrupt stay low in that clock too. The DMA reads no
descriptor until ``buf_init_done_i`` is high, and since the rings reset
disabled, nothing moves until the host programs them again. A reset in the
middle of a transfer forgets it, so the AXI interconnect and the memory must
be reset with the modem.

Checks in the RTL
-----------------

* Every AXI output channel holds its valid and payload until ready, no burst
  crosses 4 KiB, ``wlast`` marks exactly the last beat of each burst, and no
  read data or write response arrives for an ID with nothing in flight.
* No DMA manager, frame store or transfer request output is high in the
  first clock after reset. The register port readies in and after reset are
  checked by the unit testbench, because an assertion is disabled in reset.
* The frame store and ownership requests stay stable while they wait.
* A descriptor is offered in hand-over order, and a completion slot is never
  set twice.
* A completion names a buffer that was handed over, and a buffer is never
  handed over twice without a completion between.
* Receive deliveries never read more than the data buffer can take, and the
  transmit pipeline never holds more than four jobs.

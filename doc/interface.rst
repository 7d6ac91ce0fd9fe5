Interface
=========

This chapter describes everything an integrator sees of ``mg_modem``: its
ports, its registers, the descriptor rings in host memory, the interrupt and
the counters. It also states the outcome wherever two requests can meet on one
register or resource. The C header ``include/mg_regs.h`` carries the same
register map for software.

Ports
-----

Every port is synchronous to ``clk_i`` (480 MHz). Types come from ``mg_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside
   * - ``adc_valid_i``
     - in
     - 1
     - converter sample strobe, one clock high every 4 clocks (large build) or 15 clocks (small build)
   * - ``adc_i``
     - in
     - 2 x 12
     - converter sample (``mg_conv_t``, signed I and Q), valid with the strobe
   * - ``dac_valid_o``
     - out
     - 1
     - transmit sample strobe, one clock high every 4 (15) clocks while out of reset
   * - ``dac_o``
     - out
     - 2 x 12
     - transmit sample (``mg_conv_t``), zero while ``tx_on_o`` is low
   * - ``tx_on_o``
     - out
     - 1
     - high from the start of a burst's ramp-up to the end of its ramp-down
   * - ``s_axil_*``
     - in/out
     - 32-bit data, 16-bit address
     - AXI4-Lite subordinate for the registers (no ``prot`` signals)
   * - ``m_axi_*``
     - in/out
     - 64-bit data, 48-bit address, 4-bit ID
     - AXI4 manager for the DMA (INCR bursts, ``size`` 3, no ``lock``, ``cache``, ``prot``, ``qos`` or user signals)
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

Reset
-----

The reset synchronizer releases the internal reset at the second rising edge
of ``clk_i`` after ``rst_ni`` rises. Until then every AXI ready and valid
output is low, ``dac_o`` is zero, ``dac_valid_o`` and ``tx_on_o``
are low, and converter samples are ignored. Every register returns to its
reset value, so the host must program the modem again after every reset. The
AXI4 manager forgets any transaction in flight, so the interconnect and host
memory model must be reset together with the modem.

No port takes a transfer while the logic behind it is in reset. The
register port raises its ready outputs in the first clock after the internal
release. A request that you offer in that clock, or one that already
waits at the release, is taken at the third rising edge of ``clk_i`` after
``rst_ni`` rises. The DMA manager raises no valid or ready output before the
following clock.

The frame store then initializes its memories for 2,048 clocks. Until
``STATUS.buf_ready`` is set the DMA fetches nothing, but registers can be
read and written.

Register access
---------------

Registers are 32 bits wide at word-aligned addresses, and address bits 1:0
are ignored. Byte strobes are honored on read-write registers and on
``CMD`` and ``IRQ_STATUS``. Bits outside the fields of a read-write register
read as zero and ignore writes. A read of an unmapped address returns zero
with an ``OKAY`` response, and a write to it or to a read-only register is
ignored with an ``OKAY`` response. The port handles one write and one read at
a time. A write is carried out in the clock after both its address and its
data have been taken, and its response follows in the next clock. A read
samples the registers in the clock after its address is taken, and its data
follows four clocks after the address. A write and a read in the same clock
are both served, and the read returns the value before the write.

Configuration registers (``CFG_*``) have two copies. A write goes to the
shadow copy, and a read returns the shadow copy. The shadow is applied to
the live copy, which the modem uses, at the next frame boundary on transmit,
at session start, and at once while no session is active or no transmit
frame is in progress. A write therefore takes effect within one frame on air
and never changes the configuration in the middle of a frame. A write made
while the link sends no frames, for example to pin the code rate while the
rings are empty, takes effect at once. ``LIVE_*`` at offset ``0x100`` above
each configuration register reads the live copy.

Each copy carries a parity bit. When a live copy fails its parity check it
is reloaded from the shadow if no write is pending for it, and otherwise the
pending value is applied at the next apply point. When a shadow copy fails
its parity check it is not applied, the live value is kept, and the shadow
stays in error until it is written again. Each case sets its status bit in
``IRQ_STATUS``.

Session parameters in use (channel, symbol rate, modulation, duplex mode) are
taken into the session state when the session starts and are never read back
from the configuration during the session. The code rate controls
(``CFG_MODE`` bits 7:5 and ``CFG_ADAPT``) are taken again with each Es/N0
report and block header from the peer, so a write in a session changes the
code rate at the next report. The enable and ``CFG_MODE`` bit 2 are read when
a session ends. A cleared enable has no effect within a session, and the unit
stays off after it until the enable is set and ``CMD.connect`` is written.
The section "Voted state of mg_mac" of the link protocol chapter gives these
points.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D47_0100
     - identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [0] small build, [15:8] SEQ window maximum, [23:16] buffers, [31:24] decoder lanes
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - write 1 to a bit: [0] connect, [1] teardown, [2] clear counters, [3] capture snapshot, [4] release snapshot
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x0010_0000
     - [0] session active, [1] committed, [2] hailing, [3] caller, [7:4] session number, [11:8] session state, [14:12] acquisition state, [15] timing and carrier lock, [16] marker lock, [17] buf_ready, [18] full duplex, [19] transmit turn, [21:20] transmit code rate, [22] burst detected, [23] transmit lead-in, [31:24] Es/N0 code
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - see the interrupt table
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [10:0] one enable bit per status bit
   * - 0x018
     - ``END_CAUSE``
     - RO
     - 0
     - [2:0] cause of the last session end
   * - 0x01C
     - ``ARQ_STATE``
     - RO
     - 0
     - [7:0] V(S), [15:8] oldest unacknowledged, [23:16] V(R), [31:24] N(R)
   * - 0x020
     - ``PHY_IN_USE``
     - RO
     - 0
     - parameters in use: [7:0] transmit rate divisor, [9:8] transmit modulation, [23:16] receive rate divisor, [25:24] receive modulation, [28] session parameters committed
   * - 0x040
     - ``CFG_ADDR``
     - RW
     - 0
     - [15:0] local link address, [31:16] peer link address
   * - 0x044
     - ``CFG_MODE``
     - RW
     - 0
     - [0] enable, [1] caller, [2] hail again after teardown, [3] full duplex, [4] pin session parameters, [5] pin code rate, [7:6] pinned code rate, [8] scrub enable
   * - 0x048
     - ``CFG_FWD_FREQ``
     - RW
     - 0
     - proposed channel frequency word, caller to responder
   * - 0x04C
     - ``CFG_FWD_PHY``
     - RW
     - 0x19
     - [7:0] rate divisor R, [9:8] modulation, [11:10] roll-off
   * - 0x050
     - ``CFG_REV_FREQ``
     - RW
     - 0
     - proposed channel frequency word, responder to caller
   * - 0x054
     - ``CFG_REV_PHY``
     - RW
     - 0x19
     - as ``CFG_FWD_PHY``
   * - 0x058
     - ``CFG_HAIL_FREQ``
     - RW
     - 0
     - hailing channel frequency word
   * - 0x05C
     - ``CFG_HAIL_PHY``
     - RW
     - 0x19 (large), 0x04 (small)
     - as ``CFG_FWD_PHY``; BPSK at 1 Msym/s by reset
   * - 0x060
     - ``CFG_ARQ``
     - RW
     - 0x0810 (large), 0x0808 (small)
     - [6:0] SEQ window (1 to the build's maximum), [15:8] retransmission limit
   * - 0x064
     - ``CFG_SENDER_TIMEOUT``
     - RW
     - 20000
     - [23:0] sender timeout allowance in microseconds
   * - 0x068
     - ``CFG_PLCW_TIMER``
     - RW
     - 2000
     - [23:0] PLCW timer in microseconds. The period in force is at least a quarter of the airtime of a maximum frame at the transmit parameters in use (see the link chapter).
   * - 0x06C
     - ``CFG_RECOVERY``
     - RW
     - 50000
     - [23:0] silence before moving to the hailing parameters, microseconds
   * - 0x070
     - ``CFG_WATCHDOG``
     - RW
     - 1000000
     - [23:0] session watchdog, microseconds
   * - 0x074
     - ``CFG_SWITCH_DEADLINE``
     - RW
     - 20000
     - [23:0] switch deadline, microseconds
   * - 0x078
     - ``CFG_TURN``
     - RW
     - 0x0010_2710
     - [15:0] turn timeout in units of 10 microseconds, [31:16] half-duplex burst length in blocks
   * - 0x07C
     - ``CFG_ADAPT``
     - RW
     - 0xC804_3040
     - [7:0] Es/N0 code to step the code rate up, [15:8] to step it down, [19:16] reports to hold, [31:24] renegotiation hold in milliseconds (0 turns renegotiation off)
   * - 0x080
     - ``CFG_DFE``
     - RW
     - 0x00C2_0B50
     - [15:0] AGC target RMS, [19:16] AGC step, [23:20] DC removal shift
   * - 0x084
     - ``CFG_ACQ0``
     - RW
     - 0x2666_1400
     - [15:0] detection ratio, [31:16] frequency loop gain
   * - 0x088
     - ``CFG_ACQ1``
     - RW
     - 0x05DC_0096
     - [15:0] settle symbols, [31:16] acquisition lead-in symbols
   * - 0x08C
     - ``CFG_TRK0``
     - RW
     - 0x00A8_A386
     - [3:0] timing kp, [7:4] timing ki, [11:8] carrier kp, [15:12] carrier ki, [19:16] CMA step, [23:20] LMS step
   * - 0x090
     - ``CFG_TRK1``
     - RW
     - 0x0400_0238
     - [15:0] lock threshold, [31:16] lock symbols
   * - 0x094
     - ``CFG_RX``
     - RW
     - 0x1E28
     - [3:0] marker threshold in steps of 4 (0 to 60), [7:4] flywheel misses, [12:8] decoder iteration limit (1 to 30)
   * - 0x098
     - ``CFG_TX0``
     - RW
     - 0x0010_05DC
     - [15:0] lead-in symbols, [23:16] ramp symbols
   * - 0x09C
     - ``CFG_TX1``
     - RW
     - 0x0B50
     - [11:0] transmit gain
   * - 0x140 to 0x19C
     - ``LIVE_*``
     - RO
     - as above
     - live copy of each configuration register at offset 0x100 below
   * - 0x200
     - ``SEQ_RING``
     - RW/RO
     - 0
     - ring registers, see below
   * - 0x220
     - ``EXP_RING``
     - RW/RO
     - 0
     - ring registers
   * - 0x240
     - ``RX_RING``
     - RW/RO
     - 0
     - ring registers
   * - 0x400 to 0x4FC
     - ``CNT_*``
     - RO
     - 0
     - counters, see below
   * - 0x800 to 0x83C
     - ``SNAP_*``
     - RO
     - 0
     - snapshot scalars, see below
   * - 0x900 to 0x9FC
     - ``SNAP_SYM``
     - RO
     - 0
     - last 64 equalized symbols

The reset values above are chosen so that a modem programmed only with its
addresses, ``CFG_MODE`` and the rings hails at 1 Msym/s BPSK on the hailing
channel. Section "Link protocol" of the design specification gives the
meaning of the link timers.

Descriptor rings
----------------

Each of the three rings occupies 32 bytes of registers.

.. list-table::
   :header-rows: 1

   * - Offset in ring
     - Name
     - Access
     - Fields
   * - 0x00
     - ``BASE_LO``
     - RW
     - [31:0] ring base address bits 31:0, 16-byte aligned (bits 3:0 are ignored)
   * - 0x04
     - ``BASE_HI``
     - RW
     - [15:0] ring base address bits 47:32
   * - 0x08
     - ``SIZE``
     - RW
     - [3:0] log2 of the number of descriptors, 1 to 10 (0 acts as 1, values above 10 as 10)
   * - 0x0C
     - ``HEAD``
     - RW
     - [9:0] index one past the last descriptor the host handed over
   * - 0x10
     - ``TAIL``
     - RO
     - [9:0] index one past the last descriptor the modem completed
   * - 0x14
     - ``CTRL``
     - RW
     - [0] enable, [8] stopped (RO), [11:9] stop cause (RO): 1 read error, 2 write error, 3 descriptor not owned, 4 length over 2,040 bytes

Every ring register resets to zero. ``BASE_LO``, ``BASE_HI`` and ``SIZE`` can
be written only while the ring is disabled, and a write while it is enabled
is ignored. Writing ``SIZE`` takes ``HEAD``, ``TAIL`` and the modem's own
pointers into the new range. Writing ``CTRL.enable`` from 0 to 1 clears the
stopped flag and the cause, and fetching resumes at the first descriptor
whose frame the modem has not yet taken (after a stop, the descriptor that
stopped the ring). While every descriptor handed over has completed, that is
``TAIL``. Writing ``CTRL.enable`` from 1 to 0 stops fetching. Frames already
taken still complete, and ``TAIL`` still moves.

A descriptor is 16 bytes.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Bits
     - Field
   * - 0 to 7
     - 47:0
     - buffer address in host memory, 8-byte aligned (bits 2:0 are ignored, upper bits zero)
   * - 8 to 11
     - 10:0
     - payload length in bytes (transmit: written by the host; receive: written by the modem)
   * -
     - 23:16
     - sequence number (written by the modem)
   * -
     - 27:24
     - session number (written by the modem)
   * -
     - 28
     - frame type, 0 SEQ, 1 EXP (receive, written by the modem)
   * -
     - 30:29
     - status: 0 acknowledged, 1 sent, 2 unconfirmed, 3 dropped (transmit, written by the modem)
   * -
     - 31
     - owner: 1 modem, 0 host
   * - 12 to 15
     -
     - reserved, zero

The host fills the descriptor at index ``HEAD``, sets its owner bit, and then
writes ``HEAD`` = (``HEAD`` + 1) mod size. The modem fetches descriptors in
order from its own pointer up to ``HEAD``. A fetched descriptor whose owner
bit is clear stops the ring with cause 3, and a transmit descriptor with a
length above 2,040 bytes stops it with cause 4. On completion the modem
writes bytes 8 to 11 back with the owner bit clear and then advances
``TAIL``, so a descriptor below ``TAIL`` is complete in host memory. A ring
holds at most size - 1 descriptors handed over.

* A SEQ transmit descriptor completes when its frame is acknowledged
  (status 0) or when the session ends while the link layer holds its frame
  (status 2, unconfirmed). A descriptor whose frame the link layer has not
  yet taken stays pending for the next session. Completions come in ring
  order.
* An EXP transmit descriptor completes once the frame has been read from
  host memory and sent (status 1), or dropped after a double error (status 3).
  EXP completions can come out of ring order, and ``TAIL`` passes a
  descriptor only when every one before it has completed.
* A transmit completion writes the length as posted, the status and a clear
  owner bit. The sequence number, session number and frame type read zero.
* A receive descriptor completes when its frame is in host memory. The
  buffer must hold 2,040 bytes. Only the bytes of the frame are written (the
  last word with byte strobes). The completion writes the length, sequence
  number, session number, frame type, status 0 and a clear owner bit. SEQ
  frames arrive in order and exactly once. A received frame waits in the
  frame store while no receive descriptor is available.
* A received frame that meets a double error in the frame store is not
  completed. Its descriptor takes the next frame, and the buffer may hold
  part of the dropped frame beyond the length of the next one.

An AXI error response stops the ring concerned with its cause and sets
``IRQ_STATUS.dma_error``. Stopping ends fetching only:

* A read error on a descriptor or a payload stops the ring at that
  descriptor. Transmit frames of the same ring fetched behind it are freed
  and fetched again after the ring is enabled again.
* A write error on a transmit completion stops the ring, and ``TAIL`` still
  passes the descriptor, whose owner bit stays set.
* A write error on a received frame leaves its descriptor incomplete and
  stops the ring at it. The frame, and any frame already taken behind it,
  is reported to the link layer as not delivered.

A read error while fetching a held SEQ frame again ends the session with its
own cause (``END_CAUSE`` 4). It neither stops the ring nor sets
``dma_error``.

Interrupt
---------

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``seq_done``
     - a SEQ transmit descriptor completes
   * - 1
     - ``exp_done``
     - an EXP transmit descriptor completes
   * - 2
     - ``rx_done``
     - a receive descriptor completes
   * - 3
     - ``session_up``
     - a session commits its parameters, at a renegotiation too
   * - 4
     - ``session_end``
     - a session ends (cause in ``END_CAUSE``)
   * - 5
     - ``dma_error``
     - a ring stops
   * - 6
     - ``live_parity``
     - a live configuration copy fails its parity check
   * - 7
     - ``shadow_parity``
     - a shadow configuration copy fails its parity check
   * - 8
     - ``double_error``
     - a double error is found in the frame store
   * - 9
     - ``rx_waiting``
     - a received frame waits with no receive descriptor
   * - 10
     - ``tmr_upset``
     - a voted register of ``mg_arq`` or ``mg_mac`` outvoted an upset copy (as ``TMR_UPSET``)

A status bit is cleared by writing 1 to it. If its event happens in the same
clock as the clearing write, the bit stays set.

Counters
--------

Counters are 32 bits wide, count up and wrap. A read returns the value
either before or after an increment in the same clock; the order is free.
``CMD.clear_counters`` sets every counter to zero, and an increment in the
same clock is lost.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x400
     - ``EXP_TX``
     - EXP frames sent
   * - 0x404
     - ``SEQ_TX``
     - SEQ frames sent for the first time
   * - 0x408
     - ``SEQ_RETX``
     - SEQ frames sent again
   * - 0x40C
     - ``TOTAL_TX``
     - frames sent
   * - 0x410
     - ``EXP_RX_OK``
     - EXP frames delivered to host memory
   * - 0x414
     - ``SEQ_RX_OK``
     - SEQ frames accepted in order
   * - 0x418
     - ``SEQ_RX_GAP``
     - SEQ frames refused because an earlier one is missing
   * - 0x41C
     - ``SEQ_RX_REP``
     - SEQ frames refused as repeats
   * - 0x420
     - ``TOTAL_RX``
     - frames received with a good CRC
   * - 0x424
     - ``PLCW_TX``
     - PLCWs taken by ``mg_cs``, into a control block or, at the end of a
       session, to be dropped (see Teardown in the link chapter)
   * - 0x428
     - ``PLCW_RX``
     - PLCWs of the session in use received
   * - 0x42C
     - ``BLK_OK``
     - blocks decoded
   * - 0x430
     - ``BLK_UNCORRECTABLE``
     - blocks that failed their syndrome
   * - 0x434
     - ``BLK_DROPPED_BUSY``
     - blocks dropped because both codeword buffers were busy
   * - 0x438
     - ``HDR_BAD``
     - unreadable block headers
   * - 0x43C
     - ``CRC_ERROR``
     - frames that failed their CRC
   * - 0x440
     - ``LEN_ERROR``
     - frames dropped for length or block size
   * - 0x444
     - ``PARTIAL_DROP``
     - frames dropped because a block was lost
   * - 0x448
     - ``CTRL_BAD``
     - control blocks that failed
   * - 0x44C
     - ``NO_BUFFER``
     - frames dropped because no receive buffer was free
   * - 0x450
     - ``ADDR_MISMATCH``
     - frames addressed to another modem
   * - 0x454
     - ``SEC``
     - single errors corrected in any SECDED memory
   * - 0x458
     - ``DED``
     - double errors found in any SECDED memory
   * - 0x45C
     - ``TX_ABORT``
     - frames aborted on transmit
   * - 0x460
     - ``GO_BACK``
     - go-backs by the sender
   * - 0x464
     - ``TIMEOUT``
     - sender timeouts
   * - 0x468
     - ``MARKER_LOST``
     - losses of marker lock
   * - 0x46C
     - ``PARITY``
     - configuration parity errors
   * - 0x470
     - ``LOSS_OF_LOCK``
     - losses of timing or carrier lock
   * - 0x474
     - ``CYCLE_SLIP``
     - cycle slips, those of the carrier loop and the changes of rotation found at a marker check
   * - 0x478
     - ``TMR_UPSET``
     - upsets corrected by the voted registers, one per unit (``mg_arq``, ``mg_mac``) and clock

The first eleven are the rows of the reference scenario's counter table.

The PLCW rows of the two modems count at different times. ``PLCW_TX`` steps
when ``mg_cs`` takes a PLCW for a control block, and the peer's ``PLCW_RX``
steps when that block has been decoded, an airtime or more later. A PLCW on
air when one side's counters are cleared or read is therefore counted by one
side only. After both sides clear their counters, the peer's ``PLCW_RX`` can
exceed ``PLCW_TX`` by the PLCWs that were on air at the clear. In the small
build at 4 Msym/s several can be on air at once, because a control block
waits behind the blocks that ``mg_tx`` already holds (three and four at the
clear in ``make test T=top_small_counters``).

Snapshot
--------

``CMD.capture`` freezes, in one clock, the scalars below and the ring of the
last 64 equalized symbols. The window holds the values of the clock after the
write is carried out. They stay frozen until ``CMD.release``. While released
they follow the modem one clock late. A write with both bits set captures.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x800
     - ``SNAP_AGC``
     - [15:0] AGC gain
   * - 0x804
     - ``SNAP_NCO``
     - receive NCO frequency word
   * - 0x808
     - ``SNAP_TIMING``
     - [15:0] timing phase
   * - 0x80C
     - ``SNAP_TIMING_FREQ``
     - [23:0] timing loop frequency, signed
   * - 0x810
     - ``SNAP_CARRIER_FREQ``
     - [23:0] carrier loop frequency, signed
   * - 0x814 to 0x824
     - ``SNAP_TAP0`` to ``SNAP_TAP4``
     - [15:0] real, [31:16] imaginary part of each equalizer tap
   * - 0x900 + 4 k
     - ``SNAP_SYM[k]``
     - [15:0] real, [31:16] imaginary part; k = 0 is the oldest

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A host write to a configuration register in the clock its shadow is applied
     - the apply takes the old shadow value, and the new value waits for the next apply point
   * - A clearing write to ``IRQ_STATUS`` in the clock its event happens
     - the bit stays set
   * - A counter read in the clock it counts
     - either value; the order is free
   * - ``CMD.clear_counters`` in the clock a counter counts
     - the counter reads zero afterwards
   * - ``CMD.capture`` and ``CMD.release`` in one write
     - the window is captured
   * - A ``HEAD`` write while the modem compares against ``HEAD``
     - the modem sees the old or the new value; the order is free, and no descriptor is lost because it compares again
   * - ``CMD.teardown`` while a transmit frame is being fetched
     - the fetch completes, and the frame completes as unconfirmed without being sent
   * - ``CMD.connect`` while a session is active or being set up
     - ignored
   * - Two receive descriptors that point to the same host buffer
     - written in delivery order, so the later frame remains
   * - A double error in a SEQ frame while ``mg_cs`` is sending it
     - the frame is fetched again once the send has ended
   * - An acknowledgment for a held frame while it is being fetched again
     - the buffer is released when the fetch ends, and the descriptor completes as acknowledged

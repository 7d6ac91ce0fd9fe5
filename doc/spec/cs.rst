Framing (mg_cs)
===============

``mg_cs`` turns frames and control words into blocks for the transmitter, and
decoded blocks back into frames and control words. Its transmit and receive
halves are independent and share only the ownership port of the frame store,
where a receive request goes first when both ask in the same clock. A request
that is already waiting on the port keeps it until it is taken, and each
response goes to the half whose request was taken.

Frames on air
-------------

A stored frame is its header word followed by up to 2,040 payload bytes. On
air the frame is followed by its CRC-32, so a frame of ``len`` payload bytes
takes A = len + 12 bytes. The CRC-32 is the zlib one (reflected polynomial
``0xEDB88320``, initial value all ones, final inversion) over the 8 header
bytes and the payload bytes, and it is sent least significant byte first.

.. list-table:: Frame header word
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - session number
   * - 4
     - frame type, 0 SEQ, 1 EXP
   * - 7:5
     - zero
   * - 15:8
     - sequence number
   * - 26:16
     - payload length in bytes, 0 to 2,040
   * - 31:27
     - zero
   * - 47:32
     - link address of the receiving modem
   * - 63:48
     - zero

The frame fills consecutive data blocks of 128 bytes (K' = 1024). The last
block takes the smallest size class that holds what is left: K' = 512 for up
to 64 bytes, 768 for up to 96 and 1024 otherwise, padded with zero bytes. The
first block is a frame-start block and the others are frame-continuation
blocks. A frame of 2,040 payload bytes therefore takes 16 full blocks and a
last block of K' = 512 that holds 4 bytes.

Control blocks
--------------

A control block has K' = 512 and carries words 0 to 14 followed by the
CRC-32 of those 60 bytes in word 15. Word w sits in bits 32 (w mod 2) + 31 to
32 (w mod 2) of beat floor(w/2). Unused words are the null word zero.

Transmit
--------

At every block boundary the transmit half picks, in this order:

#. a control block, if ``mg_arq`` offers a PLCW or ``mg_mac`` offers a
   control word. A PLCW offered when the block starts becomes its first word,
   and ``mg_mac`` words follow until 15 words are taken or none is offered. A
   PLCW offered later waits for the next control block;
#. the next block of the frame in progress;
#. a new frame, if ``mg_arq`` requests one. In a committed half-duplex
   session a new frame starts only while ``session_i.tx_turn`` is high, that
   is, while this side holds the turn and its turn word is not yet due (see
   Bursts and turns in the link chapter). A request offered earlier waits
   until it is high again.

So control blocks can fall between any two blocks of a frame. The half sends
no idle blocks, because ``mg_tx`` fills every gap itself.

In half duplex (``session_i.full_duplex`` low) a PLCW goes only into a
control block that is chosen while ``session_i.tx_turn`` is high. A PLCW
offered while it is low waits in the handshake (``plcw_ready_o`` low) until
this side takes the turn again, and then opens the first control block of
that turn. ``mg_mac`` queues the turn word no earlier than the clock in which
``tx_turn`` falls, so a PLCW goes out no later than the block that carries
the turn word and never in the two blocks after it, where the peer may
already transmit. A block takes its first word one clock after it is chosen,
and the PLCW is qualified by a register that holds ``tx_turn`` of the clock
of the choice. A PLCW offered in the clock in which ``tx_turn`` falls can
therefore still be taken, ahead of the turn word. Words of ``mg_mac`` are not
held back here, because ``mg_mac`` queues none behind its turn word apart
from a teardown word. ``make test T=cs_loop_turn`` passes the turn of a
committed half-duplex session as ``mg_mac`` does and checks these rules and
the frame start rule above.

Two control blocks are never sent in a row while a frame block can go. After
a control block, the frame in progress, or a new frame that ``mg_arq``
requests, goes ahead of further control words, and the words wait for the
next block. Control blocks follow each other only while no frame is in
progress or requested. Without this rule, control words that fall due within
every block on air would stop all frames. The PLCW timer alone no longer
does this, because its period has a floor that follows the symbol rate (see
PLCW generation in the link chapter), but PLCWs requested for other reasons
and the ``mg_mac`` words can still fall due at every boundary. Frames
therefore keep at least every other block whatever the control words. ``make test T=cs_loop_plcw_flood`` offers a new PLCW as
soon as one is taken and checks that a frame block follows every control
block inside a frame and that every frame and PLCW arrives in order.

A new frame starts with a ``BUF_OP_SEND_BEGIN`` request for its buffer. If
the frame store refuses it (the buffer is being fetched again, has reported a
double error and waits to be fetched again, or has a release pending), the frame request is taken and answered at once with
``frame_done_o.aborted`` set, and nothing goes on air. Otherwise the half
reads the payload words 1 to ceil(len/8) from the frame store, up to four
reads ahead, builds the header word from the request and the peer address,
and appends the CRC. When the last block has been handed to ``mg_tx`` it sends
``BUF_OP_SEND_END`` and then pulses ``frame_done_valid_o`` with ``aborted``
low.

A pulse or level on ``tx_flush_i`` (``mg_mac`` raises it at the end of a
session and while the transmitter drops what it holds) flushes the transmit
half:

* the words of a control block that it collects or checks, and has not yet
  begun to hand over, are dropped, and while the input is high no word is
  taken and an offered PLCW is taken and dropped;
* the frame in progress ends at the next block boundary, with
  ``BUF_OP_SEND_END`` and ``frame_done_valid_o`` with ``aborted`` high. A
  frame whose ``BUF_OP_SEND_BEGIN`` is still being
  answered ends in the same way as soon as it has started;
* a frame request that waits at the flush is taken when the half is next
  idle and answered at once with ``aborted`` high, without a request to the
  frame store, and nothing of it goes on air.

A control block or frame block whose first beat has been handed over is
finished. ``mg_arq`` keeps its one-request-at-a-time handshake, because every
request taken is answered by exactly one ``frame_done_valid_o``.
``make test T=cs_loop_flush`` aims flushes at each state of the transmit half
and checks the words dropped, the frames ended and the requests refused.

A read that returns a double error aborts the frame. The rest of the block
in progress is sent as zeros, no further block of the frame is sent,
``BUF_OP_SEND_END`` is sent and ``frame_done_valid_o`` pulses with
``aborted`` high. The receiver loses the frame at the next frame start or at
its CRC check.

A double error in one of ``mg_tx``'s codeword buffers is handled there: the
block goes out as an idle block instead. The frame it belonged to then lacks a
block, so the receiver drops it at its size or CRC check, and go-back-n sends
a SEQ frame again. ``mg_cs`` does not track which frame the block belonged to,
because ``mg_tx`` may hold blocks of two frames at once.

``frame_boundary_o`` pulses once when a frame ends, whether completed,
aborted or refused. Every block carries the code rate
``session_i.tx_code_rate`` of the clock in which its first beat is offered.

``tx_frame_active_o`` is high from the accepted ``BUF_OP_SEND_BEGIN`` of a
frame to its ``frame_boundary_o``. ``mg_host`` applies configuration writes
while it is low (see the interface document, configuration registers).
``tx_frame_busy_o`` is high from the ``BUF_OP_SEND_BEGIN`` request to the
same ``frame_boundary_o``, so it also covers a frame whose start is still
being answered by the frame store. ``mg_mac`` holds the turn word back while
it is high.

Receive
-------

Each decoded block is sorted by its header.

.. list-table::
   :header-rows: 1

   * - Block
     - Action
   * - uncorrectable, memory error, size 3 or idle
     - dropped; if it is a frame block and a frame is being assembled, that
       frame is dropped (partial drop); a control block counts as a bad
       control block
   * - control, K' = 512
     - checked by its CRC; the non-null words go out on ``rx_cw_o`` one per
       clock in word order, or the block counts as bad
   * - frame start
     - a frame being assembled is dropped first (partial drop); a receive
       buffer is allocated (no buffer: the block is dropped and counted)
   * - frame continuation of the expected size
     - appended to the frame being assembled
   * - frame continuation of another size
     - the frame being assembled is dropped (length error)
   * - frame continuation with no frame being assembled
     - dropped

The first word of a frame-start block is the frame header. The frame is
dropped as a length error when ``len`` exceeds 2,040 or the block size does
not match the size class of the frame's first block, and as an address
mismatch when the link address is not ``local_addr_i``. The header and
payload words are written to words 0 to ceil(len/8) of the buffer, with the bytes after the payload in the last word set to zero. When the
last CRC byte has arrived, the rest of the block is discarded and the CRC is
compared. A good frame is offered on ``rx_frame_o`` and waits for
``rx_frame_ready_i``, while the buffer stays in ``OWN_RX_ASSEMBLY`` for
``mg_arq`` to take or free. A frame with a bad CRC is freed and counted.

While a frame waits for ``rx_frame_ready_i``, no further block is taken.

Events
------

``evt_o`` pulses once per frame or block: ``rx_frame_ok``, ``rx_crc_error``,
``rx_len_error``, ``rx_partial_drop``, ``rx_addr_mismatch``,
``rx_no_buffer``, ``rx_ctrl_ok``, ``rx_ctrl_bad``, ``tx_frame_done``,
``tx_frame_abort`` and ``tx_ctrl_blk``.

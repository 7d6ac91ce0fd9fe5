Frame store (mg_buf)
====================

``mg_buf`` holds every frame the modem sends or receives. Each buffer holds
one stored frame of up to 2,048 bytes as 256 words of 64 bits. Word 0 holds
the frame header and words 1 to 255 the payload. A macro pair of two
``fakeram7_2048x39`` single-port SRAMs holds eight buffers, and each 64-bit
word is stored as two SECDED (39,32) codewords, the low half in the first
macro and the high half in the second.

.. list-table::
   :header-rows: 1

   * - Build
     - Buffers
     - Macro pairs
     - SEQ quota
     - EXP quota
     - RX quota
   * - Large
     - 80
     - 10
     - 66
     - 4
     - 10
   * - Small
     - 16
     - 2
     - 10
     - 2
     - 4

Buffer b lives in pair b / 8 at macro addresses 256 (b mod 8) to
256 (b mod 8) + 255.

Initialization
--------------

After reset every word of every pair is written with the all-zero codeword,
all pairs in parallel, which takes 2,048 clocks. Meanwhile the free list is
filled with buffers 0 to N - 1 in that order. ``init_done_o`` rises when the
last word is written. Until then every ready output is low and no request is
accepted, so the random power-up contents of the macros are never read.

Ownership
---------

Every buffer has exactly one owner, a class and a fill length.

.. list-table::
   :header-rows: 1

   * - Owner
     - Meaning
   * - ``OWN_FREE``
     - on the free list
   * - ``OWN_HOST_FILL``
     - the DMA is writing a frame to send
   * - ``OWN_SEQ_QUEUE``, ``OWN_EXP_QUEUE``
     - waiting to be sent
   * - ``OWN_HELD``
     - sent, waiting for its acknowledgment
   * - ``OWN_RX_ASSEMBLY``
     - ``mg_cs`` is writing a received frame
   * - ``OWN_RX_DELIVERY``
     - accepted, waiting for the DMA to write it to host memory
   * - ``OWN_REFETCH``
     - the DMA is fetching the frame again after a double error

Each buffer also has a sending flag, set while ``mg_cs`` reads it for
transmission, and a release-pending flag.

Ownership requests arrive on three ports (``XFER_HOST``, ``XFER_ARQ``,
``XFER_CS``). A round-robin arbiter takes at most one request per clock, and
``xfer_req_ready_o`` is high in the clock the request is taken. The response
(``xfer_rsp_valid_o`` with ``ok``, the buffer and its fill length) follows in
the next clock on the port that made the request. Requests of different ports
are applied in the order the arbiter takes them, one per clock, so two
requests on one buffer never meet in one clock.

Each port carries one request at a time, and the request stays on the port
unchanged until it is taken. A client with more than one source of requests
merges them in front of its port (``mg_cs`` its transmit and receive halves,
``mg_arq`` its sender and receiver, and a testbench every task that drives a
port). The merge must hold a waiting request until it is taken, even when
another source asks, and must route the response to the source whose request
was taken. The frame store never sees a request that is replaced before it is
taken, so a release lost that way leaves its buffer owned and raises no event.
Because the response names the buffer, you can check it against the request
for every operation except ``BUF_OP_ALLOC``.

.. list-table::
   :header-rows: 1

   * - Operation
     - Accepted when
     - Effect
   * - ``BUF_OP_ALLOC``
     - the free list is not empty, the class is under its quota and
       ``to_owner`` is not ``OWN_FREE``
     - the buffer at the head of the free list gets ``to_owner``, the class
       and the fill length (``len`` if ``set_len``, else 0); the response
       carries its number
   * - ``BUF_OP_TRANSFER`` to an owner other than free
     - the current owner equals ``from_owner`` (not free), and for
       ``OWN_REFETCH`` the sending flag is clear
     - owner becomes ``to_owner``, the fill length is set if ``set_len``
   * - ``BUF_OP_TRANSFER`` to ``OWN_FREE``
     - the current owner equals ``from_owner`` (not free)
     - the buffer returns to the free list at once, or when its sending flag
       clears if it is set
   * - ``BUF_OP_TRANSFER`` to ``OWN_FREE`` while the owner is ``OWN_REFETCH``
     - ``from_owner`` is the owner the buffer had before the fetch began
     - release pending: the buffer returns to the free list when the fetch
       ends (the next transfer out of ``OWN_REFETCH``)
   * - ``BUF_OP_SEND_BEGIN``
     - the owner is a SEQ queue, EXP queue or held owner, the sending flag is
       clear, no release is pending and no double error has been reported
       under the present owner
     - the sending flag is set
   * - ``BUF_OP_SEND_END``
     - the sending flag is set
     - the flag clears, and a pending release frees the buffer

Every other request is refused with ``ok`` low and changes nothing. A freed
buffer joins the tail of the free list and leaves its class count.

A buffer that has reported a double error is not sent again until it gets a
new owner. A SEQ frame read with a double error therefore stays off the air
until ``mg_host`` has moved it to ``OWN_REFETCH`` and back, and that transfer
finds the sending flag clear. Without this rule ``mg_arq`` requests the
aborted frame again at once, each new send sets the sending flag within a few
clocks of the last one's end, and the transfer to ``OWN_REFETCH`` is refused
for as long as the sends go on. While the frame waits, each request for it
is refused and answered as aborted, about one every five clocks, and each
refusal counts once in ``xfer_refused``, ``tx_frame_abort`` and
``seq_retx``. ``make test T=link_buf`` checks the rule for a queued and a held
buffer.

A release and the ``BUF_OP_SEND_END`` of the same buffer can be offered in
one clock on different ports. The arbiter takes them one after the other. If
the release is taken first, it is accepted with the release pending and the
end of the send frees the buffer. If the end of the send is taken first, the
release frees the buffer at once. In both orders the release is answered with
``ok`` high, the end of the send is answered with ``ok`` high, and the buffer
joins the free list once.

Memory access
-------------

Three ports reach the words: ``MEM_HOST`` (the DMA), ``MEM_CS_TX`` (reads of
frames being sent) and ``MEM_CS_RX`` (writes of received frames). A
round-robin arbiter serves them and the scrub, one access per clock over the
whole store. A read response (``mem_rsp_valid_o`` on the same port) comes
exactly four clocks after the clock in which the request was taken, in
request order, with the corrected data, a single-error flag (``sec``) and a
double-error flag (``ded``). A write gets no response.

A read reaches the macros at the end of the clock after the one in which it
was taken. An upset that strikes the word before that edge, even after the
request was taken, is corrected and flagged in the response. An upset that
strikes later is seen only by later reads.

A write is carried out only by the side that owns the buffer: the host port
writes buffers owned by ``OWN_HOST_FILL`` or ``OWN_REFETCH``, the receive
port writes buffers owned by ``OWN_RX_ASSEMBLY``, and the transmit port never
writes. Any other write is dropped, and an assertion fires in simulation.

Every read that finds a double error raises ``ded_valid_o`` for one clock,
one clock after its response, with the buffer number and its owner at that
time. The broadcast goes to ``mg_host`` (fetch again or drop) and ``mg_arq``
(receive rewind).

Scrub
-----

When ``scrub_enable_i`` is high the scrub takes one step every 64 clocks. A
step looks at one buffer. If the buffer is queued, held or awaiting delivery,
carries no release-pending flag and has not reported a double error under its
present owner, the scrub reads the next word from 0 to ceil(len/8) inclusive.
Otherwise it moves on to the next buffer number.

A scrub read holds the whole store from the clock after its grant until its
write-back is issued, so no other access can fall between the read and the
write-back of the corrected word. A word with a single error is written back
corrected. A word with a double error is reported and not written, and the
scrub then skips the buffer until the buffer gets a new owner.

Events
------

``evt_o`` pulses once per event: ``sec_corrected`` and ``ded_detected`` for
every read that found one, ``alloc_refused`` and ``xfer_refused`` for every
refused ownership request.

Checks in the RTL
-----------------

* The number of buffers owned by ``OWN_FREE`` equals the free-list count.
* After initialization the free-list count and the three class counts add up
  to the number of buffers.
* An accepted release to ``OWN_FREE`` frees the buffer or leaves its release
  pending, and the end of a send frees a buffer whose release is pending.
* An allocation takes only a free buffer.
* No class exceeds its quota.
* No client write reaches the memory while a scrub read waits for its check.
* Requests stay stable while they wait for ready.

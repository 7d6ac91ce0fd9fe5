Link protocol (mg_arq, mg_mac)
==============================

The link layer offers two services, as the STI-PRX-01 Proximity-1 modem
paper describes in its section "Functional Architecture". The
sequence-controlled service (SEQ) delivers frames exactly once, in order and
without gaps, by go-back-n with 8-bit sequence numbers. The expedited service
(EXP) sends a frame once, ahead of SEQ traffic, and never repeats it. The
receiver acknowledges SEQ frames in link control words (PLCW). ``mg_arq``
runs go-back-n in both directions, and ``mg_mac`` sets up, maintains and ends
the session in which it runs. The formats below are this design's own and
make no claim of Proximity-1 interoperability.

Frames
------

A stored frame is one 64-bit header word followed by up to 255 payload words,
2,048 bytes in all. The payload holds 0 to 2,040 bytes. ``mg_cs`` appends the
CRC-32 on air and strips it on reception, as the framing chapter describes.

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
     - sequence number (SEQ), zero (EXP)
   * - 26:16
     - payload length in bytes, 0 to 2,040
   * - 31:27
     - zero
   * - 47:32
     - link address of the receiving modem
   * - 63:48
     - zero

Control words
-------------

Control words travel in control blocks of 15 words, as the framing chapter
describes. Every word has its type in bits 31:28 and, except the null word,
the session number in bits 27:24. A word of an unknown type (9 to 15) is
ignored.

.. list-table:: Control words
   :header-rows: 1

   * - Type
     - Word
     - Bits 23:0
   * - 0
     - null
     - zero (the whole word is zero)
   * - 1
     - PLCW
     - [23:16] N(R), [15:8] V(R), [7] retransmit flag, [6:0] Es/N0 report
   * - 2
     - hail
     - [23] new-session mark (always 1), [22:16] zero, [15:0] link address
       of the called modem
   * - 3
     - hail reply
     - [23] new-session mark, [22] small build, [21] full duplex supported,
       [20:16] zero, [15:0] link address of the answering modem
   * - 4
     - proposal
     - [23:22] proposal tag, [21:19] part, [18:16] zero, [15:0] part data
   * - 5
     - accept or reject
     - [23] 1 accept, 0 reject, [22:21] proposal tag, [20:18] reject cause,
       [17:0] zero
   * - 6
     - confirm
     - [23:22] proposal tag, [21:0] zero
   * - 7
     - turn
     - [23] 1, [22:0] zero
   * - 8
     - teardown
     - [23:21] end cause, [20:0] zero

The Es/N0 report is the receiver's Es/N0 code (round(4 (Es/N0 in dB + 8)),
see the demapper chapter) saturated to 127. A hail reply with the mark set
answers a hail. Without the mark it tells the caller that the responder waits
at the hailing parameters within the session. A reject cause is 1 for an
unknown session and 2 for parameters the responder cannot use.

A proposal is six words with the same tag, parts 0 to 5 in order. Words of
other types may fall between them, and a proposal may span two control
blocks.

.. list-table:: Proposal parts
   :header-rows: 1

   * - Part
     - Data bits 15:0
   * - 0
     - [15:8] rate divisor R caller to responder, [7:6] modulation, [5:4]
       roll-off, [3] full duplex, [2] caller is a small build, [1:0] zero
   * - 1
     - [15:8] rate divisor R responder to caller, [7:6] modulation, [5:4]
       roll-off, [3:0] zero
   * - 2, 3
     - channel frequency word caller to responder, bits 15:0 and 31:16
   * - 4, 5
     - channel frequency word responder to caller, bits 15:0 and 31:16

The rate divisor is that of the caller's build. A responder of the other
build converts it: large R = 25 k matches small R = 4 k for k = 1 to 8, and
any other value is rejected with cause 2.

Sending SEQ and EXP frames
--------------------------

``mg_arq`` takes frames from ``mg_host`` on ``txq`` while a session is active,
SEQ frames while it holds fewer than the build's SEQ quota, EXP frames while
it holds fewer than the EXP quota. Each SEQ frame gets the next sequence
number when it is taken, so frames keep the order of the ring. The sender
keeps four sequence pointers.

.. list-table:: Sender state
   :header-rows: 1

   * - Name
     - Meaning
   * - V(C)
     - oldest frame not yet completed to the host
   * - V(A)
     - oldest frame not yet acknowledged (``va_o``)
   * - N(S)
     - next frame to send, below V(S) after a go-back
   * - V(S)
     - next frame to send for the first time (``vs_o``)

Frames V(S) onwards wait for their first transmission, and a frame is sent
for the first time only while V(S) - V(A) is below the window (``CFG_ARQ``,
1 to the build's maximum, 0 taken as 1). All sequence arithmetic is modulo
256. A SEQ buffer stays in ``OWN_SEQ_QUEUE`` until it is acknowledged, so
``mg_arq`` never uses ``OWN_HELD``.

``mg_arq`` requests one frame at a time from ``mg_cs`` and offers the next
request only after ``frame_done`` of the previous one. At each request it
picks:

#. the oldest queued EXP frame;
#. the SEQ frame N(S), if N(S) is below V(S) (a resend);
#. the SEQ frame V(S), if one is queued and the window allows it.

SEQ frames are requested only while the session is committed and, in a
half-duplex session, while this side holds the turn and its turn word is not
yet due (see Bursts and turns). EXP frames follow the same rule. The request carries the buffer, type, sequence number (zero for
EXP), session number and length. The ``seq_tx`` or ``seq_retx`` event pulses
when a SEQ request is taken, ``exp_tx`` when an EXP request is taken.

An EXP frame is completed with status sent (1) at its ``frame_done``, or
dropped (3) when ``frame_done`` reports it aborted, and its buffer is then
freed. A double error reported in a queued EXP frame drops it the same way,
without sending it. ``mg_arq`` registers the report, so the frame is passed
over from the second clock after the report, and a request for it that is
already offered, or chosen in between, still goes. An aborted SEQ frame is
requested again at once, because the frame never left complete. This is not a
go-back. N(S) is set back to the aborted frame if it lies beyond it,
``go_back`` does not pulse, and the request pulses ``seq_retx`` like any
resend. A frame aborted by a double error is refused by the frame store, and
so aborted again at once, until ``mg_host`` has fetched it again. A go-back that is pending then ends at the request for the aborted
frame.

Acknowledgments and go-back
---------------------------

A PLCW of the session (``rx_cw``, type 1, the session number in use) is
checked first. When N(R) - V(A) or V(R) - V(A) exceeds V(S) - V(A), or V(R)
is behind N(R), the PLCW is ignored. Otherwise, in this order:

#. V(A) moves to N(R). Every frame passed is acknowledged. When V(A) moves,
   the retransmission count is cleared and the sender timer restarts. If N(S)
   falls behind V(A) it is set to V(A), and a pending go-back whose frame was
   acknowledged is dropped.
#. If the retransmit flag is set, V(R) is below V(S), and the sender is not
   holding V(R), the sender goes back to V(R) (N(S) = V(R)) and holds V(R).

A hold means that further flags with the same V(R) are ignored. It ends when
the sender timer expires, or when an acknowledgment passes the held frame,
that is, when N(R) - V(A) exceeds held V(R) - V(A), with the V(A) before the
PLCW. An N(R) equal to the held V(R) leaves the hold in place. The sender
therefore acts once per resume point, and one lost frame causes one go-back
however many frames are in flight.

The sender timer counts ``us_tick_i`` pulses while a frame is unacknowledged
and no go-back is pending, whether or not a resume point is held. It
restarts from zero when a SEQ request is taken and when V(A) moves, and a
tick in the clock of the restart is not counted. On the T-th tick after the
restart, where T is the sender timeout in force (see Link timers), the sender
goes back to V(A), the hold ends, and the ``timeout`` and ``go_back`` events
pulse. With the window full and the held frame lost again, this is the only
way out of the hold, so a peer that repeats flags for the held V(R) is
answered one sender timeout after the last request or move of V(A).

A go-back leaves the go-back pending until ``mg_cs`` takes the request for
the frame it restarts from. Only then does the retransmission count step by
one and the sender timer start. While EXP frames or ``mg_mac`` keep the frame
from being sent, the timer stands still and nothing is counted. A go-back
found with the count already at the retransmission limit does not go back.
It pulses ``retx_limit_o`` one clock later instead, and ``mg_mac`` ends the
session with cause 2. With a limit of 0 the first go-back ends the session.

Completed frames leave in order: from V(C) up to V(A), ``mg_arq`` offers
``tx_done`` {buffer, status acknowledged (0)} and, after the handshake,
frees the buffer. EXP completions go ahead of SEQ ones. A sent EXP frame
waits in a completion slot of one frame, so while the host has not taken its
completion the sender offers no further EXP frame, and SEQ frames wait behind
the queued EXP frames as usual.

``mg_arq`` registers every control word it receives, so a PLCW taken on
``rx_cw`` in one clock is applied in the next. In one clock the sender
applies, in this order: the hand-over of the offered request to ``mg_cs``,
``frame_done``, the PLCW, and the sender timer. A timer expiry in the clock
of a PLCW that moves V(A) or goes back is dropped. A flag ignored under a
hold does not drop it. The events on ``evt_o`` are registered and show one
clock after the clock in which they happen. The next request is chosen from
the pointers at the start of the clock, so a go-back shows in the request
after the one being chosen. A request once offered is never withdrawn, even
when a go-back or the end of the session makes it unnecessary. No frame is
taken from ``txq`` in the clock of ``session_end_i`` or ``session_reset_i``.

Receiving frames
----------------

``mg_arq`` takes a frame record from ``mg_cs`` on ``rx_frame`` when it can
note the buffer transfer that follows. A record of another session, or one
that arrives outside a session, is dropped. An EXP record is accepted and
queued for delivery. A SEQ record is sorted by d = seq - V(R) modulo 256.

.. list-table:: SEQ records
   :header-rows: 1

   * - d
     - Action
     - Event
   * - 0
     - accepted: V(R) steps, the record joins the delivery queue, PLCW
       requested
     - ``seq_rx_ok``
   * - 1 to 127
     - gap: dropped; on the first gap since V(R) last moved the retransmit
       flag is set and a PLCW requested
     - ``seq_rx_gap``
   * - 128 to 255
     - repeat: dropped, PLCW requested
     - ``seq_rx_rep``

The window is at most 64, so every frame a sender can send falls into the
right row. A dropped record's buffer is freed. An accepted record's buffer,
SEQ or EXP, is moved to ``OWN_RX_DELIVERY`` with its fill length set to the
record's length, so the scrub reads the frame while it waits. A frame is
offered on ``rxq`` only after the frame store has answered its move. A frame
that a rewind or the end of the session drops before its move is freed from
``OWN_RX_ASSEMBLY``. A gap episode is open from its first gap until V(R) next
moves or rewinds.

Delivery and acknowledgment
---------------------------

V(R) counts frames accepted and N(R) counts frames in host memory. The
delivery queue holds the accepted SEQ frames N(R) to V(R) - 1, and a
separate queue holds accepted EXP frames. ``mg_arq`` offers one frame at a
time on ``rxq``, an EXP frame first if one waits, and offers the next only
after ``rx_delivered`` has answered the previous one. ``mg_host`` answers ok
once the frame and its descriptor are in host memory, and not ok when its
own read of the frame store found a double error or the ring failed.

Delivery is serial on purpose. ``mg_host`` could read two frames ahead, but
then a frame answered not ok could be followed by its successor answered ok,
and the successor would reach host memory ahead of the resent frame. One
frame of 2,048 bytes takes about a microsecond to deliver, far below its
airtime at the highest rate.

For a SEQ frame, ok moves N(R) by one, requests a PLCW and frees the buffer.
Not ok rewinds to that frame (below). An EXP frame's buffer is freed after
either answer.

A double error reported by ``mg_buf`` (``ded``) for a buffer in the SEQ
delivery queue, other than the frame offered or handed to ``mg_host``,
rewinds to that frame: V(R) is set to its sequence number s, that frame and
every later accepted one are dropped and freed, the gap episode closes, the
retransmit flag is set and a PLCW requested. The frame offered or handed over
is left to its answer, because ``mg_host`` reads every word and answers not
ok if one holds a double error. N(R) therefore never passes a bad frame, and
frames below s are delivered once. A double error in an EXP frame waiting
for delivery drops it, and in a buffer ``mg_arq`` does not hold it is
ignored.

In one clock the receiver applies, in this order: the answer from
``mg_host``, a rewind, and the frame record. A rewind in the same clock as a
record drops the record unseen, and the record is compared with the V(R) of
the start of that clock. An answer and a rewind of a later frame in the same
clock both apply.

PLCW generation
---------------

A PLCW is requested by an accepted record, a repeat, a gap that opens an
episode, an N(R) step, a rewind, and the PLCW timer. Requests that meet are
merged into one PLCW. When a request waits and no PLCW is offered,
``mg_arq`` captures N(R), V(R), the retransmit flag, the session number and
the Es/N0 report into a word, clears the request and the flag, and offers the
word on ``plcw_o`` until ``mg_cs`` takes it. A request or flag raised in the
capture clock or later survives the capture, so the next PLCW carries it.

The PLCW timer counts microseconds while a session is active and restarts at
every capture. When it reaches the PLCW period in force it requests a PLCW,
and the flag is set again if a gap episode is still open. This is the only
way the flag repeats within an episode.

The PLCW period in force is the larger of ``CFG_PLCW_TIMER`` and a floor that
follows the transmit parameters in use. The floor is a quarter of the
transmit airtime term of the sender timeout, C(tx) R(tx) / 4 rounded down
(see Link timers), which is the airtime of about four blocks of K' = 1024 at
rate 1/2. ``mg_mac`` gives it on ``plcw_floor_us_o`` two clocks after any
change of parameters, and ``mg_arq`` takes the larger value one clock later.
A register value of 0 acts as 1 us.

The floor keeps the PLCWs that the timer alone requests to at most about one
block in five at any symbol rate. Without it, a timer shorter than one block
on air (for example after a renegotiation to a lower symbol rate) would put a
PLCW in every control block that ``mg_cs`` may send, and every other block
would be a control block. Every other reason for a PLCW still requests one at
once, so acknowledgments are not delayed by the floor. Because the floor of
one side is a quarter of the receive airtime term C(rx) R(rx) of the peer's
sender timeout, the peer's allowance need not cover it.

Note that every PLCW carries the Es/N0 report, so while no frames flow the
peer receives a report only once per period in force. At low symbol rates the
code rate and the ladder then react more slowly (at R = 32 in the small build
with BPSK, one report every 70 ms).

.. list-table:: PLCW floor (us)
   :header-rows: 1

   * - Build
     - BPSK, DBPSK
     - QPSK, DQPSK
   * - large (25/R Msym/s)
     - floor(1,417 R / 4)
     - floor(709 R / 4)
   * - small (4/R Msym/s)
     - floor(8,856 R / 4)
     - floor(4,428 R / 4)

``make test T=link_arq_plcw_period`` checks the spacing of timer PLCWs with
no traffic for register values above, below and equal to the floor, and
after the floor falls again. ``make test T=mac_unit`` checks
``plcw_floor_us_o`` against the table at every point where it checks the
airtime terms.

Sessions and resets
-------------------

``session_reset_i`` clears every pointer, table and timer for a new session.
``session_end_i`` ends the session at once:

* SEQ frames V(C) to V(A) - 1 complete as acknowledged, and every other held
  SEQ frame completes as unconfirmed (2), in sequence order;
* queued EXP frames complete as dropped (3);
* a frame requested from ``mg_cs`` is completed after its ``frame_done``;
* received frames not yet offered are freed. A frame already offered on
  ``rxq`` stays offered, because an offer is never withdrawn, and it is
  delivered with the session number in its header.

A reset that arrives while this flush runs takes effect when it ends.
``rst_ni`` resets everything at once and frees nothing, because ``mg_buf`` and
``mg_host`` are reset with it.

Link timers
-----------

Every link timer counts microseconds on ``us_tick_i``, which pulses once
every 480 clocks. Timers in symbol periods would follow the symbol rate by
themselves, but with unequal rates in the two directions one side's PLCW
timer can outlast the other side's sender timeout many times over. In
microseconds both sides share one time base, and the airtimes of both
directions are added to the sender timeout.

.. list-table::
   :header-rows: 1

   * - Timer
     - Register
     - Counts
   * - sender timeout
     - ``CFG_SENDER_TIMEOUT`` (allowance)
     - while a SEQ frame is unacknowledged and no go-back is pending
   * - PLCW timer
     - ``CFG_PLCW_TIMER``, at least the floor of PLCW generation
     - while a session is active, restarted at each PLCW capture
   * - recovery
     - ``CFG_RECOVERY``
     - while no readable block header arrives in a session, from the last
       header or receiver restart, not while holding the turn in half duplex
   * - switch deadline
     - ``CFG_SWITCH_DEADLINE``
     - from the accept until commit
   * - session watchdog
     - ``CFG_WATCHDOG``
     - while the session is not committed
   * - turn timeout
     - ``CFG_TURN`` [15:0], 10 us units
     - from passing the turn or the last readable block header, while not
       holding the turn

The sender timeout in force follows the parameters in use. ``mg_mac`` gives
the airtime terms on ``sender_timeout_us_o`` three clocks after any change
of parameters, and ``mg_arq`` adds the allowance two clocks later:

    T = allowance + C(tx) R(tx) + C(rx) R(rx), saturated at 2^24 - 1 us

where R is the rate divisor of the direction in this build and C is the
airtime of one maximum-length frame at rate 1/2, in microseconds per unit of
R. The frame of 2,052 bytes on air takes 16 blocks of K' = 1024 and one of
K' = 512, 35,424 bits with markers and headers.

.. list-table:: Airtime constant C (us per unit of R)
   :header-rows: 1

   * - Build
     - BPSK, DBPSK
     - QPSK, DQPSK
   * - large (25/R Msym/s)
     - 1,417
     - 709
   * - small (4/R Msym/s)
     - 8,856
     - 4,428

A maximum frame from a side that is already sending one can delay the PLCW
by one more frame, which is what the second term covers. The allowance must
cover propagation both ways, delivery into host memory and the PLCW timer of
the peer if that is shorter, because a repeat also asks for a PLCW.

Structure of mg_arq
-------------------

``mg_arq`` holds three blocks: the sender (``u_tx``), the receiver (``u_rx``)
and the buffer transfers to ``mg_buf`` (``u_xfer``). Every flip-flop of the
unit sits in a triplicated register (``mg_tmr_reg``), except the first stage
of the upset reporting described under Corrected upsets. Each register has three
copies in modules of their own, each copy writes back the vote of all three
in every clock, and the unit reads only the vote, so a single upset in one
copy never shows at the ports and is gone one clock later. The frame tables
are kept as whole voted registers, with the next value of the table worked
out from the vote.

.. list-table:: Voted registers of ``mg_arq``, large build
   :header-rows: 1

   * - Instance
     - Holds
     - Bits
   * - ``u_edge``
     - the timeout terms, the received PLCW and double-error report, the
       retransmission-limit pulse and ``evt_o``
     - 151
   * - ``u_tx.u_state``
     - V(C), V(A), N(S), V(S), the next number to give, the retransmission
       count, the hold, the sender timer, the request to ``mg_cs`` and the
       completion to ``mg_host``
     - 143
   * - ``u_tx.u_seq_table``
     - buffer and length of every held SEQ frame, 128 slots indexed by the
       low bits of the sequence number
     - 2,304
   * - ``u_tx.u_exp_table``
     - the EXP frames waiting to be sent, with their double-error marks
     - 80
   * - ``u_rx.u_state``
     - V(R), N(R), the gap episode, the PLCW request, flag, word and timer,
       the delivery to ``mg_host`` and the EXP queue pointers
     - 115
   * - ``u_rx.u_rx_table``
     - buffer, length and move answer of every SEQ frame waiting for delivery
     - 304
   * - ``u_rx.u_exp_table``
     - the EXP frames waiting for delivery, with their marks
     - 200
   * - ``u_rx.u_release``
     - the buffers to free, one clock before they reach ``u_xfer``
     - 216
   * - ``u_xfer.u_request``
     - the transfer requests of the sender and the receiver, one clock before
       they reach the table
     - 121
   * - ``u_xfer.u_ops``
     - the pending transfer of every buffer
     - 240
   * - ``u_xfer.u_lengths``
     - the fill length of every accepted frame until its move
     - 880
   * - ``u_xfer.u_issue``
     - the transfer on the ``mg_buf`` port and the scan position
     - 27

The triplicated unit has 14,355 flip-flops and about 105,800 cells in the
large build, and meets the 2,083 ps clock alone at the slow corner, with
248 ps of slack by the layout estimate and 76 ps in the netlist
(``make synth-unit U=arq``). The mismatch logic of the upset reporting
accounts for most of the growth from about 88,000 cells.

``make elab`` synthesizes the unit alone in each build and checks that each
voted bit is held by three flip-flops of its own, that each register above is
present, and that no other flip-flop is left but the 12 of the upset
reporting. The large build has 4,781 voted bits (14,343 flip-flops) and the
small build, with its smaller window and buffer counts, 1,265 (3,795
flip-flops). The test
``link_arq_upset`` runs the traffic of ``link_arq`` while it flips one bit of
one copy of a random register about every 300 clocks, choosing entries that
hold frames where there are any. It checks that the vote hides every upset,
that the copy is written back one clock later, that ``evt_o.tmr_upset``
pulses once for each upset in the clock given below, and that both directions
still deliver every SEQ frame exactly once and in order against the
transaction model. The testbench makes the upset through a module of its own
(``dv/common/mg_tmr_upset.sv``) bound into every copy, which inverts the
chosen bits of the copy's register for one clock. ``link_arq_netlist``
repeats the upsets on the synthesized
netlist of the unit with the ASAP7 cell models, started from X. There the
output of one flip-flop of a voted copy is forced to the opposite value up to
the next clock edge, which is the same as a flipped bit, because every copy
is written again in every clock. ``mac_unit_upset`` and ``mac_unit_netlist``
do the same for the voted state of ``mg_mac`` under the session unit test.

Corrected upsets
----------------

``mg_arq`` and ``mg_mac`` report the upsets that their voters correct, as
``mg_buf`` reports corrected memory errors. Each ``mg_tmr_reg`` raises
``mismatch_o`` while its three copies disagree, which after a single upset
lasts exactly one clock, because the upset copy is written again at the next
edge. Each module registers the mismatch of each of its voted registers in
``mg_tmr_gather``, so that the reduction of a wide table and the OR across
the unit fall in different clocks. The unit then ORs these flip-flops into
one voted event bit: ``evt_o.tmr_upset`` of ``mg_arq``, carried in
``u_edge``, and ``tmr_upset_o`` of ``mg_mac``, held in ``u_upset``.

One event is one clock in which at least one voted register of the unit
disagreed. Upsets in several registers of one unit in the same clock give
one event, and upsets in both units give one event each. If the copies
disagree in clock n, the event is high in clock n + 2 for one clock.
``mg_host`` counts both events in ``TMR_UPSET`` and sets
``IRQ_STATUS.tmr_upset`` (see ``doc/interface.rst``). The counter reads the
new value from clock n + 4 and behaves as every other counter: 32 bits
wide, wrapping, and cleared by ``CMD`` bit 2.

The first stage (``u_tmr_gather`` in each module) is not voted. It holds no
link or session state, and an upset in it can only add one count without a
corrected upset, or lose the count of an upset in the same clock. ``make elab`` excuses exactly these flip-flops from the
rule that a complete unit has none outside the voted copies (``TMR_EXCUSED``
in the Makefile), and fails if the exception matches none.

Proofs of mg_arq
----------------

``mg_arq`` takes the width of its sequence numbers (``SEQ_BITS``) and its
largest window (``MAX_WINDOW``) as parameters. The shipped builds use the
defaults, 8 bits and the build's window. With ``SEQ_BITS`` below 8 the ports
still carry 8-bit numbers, zero-extended, and the unit reads only the low
bits of the numbers it receives. The sender then holds at most one frame less
than the sequence space, and the largest window must not exceed half of it.

``make formal`` proves the unit with 3-bit sequence numbers and a window of 4
in the small build: the window is never exceeded, requests skip no
unacknowledged frame and follow every go-back, the receiver accepts only
V(R) and delivers in order, N(R) never passes V(R), and a queued frame is
requested within a bound when the peer answers in time. The buffer checks
are proved as well: only sent frames are acknowledged, only held buffers are
freed, every held buffer has exactly one place in the unit, a sender buffer
is freed only after its completion and a received one never while the host
holds it, and a frame is delivered once. Every proof is unbounded, and
sequence wrap is shown reachable by covers. Each property also runs as a concurrent
assertion in the simulator. The proofs, their assumptions and their results
are described in ``formal/README.rst``.

Sessions
--------

A session joins a caller and a responder (``CFG_MODE`` bit 1). The caller
hails on the hailing channel with the hailing parameters (``CFG_HAIL_*``,
BPSK, rate 1/2, by default 1 Msym/s), in half-duplex bursts as the section
on bursts and turns describes. It hails again when a turn timeout passes
without a readable block header. The responder listens on the hailing
channel.

#. The caller picks the next session number (the first after reset is 1) and
   sends hails with the mark set and the called link address.
#. A responder that hears a hail for its own address ends any session it
   holds (cause 6, new session), clears ``mg_arq`` and answers with a marked
   hail reply. It is then in the session, waiting at the hailing parameters.
#. The caller takes a marked hail reply of its session from the peer address
   (``CFG_ADDR`` [31:16]), clears ``mg_arq`` and sends a proposal.
#. The responder answers accept, or reject with a cause. After an accept it
   switches when the block that carries the accept has been sent and starts
   its switch deadline. It transmits on the new parameters only once it has
   heard a readable block header there. The caller switches when it hears
   the accept and starts its own deadline.
#. After the switch each side sends a lead-in and then, once it has heard a
   readable block header on the new parameters, a confirm with the proposal
   tag in every block it sends until its deadline passes. A side that has
   committed sends the confirm in every fourth block only, because each
   confirm opens a control block, which goes ahead of frame blocks.
#. A side commits when it has heard a confirm with the tag from its peer.
   SEQ and EXP frames flow only while committed.

A receiver that restarts while the peer's signal is already on takes it for
the noise floor and detects no burst, and the blind pull that follows is
slow and can settle off the carrier. The order above avoids this. The
responder's receiver restarts before the caller can have decoded the accept,
so the caller's new lead-in rises while it searches. The responder's
transmitter stops at the end of the block that carries the accept and stays
off until it hears the caller, so the caller's receiver, restarted when it
decoded the accept, sees the responder's lead-in rise from silence. The
transmitter samples its enable at block boundaries, so ``mg_mac`` lowers it
while that block is on air. In a half-duplex session the caller holds the
turn first, so the rule changes nothing there.

After a reset, and after the end of a session, a caller waits one recovery
time in silence, with its transmitter off, before it hails, so no word of the
earlier exchange can still reach it. The silence is counted from the clock in
which ``tx_on_o`` is low, and it starts again whenever the transmitter is on,
so the ramp-down of the last burst and any block still on air do not count
toward it. Hails repeat until a reply comes or the
watchdog expires. Hailing that nobody answers therefore ends at the watchdog
with cause 3, and a caller without ``CFG_MODE`` bit 2 then stays off.

Revert and recovery
-------------------

A side that has not committed when its switch deadline passes reverts to the
parameters it had before the switch: a committed parameter set, or the
hailing parameters within the session. A side that hears no readable block
header for the recovery time moves to the hailing parameters within the
session, without touching ``mg_arq``. A responder there repeats an unmarked
hail reply in every control block, and a caller there proposes again. A
caller that hears an unmarked hail reply while committed also proposes
again, because its peer has lost the session parameters. Silence drives both
sides to the hailing parameters, so the two ends never settle on different
sets. The recovery time is counted from the last readable header or the last
restart of the receiver, whichever is later, so a switch leaves a whole
recovery time to acquire the peer's lead-in. In half duplex it stands still
while the side holds the turn and adds up over the peer's turns, because the
turn timeout starts again at every pass. A committed half-duplex session
whose peer has gone therefore also reaches the hailing parameters, and from
there the watchdog.

No SEQ frame is sent away from committed parameters, so a go-back found there
stays pending and the retransmission count stands still. With a
retransmission limit L, a side whose peer has gone ends the session with
cause 2 only if its recovery time is longer than L + 1 sender timeouts and
the resends between them. With a shorter recovery time, silence takes it to
the hailing parameters first, and a peer that stays silent ends the session
at the watchdog (cause 3).

After a failed switch (a revert), or a loss of contact on parameters other
than the hailing ones, the caller's next proposal is one step more robust. A
successful commit keeps the step reached, and a new session starts again at
step 0 with both directions at level 0 of the ladder in the section on
renegotiation.

.. list-table:: Proposal steps
   :header-rows: 1

   * - Step
     - Proposal
   * - 0
     - each direction at its ladder level
   * - 1
     - as step 0 with BPSK in both directions and R doubled, which is one
       level down the ladder, or two from a QPSK or DQPSK level 0
   * - 2 and later
     - the hailing parameters in both directions

With ``CFG_MODE`` bit 4 (pin session parameters) every proposal is step 0.
The session watchdog runs while hailing and while a session is not
committed. It restarts only when hailing starts, at commit and when a switch
reverts to committed parameters, because the session is then committed
again. Contact at the hailing parameters does not restart it, so a session
whose proposals keep failing ends with cause 3. The watchdog must be set longer than three switch
deadlines plus three recovery times, so that the steps are used up first.

Proposals within a session carry no mark. A responder that does not hold the
session named in a proposal rejects it with cause 1, and the caller then ends
its session with cause 5. A responder that cannot use the proposed
parameters rejects them with cause 2, and the caller proposes the next step. A responder ignores a teardown for a session it
does not hold. A caller ignores an accept, reject or confirm whose tag is not
that of its outstanding proposal, and a confirm outside a switch.

A responder that receives a proposal while it is switching accepts it and
starts a new switch. Its revert target stays the parameters it last
committed to.

Bursts and turns
----------------

The hailing parameters are half duplex, and so are session parameters
proposed without full duplex. There a side transmits only while it holds the
turn. The caller takes it when it starts to hail, after a switch, and when it
proposes from the hailing parameters, but not while it keeps silent before
hailing. A holder sends its lead-in, then the words of its burst, and after
at least two blocks (in a committed half-duplex session, after ``CFG_TURN``
[31:16] blocks) a turn word, once the words before it have left and the
frame in progress has ended. No frame block follows the turn word. It stops
transmitting two blocks after the block that carries the turn word. A
caller that hears a hail reply queues its proposal when it next takes the
turn, so it queues no word while it does not hold the turn. Session words
that fall due while a side passes the turn (from the clock in which its turn
word falls due until it next takes the turn) wait for its next turn, or are
not sent at all in the case of confirms and rejects, which fall due again.
Behind the turn word they would reach the peer in the peer's own turn.
PLCWs wait in ``mg_cs`` in the same way (see the framing chapter). A side
takes the turn when it receives a turn word of its session, or any turn word
while it listens for hails. A caller that does not hold the turn and hears
no readable block header for the turn timeout takes the turn back.

Once the turn word is due, that is, once the words of the burst are queued
and the burst has lasted the blocks above, no new frame starts. ``mg_arq``
offers no further frame, and a request it offered earlier waits in
``mg_cs`` for the next turn. The turn word therefore waits for one frame at
most, which can never be starved by the frames that follow it. A burst in a
committed session lasts longer than ``CFG_TURN`` [31:16] blocks when a frame
is in progress as the turn word falls due, so a frame of 2,048 bytes (17
blocks) goes out whole within one burst even with the default burst of 16
blocks.

A word has left when the block that carries it has been sent to its last
symbol. Lead-in blocks, and blocks that ``mg_tx`` already holds, go out
before the control block that carries a new word, so ``mg_mac`` follows the
last word it queued through ``mg_cs`` and the block queue of ``mg_tx`` to the
air. It counts the blocks that ``mg_tx`` takes and the
blocks from a buffer that start on air (``evt_o.blk_start``), notes the
position in that queue of the first control block taken after the word left
its own word queue, and takes the word as sent at the boundary that ends
that block.

Every burst and every switch starts with a lead-in (``CFG_TX0`` [15:0]),
which must last at least the receiver's acquisition time, or the block after
it is lost. At 1 MHz and 200 ppm and Es/N0 3 dB, with the acquisition
settings for 3 dB, the large build locked at most 1,260 symbols into a burst
with QPSK at 1 Msym/s, 1,292 symbols with BPSK at the hailing parameters and
1,568 symbols with QPSK at 25 Msym/s, where 2 of 200 bursts never locked
(``make phy-long``, RTL of commit ``b06b312``). The bursts of these runs follow noise, so the AGC starts
near the burst's level. No acquisition time at Es/N0 3 dB has been measured
for the small build, nor the silence that must precede a burst in either
build, and a lead-in or silence that is too short may lose the first blocks
of a burst.

After silence, or after a blanked converter input, the gain starts from its
top. Where the acquisition unit hands off without its FLL (at R = 1 in the
large build, and at or above the hailing rate once tracking has locked since
reset), tracking then starts at the 16th power block after the detection or
later, once the AGC reports that it has settled, and at the 64th block at
most. From its top gain the AGC takes about 19 AGC blocks at the suggested
AGC step, about 250 symbols in the large build and 150 in the small build,
which the lead-in must cover as well (see the acquisition and front-end
chapters).

A radio may blank its converter input to zeros while it transmits. The lock
detector of the tracking unit stays high on such an input, so ``mg_dfe``
reports the blank, and ``mg_acq`` ends any hand-off or tracking and waits in
its search, with its detection floor held, until the peer's next lead-in.

A side takes the turn as soon as it reads the turn word, while the holder
still sends the two blocks after it, so the two transmitters overlap for
most of those two blocks. On a channel where a side cannot hear while it
transmits, the holder misses the start of the taker's lead-in, and the
lead-in must then cover the acquisition time and this overlap. In the turn
tests the taker's ``tx_on_o`` rose 531 to 536 of the holder's symbols before
the holder's fell in the large build in a session at 25 Msym/s, and 1,145
symbols before at the tests' hailing parameters, BPSK at 25 Msym/s (``make
test T=top_large_turn_frames``). In the small build it rose 573 to 575
symbols before in a session at 4 Msym/s, and 1,183 to 1,184 symbols before
at the tests' hailing parameters, BPSK at 4 Msym/s (``make test
T=top_small_turn_plcw``).

After a switch the caller hears nothing until the responder has
acquired the caller's lead-in and sent its own, so the recovery time must
hold two acquisition times at the session parameters. The two-modem tests
program the default lead-in of 1,500 symbols, which the transmitter sends as
whole idle blocks (three BPSK idle blocks, 1,824 symbols), and a recovery
time of 600 us at 25 Msym/s. ``make test T=top_large_accept_heard`` prints
the symbols from the start of every burst at the hailing parameters to
marker lock. Its longest was 1,792 symbols at Es/N0 12 dB with 100 kHz and
50 ppm in the run recorded here, so one more missed marker would lose the
block after the lead-in.

In the small build the caller reaches marker lock about 1,240 symbols into
a burst at 4 Msym/s, so a lead-in of one BPSK block (600 symbols) ends
before the receiver can read the block after it. The small-build two-modem
tests therefore program a lead-in of 1,500 symbols, a turn timeout of
1,500 us and a recovery time of 1,000 us. The testbench sets the blind-pull
time of ``mg_acq`` from the same lead-in value. A responder whose search
starts while a hail is already on air pulls in only after that hail, and
answers the next one. The switch deadline must also cover the blocks that
``mg_tx`` already holds when the first confirm is queued (three blocks,
about 420 us at 4 Msym/s), so these tests program 3,000 us. With these
settings both sides commit after about 4.3 M clocks
(``make test T=top_small_session``). The bring-up time of the small build
depends on the acquisition time of the receive chain, and it becomes shorter
when acquisition meets its target.

.. list-table:: Words of a burst
   :header-rows: 1

   * - Side and state
     - Words
   * - caller hailing
     - one hail, in every burst
   * - caller proposing
     - the six proposal words, in every burst
   * - responder after a marked hail
     - a marked hail reply
   * - responder after a proposal
     - accept, or reject with cause 2
   * - responder after a proposal of a session it does not hold
     - reject with cause 1, with the tag and session of the proposal
   * - responder waiting after silence
     - an unmarked hail reply, in every burst
   * - any side switching, having heard a block
     - one confirm per block sent, while no other word waits and the turn
       word is not due
   * - any side committed, until its switch deadline
     - one confirm per four blocks sent, while no other word waits and the
       turn word is not due

A responder sends the reject with cause 1 in its next turn (at once in full
duplex), whatever state of the session it is in, and leaves its own session
as it was. The reject waits while an accept is on its way. It is not sent
for a proposal that arrives from the clock in which the responder's turn
word falls due until it stops transmitting, nor once a session has ended or
a new one has started, because the caller proposes again.

A responder that has sent an accept sends no turn word, because its switch
ends the burst. In a full-duplex session both sides transmit continuously
and always hold the turn.

Code rate
---------

The transmit code rate starts at 1/2 at every commit. While the session is
committed, each Es/N0 report in a PLCW from the peer is compared with the
thresholds of ``CFG_ADAPT``:

* A report below the down threshold steps the rate down at once (uncoded,
  4/5, 2/3, 1/2 in that order) and clears the count.
* A report at or above the up threshold adds one to the count. The report
  that brings the count to the hold steps the rate up (1/2, 2/3, 4/5,
  uncoded) and clears the count. A hold of 0 acts as 1.
* Any other report clears the count.

The reports that step the rate up are therefore consecutive. A step beyond
1/2 or uncoded leaves the rate where it is. ``CFG_MODE`` bit 5 pins the rate
to bits 7:6, from the commit and at every report. Hailing and control of the
session always use rate 1/2 until commit. Within a session the unit takes
these controls with each report and header of the peer (see Voted state of
mg_mac), so a write changes the rate at the next report.

The thresholds hold for QPSK and DQPSK. For a direction that uses BPSK or
DBPSK both are taken 12 codes (3 dB) lower, saturated at 0, because BPSK
needs 3 dB less Es/N0 for the same bit error rate.

Renegotiation
-------------

When the code rate alone can no longer follow the channel, the caller
renegotiates symbol rate or modulation within the session, without touching
``mg_arq`` and without stopping SEQ and EXP traffic until the switch.

Each direction moves on a ladder of levels taken from its programmed
parameters (``CFG_FWD_*`` or ``CFG_REV_*``) with rate divisor R0. Every
level down is about 3 dB more robust than the one before. Channel, roll-off
and duplex mode stay as programmed.

.. list-table:: Ladder of one direction
   :header-rows: 1

   * - Level
     - Programmed QPSK or DQPSK
     - Programmed BPSK or DBPSK
   * - 0
     - as programmed
     - as programmed
   * - 1
     - BPSK (DBPSK for DQPSK) at R0
     - R0 times 2
   * - l from 2 to 7
     - BPSK (DBPSK) at R0 times 2^(l-1)
     - R0 times 2^l

R saturates at the build's largest divisor (200 in the large build, 32 in
the small build). A programmed R0 above that divisor is kept on every level.
A level whose parameters equal those of the level above it is never
proposed, so a direction at the bottom of its ladder stays there, and step 1
stops there too. Level 0 is the top, and no level above the programmed
parameters exists.

A direction is low while its code rate is at 1/2 and the Es/N0 seen is below
the down threshold, and high while its code rate is uncoded and the Es/N0
seen is at least the up threshold plus 12 codes (3 dB). The margin keeps the
direction above the up threshold after one level up, so it does not come
straight back down. Thresholds are those of the direction's modulation (see
Code rate).

* Forward, caller to responder: the code rate is the caller's own transmit
  code rate and the Es/N0 is the last report from the responder.
* Reverse, responder to caller: the code rate is that of the last readable
  block header from the responder and the Es/N0 is the caller's own estimate
  for that block (``hdr_i``). Idle blocks leave the direction as it was,
  because ``mg_tx`` sends them uncoded whatever the code rate.

Only the caller renegotiates. ``CFG_ADAPT`` [31:24] gives the hold in
milliseconds, and 0 turns renegotiation off. Each direction has a hold timer
that counts milliseconds while the direction stays low, or stays high, and
restarts at any other report or header and at every switch and commit. Both
timers count the ticks of one millisecond prescaler on ``us_tick_i``, so a
hold of N ms is reached between N - 1 and N ms after the direction became
low or high. A switch or commit also forgets the last report and header,
because they were seen on other parameters, and the direction is neither low
nor high until the next one arrives. The caller renegotiates when the timer
of either direction reaches the hold, while it is committed, not confirming,
not waiting for an answer to an earlier renegotiation, at step 0 or 1, and
with ``CFG_MODE`` bit 4 clear. At step 1 each direction's level is the one
that step 1 proposed. The proposal moves every direction whose timer has
reached the hold one level down (low) or up (high), and keeps the other at
its level. When no direction can move, nothing is proposed and the timers go
on.

A session that committed at step 2 stays at the hailing parameters until it
ends, and the caller does not renegotiate it in either direction, whatever its
hold timers show. The hailing parameters are not a level of either ladder,
because they use the hailing channel and half duplex, while every level
keeps the programmed channel and duplex mode. Steps 0 and 1 have also both
failed in that session, so a proposal of either one would likely fail again
and stop the frames for up to a switch deadline each time. To bring such a
session back to the programmed parameters, you end it with the teardown
command (``CMD`` bit 1), and with ``CFG_MODE`` bit 2 set the caller hails again and the next
session starts at step 0. ``PHY_IN_USE`` shows the hailing parameters while
such a session lasts.

The caller sends the six proposal words with a new tag. In a full-duplex
session they go out at once, in half duplex in its next turn. It stays
committed, so frames keep flowing, and waits for the answer until the
switch deadline, counted from the proposal.

* An accept with the tag starts a switch as in the section on sessions. Its
  revert target is the committed parameters. On commit the proposed levels
  become the session's levels and the step returns to 0.
* A reject with cause 2 (parameters not supported) keeps the session on its
  parameters and restarts both timers. A reject with cause 1 ends the session
  as before.
* No answer by the deadline is treated like a reject with cause 2. A reject
  with any other cause is ignored, so the deadline then applies.

The deadline counts from the clock in which the proposal words are queued,
so in half duplex the wait for the turn does not shorten it.

A renegotiation whose switch reverts does not change the step or the levels,
and no renegotiation up follows in that session, so a level the link could
not hold is not tried again. Renegotiation down stays possible.

The responder answers a proposal in a committed session as any other. It
accepts it if it supports the parameters, switches when the accept has left,
and reverts to the committed parameters at its deadline.

The sender timeout in force is derived again from the new parameters at the
switch (see Link timers), and frames lost in the switch are recovered by
go-back. ``session_start_o`` pulses at every commit, renegotiation included,
so the host sees ``session_up`` again. ``PHY_IN_USE`` shows the parameters in
use in each direction.

Cases 7 to 21 of ``make test T=mac_unit`` check each rule of this section
with a caller and a responder back to back, with the expected levels,
parameters and airtime terms worked out in the testbench from the tables
above.

Teardown
--------

.. list-table:: End causes (``END_CAUSE``)
   :header-rows: 1

   * - Cause
     - Reason
   * - 1
     - host teardown command
   * - 2
     - retransmission limit
   * - 3
     - session watchdog
   * - 4
     - read error while fetching a held SEQ frame again
   * - 5
     - peer: teardown word, reject of an unknown session, or reject with
       cause 2 of the step 2 or pinned parameters
   * - 6
     - new session: a marked hail arrived while a session was held

A side that ends a session pulses ``session_end_o`` with the cause, sends a
teardown word with its cause (cause 5 and 6 excepted) and keeps transmitting
until the word has left, for at most one recovery time, and stops at the end
of the block that carries it. A caller then hails again after the silent recovery
time when ``CFG_MODE`` bit 2 is set as it leaves the ending state, and a
responder listens again if its enable is still set. A
responder that ends its session for a marked hail (cause 6) enters the new
session at once.

No other word or frame block of the session goes out after its end, apart
from the blocks that the transmitter already holds at that moment, which go
out ahead of the teardown word:

* In the clock of the end ``mg_mac`` empties its word queue and queues the
  teardown word. A word that ``mg_cs`` has been offered and has not yet
  taken stays, because an offer is never withdrawn, and it leaves ahead of
  the teardown word. It passes no turn and queues no other word while it
  ends the session.
* In the clock of ``session_end_o`` ``mg_cs`` drops the words of a control
  block it has not yet begun to hand over, and the PLCW that ``mg_arq``
  offers. It ends the frame in progress at the next block boundary and
  refuses the frame request that waits, as the framing chapter describes.
  The teardown word is still in the word queue then, so it survives and goes
  into the next control block.
* Once the enable is low, the teardown word has left or the recovery time
  has passed, and ``mg_tx`` drops every block it still holds while it is off.
  ``mg_mac`` keeps ``mg_cs`` flushed and the word queue empty meanwhile, and
  it leaves the ending state after the transmitter has been off for at least
  one microsecond, which outlasts a block still being handed over and
  encoded.

A responder that ends its session for a marked hail drops what its
transmitter holds the same way while it waits for the caller's turn word.

.. list-table:: ``mg_mac`` states (``state_o``, ``STATUS`` [11:8])
   :header-rows: 1

   * - Value
     - State
   * - 0
     - off, waiting for the connect command
   * - 1
     - caller silent before hailing
   * - 2
     - caller hailing
   * - 3
     - responder listening for hails
   * - 4
     - caller proposing
   * - 5
     - responder in a session, waiting for a proposal
   * - 6
     - switching
   * - 7
     - committed
   * - 8
     - ending, the teardown word still to leave

Voted state of mg_mac
---------------------

Every flip-flop of ``mg_mac`` sits in a triplicated register, as in
``mg_arq``. The session state machine is placed in ``mg_mac`` itself. The
words it queues for ``mg_cs``, the bursts and the turn are kept in
``mg_mac_turn``, and the transmit code rate in ``mg_mac_rate``, each with a
voted register of its own. The parameters in use (``in_use``, ``committed``
and ``target``) are part of the session state. The unit keeps its own voted
copy of the configuration, which follows ``CFG_*`` only while no session is
held (states 0 to 3). From the start of a session to the end of its teardown
the copy holds the values it had, so a write, or a parity upset of a
configuration register, never changes a parameter in use. The programmed
parameters that the ladder of renegotiation starts from are held with the
rest.

Two groups of controls are meant to be changed while a session runs. The
copy takes them again at fixed points, so that a write takes effect where
you can predict it and an upset of the register between those points is
never seen:

* The code rate controls (``CFG_MODE`` bits 7:5 and all of ``CFG_ADAPT``)
  are taken in every clock in which an Es/N0 report in a PLCW or a readable
  block header arrives from the peer. The code rate steps on the values
  taken with the report itself, so a pinned rate, a threshold or a hold of
  reports written in a session applies from the next report of the peer.
  The renegotiation hold and the thresholds of the ladder apply from the
  next report or header. A value written and written back before either
  arrives is never used.
* The enable and ``CFG_MODE`` bit 2 are read when the unit leaves the
  ending state (8) at the end of a session. A cleared enable then leaves the
  unit off (state 0), also on a responder, until you set it again and send
  the connect command. A caller hails again only if bit 2 is set at that
  point, whatever it was at the start of the session. Within the session a
  cleared enable changes nothing, so to stop the modem at once you clear the
  enable and send the teardown command (``CMD`` bit 1).

While no session is held, a cleared enable turns the unit off at once and
drops a connect command that has not been acted on.

Note that a write reaches the live copy of a configuration register at the
next frame boundary on transmit, or at once while no frame is being sent (see
the interface document), and the unit takes it from the live copy.

.. list-table:: Voted registers of ``mg_mac``
   :header-rows: 1

   * - Instance
     - Holds
     - Bits
   * - ``u_state``
     - the session state, session numbers, proposal tag and step, the
       parameters in use, committed and proposed, the silence, phase and
       watchdog timers, the renegotiation in progress, and the drop of the
       blocks held at the end of a session with its guard time
     - 371
   * - ``u_cfg``
     - the configuration copy described above
     - 312
   * - ``u_turn.u_state``
     - the turn, the blocks sent in it, the turn wait, the words due in the
       next burst, the proposal words left to queue and the answer to send
     - 49
   * - ``u_turn.u_words_out.u_state``
     - the 16 words waiting for ``mg_cs``, the head and the count
     - 522
   * - ``u_turn.u_track.u_state``
     - the position of the word followed to the air, and the blocks counted
       since it left
     - 13
   * - ``u_rate.u_state``
     - the transmit code rate and the count of reports toward the next step
       up
     - 6
   * - ``u_words.u_collect``
     - the parts of a received proposal collected so far
     - 89
   * - ``u_words.u_airtime``
     - the airtime terms of the sender timeout in force
     - 112
   * - ``u_outputs``
     - the restart, session start, end and reset pulses and the end cause
     - 8
   * - ``u_ladder.u_state``
     - the ladder levels of the session and of the proposal, the bottom of
       each ladder and its rate divisor, the last report and header, the
       condition and hold timer of each direction, the millisecond prescaler
       and the mark that stops renegotiation up
     - 85
   * - ``u_upset``
     - the corrected-upset event (``tmr_upset_o``)
     - 1

Cases 25 and 26 of ``make test T=mac_unit`` check these points with a caller
and a responder back to back. In case 25 a renegotiation hold written while
the caller hears nothing is not used, a hold written back before the next
header is never used, and a hold taken with a report starts a proposal at
once when the forward direction has been low for longer than the hold. In
case 26 a cleared bit 2 and a cleared enable leave both sides in the
session until the host teardown, and then off, and bit 2 set in a session
that started without it makes the caller hail again.
``make test T=top_large_session_controls`` writes a pinned rate, bit 2 and
the enable in a session of two modems under traffic, and checks the rate in
the clock after the first report that takes it, the session kept through
the traffic, the caller hailing after the teardown and the responder off.

``make elab`` (``make tmr-check-large-mac`` and ``make tmr-check-small-mac``)
synthesizes the unit alone in each build and checks that each of the 1,568
voted bits, the same in both builds, is held by three flip-flops of its own
(4,704 in all), that each register above is present, and that no other
flip-flop is left but the 11 of the upset reporting. Alone at the slow
corner the unit meets the 2,083 ps clock by the layout estimate with 258 ps
of slack, and in the netlist with 46 ps (ideal clock, wide nets
unbuffered), whose worst paths run from ``rx_cw_i`` into ``u_state``
(``make synth-unit U=mac``, 37,475 cells). An earlier run of the unit without
the upset reporting gave 320 ps and 101 ps (32,414 cells). The bottom of each ladder and its
divisor are registered, because the path from the programmed parameters
through the ladder into the parameters in use missed the clock without
them. ``mac_unit_upset`` flips one bit of
one copy of a register above, drawn at random on either side, and
``mac_unit_netlist`` draws its upsets from the flip-flops of all of them.

Protocol models
---------------

Two Murphi models check the protocol with rumur (``make model``). Both pass.
The time is the one the target prints, on the shared 8-core machine with a
load average of about 30. The memory is the largest resident size of the
checker, read with GNU time around an earlier run of 5,937,135 states, before
a reject with cause 2 from the hailing parameters moved the caller to the next
step. It was not read again.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time
     - Memory
   * - ``model/gbn_session.m``
     - 8,902,467
     - 162 s
     - not measured
   * - ``model/rx_pipeline.m``
     - 18,989
     - 3 s
     - 3 MB

``gbn_session.m`` holds a caller and a responder joined by two ordered,
lossy channels. Words sent on parameters the receiver is not using, or that
fail in that direction, are lost. It checks that SEQ frames are accepted
exactly once and in order, that no frame of another session is accepted,
that a sender releases nothing its peer has not delivered, that the
retransmission limit is reached only by retransmissions actually sent, that
committed parameters work both ways, that every word arrives where a state
expects it, that an accept or confirm carrying the tag in hand names the
parameters proposed, and that from every state a settled session with every
frame acknowledged, or the end of the run, can be reached. For renegotiation
it also checks that the caller never ends a session on a word from the
responder while both hold it committed on the same parameters, that a
renegotiation starts only from ladder parameters and outside the confirm
phase, and that no renegotiation up follows a revert in the same session.

The levels of the model are the hailing parameters and a ladder of two
levels. In each run the ladder fails from a chosen level upwards in one
direction or both, or not at all, and the responder refuses one ladder level
with cause 2, or none. A failed step 0 therefore leads to step 1 one level
down, and a refused level to a reject, after which the caller proposes the
next step. The caller may renegotiate one level
up or down once in the first session, and once more after a renegotiation
whose switch reverted. Its renegotiation proposal is sent once, and the
deadline may pass at any time while the answer is outstanding, so a late
accept or reject can reach a caller that has already given up the proposal.
The model uses 3-bit sequence numbers starting at 7, a window of 2, two
frames in the first session and one in the second, a retransmission limit of
1, one-bit tags that start again at every session, and one fault shared
among a lost word, a caller or responder reset, a fade and a receive rewind.
The window and the frames of the first session were 3 before renegotiation
was added, and they were cut to 2 to keep the run under five minutes.

The renegotiation rules as specified produced no counterexample. A late
accept after the deadline is ignored, the responder that switched on it
reverts at its own deadline, and the frames lost meanwhile are resent by
go-back.

It leaves out:

* data from the responder to the caller, which is the same protocol;
* timing. A timer may expire at any time its condition holds, except that
  the long timers (switch deadline of a switch, recovery, watchdog, PLCW
  timer) wait for empty channels and the sender timeout waits until no frame
  is on its way. The hold timers are not modelled, so the caller may
  renegotiate whenever the rules allow it. The watchdog expires only once the
  steps are used up, so the model cannot show watchdog time adding up over
  renegotiations whose switches revert;
* lead-ins and the responder's silence after its switch, which only delay
  words;
* EXP frames, half duplex, the code rate and the proposal contents;
* separate ladders for the two directions (both move together), levels
  below the second, and renegotiation in a later session;
* tags of two bits, and tags that run on from one session to the next. The
  silent time before a hail keeps the words of an earlier session out of a
  new one. With one bit a stale answer matches the tag in hand more often,
  and no such match named other parameters.

``rx_pipeline.m`` steps ``mg_arq``'s receiver one clock per rule against a
delivery engine and a scrub: frame records within the window, upsets in
queued buffers, scrub reports, answers and PLCW captures, in any
combination in one clock. It checks that the queue always holds frames
N(R) to V(R) - 1 in order, that every buffer has one owner, that N(R) equals
the frames in host memory, that a frame read with a double error is never
delivered, that a retransmit flag is never lost, and that every frame can
still reach the host. It uses 3-bit sequence numbers starting at 5, a window
and three receive buffers, frames of two words, six frames and two upsets. It
leaves out EXP deliveries and the buffer transfers, which it takes as
immediate.

Each check was tried against faults put into copies of the models. These
were caught: a receiver that keeps its state on a marked hail, a count taken
at the go-back, a commit on hearing the lead-in alone, a hailing caller that
takes an unmarked hail reply, a caller that never proposes a more robust
step, a responder that never sends the unmarked hail reply, acceptance in a
rewind clock, a capture that wins over a new flag, a rewind of the frame
handed over, an answer of not ok that is ignored, a rewind to N(R), and a
sender timeout that waits while a resume point is held. The last fails "run
settles" after a rewind to the held frame whose resend is lost in a
renegotiation, because the hold then never ends. The step rule and the
waiting reply each have two sites in the model, and removing only one of
them is not caught. Dropping the silent time before a hail is not caught
either, because counterexample 1 needs a PLCW sent between two hails and the
PLCW timer of the model waits for empty channels. The rule stays, because
the real timer does not wait. On the present model, with its
smaller window, renegotiation between ladder levels only and the new checks,
five of these faults were planted again. A count taken at the go-back, a
hailing caller that takes an unmarked hail reply, a caller that never
proposes a more robust step and a sender timeout that waits while a resume
point is held are still caught. A responder that never sends the unmarked
hail reply is no longer caught. Renegotiation no longer reaches the hailing
parameters, so a responder left waiting there is reached only at step 2,
where its watchdog ends the session, and the checks accept an end of the
run. The other faults of this list were not planted again.

The renegotiation rules were planted as faults the same way:

.. list-table::
   :header-rows: 1

   * - Fault
     - Caught by
   * - a reject with cause 2 of a renegotiation ends the session
     - "session given up while both sides hold it"
   * - the caller never gives up an unanswered renegotiation
     - "run settles" (a proposal lost on its way leaves the caller waiting
       for good)
   * - a revert does not forbid renegotiation up
     - "no renegotiation up after a revert"
   * - renegotiation from the hailing parameters
     - "renegotiation only from ladder parameters"
   * - renegotiation during the confirm phase
     - "renegotiation only from ladder parameters"
   * - an accept taken without checking its tag
     - not caught. With the budget of the model no proposal follows a
       dropped renegotiation while its answer can still arrive, so no answer
       with another tag reaches a proposing caller, and the fault leaves the
       state count unchanged. A second renegotiation after a drop would
       exercise the tag here. It was left out because that run passed 9 M
       states, half as many again as the model, and was stopped there.

A second renegotiation while one is unanswered is not planted, because the
caller of the model holds one proposal at a time and its budget allows the
second renegotiation only after a revert.

Counterexamples found
---------------------

Each of these failed a model run until the rule in brackets was added. The
test list below covers each.

#. After a caller reset its session number restarts, and a hail reply to the
   hail sent before the reset was taken for the reply to the new hail, with
   PLCWs of the old session behind it (silent recovery time before hailing).
#. A repeated proposal was accepted after the caller had reverted and
   proposed a lower step, and the stale accept reached the caller (tag in
   the accept).
#. A teardown for the caller's newer session, which the responder never
   heard hailed, reached the responder in the old session (teardown of an
   unknown session ignored).
#. The caller committed, its confirms were lost, and its next proposal
   reached a responder still switching (proposal accepted during a switch,
   revert target kept).
#. A repeated confirm reached the caller after commit and during its next
   proposal (confirm outside a switch ignored).
#. After a renegotiation to the hailing parameters the caller committed while
   the responder reverted, lost contact and waited at the hailing parameters.
   The caller, committed on those same parameters, heard no silence and never
   proposed again (unmarked hail reply from a waiting responder).
#. That unmarked reply of the old session reached a caller hailing after a
   reset with the same session number, and was taken for the reply to its
   hail (mark in the hail reply).

Working the delivery engine through the pipeline model showed two more
races, fixed in the design before the model settled: a cancel raised one
clock after a double-error report can meet a completion already written, and
a read-ahead of two frames can complete a frame behind one answered not ok.

Decisions
---------

* Link timers count microseconds, and the sender timeout in force adds one
  maximum frame airtime per direction to a programmed allowance, from a
  constant per build and modulation times R.
* A repeated SEQ frame requests a PLCW, so a lost PLCW is repaired at the
  next resend whatever the peer's PLCW timer.
* The PLCW period in force is at least a quarter of the transmit airtime
  term, so PLCWs from the timer alone take at most about one block in five at
  any symbol rate.
* SEQ and EXP frames flow only on committed parameters.
* A retransmission is counted when the restarted frame is requested by
  ``mg_cs``, and the sender timer stands still meanwhile.
* The hold on a resume point ends with a sender timeout or with an
  acknowledgment past it, not with any later flag.
* A PLCW whose N(R) or V(R) lies outside the frames sent is ignored.
* Receive delivery is serial, and the answer of ``mg_host`` decides the fate
  of the frame handed over. ``mg_arq`` never cancels a delivery.
* ``OWN_HELD`` is not used. SEQ buffers stay in ``OWN_SEQ_QUEUE`` until
  acknowledged.
* Hails and hail replies carry a new-session mark. A responder ends its
  session on a marked hail, and rejects a proposal of a session it does not
  hold.
* The caller keeps silent for one recovery time after a reset or a session
  end before it hails.
* A failed switch makes the next proposal one step more robust. Only commit
  restarts the watchdog, and the watchdog must outlast the steps.
* The responder switches when its accept has left and transmits on the new
  parameters only after it has heard the caller there, so each side's
  receiver restarts before the other's lead-in begins.
* A word has left when the block that carries it has been sent, and
  ``mg_mac`` follows its accept, turn and teardown words to the air.
* The recovery time counts from the last readable header or receiver
  restart and adds up over the peer's turns. The turn timeout starts again
  at each pass. The teardown word is sent for at most one recovery time, and
  the blocks a side still holds at the end of a session are dropped.
* Proposals, accepts and confirms carry a 2-bit tag.
* A reject with cause 2 of a proposal made from the hailing parameters moves
  the caller to the next step, which it proposes in its next burst. At step 2,
  or with pinned parameters, the reject ends the session with cause 5, as a
  reject with cause 1 does. A renegotiation, which the caller makes while
  committed, keeps the committed parameters at a reject with cause 2.
* A renegotiation proposal is sent once. An answer that arrives after its
  deadline is ignored by the tag rule. A responder that switched on such an
  accept reverts to the committed parameters at its own deadline.

Test cases
----------

Each row below becomes a test. The first column names the
counterexample above, the finding of the design review, or the fault of the
session or pipeline model that the row guards against.

.. list-table::
   :header-rows: 1

   * - Source
     - Case
     - Expected
   * - counterexample 1
     - caller resets right after hailing, before the reply arrives, and hails
       again with the same session number
     - no PLCW of the old session is acted on, the new session starts at
       sequence 0
   * - counterexample 2
     - accept lost, caller repeats the proposal, responder accepts it twice,
       caller reverts and proposes step 1
     - the late accept of step 0 is ignored, the session commits at step 1
   * - counterexample 3
     - caller ends its session by watchdog, its teardown and next hail are
       lost, its next teardown reaches the responder
     - the responder ignores it and keeps its session
   * - counterexample 4
     - responder's confirms to the caller get through, caller's confirms are
       lost, caller renegotiates after its deadline
     - responder accepts the proposal during its switch, both commit to it
   * - counterexample 5
     - a repeated confirm arrives after commit
     - ignored
   * - counterexample 6
     - renegotiation to the hailing parameters with the caller's confirms
       lost
     - responder sends unmarked hail replies, the caller proposes again, both
       commit, no watchdog teardown
   * - counterexample 7
     - responder waiting at the hailing parameters with an old session number
       while the caller resets and hails with that number
     - the caller does not take the unmarked reply, the responder ends the
       old session at the marked hail
   * - R2-1
     - caller resets in a session with N(R) = 57 and hails again
     - responder ends the old session (cause 6), the new session delivers
       frames 0 onwards, none is released unacknowledged
   * - R2-3
     - proposal at a rate that fails both ways while hailing works
     - steps 1 and 2 follow, the session commits at the hailing parameters or
       ends by watchdog with cause 3
   * - R2-4
     - lost SEQ frame while about 800 EXP frames are queued
     - no retransmission counted until the frame is requested again, no
       session end
   * - R2-5
     - 25 Msym/s one way, 0.125 Msym/s back, the PLCW acknowledging the last
       frame lost
     - the resend draws a PLCW, no session end
   * - DR-1
     - one SEQ frame lost with about 30 frames in flight
     - one go-back, one retransmission counted, no session end
   * - DR-6
     - double error in an accepted undelivered frame behind others, and in
       the frame handed to the DMA
     - frames before it delivered once, V(R) rewound to it, the handed frame
       answered not ok and delivered after its resend
   * - DR-17
     - window full, the last frame accepted while its delivery is in progress
     - a PLCW with the new N(R) follows the delivery
   * - session model
     - window full, the sender goes back to a frame and holds it, the resent
       frame is lost again, and the peer repeats flagged PLCWs for the held
       V(R)
     - one sender timeout after the last request or move of V(A), a go-back
       to V(A), no go-back on the repeated flags
   * - session model
     - renegotiation down to a level that the responder refuses
     - reject with cause 2, the caller stays committed and frames keep
       flowing, no session end
   * - session model
     - renegotiation whose accept is delayed past the caller's deadline
     - the caller ignores the late accept and stays committed, the responder
       switches, hears nothing and reverts at its deadline, the frames lost
       meanwhile are resent by go-back, no session end
   * - session model
     - renegotiation up whose new level fails one way, then the hold timer
       of a high direction reaches the hold again
     - both sides revert to the committed parameters, no further
       renegotiation up in that session, a renegotiation down is still
       proposed
   * - session model
     - the hold timer reaches the hold at step 2 (hailing parameters) and
       during the confirm phase after a commit
     - no proposal in either case
   * - session model
     - the step 0 switch fails and the responder refuses the step 1
       parameters
     - the caller proposes step 2 (``mac_unit`` case 24 rejects steps 0, 1
       and 2 in turn, and only the last reject ends the session)
   * - pipeline
     - a double error report and a frame record in the same clock
     - the record is dropped, V(R) is the bad frame's number
   * - pipeline
     - a PLCW capture in the clock that opens a gap episode or rewinds
     - the next PLCW carries the retransmit flag
   * - pipeline
     - an answer for the head and a double error in a later frame in one
       clock
     - N(R) steps and V(R) rewinds to the later frame
   * - bring-up
     - two modems hail, the responder accepts at the hailing parameters
       (``top_large_accept_heard``)
     - the responder switches when its accept has left, the caller switches
       on hearing it, the responder's new lead-in starts after the caller's
       switch, both commit at the first switch
   * - bring-up
     - connect, then a host teardown with ``CFG_MODE`` bit 2 set
       (``top_large_quiet_before_hail``)
     - no caller burst starts in either silent recovery time, the responder
       ends with cause 5
   * - bring-up
     - the caller hails and the responder is off (``top_large_hail_watchdog``)
     - hails repeat at the turn timeout, the session ends at the watchdog
       with cause 3, the caller leaves the ending state within one recovery
       time and stays silent
   * - recovery target
     - a dropout in mid-transfer takes the receiver out of lock
       (``top_large_recovery``)
     - SEQ delivery resumes within four sender timeouts of marker lock

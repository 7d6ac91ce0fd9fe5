LDPC decoder (mg_ldd)
=====================

``mg_ldd`` decodes the coded blocks of the receive chain. It takes the 6-bit
LLRs of a block from ``mg_dmp`` in air order, undoes the NR bit interleaver and
rate matching into one of two codeword buffers, and decodes the block with a
layered normalized min-sum decoder while the other buffer fills. Every block
leaves as K'/64 words of information bits with its header fields, an
uncorrectable flag, a memory-error flag and its iteration count. Uncoded
blocks pass through as hard decisions.

The decoder is Z-parallel. One circulant of the base graph is processed per
clock in the large build (104 lanes) and per 7 clocks (base graph 2) or 3
clocks (base graph 1) in the small build (16 lanes). The posterior memory and
the check-row records are register arrays that are read and written in the
same clock, so the decoder needs no load pass: the first iteration reads the
channel LLRs straight from the codeword buffer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``rx_phy_i``
     - in
     - ``mg_phy_cfg_t``
     - ``modulation`` gives Qm (BPSK, DBPSK: 1; QPSK, DQPSK: 2), sampled with
       the block header
   * - ``cfg_i``
     - in
     - ``mg_ldd_cfg_t``
     - ``max_iter``, sampled with the block header
   * - ``blk_valid_i``, ``blk_i``
     - in
     - 1, ``mg_rx_blk_t``
     - pulse: a block header, its LLRs follow
   * - ``llr_valid_i``, ``llr_i``, ``llr_last_i``
     - in
     - 1, ``mg_llr_t``, 1
     - push: one LLR, last marks the final LLR of the block
   * - ``blk_abort_i``
     - in
     - 1
     - pulse: drop the block being received
   * - ``dec_valid_o``, ``dec_ready_i``, ``dec_o``
     - out, in, out
     - 1, 1, ``mg_dec_beat_t``
     - decoded words, K'/64 beats per block
   * - ``evt_o``
     - out
     - ``mg_ldd_evt_t``
     - one-clock event pulses for the link counters

Block classes
-------------

The code rate and size class come from the block header. Rates 1/2 and 2/3
use base graph 2 with Zc = 104 (K = 1040), rate 4/5 uses base graph 1 with
Zc = 48 (K = 1056). Positions K' to K-1 of the lifted codeword are filler
bits. The decoder uses the shift values of ``mg_ldpc_tables_pkg`` (set index 6
for base graph 2, set index 1 for base graph 1, taken modulo Zc).

.. list-table::
   :header-rows: 1

   * - Rate
     - K'
     - E
     - Base graph
     - Layers L
     - Circulants per iteration
     - Skipped columns
   * - 1/2
     - 512, 768, 1024
     - 1024, 1536, 2048
     - 2
     - 7, 10, 12
     - 34, 59, 77
     - 5-9, 8-9, none
   * - 2/3
     - 512, 768, 1024
     - 768, 1152, 1536
     - 2
     - 5, 6, 7
     - 27, 40, 52
     - 5-9, 8-9, none
   * - 4/5
     - 512, 768, 1024
     - 640, 960, 1280
     - 1
     - 5, 6, 8
     - 46, 67, 103
     - 11-21, 16-21, none
   * - uncoded
     - 512, 768, 1024
     - K'
     - none
     - 0
     - 0
     -

The number of layers follows from E. With kb = 10 (base graph 2) or 22 (base
graph 1) and c_last the column of the last sent bit, L = max(4, c_last - kb +
1). Rows at and above L only involve parity bits that were never sent, so the
decoder leaves them out. A column whose positions are all filler bits is
skipped in every row, which gives the same result as processing it, because a
filler value always carries the largest magnitude and a positive sign.

Receiving a block
-----------------

A block starts with a ``blk_valid_i`` pulse. Its LLRs follow from the next
clock on, one per ``llr_valid_i``, at any rate up to one per clock. A coded
block has exactly E LLRs and an uncoded block K'. ``llr_last_i`` must be high
with the last one. An LLR is positive for a 0 bit. All 64 codes of
``mg_llr_t`` are taken as they are.

LLR number p of a coded block (p = 0 for the first LLR received) belongs to
rate-matched bit e, where e = p for Qm = 1 and e = (p mod 2) * E/2 + floor(p/2)
for Qm = 2. Bit e sits at lifted codeword position

* c = e + 2 Zc, when e < K' - 2 Zc,
* c = e + 2 Zc + K - K', otherwise,

which is the circular buffer of TS 38.212 section 5.4.2.1 read from k0 = 0
while skipping filler bits, with the bit interleaver of section 5.4.2.2. The
first 2 Zc positions (punctured) and every position past the last sent one
enter the decoder as zero LLRs. Filler positions are known zeros. LLR p of an
uncoded block is information bit p.

The input side accepts a header only while the buffer after the last one it
filled is free. It writes a block's LLRs in columns of Zc values, so a
buffer holds the LLR of position c in word floor(c/Zc) at offset c mod Zc
(word = column, offset 0 at the lowest bits). An uncoded block uses the same
layout with Zc = 104.

The following cases end a block early. None of them produces an output or an
event, except the last.

* ``blk_abort_i`` during a block drops it and frees its buffer.
* ``llr_last_i`` before the E-th LLR drops the block.
* A new ``blk_valid_i`` during a block drops the block in progress and starts
  the new one in the same buffer.
* A header with the reserved size class is ignored, and an assertion fires.
* A header that finds no free buffer is dropped, ``evt_o.blk_dropped_busy``
  pulses and the assertion ``no_busy_drop`` in ``mg_ldd`` fires. The decode
  budget below makes this impossible at the specified block timing. A
  testbench that provokes it on purpose turns the assertion off with
  ``$assertoff``.

LLRs outside a block, and LLRs after the E-th, are ignored. A header and an LLR
in the same clock are illegal (assertion ``llr_with_header`` in
``mg_ldd_input``).

Codeword buffers
----------------

The two buffers share one single-port array, ``u_cw`` in ``mg_ldd``, of 64
words of 715 bits. Buffer b holds column c in word 32b + c. Its 13 groups of
55 bits (group g at bits [55g+54:55g]) each protect 8 LLRs with the Hsiao
SECDED code of ``mg_secded_enc`` for 48 data bits: LLR of offset 8g+j at bits
[6j+5:6j] of the group, check bits at [54:48].

The input side gathers each column in a staging register and writes it in one
access, so the macros need no write mask and no read-modify-write. A column
write always takes the port. When the decoder would read the codeword buffer
in the same clock, it holds that read for one clock. A block writes at most
28 columns, so its writes can add at most 28 clocks to the decode of the
block before it, against a margin of more than 1,300 clocks in the budget
below. The write side keeps its rate of one LLR per clock.

The array is mapped to three ``fakeram7_64x256`` macros in both builds. The
instance names the macro, because the RAM wrapper's area rule would pick 26
``fakeram7_64x28`` tiles, which are hard to place around the lanes. Macro t
(``u_cw.g_macro.g_row[0].g_col[t].g_64x256.u_macro.u_model.mem[w]``) holds
word bits [256t+255:256t], and the top 53 bits of the last macro are unused.
The only other macros of the decoder belong to the Q FIFO of the write-back
side, which the RAM wrapper maps to register files. Each build then has the
macros below, as counted by ``make synth SYNTH_TOPS=mg_ldd``:

.. list-table::
   :header-rows: 1

   * - Build
     - Codeword buffers
     - Q FIFO
     - Total
   * - large
     - 3 ``fakeram7_64x256``
     - 21 ``fakeregfile_32x46``
     - 24
   * - small
     - 3 ``fakeram7_64x256``
     - 3 ``fakeregfile_128x64``
     - 6

A testbench that must not depend on the macro choice can force
``u_cw.wdata_i`` while the input side writes the word.

Blocks are decoded in the order they arrived. A buffer is free again as soon
as the decoder has read it for the last time, which for a coded block is the
first iteration and for an uncoded block the read-out. Every word the decoder
reads has been written by the same block, so the buffers need no clearing
after reset.

Decoding
--------

All arithmetic is integer. The word widths are:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Range
   * - channel LLR
     - 6 bits
     - -32 to 31
   * - posterior P, variable-to-check value Q
     - 8 bits
     - -127 to 127 (saturated)
   * - magnitude entering the minimum search
     - 6 bits
     - 0 to 63 (saturated)
   * - normalized minimum, check-to-variable message R
     - 6 bits, 7 bits signed
     - 0 to 47, -47 to 47

sat(x) clamps x to -127..127. The normalization is norm(m) = floor(3m / 4),
the factor 0.75 rounded down. Rounding half up would leave magnitudes 1 and 2
unscaled, and measured about 0.1 dB worse at a frame error rate of 1e-2 for
rate 1/2. The hard decision of a value is 1 when it
is negative and 0 otherwise, also for the sign of zero.

Before the first iteration, P(c) is the channel LLR of position c, or 0 for
punctured and unsent positions. Whenever P of a filler position is read it is
taken as +127. Circulant (m, n) with shift s connects check row r of layer m
(r = 0 to Zc-1) to position n Zc + ((r + s) mod Zc).

Each iteration runs layers 0 to L-1 in order. For layer m, with d circulants
(skipped columns left out), every check row r does the following:

1. For each circulant k: P_k = P at its position, Q_k = sat(P_k - R_k), where
   R_k is the message of this circulant and row from the previous iteration,
   and 0 in the first iteration.
2. a_k = min(|Q_k|, 63). min1 is the smallest a_k, min2 the second smallest
   (equal to min1 when two are equal, 63 when d = 1), i the circulant holding
   min1. S is the exclusive-or of the signs of all Q_k.
3. For each circulant k: R_k = norm(min2) if k = i, else norm(min1), negated
   when S differs from the sign of Q_k. The new posterior is sat(Q_k + R_k),
   written back to the position. R_k is kept for the next iteration.

Which of two equal minima is i does not change any result. The order of
circulants inside a layer does not change the result either, so it is left to
the schedule.

The decoder stops after an iteration that passes both checks below, or after
max_iter iterations. ``max_iter`` is taken from ``cfg_i`` with the header, 0 is
read as 1 and values above 30 as 30.

* Every check row of every layer has even parity over the hard decisions of
  the posteriors that layer wrote.
* No posterior changed its hard decision in the iteration (the value written
  against the value read, filler positions included as read).

Together they mean that the final hard decisions satisfy every check of rows 0
to L-1. Note that a block can meet the parity checks in an iteration in which a
hard decision still changed, and then needs one more iteration. A clean block
typically stops after 2 or 3 iterations, because the punctured columns start
at 0 and change sign in the first one.

Output
------

The output carries the hard decisions of the final posteriors at positions 0
to K'-1 (uncoded blocks: the signs of the LLRs). Bit k of the block is bit k
mod 64 of beat floor(k/64). Each block is K'/64 beats (8, 12 or 16), the last
with ``dec_o.last`` high. ``dec_o.info`` is constant over the block:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``hdr``, ``esn0``
     - as received in ``blk_i``
   * - ``uncorrectable``
     - 1 when the block used max_iter iterations without passing, 0 for
       uncoded blocks
   * - ``mem_error``
     - 1 when any read for this block found a double error; the data is then
       unreliable and the block must be dropped
   * - ``iterations``
     - iterations run, 1 to 30, 0 for uncoded blocks

``dec_valid_o`` follows the valid/ready rule: once high it stays high with
stable ``dec_o`` until ``dec_ready_i``. A block's words are held in one output
register array, so the decoder waits before its read-out while the previous
block's words are still going out.

Events
------

.. list-table::
   :header-rows: 1

   * - Field
     - Pulse
   * - ``blk_ok``
     - a block finished decoding with ``uncorrectable`` and ``mem_error`` both
       0 (uncoded blocks included), in the clock before its first word
   * - ``blk_uncorrectable``
     - a block finished with ``uncorrectable`` set
   * - ``blk_dropped_busy``
     - a header found no free buffer
   * - ``sec_corrected``
     - a read corrected a single error in at least one word
   * - ``ded_detected``
     - a read found a double error in at least one word

Memory protection
-----------------

The codeword buffers and the posterior memory are SECDED protected. A single
error is corrected on the read and counted. The decoder writes the corrected
value back with the next update of that column, so one upset is normally
counted once. A double error sets ``mem_error`` for the block being decoded.
Only the words of the current block class are checked (6 groups of a column
for base graph 1).

The posterior memory is ``u_post`` in ``mg_ldd``, one register bank per
column: ``u_post.g_col[c].word_q`` holds 13 words (columns 0 to 21) or 6 words
(columns 22 to 29, base graph 1 only). Word g is 72 bits: the posterior of
offset 8g+j at bits [8j+7:8j] and the check bits of the Hsiao code for 64 data
bits at [71:64]. A testbench flips a bit by forcing ``word_q`` of the column
to a copy with the bit flipped and releasing it. Flip a word while no update
of its column is in flight (``u_ctrl.pending_q[c]`` low for the last four
clocks), or the update overwrites it.

The check-row records, the message signs, the staging columns of the input
side and the output register array are not protected. An upset there can cost
iterations or, in the output array, corrupt one block.

Pipeline and throughput
-----------------------

The decoder reads one circulant per clock (large build). Its pipeline is:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - issue from the schedule, hazard check, codeword buffer read address
   * - S1
     - posterior column read (write of this clock forwarded)
   * - S2
     - SECDED syndrome and correction, 13 words in parallel
   * - S3
     - source select, filler values, cyclic shift by bits 0-3 of s
   * - S4
     - cyclic shift by bits 4-6 of s, row record load
   * - S5
     - R from the record and stored sign, Q, magnitude
   * - S6
     - min1, min2, index and parity update; Q FIFO write
   * - W0
     - row record ready (clock after the layer's last S6), Q FIFO read
   * - W1
     - new R and posterior, parity and sign-change checks
   * - W2, W3
     - cyclic shift back to column order
   * - W4
     - SECDED encode and posterior write

A circulant whose column still has a write-back in flight waits in S0 until
that write-back has passed W2. The decoder then reads the column in the clock
of the write, and the write is forwarded. A circulant that reads the codeword
buffer also waits in S0 while the input side writes a column. Each layer's
write-back starts once its last circulant has passed S6, so at a layer
boundary the next layer waits on every column it shares with the previous
one. To shorten the wait, the
circulants of a row are issued in four groups, each in table order: columns
that only the next row also uses, columns that neither neighbour uses,
columns that both use, and columns that only the previous row uses. Row 0
counts the last row of the base graph as its predecessor, and the last row
counts row 0 as its successor. In the small build each circulant takes 7 (base graph 2) or 3
(base graph 1) passes of 16 lanes in S5, S6, W0 and W1, and the stages that
work on whole columns run once per circulant.

The measured clocks per iteration, and the clocks from the start of a block's
decoding to its last output word at 30 iterations, are (``make test
T=ldd_unit_cycles`` and ``T=ldd_unit_cycles_small``):

.. list-table::
   :header-rows: 1

   * - Rate
     - K'
     - Clocks per iteration, large
     - Block at 30 iterations, large
     - Clocks per iteration, small
     - Block at 30 iterations, small
   * - 1/2
     - 512
     - 98
     - 2,963
     - 356
     - 10,715
   * - 1/2
     - 768
     - 144
     - 4,351
     - 554
     - 16,669
   * - 1/2
     - 1024
     - 172
     - 5,201
     - 679
     - 20,447
   * - 2/3
     - 512
     - 73
     - 2,213
     - 277
     - 8,345
   * - 2/3
     - 768
     - 95
     - 2,881
     - 383
     - 11,539
   * - 2/3
     - 1024
     - 115
     - 3,487
     - 488
     - 14,695
   * - 4/5
     - 512
     - 91
     - 2,766
     - 203
     - 6,141
   * - 4/5
     - 768
     - 128
     - 3,882
     - 301
     - 9,084
   * - 4/5
     - 1024
     - 179
     - 5,431
     - 441
     - 13,305

The table is measured with no block arriving during the decode. With LLRs
arriving at one per clock, so that column writes hold codeword reads, no
block at 30 iterations took more than one clock longer than in the table
(``make test T=ldd_unit_port_share`` and ``T=ldd_unit_port_share_small``).

An uncoded block takes 18 to 31 clocks from the start of its read-out to its
last word when the output is not held. The budget is 6,759 clocks in the large build (a rate 1/2 K' = 1024
block followed by the shortest block at 25 Msym/s QPSK) and 42,243 clocks in
the small build (the same at 4 Msym/s), so every class meets it with at least
1,300 clocks to spare. Because a buffer is free again after the first
iteration, a block waits for a buffer only when the decoder falls more than
one block behind.

Reset
-----

``rst_ni`` clears every control register: blocks being received, waiting or
being decoded are lost, and the output stops (``dec_valid_o`` low). A header
is accepted in the first clock after reset. The codeword buffers, the
posterior memory, the check-row records and the message signs are not
cleared, and start from any value: every location is written by a block
before that block reads it, and the records and signs of a block are used only
from its second iteration on.

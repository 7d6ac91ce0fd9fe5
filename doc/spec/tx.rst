Transmitter (mg_tx)
===================

``mg_tx`` turns the blocks that ``mg_cs`` hands over into converter samples.
An LDPC encoder (``mg_ldpc_enc``) codes and rate matches each block into one
of two SECDED-protected codeword buffers. A framer sends, at every block
boundary, the oldest finished block or an idle block, as marker, block header
and scrambled codeblock. The mapper turns bits into BPSK, QPSK, DBPSK or
DQPSK symbols, a polyphase root-raised-cosine interpolator produces samples at
Fs, and an NCO mixes them to the channel frequency. A raised-cosine ramp opens
and closes every burst.

Ports
-----

.. list-table:: ``mg_tx``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``tx_phy_i``
     - in
     - ``mg_phy_cfg_t``
     - channel frequency, rate divisor R, modulation, roll-off; sampled only
       at burst start and when a restart is applied
   * - ``cfg_i``
     - in
     - ``mg_tx_cfg_t``
     - lead-in symbols, ramp symbols, gain
   * - ``tx_enable_i``
     - in
     - 1
     - high: transmit; low: finish the current block and ramp down
   * - ``restart_i``
     - in
     - 1
     - pulse: apply ``tx_phy_i`` after the current block, then send a lead-in
   * - ``drop_i``
     - in
     - 1
     - high while off: free the blocks held without sending them
   * - ``blk_valid_i``, ``blk_ready_o``, ``blk_i``
     - in, out, in
     - 1, 1, ``mg_tx_beat_t``
     - blocks from ``mg_cs``, K'/64 beats each
   * - ``dac_valid_o``
     - out
     - 1
     - one clock high every ``CLKS_PER_SAMPLE`` clocks (4 large, 15 small)
   * - ``dac_o``
     - out
     - ``mg_conv_t``
     - 12-bit I and Q, valid when ``dac_valid_o`` is high, zero when off
   * - ``tx_on_o``
     - out
     - 1
     - high for every sample of a burst, ramps included
   * - ``leadin_o``
     - out
     - 1
     - a lead-in is in progress
   * - ``evt_o``
     - out
     - ``mg_tx_evt_t``
     - one-clock event pulses, see Events

.. list-table:: ``mg_ldpc_enc``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``modulation_i``
     - in
     - ``mg_mod_e``
     - modulation of the words being read, which sets the interleaver
   * - ``blk_valid_i``, ``blk_ready_o``, ``blk_i``
     - in, out, in
     - 1, 1, ``mg_tx_beat_t``
     - blocks, as at ``mg_tx``
   * - ``cw_valid_o``
     - out
     - 1
     - the oldest codeword buffer holds a finished block
   * - ``cw_hdr_o``, ``cw_bits_o``
     - out
     - ``mg_blk_hdr_t``, 12
     - header fields and E of that block, valid with ``cw_valid_o``
   * - ``cw_rd_en_i``, ``cw_rd_addr_i``
     - in
     - 1, 5
     - read word ``cw_rd_addr_i`` (0 to E/64 - 1) of that block
   * - ``cw_rd_valid_o``, ``cw_rd_data_o``
     - out
     - 1, 64
     - the word, four clocks after the request
   * - ``cw_rd_ded_o``
     - out
     - 1
     - with ``cw_rd_valid_o``: the word had a double error
   * - ``cw_release_i``
     - in
     - 1
     - pulse: the oldest buffer is free again
   * - ``sec_o``
     - out
     - 1
     - pulse: a single error was corrected on a read

Block input
-----------

A block arrives as K'/64 beats (8, 12 or 16) on a valid/ready handshake. Bit
k of the information field is bit (k mod 64) of beat floor(k/64). Every beat
carries the same header fields, and ``last`` is set on the final beat. The
encoder counts beats from the size class, so a wrong ``last`` or a change of
header within a block is a protocol error, flagged by an assertion. Size class
3 is illegal at this port and is encoded as K' = 1024.

``blk_ready_o`` is low while the encoder works on a block and for 32 clocks
after reset, while both codeword buffers are cleared. The encoder takes a
block even when both buffers are full and holds it until one is released, so
up to three blocks can be inside ``mg_tx``. Blocks leave on air in the order
they were taken. ``tx_enable_i`` has no effect on the input: a block taken
while the transmitter is off goes out in the next burst, unless ``drop_i``
frees it first (see Start and stop).

LDPC encoder
------------

Code parameters
~~~~~~~~~~~~~~~

The code is the NR LDPC code (TS 38.212, section 5.3.2) with the parameters
below. The first K' bits of the K-bit segment are the information bits and the
remaining K - K' are filler bits, which are zero for encoding and never sent.
Rate matching (section 5.4.2.1) uses Ncb = N and redundancy version 0, so it
reads the circular buffer from bit 2 Zc onward and skips filler bits. Only the
parity columns that the E transmitted bits reach are computed.

.. list-table::
   :header-rows: 1

   * - Rate
     - Graph
     - Zc
     - K
     - E for K' = 512, 768, 1024
     - Parity columns computed
     - Circulants walked
   * - uncoded
     - none
     -
     -
     - 512, 768, 1024
     -
     -
   * - 1/2
     - 2
     - 104
     - 1040
     - 1024, 1536, 2048
     - 7, 10, 12
     - 52, 67, 77
   * - 2/3
     - 2
     - 104
     - 1040
     - 768, 1152, 1536
     - 5, 6, 7
     - 40, 46, 52
   * - 4/5
     - 1
     - 48
     - 1056
     - 640, 960, 1280
     - 5, 6, 8
     - 79, 87, 103

The parity columns computed are max(4, ceil((E - K' + 2 Zc) / Zc)). The
circulants walked are all those of the base-graph rows that produce these
columns (every circulant of rows 0 to columns - 1 of the table in
``mg_ldpc_tables_pkg``).

Encoding
~~~~~~~~

The encoder works on whole Zc-bit circulant columns, one circulant per clock.
A circulant with shift s multiplies column x into y with y[k] = x[(k + s) mod
Zc]. For each of the four core rows it adds up the circulants of the
information columns (lambda 0 to 3). The four core parity columns follow from
the double-diagonal structure, which both graphs have at their set index:

.. list-table::
   :header-rows: 1

   * - Column
     - Base graph 2, Zc = 104
     - Base graph 1, Zc = 48
   * - p0
     - (sum of lambda) rotated by one toward higher bits, p0[k] = S[k-1]
     - sum of lambda
   * - p1
     - lambda0 xor p0
     - lambda0 xor p0 shifted by one, (p0 shifted)[k] = p0[(k+1) mod 48]
   * - p2
     - lambda1 xor p1
     - lambda1 xor p0 xor p1
   * - p3
     - lambda3 xor p0
     - lambda2 xor p2

Each extension row then gives its own parity column as the sum of its
circulants over the information and core parity columns. An elaboration check
stops the build if the base-graph table does not have this structure.

Rate matching and buffer layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rate-matched sequence e is the information bits 2 Zc to K' - 1 followed
by the parity bits, column by column, cut at E bits. An uncoded block has e
equal to its K' information bits. The encoder stores e in a codeword buffer of
32 words, bit i of e in bit (i mod 64) of word floor(i/64). Each stored word
carries eight Hsiao SECDED check bits (the library's 72,64 code).

The NR bit interleaver (section 5.4.2.2) is applied when a word is read, with
the modulation on ``modulation_i`` at that time, so a block encoded before a
modulation change goes out correctly after it. Read word w returns bits 64 w
to 64 w + 63 of f:

* BPSK, DBPSK and every uncoded block: f = e.
* QPSK and DQPSK, coded blocks: f[2i] = e[i] and f[2i+1] = e[E/2 + i].

For Qm = 2 the encoder reads two stored words for one output word. Read data
arrive on ``cw_rd_data_o`` with ``cw_rd_valid_o`` exactly four clocks after
the clock in which ``cw_rd_en_i`` is high. Two read requests must be at least
two clocks apart. py3gpp's ``nrLDPCEncode`` (filler bits given as -1) followed
by ``nrRateMatchLDPC`` (E, rv 0, 'BPSK' or 'QPSK', one layer) gives the same
words bit for bit.

Buffers and errors
~~~~~~~~~~~~~~~~~~

The two buffers work as a queue of two. The encoder fills the free one, and
``cw_valid_o``, ``cw_hdr_o`` and ``cw_bits_o`` show the oldest full one until
``cw_release_i`` frees it. A read corrects a single error in either stored
word and pulses ``sec_o``. A double error in a stored word that a read uses
sets ``cw_rd_ded_o`` for that read, and the data are then not to be used.
Errors are not written back. After reset both buffers are written with zero
codewords before the first block is taken.

Encode time
~~~~~~~~~~~

With a buffer free, ``cw_valid_o`` rises W + 2 clock edges after the edge
that takes the last beat of an uncoded block, and C + W + 7 edges after it for
a coded block, where W = E/64 and C is the number of circulants walked. The
table gives these figures, and in brackets the figure counted from the edge
that takes the first beat when ``mg_cs`` sends one beat per clock.

.. list-table::
   :header-rows: 1

   * - Rate
     - K' = 512
     - K' = 768
     - K' = 1024
   * - uncoded
     - 10 (17)
     - 14 (25)
     - 18 (33)
   * - 1/2
     - 75 (82)
     - 98 (109)
     - 116 (131)
   * - 2/3
     - 59 (66)
     - 71 (82)
     - 83 (98)
   * - 4/5
     - 96 (103)
     - 109 (120)
     - 130 (145)

The shortest block on air lasts 5,837 clocks (uncoded K' = 512, QPSK at 25
Msym/s), so a block is always ready long before the other buffer is released.

Block sequencing
----------------

The transmitter sends a gapless stream of blocks while it is on. A block
boundary is the moment the last symbol of a block enters the pulse shaper.
At every boundary the framer looks at the encoder once:

* during a lead-in, it sends an idle block;
* otherwise, if ``cw_valid_o`` is high, it sends that block;
* otherwise it sends an idle block.

An idle block is uncoded, K' = 512, of type idle, and carries the idle
payload of the on-air format (``IDLE_PAYLOAD`` in ``mg_tx_tables_pkg``,
generated with the other tables), scrambled like any codeblock. Its header
fields are rate 0, type 3 and size 0. A block from a buffer that is replaced
by an idle block after a double error (below) sends the idle payload too.

Before the header of a block from a buffer goes out, the framer reads every
word of the buffer once while the marker is being sent. If any read reports a
double error, the block is replaced: the header and codeblock of an idle block
follow the marker, the buffer is released and ``evt_o.cw_abort`` pulses. If a
double error first appears while the codeblock itself is read, the codeblock
is sent as zero data (scrambled as usual) from the first bit of the 64-bit
word whose read reported it to the end of the block, and ``evt_o.cw_abort``
pulses. In both cases the receiver loses the block and
``mg_cs`` is expected to abort its frame.

Lead-in
~~~~~~~

A lead-in is a run of idle blocks. It starts with every burst and after every
applied restart, and no block from a buffer is sent until it ends. Its length
is the smallest whole number of idle blocks, at least one, that holds at least
``cfg_i.leadin_symbols`` symbols. An idle block is 608 symbols in BPSK and
DBPSK and 304 in QPSK and DQPSK. ``cfg_i.leadin_symbols`` is sampled when the
lead-in starts. ``leadin_o`` is high from the start of the burst, or from the
boundary where a restart is applied, to the boundary that ends the lead-in.

Restart
~~~~~~~

A pulse on ``restart_i`` while a burst is on is held until the next boundary.
One clock after the boundary, ``tx_phy_i`` and ``cfg_i.ramp_symbols`` are
sampled, the differential encoder is reset, the ramp increment is computed
again and a lead-in begins. The new modulation applies from the first symbol
after the boundary. The new symbol rate, roll-off and frequency apply from the
next sample, with the NCO phase continuous. The gain G of the new modulation
applies one sample earlier. A restart while the transmitter is off, ramping down or stopping
is ignored. A restart during the start sequence starts it again.

Start and stop
~~~~~~~~~~~~~~

When ``tx_enable_i`` is high and the transmitter is off, a burst starts.
``tx_phy_i`` and ``cfg_i.ramp_symbols`` are sampled in that clock and the ramp
increment is computed one bit per clock. The first sample of the burst is the
first sample slot that starts 36 or more clocks after the clock in which
``tx_enable_i`` was seen high. If ``tx_enable_i`` falls before the first
sample, no burst is sent.

When ``tx_enable_i`` is low at a boundary, the transmitter stops sending
blocks. It continues with pad symbols, which are the scrambler sequence
(restarted from its seed) mapped as codeblock bits, with the differential
encoding continuing. The ramp-down starts at the sample in which the eighth
pad symbol enters the shaper, so the last block's final symbol has passed
through the whole filter span. When the ramp-down is over, ``tx_on_o`` falls
and the output is zero. If ``tx_enable_i`` is high again by then, a new burst
starts at once.

While the transmitter is off and ``drop_i`` is high, the framer frees the
oldest full codeword buffer every other clock without sending it, and a
block that the encoder finishes meanwhile is freed the same way. ``mg_mac``
raises ``drop_i`` after the end of a session, so that no block of that
session opens the next burst.

Bit stream and mapping
----------------------

Each block is sent as marker, header and codeblock, bit 0 of each field
first.

* Marker: ``64'hFF8C_9CDA_3708_A7AD``, not scrambled.
* Header: u = {size, type, rate} (u[1:0] the rate, u[3:2] the type, u[5:4]
  the size). Bit j (j = 0 to 31) is c_j xor ``32'h9E37_79B9``\ [j], where c_j =
  u0 xor (u1 and j[0]) xor (u2 and j[1]) xor (u3 and j[2]) xor (u4 and j[3])
  xor (u5 and j[4]). Not scrambled.
* Codeblock: the E words read from the buffer (K' information bits for
  uncoded blocks), bit i of the codeblock being bit (i mod 64) of word
  floor(i/64), each xored with the scrambler. The scrambler is the additive
  LFSR x^15 + x^14 + 1 with state s[14:0] loaded with ``15'h7FFF`` at the
  first codeblock bit of every block. Per bit: f = s[14] xor s[13], sent bit =
  bit xor f, then s = {s[13:0], f}.

The mapper takes one bit per symbol in BPSK and DBPSK and two (b0 first) in
QPSK and DQPSK. Every field holds a whole number of symbols. A symbol is a
pair of rail values (dI, dQ), each -1, 0 or +1:

.. list-table::
   :header-rows: 1

   * - Modulation
     - dI
     - dQ
   * - BPSK
     - 1 - 2 b
     - 0
   * - QPSK
     - 1 - 2 b0
     - 1 - 2 b1
   * - DBPSK
     - 1 - 2 d, with d = d_prev xor b
     - 0
   * - DQPSK
     - +1 for m = 0 or 3, -1 for m = 1 or 2
     - +1 for m = 0 or 1, -1 for m = 2 or 3

In DQPSK m = (m_prev + delta) mod 4 with delta 0, 1, 2 and 3 for (b0, b1) =
(0,0), (0,1), (1,1) and (1,0), and point m lies at pi/4 + m pi/2. Before the
first symbol of a burst, and after an applied restart, d = 0 and m = 0. The
1/sqrt(2) of the QPSK points is applied in the gain.

Pulse shaping
-------------

Symbol timing
~~~~~~~~~~~~~

The shaper runs once per sample slot. A 32-bit phase accumulator a advances
by STEP each sample, and a symbol enters an eight-symbol delay line (d0 the
newest, d7 the oldest) in every sample in which the addition wraps. At burst
start the delay line is cleared and a = 2^32 - STEP, so the first sample takes
the first symbol with a = 0.

.. list-table::
   :header-rows: 1

   * - Build
     - Fs / Rs
     - STEP for rate divisor R
     - R range
   * - Large
     - 4.8 R
     - floor(5 x 2^32 / (24 R))
     - 1 to 200
   * - Small
     - 8 R
     - floor(2^32 / (8 R))
     - 1 to 32

R = 0 is taken as 1 and R above the range as the largest R. The rate error of
the rounding is below 10^-9.

Filter
~~~~~~

The pulse is a root-raised-cosine g with roll-off 0.25, 0.35 or 0.5 (code 3 of
``tx_phy_i.rolloff`` is taken as 0.5), cut to the eight symbols t in [-4, 4)
and tabulated at 64 phases per symbol:

  C[j] = round(16384 g(j/64 - 4) / g(0)), j = 0 to 512.

With p = a[31:26] and f = a[25:16], each rail (dI and dQ separately) gives

  y0 = sum over m = 0..7 of d_m C[64 m + p]

  y1 = sum over m = 0..7 of d_m C[64 m + p + 1]

  y = y0 + floor((y1 - y0) f / 1024)

so y is the signal sum d_m g(m - 4 + a/2^32), scaled by 16384/g(0) and
delayed by four symbols: a symbol's pulse peaks four symbols after it enters.
The generator ``rtl/tx/gen_tx_tables.py`` writes C and the other tables into
``mg_tx_tables_pkg``.

Gain and ramp
-------------

The envelope e (4096 is full amplitude) has four states:

.. list-table::
   :header-rows: 1

   * - State
     - Envelope
     - Leaves when
   * - off
     - 0, and the sample is not part of a burst
     - a burst starts (first sample enters ramp-up with r = 0)
   * - ramp-up
     - RAMP[r[31:24]]
     - r + Δ wraps past 2^32: that sample is full
   * - full
     - 4096
     - the eighth pad symbol enters: that sample is ramp-down with r = 0
   * - ramp-down
     - 4096 - RAMP[r[31:24]]
     - r + Δ wraps: that sample is off

r advances by Δ every sample of a ramp. RAMP[i] = round(4096 x (1 - cos(pi
i/256)) / 2), i = 0 to 255. Δ = floor(STEP / ``ramp_symbols``), so a ramp
lasts ``ramp_symbols`` symbols, rounded up to a whole sample. With
``ramp_symbols`` = 0 there is no ramp: the first sample of a burst is full,
and the sample in which the ramp-down would start is off.

The gain is G = ``tx_gain`` in BPSK and DBPSK and G = floor(``tx_gain`` x 181
/ 256) in QPSK and DQPSK (181/256 is 1/sqrt(2)). ``tx_gain`` is read every
sample. Per sample, g = floor(G e / 4096), and each rail becomes z =
floor(y g / 4096). At ``tx_gain`` = 4096 a symbol of radius A = 1 would reach
full scale (2,048), so a lone BPSK pulse peaks at ``tx_gain`` / 2 LSB. The
shaped signal exceeds the symbol radius by up to 1.64 (roll-off 0.25), 1.42
(0.35) and 1.28 (0.5) times, and such peaks are clipped above about
``tx_gain`` = 2,500.

Output NCO and converter samples
--------------------------------

The NCO phase θ is 0 at the first sample of a burst and advances by F =
``tx_phy_i.chan_freq`` (signed, F = round(f/Fs x 2^32)) after every sample.
The sine table is S[j] = round(8191 sin(2 pi j / 4096)), j = 0 to 1024. With
k = floor((θ + 2^19) / 2^20) mod 4096, quadrant q = k[11:10] and j = k[9:0]:

.. list-table::
   :header-rows: 1

   * - q
     - cos
     - sin
   * - 0
     - S[1024 - j]
     - S[j]
   * - 1
     - -S[j]
     - S[1024 - j]
   * - 2
     - -S[1024 - j]
     - -S[j]
   * - 3
     - S[j]
     - -S[1024 - j]

The sample is re = zI cos - zQ sin and im = zI sin + zQ cos, and ``dac_o`` is
floor((x + 2^15) / 2^16), clipped to -2048 to 2047, for x = re and im. The
output is exp(+j θ) times the baseband, so a positive F raises the frequency.

Timing
------

A sample slot starts every ``CLKS_PER_SAMPLE`` clocks. The sample computed in
a slot leaves on ``dac_o`` 20 clocks after the slot starts, in the clock in
which ``dac_valid_o`` is high, and ``tx_on_o`` changes in the same clock. A
symbol's pulse is centred four symbol periods after it enters the shaper.

Events
------

Each field of ``evt_o`` is high for one clock. The block events come one
clock after the clock in which the symbol named enters the shaper.

.. list-table::
   :header-rows: 1

   * - Field
     - When
   * - ``blk_start``
     - the first marker symbol of a block from a buffer
   * - ``cw_abort``
     - the first header symbol of a replaced block, or the first symbol
       prepared after a double error in a codeblock read
   * - ``blk_done``
     - the last symbol of any block (every boundary)
   * - ``idle_sent``
     - with ``blk_done``, when the block was an idle block (fill, lead-in or
       replacement)
   * - ``cw_sec``
     - a codeword buffer read corrected a single error
   * - ``burst_start``
     - in the clock ``tx_on_o`` rises
   * - ``burst_end``
     - in the clock ``tx_on_o`` falls

Reset
-----

``rst_ni`` clears every control register. While it is low and until the
first sample slot after it, ``dac_valid_o``, ``tx_on_o``, ``leadin_o`` and
``evt_o`` are low and ``dac_o`` is zero. ``blk_ready_o`` stays low for 32
clocks after reset while the buffers are cleared. Blocks held by the encoder
are lost. The first burst can start in the first clock after reset.

Accuracy
--------

Against a floating-point model that uses the exact g, exact sin and cos of θ,
the same integer envelope e and gain G, and no rounding, each rail of
``dac_o`` is within 3 LSB, and y is within 10/16384 of 16384 sum d_m g(m - 4
+ a/2^32)/g(0) away from clipping.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Encoder datapath
     - one Zc-wide rotator and accumulator, three-stage walk pipeline
   * - Codeword buffers
     - 2 x 32 x 72 bits, flip-flop arrays through ``mg_ram_1r1w``
   * - Multipliers
     - three, two stages each, shared over the four clocks of a sample
       (interpolation and envelope gain; rail gain; mixing)
   * - Filter
     - 16 table reads and four eight-term adder trees per sample, no
       multiplier
   * - Sample pipeline
     - 20 clocks from slot start to ``dac_o``

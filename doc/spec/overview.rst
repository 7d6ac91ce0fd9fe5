Design overview
===============

Mangaia-ISL is one synchronous block, ``mg_modem``, that runs on a single
480 MHz clock. The receive chain takes complex converter samples through
``mg_dfe``, ``mg_acq``, ``mg_trk``, ``mg_dmp`` and ``mg_ldd`` into the framing
unit ``mg_cs``. The transmit chain runs from ``mg_cs`` through ``mg_tx`` to the
converter. The link layer (``mg_cs``, ``mg_arq``, ``mg_mac``) sits between both
chains and the frame store ``mg_buf``, and ``mg_host`` connects the frame store
and the link state to the flight computer over AXI.

.. code-block:: text

    ADC --> mg_dfe --> mg_trk --> mg_dmp --> mg_ldd --> mg_cs(rx) --> mg_arq(rx) --+
              ^  \        ^                                 |                     |
              |   +--> mg_acq                               v                     v
              +--------(NCO)                            mg_buf <---------> mg_host <--> AXI4-Lite, AXI4, irq
                                                            |                     ^
    DAC <-- mg_tx <-- mg_cs(tx) <-- mg_arq(tx) <------------+                     |
                           ^             ^                                        |
                           +---- mg_mac -+----------------------------------------+

Each unit has its own chapter in this folder. The ports and registers seen by
an integrator are in the interface document.

Builds
------

One RTL serves two builds. The package ``mg_pkg`` selects the build with the
macro ``MG_BUILD_SMALL`` (file list ``rtl/mg_small.f``); without it the large
build is compiled (``rtl/mg_large.f``). Every size below is derived from that
choice.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Converter streams, complex 12-bit
     - 120 MS/s, one sample every 4 clocks
     - 32 MS/s, one sample every 15 clocks
   * - Symbol rates
     - 25/R Msym/s, R = 1 to 200
     - 4/R Msym/s, R = 1 to 32
   * - Matched-filter oversampling
     - 2.4 samples per symbol
     - 4 samples per symbol
   * - Decoder lanes
     - 104
     - 16
   * - SEQ window
     - 1 to 64 frames
     - 1 to 8 frames
   * - Frame store
     - 80 buffers of 2 KiB (SEQ 66, EXP 4, RX 10)
     - 16 buffers (SEQ 10, EXP 2, RX 4)
   * - Hailing rate
     - 1 Msym/s (R = 25)
     - 1 Msym/s (R = 4)

Rate plan
---------

The symbol rate is set by the CIC decimation ratio R, so the matched filter
always sees the same oversampling and its coefficient table depends only on
the roll-off (0.25, 0.35 or 0.5).

.. list-table::
   :header-rows: 1

   * - Stage
     - Large
     - Small
   * - Converter rate Fs
     - 120 MS/s
     - 32 MS/s
   * - CIC, 4 stages, differential delay 1, bypassed at R = 1
     - Fs/R
     - Fs/R
   * - Halfband with droop compensation, decimation by 2
     - 60/R MS/s
     - 16/R MS/s
   * - Root-raised-cosine matched filter, span 8 symbols
     - 2.4 samples per symbol, 21 taps
     - 4 samples per symbol, 33 taps
   * - Farrow interpolator output
     - 2 samples per symbol, nominal step 1.2
     - 2 samples per symbol, nominal step 2.0
   * - Clocks per symbol at the highest rate
     - 19.2
     - 120

The receiver removes DC on the converter samples, mixes to baseband with a
32-bit NCO, decimates in the CIC and the halfband, applies the AGC and filters
in the matched filter. The NCO frequency word F is in absolute units at the
converter rate (F = round(f / Fs x 2^32), signed), so a frequency estimate
stays valid across a change of R. The CIC output also feeds ``mg_acq``.

The transmitter interpolates symbols to Fs in a polyphase root-raised-cosine
bank at the ratio Fs/Rs (4.8 R in the large build, 8 R in the small), mixes to
the channel frequency with its own NCO and ramps the amplitude with a raised
cosine at the start and end of every burst.

On-air format
-------------

The transmitter sends a continuous stream of blocks while it is on. When no
block is waiting it sends an idle block, so the receiver stays locked in full
duplex. All fields of a block use the session modulation, and in DBPSK and
DQPSK one differential encoding runs through the whole burst.

.. list-table::
   :header-rows: 1

   * - Field
     - Length
     - Content
   * - Marker
     - 64 bits
     - ``64'hFF8C_9CDA_3708_A7AD``, not scrambled
   * - Block header
     - 32 bits
     - six bits in a first-order Reed-Muller (32,6) code, masked, not scrambled
   * - Codeblock
     - E bits
     - K' information bits, coded and rate matched, then scrambled

Every field is sent bit 0 first. Bit k of a codeblock's information field is
bit (k mod 64) of 64-bit word floor(k/64). Byte b of a frame sits in bits
8(b mod 8) + 7 down to 8(b mod 8) of word floor(b/8), so a byte is sent least
significant bit first.

The marker was chosen for aperiodic autocorrelation sidelobes of at most 7 (of
64) in BPSK and at most 3.6 (of 32) in QPSK.

Block header
~~~~~~~~~~~~

The header carries six information bits u[5:0] = {size, type, rate}.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Values
   * - rate
     - u[1:0]
     - 0 uncoded, 1 rate 1/2, 2 rate 2/3, 3 rate 4/5
   * - type
     - u[3:2]
     - 0 frame start, 1 frame continuation, 2 control, 3 idle
   * - size
     - u[5:4]
     - 0 K' = 512, 1 K' = 768, 2 K' = 1024, 3 reserved

The codeword bit j (j = 0 to 31) is
c_j = u0 ^ (u1 & j[0]) ^ (u2 & j[1]) ^ (u3 & j[2]) ^ (u4 & j[3]) ^ (u5 & j[4]),
and the sent bit j is c_j ^ HDR_MASK[j] with ``HDR_MASK = 32'h9E37_79B9``. The
mask keeps long runs of equal bits out of the header. The receiver removes the
mask and decodes with a 32-point fast Hadamard transform. A header that
decodes to size 3 is unreadable, and its block is dropped.

Codeblock
~~~~~~~~~

An uncoded block sends its K' bits as they are (E = K'). A coded block uses
the 5G NR LDPC code of TS 38.212 section 5.3.2 on K bits. Information bit k
fills position k for k < K', and positions K' to K - 1 are filler bits (zero
for encoding, never sent). The base graph is the one TS 38.212 selects for
A = 1024.

.. list-table::
   :header-rows: 1

   * - Rate
     - Base graph
     - Zc (set index)
     - K
     - N
     - E for K' = 512, 768, 1024
   * - 1/2
     - 2
     - 104 (6)
     - 1040
     - 5200
     - 1024, 1536, 2048
   * - 2/3
     - 2
     - 104 (6)
     - 1040
     - 5200
     - 768, 1152, 1536
   * - 4/5
     - 1
     - 48 (1)
     - 1056
     - 3168
     - 640, 960, 1280

Rate matching follows TS 38.212 section 5.4.2.1 with Ncb = N and redundancy
version 0, so the E bits are read from the start of the circular buffer,
skipping filler bits. The bit interleaver of section 5.4.2.2 follows with
Qm = 1 for BPSK and DBPSK and Qm = 2 for QPSK and DQPSK:
f[i + j Qm] = e[i E/Qm + j].

The scrambler is added to the E codeblock bits only. It is a Fibonacci LFSR
with polynomial x^15 + x^14 + 1 whose state s[14:0] is loaded with
``15'h7FFF`` at the first codeblock bit of every block. For each bit,
f = s[14] ^ s[13], the sent bit is the codeblock bit XOR f, and the state
becomes {s[13:0], f}.

An idle block is uncoded with K' = 512, and its information bits are the
idle payload below, scrambled like every codeblock. A control block has K' = 512 at the block's code
rate and carries 15 control words followed by a CRC-32, as the link chapter
describes.

Idle block
~~~~~~~~~~

The receiver acquires on the idle blocks of a lead-in, and from the first
marker it finds it uses every symbol of an idle block as a known symbol. The
payload is therefore a fixed pattern, chosen so that a run of scrambled idle
blocks has a balanced spectrum at both band edges and does not look like the
marker. Bit k of the 512 information bits is bit (k mod 64) of word
floor(k/64):

.. list-table::
   :header-rows: 1

   * - Words 0 to 3
     - Words 4 to 7
   * - ``64'h414A_7856_C537_C091``
     - ``64'hE551_09ED_8087_B408``
   * - ``64'hF0EC_C046_7937_23B8``
     - ``64'h4693_E4F4_D899_C8F7``
   * - ``64'hE495_8AB4_7766_1C16``
     - ``64'h7DE3_FAB9_6D0A_B223``
   * - ``64'h7355_39AC_8F53_4ABA``
     - ``64'h4E3A_5173_FE91_83CC``

The generator ``rtl/tx/gen_idle_payload.py`` found the pattern by a seeded
search from a random start, flipping single bits, against two limits:

* A lead-in of idle blocks, without noise, settles the band-edge
  discriminator of the acquisition chapter less than 0.002 Rs from the true
  carrier in QPSK and DQPSK at each roll-off, for the band-edge filters of
  both builds. The pattern achieves at most 0.0003 Rs. The all-zero payload,
  which sends the bare scrambler sequence, gives -0.0061 Rs in QPSK at
  roll-off 0.25.
* At every symbol of a lead-in other than the end of a marker, including the
  windows that overlap the marker and the header, the normalized metric of
  the marker search (demapper chapter) is at most 0.33 without noise, against
  a threshold of 0.5. The pattern achieves 0.326 (DQPSK), 0.309 (QPSK), 0.316
  (BPSK) and 0.282 (DBPSK). Windows over the marker and header alone, which
  no payload can change, reach 0.279 in QPSK.

``python3 rtl/tx/gen_idle_payload.py --check --table rtl/tx/mg_tx_tables_pkg.sv``
repeats the search, prints both figures for every case and fails when a limit
or the table in the transmitter's package differs. The bias is computed from
the line spectrum of the periodic lead-in through the transmit pulse and the
band-edge filters, so it leaves out noise and the block structure of the FLL.

Mapping
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Modulation
     - Rule (amplitude A, b0 is the earlier bit of a pair)
   * - BPSK
     - I = A (1 - 2b), Q = 0
   * - QPSK
     - I = A/sqrt(2) (1 - 2 b0), Q = A/sqrt(2) (1 - 2 b1)
   * - DBPSK
     - d_k = d_(k-1) ^ b_k, then BPSK of d_k, with d = 0 before the first symbol of a burst
   * - DQPSK
     - phase steps of 0, +pi/2, pi and -pi/2 for (b0 b1) = 00, 01, 11 and 10, points at pi/4 + m pi/2, starting from pi/4

A block takes (64 + 32 + E)/Qm symbols: 304 for uncoded K' = 512 in QPSK,
1,072 for rate 1/2 K' = 1024 in QPSK.

Soft values
~~~~~~~~~~~

LLRs are 6-bit signed numbers, positive for bit 0, saturated to -31 to +31.
The Es/N0 estimate is carried as esn0 = round(4 (Es/N0 in dB + 8)), saturated
to 0 to 255.

Clock and reset
---------------

There is one clock domain. ``rst_ni`` is asserted asynchronously and released
through the reset synchronizer, and every unit is reset together. While reset
is asserted and until it is released:

* every AXI ready and valid output is low,
* DAC samples are zero and ``tx_on_o`` is low,
* converter samples are ignored,
* the configuration returns to its reset values, so the host programs the
  block again after every reset.

Link-level restarts (teardown, hailing again, buffer flushes) are protocol
actions and never resets. After reset the frame store and the codeword
buffers are written with valid zero codewords before any request is accepted,
because the memories power up with random contents.

Error containment
-----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Block fails its syndrome, or its header is unreadable
     - block dropped and counted, its frame dropped at reassembly
   * - Frame fails CRC-32 or length check
     - dropped and counted, never delivered
   * - Single-bit error in a SECDED memory
     - corrected on read and by the scrub, counted
   * - Double error in a SEQ frame being sent
     - frame aborted on air, buffer fetched again from host memory, frame sent again
   * - Double error in a held or queued SEQ frame
     - buffer fetched again from host memory before it is sent again
   * - Double error in an EXP frame
     - frame dropped and counted, never fetched or sent again
   * - DMA error during a fetch again
     - session terminated with its own cause
   * - Double error in a receive buffer
     - that frame and every later accepted SEQ frame dropped, V(R) set to its sequence number
   * - Double error in a codeword buffer
     - block dropped (receive) or its frame aborted (transmit)
   * - Loss of lock
     - ``mg_acq`` and ``mg_trk`` restart and the session continues
   * - Cycle slip
     - counted, the next marker resolves the new rotation, go-back-n covers the lost block
   * - Configuration parity error
     - live copy reloaded from its shadow, interrupt
   * - Single upset in a triplicated register
     - outvoted, the voted value is written back every clock, counted in ``TMR_UPSET``, interrupt
   * - DMA error response
     - ring stopped, interrupt with the cause
   * - Retransmission limit, watchdog expiry
     - session terminated with its cause, SEQ descriptors completed as unconfirmed

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
   * - Clocks per symbol at 25 Msym/s
     - 19.2
   * - Shortest block airtime at 25 Msym/s QPSK (uncoded, K' = 512, 304 symbols)
     - 5,837 clocks
   * - Longest block airtime (rate 1/2, K' = 1024, 1,072 symbols)
     - 20,582 clocks
   * - Decode of any block at 30 iterations, read-out included
     - at most 6,759 clocks (shortest airtime plus the next marker and header)
   * - Frame store bandwidth
     - one 64-bit word per clock, against about 22 MB/s of full-duplex traffic

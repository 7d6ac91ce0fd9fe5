Demapper and framer (mg_dmp)
============================

mg_dmp takes the symbols of mg_trk and hands each block to mg_ldd as its
header fields followed by its log-likelihood ratios. It resolves the phase
ambiguity of coherent modulation at every marker, decodes the block header,
estimates Es/N0, scales and descrambles the LLRs, and follows the block
boundaries with a flywheel. DBPSK and DQPSK are detected coherently and
differentially decoded here.

Ports
-----

===================  ====  ===================================================================
Port                 Dir   Description
===================  ====  ===================================================================
``rx_phy_i``         in    ``modulation`` selects BPSK, QPSK, DBPSK or DQPSK
``cfg_i``            in    ``marker_threshold`` (0 to 15), ``flywheel_misses`` (0 to 15)
``restart_i``        in    pulse: abort the block in progress and search again
``trk_lock_i``       in    lock of mg_trk. A falling edge acts as ``restart_i``.
``sym_valid_i``      in    push, one symbol, at most one every 16 clocks
``sym_i``            in    symbol of mg_trk, nominal modulus 2,896
``blk_valid_o``      out   pulse before the LLRs of every readable block that is not idle
``blk_o``            out   header fields and the Es/N0 code used for the block's LLRs
``llr_valid_o``      out   push, one LLR
``llr_o``            out   6-bit LLR, positive means bit 0, -31 to +31
``llr_last_o``       out   with the last LLR of a block (E LLRs, or K' when uncoded)
``blk_abort_o``      out   pulse: the announced block ends early and must be dropped
``hdr_valid_o``      out   pulse for every readable header, idle blocks included
``hdr_o``            out   the same fields as ``blk_o``
``marker_lock_o``    out   high while the framer follows the blocks
``esn0_o``           out   latest per-block Es/N0 estimate, 4 (dB + 8), 0 to 255
``evt_o``            out   pulses: ``hdr_ok``, ``hdr_bad``, ``marker_lock``, ``marker_lost``
===================  ====  ===================================================================

The mapping, marker, header code, mask, codeblock lengths and scrambler are
those of the on-air format in the specification. A block with Qm bits per
symbol (1 for BPSK and DBPSK, 2 for QPSK and DQPSK) takes 64/Qm marker
symbols, 32/Qm header symbols and E/Qm codeblock symbols.

Soft values
-----------

Every symbol gives one soft value per bit, in the units of the symbol
components. Negation saturates -32,768 to +32,767.

For BPSK and QPSK the soft values are the components after the rotation r of
the current block is removed:

========  ================  ==================
r         QPSK (b0, b1)     BPSK (b0)
========  ================  ==================
0         (I, Q)            I
1         (Q, -I)           -I
2         (-I, -Q)          n/a
3         (-Q, I)           n/a
========  ================  ==================

For DBPSK and DQPSK the soft values are half the max-log differences over
the previous symbol (I', Q') and the current one (I, Q). Rotation does not
apply. With p = I + Q, q = Q - I and p', q' likewise for the previous symbol,
the metric of each phase step D (in quarter turns) is

==  ==================================
D   M(D)
==  ==================================
0   max(abs(p' + p), abs(q' + q))
1   max(abs(p' + q), abs(q' - p))
2   max(abs(p' - p), abs(q' - q))
3   max(abs(p' - q), abs(q' + p))
==  ==================================

and the soft values are b0 = (max(M0, M1) - max(M2, M3)) >> 1 and
b1 = (max(M0, M3) - max(M1, M2)) >> 1. For DBPSK, M0 = abs(I' + I),
M2 = abs(I' - I) and b0 = (M0 - M2) >> 1. Soft values saturate to 16 bits.
The previous symbol is zero after reset and ``restart_i``, and otherwise it is
the symbol received before, across block boundaries.

Marker search
-------------

The correlator keeps the hard bits of the last 64 bits on air, a bit being 1
when its value is negative. For BPSK and QPSK the hard bits are taken from the
unrotated components (I then Q), and each rotation permutes and complements
them as in the table above: rotation 1 of QPSK gives (hard Q, not hard I),
rotation 2 gives (not hard I, not hard Q), rotation 3 (not hard Q, hard I),
and rotation 1 of BPSK complements every bit. For DBPSK and DQPSK only
rotation 0 is tried, on the hard bits of the soft values.

After every symbol the correlator counts, for each rotation, the bits that
differ from ``MARKER`` (bit j against the j-th bit of the window, oldest
first). The best rotation is the one with the fewest differences, the lowest
rotation on a tie. A marker is found when that count is at most
``cfg_i.marker_threshold``.

Framing
-------

The framer has four states:

- Search: at every symbol, a found marker moves to Header with its rotation,
  raises ``marker_lock_o`` and pulses ``evt_o.marker_lock``.
- Header: the 32 header soft values are collected, then the framer moves to
  Body and decodes the header while the first body symbols arrive.
- Body: E soft values are queued for the LLR stage, then the framer moves to
  Marker check.
- Marker check: at the 64th bit after the body, a found marker moves to Header
  with its rotation, so the rotation is resolved again at every marker and a
  cycle slip costs at most the block it falls in. A miss moves to Header with
  the previous rotation, unless it is the ``flywheel_misses``-th miss in a row
  (0 counts as 1), which moves to Search.

``marker_lock_o`` is high in every state but Search. Each move to Search from
another state pulses ``evt_o.marker_lost``. This happens on the last flywheel
miss, on an unreadable header, on ``restart_i`` and on a falling edge of
``trk_lock_i``. If the block in progress had been announced on ``blk_valid_o``
and not all its LLRs have left, ``blk_abort_o`` pulses after the LLRs of the
symbols received before the event.

Header decode
-------------

Each header soft value v is reduced to floor(v / 4) saturated to ±8,191,
negated where ``HDR_MASK`` has a 1, and the 32 values r_j go through a
32-point fast Hadamard transform:

  R(a) = sum over j of r_j (-1)^popcount(a AND j), a = 0 to 31

The decoded header is u[5:1] = a*, the index of the largest abs(R(a)) (the
lowest index on a tie), and u[0] = 1 when R(a*) is negative. The fields are
{size, type, rate} = u[5:0]. The header is unreadable when
2 abs(R(a*)) < sum of abs(r_j), or when size is 3. A readable header pulses
``hdr_valid_o`` and ``evt_o.hdr_ok``. An unreadable one pulses
``evt_o.hdr_bad`` and the block is skipped. Idle blocks raise ``hdr_valid_o``
but not ``blk_valid_o``, and their LLRs are not sent.

Es/N0 estimation
----------------

The estimator follows the idea of the noise-power estimator of the
Proximity-1 smallsat modem paper (STI-PRX-01), section "Digital Signal
Processing", which names the estimator as the link-quality measure but leaves
its form open. Here it compares the mean amplitude of the symbol components
with their mean power, which needs no decisions and no known gain.

From the first header symbol of every block, the components x are taken (I
and Q for QPSK and DQPSK, I alone for BPSK and DBPSK), magnitude m = min(abs(x),
16,383), and summed as S1 = sum of m and S2 = sum of floor(m^2 / 16). The
estimate is evaluated after n = 32 components (the header) and after n = 512
(the header and the first 480 codeblock bits). With L = log2(n):

1. k = position of the leading one of S1, a = floor(S1 2^(15 - k)) (16 bits,
   leading one at bit 15), A = a^2, e = 2 (k - 15).
2. P = (S2 * 2^(L + 4)) mod 2^48, X = floor(P / 2^e) for e >= 0 or
   (P 2^-e) mod 2^48 otherwise, then X = X mod 2^34.
3. D = X - A if X > A, otherwise 1.
4. lg(v) = 256 p + LOG2[i] with p the leading-one position of v and i the
   seven bits below it, LOG2[i] = round(256 log2(1 + (i + 0.5) / 128)).
   G = lg(A) - lg(D), the raw ratio in 1/256 of an octave.
5. c_raw = floor((3,083 G + 32,768) / 65,536) + 32, clamped to 0 to 255.
6. c = CORR[c_raw], the bias-corrected code per component.

The raw ratio A / D estimates rho / (1 - rho), with rho = E[m]^2 / E[m^2]. For
a component a + noise with gamma = a^2 / sigma^2,
h(gamma) = E[m] / a = sqrt(2 / (pi gamma)) exp(-gamma / 2) + erf(sqrt(gamma / 2))
and rho = h^2 / (1 + 1 / gamma). CORR[c_raw] is the code
round(4 (10 log10 gamma + 8)), clamped to 0 to 255, of the gamma whose
rho / (1 - rho) equals 10^((c_raw / 4 - 8) / 10), or 0 below the smallest
possible raw ratio (2 / pi over 1 - 2 / pi).

The Es/N0 code is c for QPSK and DQPSK and max(c - 12, 0) for BPSK and DBPSK,
whose quadrature component carries no signal. If S1 is zero the code is 0.

``esn0_o`` takes the code of every 512-component evaluation and holds it
through restarts. The LLRs of a block are scaled by the 512-component
estimate of the previous block, when that block was framed without a return
to Search in between, and otherwise by the 32-component estimate of the block
itself. ``blk_o.esn0`` and ``hdr_o.esn0`` carry the code used.

LLR scaling
-----------

The scale is formed once per estimate, without a divider:

1. F = SCALE[c], with SCALE[c] = min(round(64 * 2 gamma h(gamma) / 0.375),
   65,535) and gamma = 10^((c / 4 - 8) / 10). One LLR step is 0.375 nat.
2. Q = F * RECIP[(a >> 8) - 128], with RECIP[i] = round(2^24 / (128 + i + 0.5)).
3. s = position of the leading one of Q, M = floor(Q 2^(15 - s)) (16 bits).
4. T = k + 23 - L - (s - 15), clamped to 1 to 34.

Each soft value v then gives

  llr = floor((v M + 2^(T - 1)) / 2^T), saturated to ±31,

which is 2 a v / (sigma^2 0.375) with a and sigma estimated from S1 and the
code. If S1 is zero, M is 0 and T is 1.

Descrambling and output
-----------------------

The LLRs leave in air order, b0 before b1 of each symbol. Each is negated
where the scrambler sequence of the on-air format has a 1 (state 0x7FFF at the
first codeblock bit, f = s[14] xor s[13], s = {s[13:0], f}). ``blk_valid_o``
comes at least one clock after ``hdr_valid_o`` of the same block and before its
first LLR, and not before the first codeblock symbol has arrived. The LLRs of a
block leave one per clock in bursts of Qm, a few clocks after each symbol, so
the decoder sees at most two LLRs per symbol period. A queue of eight symbols
holds the first codeblock symbols while the header is decoded.

The header decision (``hdr_valid_o``, or the move to Search on an unreadable
header) comes 42 clocks after the last header symbol. When symbols arrive
further apart than that (at R = 3 and above in the large build, and at every
rate of the small build), the decision therefore comes before the first
codeblock symbol. A restart or a loss of lock in that gap drops the block
before it is announced, so neither ``blk_valid_o`` nor ``blk_abort_o`` is
raised for it.

Reset and restart
-----------------

After reset the framer searches, the estimates are invalid, ``esn0_o`` is 0,
the previous symbol and the correlator history are zero, and no output is
active. ``restart_i`` does the same except that ``esn0_o`` is kept and the
block in progress is aborted as described above. A falling edge of
``trk_lock_i`` aborts and searches again but keeps the previous symbol and the
correlator history. A symbol in the first clock after reset is accepted.

Implementation
--------------

The soft values and hard decisions of a symbol are registered three clocks
after it arrives. The correlator tries one rotation per clock with a two-stage
64-bit population count, and its decision lands within 12 clocks of the
symbol. The header decoder runs five in-place transform stages, one per clock,
and scans the 32 results in 32 clocks. The estimator uses two 15 by 15
multipliers for the squares and a sequencer of 18 clocks with three more
multipliers for each evaluation, so an evaluation is ready 26 clocks after its
last symbol, ahead of the header decision at 42 clocks. The sequencer gives
each leading-one search, shift and table lookup a clock of its own, and the
34-bit power sum and the 34-bit difference are formed in two 17-bit halves
with a registered carry. The LLR stage has one 16 by 17 multiplier, then
shifts and clamps in one clock and rounds and saturates in the next. Every
multiply takes two stages (partial products, then their sum). The tables are
generated by rtl/dmp/gen_dmp_tables.py from the rules above.

Verification
------------

The unit tests compare every output event (marker lock and loss, headers,
block announcements, each LLR value, block ends and aborts) and the final
``esn0_o`` bit for bit with a Python model written from this document, on
streams built from the on-air format: every rotation of every modulation, all
64 header values, Es/N0 from 2 to 20 dB, a garbled marker with one and two
flywheel misses allowed, an unreadable header, a quarter-turn slip
mid-block, a loss of lock mid-block, and a reset in mid-traffic. Two tests
feed one symbol every 480 clocks (1 Msym/s in the large build): idle blocks
with an unreadable header among them, and a loss of lock between the header
and the codeblock of a data block followed by idle blocks.

=========================  =================================
Es/N0 at the input (QPSK)  ``esn0_o`` (expected 4 (dB + 8))
=========================  =================================
2 dB                       40 (40)
8 dB                       61 to 66 (64)
12 dB                      79 to 80 (80)
20 dB                      110 to 115 (112)
=========================  =================================

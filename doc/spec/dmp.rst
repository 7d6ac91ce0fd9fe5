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
``cfg_i``            in    ``marker_threshold`` (0 to 63), ``flywheel_misses`` (0 to 15)
``restart_i``        in    pulse: abort the block in progress and search again
``trk_lock_i``       in    lock of mg_trk. A falling edge acts as ``restart_i``.
``trk_slip_i``       in    ``slip_o`` of mg_trk, a slip of the carrier loop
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
``evt_o``            out   pulses: ``hdr_ok``, ``hdr_bad``, ``marker_lock``, ``marker_lost``, ``slip``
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

Acquisition at low Es/N0
------------------------

The marker search works on the symbols of mg_trk as they arrive, before any
differential decoding, in every modulation. It correlates coherently over
segments of eight symbols, adds the segment magnitudes and compares the
square of the sum with the power of the same window, so it tolerates the
carrier error that mg_acq leaves (up to about 0.06 Rs) and needs no gain
estimate. The same test is used in Search and in Marker check. While the
carrier loop of mg_trk is held, a marker found by the search also gives a
data-aided estimate of frequency and phase, which the framer uses for the
header and hands to mg_trk. The figures below name the model runs that
measured them (``make phy-model``).

Ports
~~~~~

These ports come in addition to the port table above.

=====================  ====  ==============================================================
Port                   Dir   Description
=====================  ====  ==============================================================
``trk_held_i``         in    carrier loop of mg_trk held, waiting for a load
``trk_start_i``        in    start pulse of mg_trk, clears the search and restarts the symbol count
``found_o``            out   pulse: the search found a marker (to mg_acq, ends its FLL)
``searching_o``        out   pulse: the framer moved to Search from another state
``load_valid_o``       out   pulse: load the carrier loop, fields below
``load_o.symbol``      out   16-bit symbol count at which the load takes effect
``load_o.freq``        out   frequency F, signed 32 bits, 2^-32 cycles per symbol
``load_o.phase``       out   phase at that symbol, 32 bits, 2^-32 turn
``load_o.rotation``    out   rotation r of the found marker (0 to 3, or 0 to 1 for one bit per symbol)
``load_o.refine``      out   the found block's header is the idle header, so the rest of it is known
=====================  ====  ==============================================================

Symbols are counted from ``start_i`` of mg_trk in both units, so n below is
the same number in mg_trk and mg_dmp.

Search window and reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window holds the last N = 64/Qm symbols x_k (k = 0 the oldest, 16 bits
per part). The marker reference c_k is built from the marker bits m_j (bit 0
first):

========  =====================================================================
BPSK      c_k = 1 - 2 m_k
QPSK      c_k = (1 - 2 m_2k) + j (1 - 2 m_2k+1)
DBPSK     c_k = (-1)^(m_0 + ... + m_k)
DQPSK     c_k = (1 + j) j^q_k, q_k = d_0 + ... + d_k mod 4, with d_i = 0, 1, 2, 3 for
          (m_2i m_2i+1) = 00, 01, 11, 10
========  =====================================================================

Every reference point is ±1 or ±1 ± j, so the products below are sums and
differences, and N abs(c)^2 is 64 in every modulation. The differential
references are the marker as the transmitter sends it after a symbol at
phase zero (DBPSK) or pi/4 (DQPSK). The rotation search covers any other
starting phase.

Segment metric
~~~~~~~~~~~~~~

The window is tried in three frequency bins, b = 0, +1 and -1, which stand
for 0 and ±1/32 cycle per symbol. Each symbol is turned by its bin with a
free-running index n (mod 32):

  u_b,n = (x_n ROT[(b n) mod 32] + 2^13) >> 14, saturated to 16 bits,

  ROT[i] = (round(16384 cos(2 pi i / 32)), -round(16384 sin(2 pi i / 32)))

so bin 0 passes the symbols unchanged. For each bin and each segment
s = 0 to N/8 - 1:

  C_b,s = sum over k = 8s to 8s + 7 of u_b,k conj(c_k)   (20 bits per part)

  mag(C) = max(abs(Re C), abs(Im C)) + (min >> 2) + (min >> 3)

  M_b = sum over s of mag(C_b,s),  M = max over b of M_b, b* the first bin with M_b = M

  P = sum over k of (Re x_k)^2 + (Im x_k)^2

A marker is found when M^2 >= ``marker_threshold`` x P and M > 0, so a
window of exact zeros (a silent converter) finds none. The normalized
metric M^2 / (64 P) is 1 for a clean marker, so ``marker_threshold`` is 64
times the normalized threshold. You set it to 32 (a normalized threshold of
0.5) for the figures below. The test is exact on the full products (48
bits for M^2, 43 for the right side). The decision for a symbol must be
known within 16 clocks of it, before the next symbol at 25 Msym/s
(19.2 clocks).

In Search the test runs at every symbol once N symbols have arrived since the
last restart. In Marker check it runs once, at the position the flywheel
expects. Because the segment magnitudes do not depend on a common phase,
the bins may use the free-running index and the test needs no rotation.

Rotation
~~~~~~~~

While ``trk_held_i`` is high, the rotation of a marker found in Search comes
from the estimate below. Otherwise it comes from the coherent sum of bin 0,
A0 = sum over k of x_k conj(c_k): for two bits per symbol, r = 0 or 2 by the
sign of Re A0 when abs(Re A0) >= abs(Im A0), and r = 1 or 3 by the sign of Im A0
otherwise; for one bit per symbol, r = 0 or 1 by the sign of Re A0. The
rotation applies to the soft values as in the table of section Soft values.
DBPSK and DQPSK ignore it, because differential decoding removes it.

Data-aided estimate over the marker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the search finds a marker while ``trk_held_i`` is high, the framer
estimates frequency and phase over the window of the winning bin. With
p_k = u_b*,k conj(c_k), K = N/2 lags and n_P the count of the last marker
symbol:

1. S_k = sum over m = 1 to min(k, K) of p_(k-m), and
   A = sum over k = 1 to N - 1 of p_k conj(S_k). S_k is a running sum, so
   this takes one complex product per symbol.
2. The residual frequency is F_res = angle(A) x LR_GAIN, with angle(A) in
   2^-16 turn and F_res in 2^-32 cycles per symbol. LR_GAIN = round(2^16 / L)
   with the mean lag L = sum of m (N - m) over sum of (N - m), m = 1 to K:
   8,628 for N = 32 (L = 7.596) and 4,457 for N = 64 (L = 14.705).
3. F = b* x 2^27 + F_res (the bin is 1/32 cycle, 2^27 units).
4. The phase Phi is the angle of sum over s of C_b*,s exp(-j 2 pi F_res (8 s +
   3.5 - (N - 1)/2)), the segment sums turned to the window centre. The
   segment offsets are ±4 and ±12 symbols for N = 32 and ±4, ±12, ±20 and ±28
   for N = 64.
5. The phase of x at n_P is theta_P = Phi + b* (n_P mod 32) / 32 + F_res (N -
   1)/2, in turns.
6. r is the nearest quarter turn (two bits per symbol) or half turn (one bit)
   of theta_P, and the fine phase theta_f = theta_P - r/4 (or r/2) lies within
   ±1/8 (±1/4) turn.

Angles are taken to 2^-16 turn, within ±2 LSB. The estimator is the
Luise-Reggiannini frequency estimator without its per-lag weights, whose
slope is then the mean lag L. Its range is ±1/(2 L), about ±0.066 cycle per
symbol around the bin for N = 32, and its bias grows beyond 0.02 cycle from
the bin centre (0.0018 cycle at 0.04). Over one QPSK marker at Es/N0 3 dB
the Cramer-Rao bound is 0.0015 Rs, and the model reaches a standard
deviation of 0.0019 Rs at 25 Msym/s. At 1 Msym/s it reaches 0.0035 Rs,
because the FLL of ``mg_acq`` may still step during the marker.

Header and load
~~~~~~~~~~~~~~~

The framer keeps the header symbols raw until the estimate is ready (16
symbols for two bits per symbol, 32 for one), then turns each symbol n from
n_P + 1 on by -(theta_f + F (n - n_P)) before it forms the soft values. The
same correction continues through the first LOAD_DELAY = 4 codeblock symbols.
From symbol n_L = n_P + H + 5, with H = 32/Qm header symbols, mg_trk
derotates. After a readable header the framer pulses ``load_valid_o`` with
``load_o.symbol`` = n_L, ``load_o.freq`` = F, ``load_o.phase`` = theta_f + F
(H + 5), the rotation r, and ``load_o.refine`` set when the header decodes to
the idle header (uncoded, idle, K' = 512). No load is sent after an unreadable
header, and the framer returns to Search as before.

A marker found while ``trk_held_i`` is low (a search again after a flywheel
loss with the loop still locked) gives no estimate and no load. Every move to
Search from another state pulses ``searching_o``, which returns an unlocked
carrier loop to held.

Figures
~~~~~~~

Measured with the model at Es/N0 3 dB, QPSK, 1 MHz and 200 ppm, large build,
200 bursts each (``make phy-model``), with the model of the current RTL
(commit ``b06b312``). ``make phy-model`` fails on the survey at 25 Msym/s and
stops before its survey at 1 Msym/s, which was run alone
(``phy_acq.py --ratio 25 --survey --noise``).

.. list-table::
   :header-rows: 1

   * - Quantity
     - 25 Msym/s (R = 1)
     - 1 Msym/s (R = 25)
   * - Markers found by a search that never stops, from 400 symbols after ``mg_trk`` starts
     - 789 of 794 (99.4%)
     - 552 of 553
   * - False alarms of that search per lead-in
     - 0 of 200 lead-ins
     - 0 of 200 lead-ins
   * - First lock at a wrong position or with a wrong header
     - 0 of 200 bursts
     - 1 of 200 bursts

On noise alone at the matched-filter
level, 12 of 1,000 runs of 1,600 symbols find a marker, and 6 of them (0.6%) read a header, which is a false
marker lock. These symbol-level runs leave out the front end and the timing
loop. At 1 Msym/s the model of commit ``0fe5247`` finds the first marker after ``mg_trk`` starts
in 143 of 178 cases (``phy_acq.py --ratio 25 --survey --settle 100``), because the FLL
is still closing in.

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

Cycle slips at the marker
-------------------------

A phase jump of the channel by a quarter turn (a half turn for one bit per
symbol) moves the carrier loop of mg_trk to the next decision point without a
slip of its own, and only the marker check sees the new rotation. When a
marker check finds the marker at a rotation other than the one in use,
``evt_o.slip`` pulses with the move to Header. It pulses only in BPSK and
QPSK, and only while ``trk_held_i`` is low. A slip of the carrier loop turns
the marker as well, and mg_trk has already reported it on ``slip_o``, so no
slip is reported at the marker when ``trk_slip_i`` has pulsed since the last
marker decision (a found marker in Search or a marker check). The reference
is cleared by reset, ``restart_i``, ``trk_start_i`` and a falling edge of
``trk_lock_i``. The ``CYCLE_SLIP`` counter of the host interface adds the
slips of both units, so a jump of one decision step counts once.

Two changes of rotation between markers that cancel are not seen, and a
jump together with a slip of the loop in the same block counts once.

Header decode
-------------

Each header soft value v is reduced to floor(v / 4) saturated to ±8,191,
negated where ``HDR_MASK`` has a 1, and the 32 values r_j go through a
32-point fast Hadamard transform:

  R(a) = sum over j of r_j (-1)^popcount(a AND j), a = 0 to 31

The decoded header is u[5:1] = a*, the index of the largest abs(R(a)) (the
lowest index on a tie), and u[0] = 1 when R(a*) is negative. The fields are
{size, type, rate} = u[5:0]. The header is unreadable when
2 abs(R(a*)) < sum of abs(r_j), when that sum is zero, or when size is 3. A readable header pulses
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
header) comes 48 clocks after the last header symbol. When symbols arrive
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

Symbols reach the demapper from the search window through a derotator, so
the soft values of a symbol are registered nine clocks after it arrives. The
header decoder runs five in-place transform stages, one per clock, and scans
the 32 results in 32 clocks, so the header decision comes 48 clocks after the
last header symbol arrives.

The marker search keeps the window of every bin, turned as the symbols
arrive, and sums the products in groups of 16 symbols (two segments) per bin
and clock. The group with the newest symbol goes last, once its turned
values are in, and the decision is registered 15 clocks after the symbol.
The squares of the bin metrics are formed from the 24-bit metric as an
unsigned operand in three clocks, with the final sum split in halves.
The window power is a running sum, so ``rx_phy_i.modulation`` must change
only together with ``restart_i``. The segment sums take 21 bits per part,
because saturated inputs can reach 2^19. ``marker_threshold`` is six bits wide
in ``mg_dmp_cfg_t``, and the host sets it in steps of 4. The symbol count n
starts at 0 with the first symbol after reset, ``restart_i`` or
``trk_start_i`` (the start pulse of mg_trk), which clear the search window
too, so n is the symbol that mg_trk counts.

The data-aided estimate runs one window symbol a clock and uses one angle
unit for angle(A) and then for Phi. The lag sum, the products p_k conj(S_k),
their 48-bit sums and the angle unit are the lag correlator ``mg_lag_corr`` of
rtl/common, shared with the second estimate of mg_trk. It is ready 104 clocks after the marker
decision for two bits per symbol and 140 for one. Until then the symbols
after the marker stay in the search window (at most eight of them at
25 Msym/s). They then pass at one every four clocks, preceded by the last
marker symbol, which is turned by -theta_f and only sets the previous symbol
for differential decoding. The correction phases are rounded to 2^-10 turn
for a table of 256 sines and cosines over a quarter turn. ``load_valid_o``
pulses in the clock of ``hdr_valid_o``.

The Es/N0 estimator uses two 15 by 15
multipliers for the squares and a sequencer of 18 clocks with three more
multipliers for each evaluation, so an evaluation is ready 32 clocks after its
last symbol arrives, ahead of the header decision at 48 clocks. The sequencer
gives each leading-one search, shift and table lookup a clock of its own, and the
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
mid-block, a loss of lock mid-block, and a reset in mid-traffic. The slip
tests (``dmp_slip``, ``dmp_slip_bpsk``) also require exactly one
``evt_o.slip`` for the one ambiguity step applied, and ``dmp_slip_trk``
requires none when ``trk_slip_i`` pulses between the step and the marker. Two tests
feed one symbol every 480 clocks (1 Msym/s in the large build): idle blocks
with an unreadable header among them, and a loss of lock between the header
and the codeblock of a data block followed by idle blocks. The zero tests
(``dmp_zeros_qpsk``, ``dmp_zeros_dbpsk``) feed exact zeros for 300 symbols
after reset and again for 2,600 (QPSK) or 5,000 (DBPSK) symbols starting in the
body of a data block in marker lock. They fail on a marker found in a window of
zeros, on a readable header whose symbols are all zero, on marker lock still
high 2,176 bits and four symbols into a run that began in lock, and when the
framer does not lock again on the blocks after the run.

=========================  =================================
Es/N0 at the input (QPSK)  ``esn0_o`` (expected 4 (dB + 8))
=========================  =================================
2 dB                       40 (40)
8 dB                       61 to 66 (64)
12 dB                      79 to 80 (80)
20 dB                      110 to 115 (112)
=========================  =================================

With ``trk_held_i`` high, the load tests (``dmp_load_*``) compare every load
record with the estimate of the floating-point model (dv/phy/mgphy) over the
same marker, in every modulation, at offsets up to 0.045 cycle per symbol,
Es/N0 from 3 to 60 dB and at 19 and 480 clocks per symbol: frequency within 2e-5 cycle per symbol, phase at the
last marker symbol within 2e-3 turn, rotation and refine flag exact, and the
header that comes with the load equal to the one sent. The vectors are
rejected when the model's own estimate is more than 0.0095 cycle per symbol
(five times its spread at 3 dB) from the applied offset.

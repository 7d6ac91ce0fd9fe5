Tracking (mg_trk)
=================

mg_trk turns the matched-filter output of mg_dfe into one equalized, derotated
symbol per symbol period. A cubic Farrow interpolator resamples the input to two
samples per symbol under a Gardner timing loop. A 5-tap T/2 fractionally spaced
equalizer follows, and a decision-directed carrier loop derotates its output.
A lock detector and a cycle-slip detector watch the carrier loop, and the
frequency integrator of the carrier loop is offloaded to the NCO of mg_dfe
through mg_acq.

Ports
-----

=================  ======  =================================================================
Port               Dir     Description
=================  ======  =================================================================
``rx_phy_i``       in      ``modulation`` selects BPSK decisions (BPSK, DBPSK) or QPSK
                           decisions (QPSK, DQPSK). ``rate_div`` (R) sizes the offload quantum.
``cfg_i``          in      loop gains, equalizer steps and lock detector settings
``start_i``        in      one-clock pulse from mg_acq: reset the loops and start acquiring
``mf_valid_i``     in      push, one matched-filter sample
``mf_sample_i``    in      16-bit complex sample at 2.4 (large) or 4 (small) samples per symbol
``sym_valid_o``    out     push, one symbol
``sym_o``          out     equalized, derotated symbol, nominal modulus ``SYM_RADIUS`` (2,896)
``lock_o``         out     carrier lock, level
``loss_o``         out     one-clock pulse when lock is lost
``slip_o``         out     one-clock pulse on a detected cycle slip
``freq_valid_o``   out     push, one frequency offload
``freq_adj_o``     out     signed offload in converter-rate NCO units, added to the NCO word
``snap_o``         out     snapshot sources, see below
=================  ======  =================================================================

Input samples may arrive at any spacing of at least 4 clocks, as long as the
symbol rate stays below one symbol per 16 clocks (25 Msym/s is one per 19.2).
Samples are
ignored from reset until the first ``start_i``. Every ``start_i`` restores the
reset state of all loops (listed under Restart) and discards samples in flight.

Signal levels
-------------

The loops are tuned for matched-filter samples whose symbol-centre modulus is
near ``SYM_RADIUS``, so QPSK points near (±2,048, ±2,048) and BPSK points near
(±2,896, 0). The equalizer absorbs a gain error of about -6 dB to +6 dB. The
timing loop gain scales with the square of the input level.

Interpolator
------------

The interpolator keeps the last four input samples x(-1), x(0), x(1), x(2),
with x(2) the newest, and a position accumulator ``acc`` with 24 fractional
bits (unit: one input sample). At ``start_i``, ``acc`` is 4.0. For every input
sample, ``acc`` is decremented by 1.0. If the result is below 1.0, one output is
interpolated between x(0) and x(1) at ``mu`` = the fraction of ``acc`` (the top
16 fractional bits are used), and ``step`` is added to ``acc``. So the first
output follows the fourth sample after a start.

The output is cubic Lagrange interpolation, evaluated by Horner's rule on six
times the coefficients:

====  ============================================
c1    -2 x(-1) - 3 x(0) + 6 x(1) - x(2)
c2    3 x(-1) - 6 x(0) + 3 x(1)
c3    -x(-1) + 3 x(0) - 3 x(1) + x(2)
y     x(0) + (((c3 mu + c2) mu + c1) mu) / 6
====  ============================================

Each product with ``mu`` is truncated to whole units (floor), the division by
six is a multiplication by 10,923 / 65,536 rounded half up, and y is saturated
to 16 bits. The error of y against exact cubic Lagrange interpolation is below
4 LSB.

``step`` is the nominal step plus the timing loop adjustment. The nominal step
is 0x133_3333 (1.2 minus 1.2e-8) in the large build and 0x200_0000 (2.0) in
the small build, in units of 2^-24 input samples.

Outputs alternate between symbol strobes and midpoints, starting with a
strobe after each start. The timing loop pulls the strobes to the symbol
centres.

Symbol engine
-------------

Each symbol is processed in a schedule that begins when a strobe sample is
taken. The equalizer window holds the five latest T/2 samples
x0 (newest strobe), x1, x2 (strobe of the current symbol), x3, x4. A new
symbol can start 16 clocks after the previous one at the earliest, which is
below the 19.2 clocks of a symbol at 25 Msym/s, so the four-entry queue in
front of the engine never overflows. The output for a symbol leaves 14 clocks
after its schedule starts.

Equalizer
~~~~~~~~~

The five taps w0 to w4 are complex, 24 bits per part with 20 fractional bits
(1.0 = 2^20, range -8 to +8). After ``start_i`` the centre tap w2 is 1.0 and
the others are zero. The filter uses the top 18 bits of each tap:

  y = sum over i of floor((w_i >> 6) x_i / 2^14), saturated to 18 bits per part,

with each complex product shifted before the sum.

The taps adapt once per symbol. While ``lock_o`` is low the error is CMA, and
while it is high it is decision-directed LMS:

======  ==========================================================================
Mode    Error e (18 bits per part)
======  ==========================================================================
CMA     e = -y * d / 2^15, with d = (abs(y)^2 - SYM_RADIUS^2) / 2^8 saturated to 18 bits
LMS     e = (a - z) * exp(+j theta) / 2^14, z the derotated symbol, a its decision
======  ==========================================================================

  w_i = w_i + e * conj(x_i) / 2^(3 + s)

with ``s`` = ``cfg_i.cma_step`` in CMA mode and ``cfg_i.lms_step`` in LMS mode,
the shift by arithmetic shift right, and the taps saturated to 24 bits. An
update reaches the filter one or two symbols later (delayed LMS), depending on
how soon the next symbol starts.

Decisions and carrier loop
~~~~~~~~~~~~~~~~~~~~~~~~~~

The equalizer output is derotated by the carrier phase theta, a 32-bit word
(2^32 is one cycle):

  z = y * (c - j s) / 2^14, saturated to 16 bits per part,

where c and s come from a quarter-wave sine table of 256 entries,
round(16384 sin(2 pi (i + 0.5) / 1024)), addressed by the top 10 bits of theta.
``sym_o`` is z.

QPSK decisions are a = (±2,048, ±2,048) by the signs of z, and BPSK decisions
a = (±2,896, 0) by the sign of the real part. A zero counts as positive. The
phase detector output, about 4,096 per radian in both cases, is

======  ===================================================================
QPSK    e_p = sgn(z_re) z_im - sgn(z_im) z_re
BPSK    e_p = floor(sgn(z_re) z_im * 181 / 128)
======  ===================================================================

The loop updates once per symbol, with f the frequency integrator in phase
units per symbol:

  theta(k+1) = theta(k) + f(k) + (e_p * 2^16) >> kp

  f(k+1) = f(k) + (e_p * 2^16) >> ki, saturated to ±2^28

with kp = ``cfg_i.carrier_kp`` and ki = ``cfg_i.carrier_ki``. With
kp = 3 and ki = 10 the loop has a proportional gain of 0.049 and an integral
gain of 3.8e-4 per symbol.

Frequency offload
~~~~~~~~~~~~~~~~~

While ``lock_o`` is high, at most once every 16 symbols, the integrator is
offloaded by one quantum when abs(f) reaches the offload threshold:

=======================  ============================  ============================
Quantity                 Large build                   Small build
=======================  ============================  ============================
``freq_adj_o`` quantum   ±2,560 NCO units (71.5 Hz)    ±2,048 NCO units (15.3 Hz)
Removed from f           12,288 R                      16,384 R
Threshold on abs(f)      max(24,576 R, 2^22)           max(32,768 R, 2^22)
=======================  ============================  ============================

The removed amount equals the quantum times Fs / Rs (4.8 R or 8 R), so the
offload moves the frequency from the loop to the NCO without a net change.
The sign of ``freq_adj_o`` is the sign of f, and a positive value raises the
frequency that the mixer removes. R = 0 is taken as 1. The 2^22 floor (24 kHz
at 25 Msym/s) keeps the noise of the integrator from toggling the NCO.

Timing loop
~~~~~~~~~~~

The Gardner detector uses the strobes and the midpoint of the current symbol
before the equalizer:

  g = Re{(x4 - x2) conj(x3)}

The loop keeps an integrator ``t`` in units of 2^-32 input samples, saturated
to ±2^22, and updates once per symbol:

  t = t + g >> ki, with ki = ``cfg_i.timing_ki``

  adjustment = g >> kp + t >> 8, with kp = ``cfg_i.timing_kp``, each term and
  the sum saturated to ±2^20 (units of 2^-24 input samples)

The step used by the interpolator is the nominal step plus the adjustment.
The ±2^22 integrator limit allows about ±800 ppm in the large build and ±500
ppm in the small build.

Lock detector
~~~~~~~~~~~~~

A symbol counts as good when its phase error is within half a decision
sector: for QPSK, abs(e_p) <= floor((abs(z_re) + abs(z_im)) * 53 / 128), about
22.5 degrees, and for BPSK, abs(z_im) <= abs(z_re), 45 degrees. The detector
counts good symbols over consecutive windows of N = ``cfg_i.lock_symbols``
symbols (0 is taken as 1). At the end of a window:

- If the count is at least ``cfg_i.lock_threshold``, ``lock_o`` is set.
- If ``lock_o`` is high and this is the second window in a row below the
  threshold, ``lock_o`` is cleared and ``loss_o`` pulses.

After a loss the loops keep running in CMA mode and can lock again, until
mg_acq restarts them with ``start_i``. Without lock the good fraction is about
one half. Locked at Es/N0 3 dB it is
0.60 for QPSK and 0.86 for BPSK. A window of 1,024 with a threshold of 568
separates the two with a false-lock probability per window near 5e-4.

Cycle-slip detector
~~~~~~~~~~~~~~~~~~~

A reference phase r follows theta while unlocked. While locked, for every
symbol, with f the integrator before the update,

  dev = theta(k+1) - (r + f)

  r = r + f + dev >> 6 if abs(dev) <= H, otherwise r + f + 2 H sgn(dev)

where H is 45 degrees (2^29) for QPSK and 90 degrees (2^30) for BPSK. In the
second case ``slip_o`` pulses. The detector sees slips of the loop itself.
A phase jump of the channel moves the loop to the nearest decision point by
less than H, so it is not reported here. The next marker check of mg_dmp
resolves the new rotation and reports it as a slip (demapper chapter, section
"Cycle slips at the marker"), and the ``CYCLE_SLIP`` counter adds both.

Restart
-------

``start_i`` and reset set ``acc`` to 4.0, the timing integrator and
adjustment to zero, the taps to the centre-tap state, theta, f and r to zero,
the lock detector counts to zero, ``lock_o`` low, the engine schedule empty and
the sample queue flushed. A start while locked does not pulse ``loss_o``.

Acquisition at low Es/N0
------------------------

At Es/N0 3 dB the decision-directed carrier loop pulls in only about
0.005 Rs, while the frequency that mg_acq hands over can be 0.05 Rs off. The
carrier loop therefore does not run decision directed until it has been
loaded from a data-aided estimate. After ``start_i`` it is held. mg_dmp loads
it from the marker it finds, and when that marker starts an idle block, the
loop first runs open over the rest of the block and loads a second estimate
over those known symbols. The timing loop and the equalizer run from
``start_i`` as before.

Ports
~~~~~

These ports come in addition to the port table above.

=====================  ====  ==============================================================
Port                   Dir   Description
=====================  ====  ==============================================================
``load_valid_i``       in    pulse from mg_dmp: load the carrier loop
``load_i``             in    symbol n_L, frequency F, phase, rotation r and refine flag, see the
                             demapper chapter
``searching_i``        in    pulse from mg_dmp: the framer returned to Search
``held_o``             out   the carrier loop is held (to mg_dmp as ``trk_held_i``)
=====================  ====  ==============================================================

Output symbols are counted from ``start_i`` (the first symbol after a start
is symbol 0), and mg_dmp counts the same symbols.

Carrier loop modes
~~~~~~~~~~~~~~~~~~

======================  ====================================================================
Mode                    Carrier loop
======================  ====================================================================
held                    theta = f = 0, no update
open (refine)           theta(k+1) = theta(k) + f, no update from e_p
directed                as in section Decisions and carrier loop
======================  ====================================================================

``start_i`` and reset enter held. In held and open the lock detector counts
nothing and stays low, no offload is sent, the cycle-slip reference follows
theta, and the equalizer stays in CMA. A load takes effect at symbol n_L:
theta takes the loaded phase and f the loaded frequency (both in 2^-32
units, so f is the integrator in its usual units, saturated to ±2^28 as
always, which is 0.0625 cycle per symbol), the lock detector window
starts again, and the mode becomes open when ``load_i.refine`` is set and
directed otherwise. ``searching_i`` while ``lock_o`` is low returns the loop
to held. A load while ``lock_o`` is high is not sent by mg_dmp.

Second estimate over an idle block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the open mode mg_trk multiplies each derotated symbol z_n by the conjugate
of the known symbol it should be. The known symbols are the idle block as
sent (marker, idle header and scrambled idle payload), mapped as the marker
reference of the demapper chapter, with the differential modulations
continuing from the marker. They are read from a ROM, KNOWN[j], j = 0 to
608/Qm - 1, indexed from the first marker symbol. Symbol n_L + i uses
j = N + H + 4 + i, for i = 0 to W - 1, where N = 64/Qm, H = 32/Qm and
W = 608/Qm - N - H - 4 (252 for two bits per symbol, 508 for one):

  p_i = (z_(n_L+i) conj(KNOWN[j] R)) >> 1

where R turns by the loaded rotation r, r quarter turns for two bits per
symbol and r half turns for one.

The window ends with the idle payload, so the next marker is already
received under the decision-directed loop and its check resolves the
rotation as usual. With a 64-entry delay line of the products,

  S_i = sum over m = 1 to min(i, 64) of p_(i-m),  A = sum over i = 1 to W - 1 of p_i conj(S_i)

  F_r = angle(A) x REFINE_GAIN,  REFINE_GAIN = 2,118 (W = 252) or 2,062 (W = 508)

with angle(A) in 2^-16 turn and F_r in 2^-32 cycles per symbol (REFINE_GAIN
is round(2^16 / L), L the mean lag as in the demapper chapter, 30.945 and
31.782). The four
quarter sums Q_t of the products (63 or 127 each) give the phase at the
window centre,

  Phi_r = angle(sum over t of Q_t exp(-j 2 pi F_r (t - 1.5) W / 4))

which stays unambiguous while F_r is below 1/63 cycle per symbol. At symbol
n_L + W + 2 the loop takes theta + Phi_r + F_r (W + 5)/2 and f + F_r
(saturated) and becomes directed. The two symbols between give the estimate time to finish.

Timing of the load and the second estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mg_trk applies a load after the carrier update of symbol n_L - 1 and before
it derotates symbol n_L, so ``load_valid_i`` must come no later than the
output of symbol n_L - 1. A load whose symbol has already been derotated is
dropped (assertion ``load_late``), and ``start_i`` or a ``searching_i`` that
returns the loop to held also drops a load that is waiting.

The second estimate is ready 57 clocks after the output of the last known
symbol, n_L + W - 1. The loop takes it right after its update of symbol
n_L + W + 1 when it is ready by then, which is the case at R = 2 and below
(38.4 clocks or more per symbol). At R = 1 (19.2 clocks per symbol) it is not,
so the loop stays open for symbol n_L + W + 2 as well and takes theta + Phi_r
+ F_r (W + 7)/2 and f + F_r after it. In both cases every symbol is either
wholly open or wholly directed, and the first directed symbol is the third
or fourth symbol of the next marker. If the estimate is not ready after that
symbol either, the loop becomes directed without it (assertion
``refine_missing``).

In the model at Es/N0 3 dB (QPSK, ``make phy-model``), the second estimate
leaves a standard deviation of 9e-5 Rs and at most 3.2e-4 Rs in the 396 of
400 bursts that gave one,
well inside the loop's pull-in of about 0.005 Rs. The marker estimate alone,
which is all there is when no idle block follows, leaves 0.0019 Rs at
25 Msym/s and 0.0035 Rs at 1 Msym/s.

Configuration
-------------

These values were used in the unit tests and are the recommended defaults.

======================  =========  ===========  ==================================
Field                   Large      Small        Notes
======================  =========  ===========  ==================================
``timing_kp``           6          5            shift, larger is slower
``timing_ki``           8          7            shift
``carrier_kp``          3          3            shift
``carrier_ki``          10         10           shift
``cma_step``            8          8            normalized step 2^-8
``lms_step``            10         10           normalized step 2^-10
``lock_threshold``      568        568          good symbols per window
``lock_symbols``        1,024      1,024        window length
======================  =========  ===========  ==================================

Snapshot
--------

==================  ==========================================================
Field               Content
==================  ==========================================================
``timing_mu``       ``mu`` of the latest interpolation (2^-16 samples)
``timing_freq``     timing integrator t >> 8 (2^-24 input samples per output)
``carrier_freq``    f >> 8 (2^-24 cycles per symbol)
``eq_taps[i]``      tap i, bits 23 to 8 of each part (1.0 = 4,096)
==================  ==========================================================

Implementation
--------------

The engine shares two complex multipliers (four 18 by 18 real multipliers
each, split into two 18 by 9 partial products per stage) over the symbol:
the filter, the timing detector, the derotation and abs(y)^2 on one, and the
error rotation, the CMA error and the tap updates on the other. Each complex
multiply takes three clock stages after its operands are registered. The
partial products of the low and the high halves are added apart and joined in
the last stage, so no adder spans a full 37-bit product.

The interpolator has three multipliers of 20 to 24 by 17 bits and a constant
multiplier per part. Each splits both operands in two, forms the four partial
products (at most 13 by 9 bits) in its first clock, joins the halves of the
first operand in the second and adds the two sums in the third. An output
leaves the interpolator 18 clocks after the input sample that produced it.

The timing loop shifts and clamps the detector output in one clock (the
increment to +-2^24, which saturates the integrator the same way), updates
the integrator in the next and forms the step in the third. The carrier loop
takes four clocks per symbol: it shifts the phase error and clamps the
increment to +-2^29, adds the proportional term to f and theta and updates
f, moves theta, and then checks for a slip. Every update is done before the
next symbol reaches the derotation. A tap update shifts the product and clamps
it to +-2^25 in one clock, which saturates the tap the same way, and adds it in
the next.

The carrier loop applies a load, and the second estimate, in the clock after
it moves theta, so neither meets an update of f or theta. The second estimate
saturates the products p_i to +-32,767 and keeps them in a 64-word delay line
of flip-flops, and S is 23 bits wide. S, the multipliers, the accumulators and
the angle unit are the lag correlator ``mg_lag_corr`` of rtl/common, which the
demapper's estimate over the marker uses as well. Four 16 by 24 multipliers of three stages form p_i conj(S_i)
for each symbol and later, in two clocks, the quarter sums turned by the
cosine and sine of F_r W/8 and 3 F_r W/8, which come from the sine table of
the derotator (to 2^-10 turn), as sums and differences of the quarter pairs
about the centre. A and the turned sum are each added in two 50-bit
accumulators split into 25-bit halves. The angle unit takes bits 49 to 22 of
A and bits 40 to 13 of the turned sum. F_r and the turns are products of
angle(A) with constants, each in two stages. The known symbols are held as
sign bits in mg_trk_known_pkg.sv, which rtl/trk/gen_trk_known.py generates
from the marker, the idle header and the idle payload of the transmitter
tables.

Measured performance
--------------------

Each row names its unit test (``make test T=<test>``), in the large build
unless noted. The first row is from the RTL of commit ``619485b``, whose
``mg_trk`` is the current one. The other rows were measured on the first
version of the unit (commit ``8cd8784``) and have not been read again since.
The tests check these figures only against the limits in their arguments.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Test
   * - QPSK, Es/N0 10 dB, 200 ppm, 0.002 cycles/sym
     - lock after 1,024 symbols, EVM -10.5 dB
     - ``trk_qpsk_track``
   * - QPSK, Es/N0 3 dB, 200 ppm
     - lock after 1,024 symbols, SER 0.15 (theory 0.15)
     - ``trk_low_snr``
   * - Echo of 0.3 at T/2, Es/N0 15 dB
     - EVM -16.6 dB
     - ``trk_equalizer_isi``
   * - Input level 0.55 of nominal
     - EVM -15.2 dB at Es/N0 15 dB
     - ``trk_equalizer_gain``
   * - Small build, QPSK, 10 dB, 200 ppm
     - EVM -10.6 dB
     - ``trk_small_qpsk``

The second estimate was measured on idle blocks with a load that leaves the
frequency off by the spread of the marker estimate (``make test`` with the
test named). Es/N0 60 dB stands for noiseless vectors, and frequencies are
in cycles per symbol.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result
   * - ``trk_refine_qpsk``
     - QPSK, 60 dB, 0.04 cycle/symbol, load 0.002 off, a symbol per 20 clocks
     - frequency error below 1e-6, phase 0.0002 turn
   * - ``trk_refine_bpsk``
     - BPSK, 60 dB, -0.02 cycle/symbol, load -0.003 off, a symbol per 48 clocks
     - frequency error 1e-6, phase below 1e-4 turn
   * - ``trk_refine_noisy``
     - QPSK, 3 dB, 0.03 cycle/symbol, load -0.0019 off, a symbol per 20 clocks
     - frequency error 1.6e-4, phase -0.028 turn

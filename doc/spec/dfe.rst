Receive front end (mg_dfe)
==========================

``mg_dfe`` turns the converter stream into matched-filter samples for the
tracking unit. It removes DC, mixes the channel to baseband with a 32-bit
phase NCO, decimates by the rate divisor R in a CIC filter, decimates by 2 in
a droop-compensating halfband, levels the signal with a digital AGC and
filters it with a root-raised-cosine matched filter. The CIC output also goes
to the acquisition unit.

.. code-block:: text

    adc_i -> DC removal -> mixer -> CIC /R -> halfband /2 -> AGC -> matched filter -> mf_sample_o
                             ^          |
                         NCO (F)        +-> cic_sample_o

Every stage works on integers and the whole chain is bit exact. The rules
below define every output sample from the input samples, so a model written
from them must match the RTL exactly.

.. list-table:: Rates
   :header-rows: 1

   * - Point
     - Large build
     - Small build
   * - Converter, DC removal, mixer
     - 120 MS/s, one sample every 4 clocks
     - 32 MS/s, one sample every 15 clocks
   * - CIC output
     - 120/R MS/s, 4.8 samples per symbol
     - 32/R MS/s, 8 samples per symbol
   * - Halfband, AGC and matched-filter output
     - 60/R MS/s, 2.4 samples per symbol
     - 16/R MS/s, 4 samples per symbol

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``adc_valid_i``, ``adc_i``
     - in
     - converter sample (12-bit I and Q), a push at most once every
       ``CLKS_PER_SAMPLE`` clocks
   * - ``rx_phy_i``
     - in
     - ``chan_freq`` (NCO word), ``rate_div`` (R) and ``rolloff``
   * - ``cfg_i``
     - in
     - ``dc_shift``, ``agc_target``, ``agc_step``
   * - ``restart_i``
     - in
     - flush pulse, see `Restart`_
   * - ``freq_offset_i``
     - in
     - frequency offset from ``mg_acq``, added to ``chan_freq``
   * - ``cic_valid_o``, ``cic_sample_o``
     - out
     - one pulse per CIC output sample, 16-bit I and Q
   * - ``mf_valid_o``, ``mf_sample_o``
     - out
     - one pulse per matched-filter output sample, 16-bit I and Q
   * - ``snap_o``
     - out
     - ``agc_gain`` (the AGC gain code G) and ``nco_freq`` (the word F in use)
   * - ``agc_settled_o``
     - out
     - the last AGC block was within half an octave of the target, see `AGC`_
   * - ``blank_o``
     - out
     - the converter input is blanked, level, see `Blanked input`_

A sample output is valid only in the clock of its pulse. The pulses of
``cic_valid_o`` are at least 4 clocks apart in the large build and 15 in
the small build, and those of ``mf_valid_o`` at least 8 and 30.

Notation
--------

``floor`` rounds toward minus infinity, and ``x >> s`` is
``floor(x / 2^s)``. ``sat16(x)`` clamps x to -32768..32767. Sample indices
count from the first sample after the last flush, and a sample with a
negative index is zero. Every stage treats the I and Q rails alike unless a
formula combines them.

DC removal
----------

Each rail keeps a DC estimate ``acc`` in units of 2^-16 of a converter LSB
(a 28-bit signed register). For every converter sample x (12 bits):

.. code-block:: text

    if dc_shift == 0:  a = x,  acc = 0
    else:              a = x - ((acc + 2^15) >> 16)
                       acc = acc + ((x * 2^16 - acc) >> dc_shift)

The output ``a`` has 13 bits. The estimate has a time constant of
2^dc_shift converter samples, and ``dc_shift = 0`` turns the stage off.
Note that ``acc`` is cleared only by ``rst_ni``. A restart keeps it, because
the DC offset belongs to the converter and does not change with the link
parameters. It is updated by every sample accepted at ``adc_valid_i``,
including samples that a restart discards further down the chain.

NCO and mixer
-------------

The frequency word is ``F = rx_phy_i.chan_freq + freq_offset_i`` modulo 2^32,
in units of Fs/2^32 where Fs is the converter rate. A signal at +f Hz is
brought to DC by ``F = round(f / Fs * 2^32)``. The phase starts at zero after
every flush and advances by F after every sample:
``phase[n+1] = (phase[n] + F[n]) mod 2^32``.

The word is registered, so a change at ``chan_freq`` or ``freq_offset_i``
reaches the mixer within 3 clocks. ``snap_o.nco_freq`` shows the word in use.

The sine and cosine come from a quarter-wave table of 1,024 entries,

.. code-block:: text

    SIN_QUARTER[k] = round(32767 * sin(2 * pi * (k + 0.5) / 4096)),   k = 0..1023

addressed by the top 12 phase bits ``a = phase[31:20]``. With the quadrant
``q = a[11:10]`` and ``k = a[9:0]``, the sine of ``a`` is

.. list-table::
   :header-rows: 1

   * - q
     - sin(a)
   * - 0
     - ``SIN_QUARTER[k]``
   * - 1
     - ``SIN_QUARTER[1023 - k]``
   * - 2
     - ``-SIN_QUARTER[k]``
   * - 3
     - ``-SIN_QUARTER[1023 - k]``

and ``cos(a) = sin((a + 1024) mod 4096)``. The table therefore represents the
angle ``2 pi (a + 0.5) / 4096``. The mixer multiplies by ``exp(-j angle)``:

.. code-block:: text

    m_re = (a_re * cos + a_im * sin + 2^12) >> 13
    m_im = (a_im * cos - a_re * sin + 2^12) >> 13

Both results fit in 16 bits without saturation, because ``|a| < 4096 * sqrt(2)``.

CIC decimator
-------------

The rate divisor R is ``rx_phy_i.rate_div``. A value of 0 acts as 1 and a
value above ``RATE_DIV_MAX`` (200 large, 32 small) acts as ``RATE_DIV_MAX``.

With R = 1 the CIC is bypassed and ``c[k] = m[k]``.

With R of 2 or more, the CIC has 4 integrator and 4 comb stages with a
differential delay of 1. Its registers are 47 bits wide in the large build
and 36 in the small, which holds the full sum without loss. Output k covers
the inputs up to ``m[(k+1)R - 1]``:

.. code-block:: text

    v[k] = sum over i = 0..4R-4 of h_R[i] * m[(k+1)R - 1 - i]
    c[k] = sat16((v[k] + 2^(s-1)) >> s),   s = ceil(log2(R^4))

where ``h_R`` is the four-fold convolution of R ones (length 4R - 3, sum
R^4). The shift s comes from a table (4 for R = 2, 20 for R = 25, 31 for
R = 200), so the CIC gain ``R^4 / 2^s`` lies between 0.5 and 1. Saturation
never acts in practice, but it is defined.

Each ``c[k]`` is presented on ``cic_sample_o`` with a pulse on
``cic_valid_o``.

Halfband decimator
------------------

The halfband filter has 19 symmetric taps ``b[i] = b[18 - i]`` and produces
one output for every second CIC sample:

.. code-block:: text

    d[j] = sat16((sum over i = 0..18 of b[i] * c[2j + 1 - i] + 2^14) >> 15)

With R of 2 or more it uses the droop-compensating set, whose pass band
rises to offset the CIC droop at large R. With R = 1 it uses the flat set.
Both are least-squares designs with a pass band to 0.156 and a stop band from
0.344 of the input rate.

.. list-table:: Halfband taps b[0] to b[9] (b[9] is the center)
   :header-rows: 1

   * - Set
     - b[0..9]
   * - Flat (R = 1)
     - 55, -28, -304, 80, 984, -148, -2682, 208, 10139, 16152
   * - Droop (R >= 2)
     - 83, -30, -451, 52, 1437, 68, -3767, -1092, 10891, 18377

The stop band of either set is at least 56 dB down. The droop set holds the
combined CIC and halfband response flat to 0.04 dB over the pass band at
large R.

AGC
---

The AGC scales the halfband output so that the matched-filter input holds
``agc_target`` RMS, where the RMS of a complex sample is
``sqrt(mean(re^2 + im^2))``. Its gain code G (12 bits, 0 to 4095) sets the
gain in steps of 1/256 of an octave:

.. code-block:: text

    gain = 2^(G/256 - 4)          G = 1024 is unity gain

For halfband sample ``d[j]``, with ``e = G >> 8`` and ``i = (G >> 3) mod 32``:

.. code-block:: text

    M[i] = round(2^14 * 2^(i/32)),   i = 0..31   (16384 to 32066)
    y[j] = sat16((d[j] * M[i] + 2^(17-e)) >> (18 - e))

so the gain is applied to a resolution of 1/32 of an octave.

The AGC measures its own output in blocks of 32 consecutive samples, counted
from the first sample after a flush. For block b it forms

.. code-block:: text

    S_b   = sum over the block of (y_re^2 + y_im^2)
    L(x)  = 8p + floor(8x / 2^p) - 8,  p = floor(log2 x),  L(0) = 0
    err_b = L(32 * agc_target^2) - L(S_b)
    step  = (16 * err_b) >> agc_step

``L`` is a piecewise-linear base-2 logarithm in eighths, and ``err_b`` is the
power error in eighths of an octave, which is 16 gain codes. The gain of a
block never changes within it. The step of block b is applied two blocks
later:

.. code-block:: text

    G(b + 2) = clamp(G(b + 1) + step_b, 0, 4095)

and the first two blocks after a flush both use the gain in force at the
flush. Because the measurement waits one block, the loop settles fastest at
``agc_step = 2``, where the loop is critically damped and the error falls
by half per block on a steady signal. ``agc_step = 1`` rings, and
``agc_step = 0`` does not settle, so use 2 or more. At 3 and above the time
constant is about 2^agc_step blocks.

``rst_ni`` sets G to 1024. A restart keeps G, so the AGC starts from the old
level after a parameter switch. ``snap_o.agc_gain`` shows G, zero extended.

``agc_settled_o`` tells ``mg_acq`` when the gain has reached a new burst. It
is set from each block b when its step is formed, high when
``|err_b| <= 4`` (half an octave) and low otherwise, and it is low after
``rst_ni`` and after a flush until the first block has been measured. After
silence the gain sits at or near its top, and from G = 4095 the loop takes
about 19 blocks at ``agc_step = 2`` to reach a burst at the target, because
the saturated output limits the error it measures.

A target of 4096 leaves 18 dB of headroom for the peaks of a filtered QPSK
signal at the matched-filter output.

Matched filter
--------------

The matched filter is a root-raised-cosine filter over 8 symbols: 21 taps at
2.4 samples per symbol in the large build and 33 taps at 4 samples per
symbol in the small build. It runs at its input rate:

.. code-block:: text

    mf[j] = sat16((sum over i = 0..T-1 of g[i] * y[j - i] + 2^14) >> 15)

The taps are ``g[i] = round(32768 * p(t_i) / sum p)`` with
``t_i = (i - (T-1)/2) / sps`` in symbols and p the unit root-raised-cosine
pulse, so the DC gain is 1. ``rx_phy_i.rolloff`` selects the roll-off, and
the code 3 acts as 0.5. The taps are symmetric, ``g[i] = g[T-1-i]``.

.. list-table:: Large build, taps g[0] to g[10] (g[10] is the center)
   :header-rows: 1

   * - Roll-off
     - g[0..10]
   * - 0.25
     - 233, 135, -498, -364, 885, 1024, -1315, -2694, 1656, 10080, 14485
   * - 0.35
     - -95, 182, -31, -350, 349, 922, -815, -2573, 1247, 10077, 14944
   * - 0.5
     - -94, -52, 227, -56, -206, 509, -129, -2148, 626, 9925, 15566

.. list-table:: Small build, taps g[0] to g[16] (g[16] is the center)
   :header-rows: 1

   * - Roll-off
     - g[0..16]
   * - 0.25
     - 174, 81, -150, -350, -307, 49, 535, 771, 435, -451, -1395, -1628,
       -526, 1949, 5094, 7727, 8752
   * - 0.35
     - 17, 108, 78, -78, -207, -120, 209, 532, 465, -180, -1101, -1536,
       -690, 1684, 4949, 7793, 8921
   * - 0.5
     - -83, -31, 88, 135, 25, -135, -123, 127, 348, 127, -615, -1286,
       -870, 1286, 4744, 7989, 9318

Each ``mf[j]`` is presented on ``mf_sample_o`` with a pulse on
``mf_valid_o``.

Blanked input
-------------

A half-duplex radio may blank the converter input to exact zeros while its
own transmitter is on. ``blank_o`` is set once 32 converter samples in a row
have been zero on both rails, and it clears with the first accepted sample
that is not. It changes two clocks after the ``adc_valid_i`` of the sample
that sets or clears it. Noise of one LSB RMS or more practically never gives
such a run. The DC stage still sends its rounded estimate through the chain
while the input is blanked, so the stages after it do not see zeros, and
``mg_acq`` takes the flag from here instead. ``mg_acq`` ends every state but
its search at a power block with the flag high, and in the search it holds
its detection floor and lead-in time (see the acquisition chapter). A flush
keeps the count, and ``rst_ni`` clears it.

Restart
-------

A flush clears the NCO phase, the CIC, the halfband and matched-filter delay
lines, the AGC block and its pending step, and drops every sample in flight.
It keeps the DC estimates and the AGC gain G. Sample indices start again at
zero with the first converter sample accepted in a clock after the flush, so
the first CIC output after a flush comes after R new samples and the first
matched-filter output after 2R.

A flush happens in the clock of a ``restart_i`` pulse, and also in any clock
in which ``rx_phy_i.rate_div`` or ``rx_phy_i.rolloff`` differs from the value
in use, so a parameter change can never mix two rates in one filter. A change
of ``chan_freq`` alone does not flush.

Reset
-----

``rst_ni`` clears every register, sets G to 1024 and the DC estimates to
zero. While it is asserted, ``adc_valid_i`` is ignored and both valid outputs
are low. A sample in the first clock after reset is accepted. The rate and
roll-off at ``rx_phy_i`` in that clock are taken without a flush, because
every stage is already empty.

Latency
-------

.. list-table:: Latency in clocks
   :header-rows: 1

   * - Path
     - Clocks
   * - ``adc_valid_i`` to ``cic_valid_o`` at R = 1
     - 11
   * - ``adc_valid_i`` of the last input of a CIC output to ``cic_valid_o``
       at R >= 2
     - 28
   * - ``cic_valid_o`` of the last input of a halfband output to
       ``mf_valid_o``
     - 31 large, 47 small

Structure
---------

Every stage is folded over the clocks between its samples. The mixer uses one
multiplier for its four products, and the sine table is read twice per
sample. The CIC integrators run in a skewed schedule, one stage per clock,
and every CIC adder is split in two halves of at most 24 bits with a
registered carry. The FIR accumulators add the low 17 bits of the products
first and the high bits one clock later with the carry, and the AGC block sum
is split the same way at bit 19. The AGC rounds after a shift by 17 - e that
is clamped to 18 bits, which gives the rounding of ``y[j]`` without a wide
adder.
The halfband and the matched filter are one folded symmetric FIR each: the
delay line is a circular register array, two taps that share a coefficient
are added before the multiply, and the unique taps are shared among 2 tap
slots in the large build and 1 in the small build, each slot with a
multiplier per rail. The AGC uses one multiplier for the gain and one for
the power.

.. list-table:: Multipliers (17 x 16 bits or smaller, two pipeline stages)
   :header-rows: 1

   * - Stage
     - Large
     - Small
   * - Mixer
     - 1
     - 1
   * - Halfband
     - 4
     - 2
   * - AGC
     - 2
     - 2
   * - Matched filter
     - 4
     - 2

Acquisition (mg_acq)
====================

``mg_acq`` finds a burst in the CIC output of ``mg_dfe``, pulls the NCO onto
its carrier and starts the tracking unit. It detects a burst by its in-band
power rising above a tracked noise floor. It then measures the carrier offset
by differential power: two band-edge filters at plus and minus
(1 + roll-off) Rs/2 see equal power only when the spectrum is centered, and
the normalized difference of their output powers steers the frequency
register as a frequency-locked loop (FLL). When the discriminator has
settled, or where no FLL is needed once the AGC has settled, ``mg_acq``
pulses ``trk_start_o``. In its track states it folds the frequency
corrections of ``mg_trk`` into the same register.

The frequency register ``FR`` drives ``freq_offset_o``, which ``mg_dfe`` adds
to the channel frequency. It is in the units of the NCO word (Fs/2^32 at the
converter rate Fs), so an estimate stays valid when the symbol rate changes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``rx_phy_i``
     - in
     - ``rate_div`` (R) and ``rolloff`` select the rate tables and filters
   * - ``cfg_i``
     - in
     - ``detect_ratio``, ``fll_gain``, ``settle_symbols``, ``leadin_symbols``
   * - ``restart_i``
     - in
     - parameter switch, acquire again from the carried frequency
   * - ``cic_valid_i``, ``cic_sample_i``
     - in
     - CIC output of ``mg_dfe``, 4.8 (large) or 8 (small) samples per symbol
   * - ``agc_settled_i``
     - in
     - the AGC of ``mg_dfe`` has settled, level
   * - ``blank_i``
     - in
     - the converter input is blanked (``blank_o`` of ``mg_dfe``), level
   * - ``trk_lock_i``, ``trk_loss_i``
     - in
     - lock level and loss-of-lock pulse of ``mg_trk``
   * - ``marker_lock_i``
     - in
     - marker lock of ``mg_dmp``, level
   * - ``dmp_found_i``
     - in
     - pulse from ``mg_dmp``: its search found a marker
   * - ``trk_freq_valid_i``, ``trk_freq_adj_i``
     - in
     - frequency correction of ``mg_trk``, added to ``FR`` while tracking
   * - ``freq_offset_o``
     - out
     - ``FR``, signed
   * - ``trk_start_o``
     - out
     - one-clock pulse at every hand-off
   * - ``detect_o``
     - out
     - burst detected, updated once per power block
   * - ``state_o``
     - out
     - state, see `States`_

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Format
     - Meaning
     - Suggested
   * - ``detect_ratio``
     - unsigned, 12 fraction bits
     - detection threshold as a ratio of level to floor
     - 5120 (1.25)
   * - ``fll_gain``
     - unsigned, 16 fraction bits
     - FLL step in symbol rates per unit of normalized discriminator
     - 9830 (0.15)
   * - ``settle_symbols``
     - symbols
     - time the discriminator must stay settled before ``trk_start_o``
     - 150
   * - ``leadin_symbols``
     - symbols
     - time without detection before a blind hand-off, 0 turns it and the
       carried hand-off off
     - 1500

Rates and constants
-------------------

R is ``rx_phy_i.rate_div``, with 0 acting as 1 and values above
``RATE_DIV_MAX`` acting as ``RATE_DIV_MAX``, as in ``mg_dfe``. Symbol times are
counted in CIC samples: 24 CIC samples are 5 symbols in the large build and 8
CIC samples are one symbol in the small build.

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
   * - Band-edge taps T
     - 11
     - 17
   * - Hailing divisor ``HAIL_RATE_DIV``
     - 25
     - 4
   * - Pull limit ``LIM`` (1.25 MHz)
     - 44739243
     - 167772160
   * - Search span ``SPAN`` (1 MHz)
     - 35791394
     - 134217728

Two values per rate come from a table. With ``Q = 2^17 / (SPS * R)``, where
SPS is 4.8 or 8, ``SH(R)`` is the smallest shift with
``round(Q * 2^SH) >= 32768`` and ``MANT(R) = round(Q * 2^SH)`` (for example
R = 25 in the large build gives SH = 5 and MANT = 34953). The search step,
close to one symbol rate, is ``STEP = (MANT * 2^15) >> SH``.

Power detector
--------------

Every CIC sample contributes ``p = re^2 + im^2``, and 32 consecutive samples
form a power block with sum P. Blocks are counted from the first sample
after a restart. After each block the detector updates, in this order:

#. The level: the first block after a restart sets ``Ps = P``, and every
   later block sets ``Ps = Ps + ((P - Ps) >> 3)``.
#. The floor, only in the search state: the first block after a restart
   sets ``Nf = P`` and ``n = 1``. Each later block sets ``n = min(n + 1, 256)``
   and then ``Nf = Ps`` if ``Ps < Nf``, or otherwise
   ``Nf = Nf + ((P - Nf) >> min(8, floor(log2 n)))``. The floor therefore
   starts as a running mean and follows the level down at once. A block that
   ends with ``blank_i`` high only sets ``n = min(n + 1, 256)`` and leaves Nf
   as it is, the first block after a restart included.
#. The detection flag: ``detect_o`` is set when ``n >= 8`` and
   ``Ps * 4096 > Nf * detect_ratio``, and cleared otherwise. The comparison
   keeps the 17 most significant bits of the larger of Ps and Nf and drops the
   same number of low bits from both.

The floor stays frozen outside the search state, and a loss of lock keeps
it, so a burst that is still on after a loss is detected again at once. A
blanked input leaves it too. The DC stage of ``mg_dfe`` sends a residue of
about one converter LSB through the chain while the input is blanked, and a
floor that followed it down would lie far below the noise, so that noise
alone would then be taken as a burst until the next restart.

Band-edge discriminator
-----------------------

The prototype of the band-edge filters is

.. code-block:: text

    k_i  = (i - (T-1)/2) * 2 / SPS,             i = 0..T-1
    q_i  = sinc(a k_i - 0.5) + sinc(a k_i + 0.5),   normalized to sum 1
    fe   = (1 + a) / (2 SPS)
    PC_i = round(32768 q_i cos(2 pi fe (i - (T-1)/2)))
    PS_i = round(32768 q_i sin(2 pi fe (i - (T-1)/2)))

with a the roll-off (the code 3 acts as 0.5) and
``sinc(x) = sin(pi x)/(pi x)``. The upper filter has taps ``PC_i + j PS_i``
and the lower filter their conjugates. For a CIC sample x[n], with samples
before the last restart taken as zero and ``c = (T-1)/2``:

.. code-block:: text

    A = sum over i of PC_i * x_re[n-i]       B = sum over i of PS_i * x_im[n-i]
    C = sum over i of PS_i * x_re[n-i]       D = sum over i of PC_i * x_im[n-i]
    up = ((A - B + 2^14) >> 15,  (C + D + 2^14) >> 15)
    lo = ((A + B + 2^14) >> 15,  (D - C + 2^14) >> 15)
    Pu = |up|^2,  Pl = |lo|^2

where each component is clamped to -65536..65535.

The band-edge outputs are computed on every D-th CIC sample (samples D-1,
2D-1 and so on after a restart). D is 1 except at the highest rates:

.. list-table::
   :header-rows: 1

   * - Build
     - D = 8
     - D = 4
     - D = 2
     - D = 1
   * - Large
     - R = 1
     - R = 2
     - R = 3, 4
     - R >= 5
   * - Small
     -
     -
     - R = 1
     - R >= 2

32 band-edge outputs form an FLL block with sums Su of Pu and Sl of Pl. The
first FLL block starts with the first band-edge output after the FLL is
started. At the end of each FLL block in the pull or blind state the
discriminator is

.. code-block:: text

    r = 32768 * (Su - Sl) / (Su + Sl)

computed without a divider. With q the position of the leading one of
``Su + Sl``, m its next 6 bits below and ``Dn = (Su - Sl) >> (q - 15)``
(a left shift when q < 15), ``r = (Dn * RECIP[m]) >> 16`` clamped to
-32767..32767, with ``RECIP[m] = round(65536 / (1 + (m + 0.5)/64))``. r is 0
when ``Su + Sl`` is 0. A positive r means the carrier is above the NCO.

FLL
---

Each FLL block then updates the loop:

.. code-block:: text

    v     = (r * fll_gain) >> (16 + gear)
    FR    = clamp(FR + ((v * MANT(R)) >> SH(R)), E - LIM, E + LIM)
    rs    = rs + ((r - rs) >> 3)

so one unit of normalized discriminator moves the carrier by
``fll_gain / 65536`` symbol rates at gear 0. E is the entry frequency of the
current acquisition. The gear lowers the gain as the loop settles:

* If ``|rs| < 6554`` (0.2), the block counts as settled: the settled time
  grows by 32D CIC samples, and every sixth settled block in a row raises
  the gear by one, up to 4 before ``trk_start_o`` and up to 5 after it.
* Otherwise the settled time and the count of settled blocks return to 0,
  and if ``|rs| >= 13107`` (0.4) the gear returns to 0.

When the settled time first reaches ``settle_symbols`` (at the end of a
block), ``mg_acq`` pulses ``trk_start_o`` and the FLL keeps running until
``mg_dmp`` finds a marker (see `States`_). Starting the FLL clears rs, the
gear, the settled time and the current FLL block.

At Es/N0 of 3 dB with 1 MHz offset at 1 Msym/s and the suggested settings,
the hand-off comes 250 to 500 symbols after the start of the burst. The
residual error is about 0.03 to 0.05 Rs RMS, and single bursts can leave up
to 0.1 Rs, which the tracking loops must pull in.

States
------

The main state machine has ten states, and ``state_o`` gives the group of
the current one, which is what the host reads.

.. list-table::
   :header-rows: 1

   * - ``state_o``
     - Group
     - States
     - FLL
     - ``FR``
   * - 0
     - search
     - search
     - off
     - E, or a search step around E
   * - 1
     - pull
     - pull, pull started
     - on
     - FLL
   * - 2
     - blind
     - blind, blind started
     - on
     - FLL
   * - 3
     - track
     - wait, blind wait, track, blind track
     - off
     - plus ``trk_freq_adj_i`` on each ``trk_freq_valid_i``
   * - 4
     - locate
     - locate
     - off
     - a candidate step around the detection

At or above the hailing rate (R at most ``HAIL_RATE_DIV``) the search stays
on E and waits for ``detect_o``. A detection at the end of a power block
starts the hand-off. If ``leadin_symbols`` is not 0 and no burst has been
detected for that long since the search began, a blind hand-off starts
instead. This covers a signal that was already on when the search began,
which leaves the floor at the signal level. The lead-in time counts only
power blocks that end with ``blank_i`` low, so no blind hand-off starts on a
blanked input.

The hand-off then takes one of two paths:

* With the FLL, the state becomes pull (after a detection) or blind (after
  the lead-in). When the settled time first reaches ``settle_symbols``,
  ``trk_start_o`` pulses and the state becomes pull started or blind
  started. The FLL keeps running there until the first ``dmp_found_i``
  pulse, which moves the state to track with FR held, and no further start
  is sent.
* Without the FLL, the state becomes wait (after a detection) or blind wait
  (after the lead-in), and FR takes E. The wait ends at the 16th power block
  after it began if ``agc_settled_i`` is high at that block or at one of the
  two before it, and otherwise at the first later block where this holds, or
  at the 64th block at most. ``trk_start_o`` then pulses. The state becomes
  track when ``trk_lock_i`` is high or when the wait (not the blind wait)
  still detects the burst at that block, and blind track otherwise.

The hand-off runs without the FLL in two cases. At R = 1 in the large build
the widest raw offset is within the tolerance of the marker search, which
the unit takes as ``20 SPAN <= STEP``. And once ``trk_lock_i`` has been high
in the track group since reset, the last good frequency G is valid, and
the search at or above the hailing rate hands off without the FLL from E,
which is G after a restart or a loss of lock. The carrier offset between
two fixed modems changes little from burst to burst, so G is usually closer
than a new FLL estimate. G lags the carrier loop, though, because ``mg_trk``
moves its frequency to the NCO by one quantum per 16 symbols at most. A
``leadin_symbols`` of 0 turns the carried hand-off off.

The wait lets the AGC settle on the burst before ``mg_trk`` starts, even
after silence or a blanked input, when the gain starts from its top. The 16
power blocks are about 107 symbols in the large build and 64 in the small
build. One AGC block is two power blocks in both builds. At Es/N0 3 dB a
settled AGC reports a single unsettled block now and then, and the two
earlier power blocks keep such a block from holding the start back.

A start can be made on noise, or on the ramp of a burst while the AGC is
still settled on the noise before it, so a later detection can start the
hand-off again. The unit counts the power blocks in a row without detection
in the pull, blind, wait and track states, from the last start of the FLL,
of a wait or of ``mg_trk``. The count holds once it reaches three
(``GAP_BLOCKS``). A detection at any later power block while neither
``marker_lock_i`` nor ``trk_lock_i`` is high is a new detection, unless the
run of ``mg_trk`` begun at the last start (in the pull started, blind
started, track and blind track states) has seen either lock since that
start. Such a run follows a burst, and a loss of that burst is left to the
loss of lock below; the waits have no run of their own and keep the rule. A shorter drop-out is taken as a
detection that flickers within one burst at low Es/N0, and it changes
nothing. A new detection starts the FLL again in the pull state or, without
the FLL, the wait again with FR at E, and ``mg_trk`` is started again at the
end. In the blind started, blind wait and blind track states every
detection does the same while neither lock is high, and in the blind state
every detection does, because a blind hand-off may have run on noise. A lock
holds this off, because the framer or the carrier loop then already follows
a burst. A burst that follows a detection on noise therefore gets a start of
its own, with the AGC settled on it where the hand-off waits, unless the
detection on noise runs into the burst without a gap of three power blocks.

Markers found before the start of the current pull count when ``mg_trk``
still runs from an earlier start on a detected burst (for example before a
dropout), and pull or blind then move to track at once. They are ignored
when that start was blind (into blind started or blind track), or when a new
detection began the hand-off again from pull started or a track state,
because the loops then adapted to noise.

In the pull and pull started states, eight power blocks in a row without
detection end the pull: FR returns to the frequency of the current search
step, the state returns to search and the next hand-off starts ``mg_trk``
again.

The exits of each state are listed below in their order of priority. A
restart, a loss of lock in a track state, and a blanked input in any state
but search, come before all of them (see `Re-entry`_). Any other event keeps
the state.

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Next state, action
   * - search, at or above the hailing rate, at a power block
     - a detection, or the lead-in over (``leadin_symbols`` not 0,
       ``blank_i`` low)
     - without the FLL: wait (detection) or blind wait, FR takes E.
       Otherwise pull (detection) or blind, the FLL starts.
   * - search, below the hailing rate, at a power block
     - a detection
     - locate
   * -
     - no detection
     - search, and the dwell of the current step advances
   * - locate
     - ``mg_acq_step`` has chosen the candidate
     - pull, the FLL starts
   * - pull started, blind started
     - ``dmp_found_i``
     - track, FR holds
   * - pull, blind
     - ``dmp_found_i`` while ``mg_trk`` runs from a start on a detected burst
     - track, FR holds
   * - blind, at a power block
     - a detection
     - pull, the FLL starts again
   * - blind started, at a power block
     - a detection without ``marker_lock_i`` or ``trk_lock_i``
     - pull, the FLL starts again
   * -
     - a detection with ``marker_lock_i`` or ``trk_lock_i``
     - pull started
   * - pull, pull started, at a power block
     - a new detection
     - pull, the FLL starts again
   * -
     - the eighth block in a row without detection
     - search, FR takes the current search step
   * - pull, blind, at the end of an FLL block
     - the settled time reaches ``settle_symbols``
     - pull started or blind started, ``trk_start_o`` pulses
   * - wait, blind wait, at a power block
     - a new detection (wait), or a detection without ``marker_lock_i`` or
       ``trk_lock_i`` (blind wait)
     - wait, the count of blocks starts again, FR takes E
   * -
     - the 16th block or later with ``agc_settled_i`` at it or at one of the
       two before it, or the 64th block
     - ``trk_start_o`` pulses. Track with ``trk_lock_i``, or in the wait with
       a detection at that block, otherwise blind track.
   * - blind wait
     - ``trk_lock_i``
     - wait
   * - track, blind track, at a power block
     - a new detection (track), or a detection without ``marker_lock_i`` or
       ``trk_lock_i`` (blind track)
     - without the FLL: wait, FR takes E. Otherwise pull, the FLL starts.
   * -
     - 2,048 symbols without ``trk_lock_i`` or ``marker_lock_i``
     - pull with the FLL when the burst is detected, otherwise search with
       FR at E
   * -
     - 4,096 symbols without ``trk_lock_i``
     - with G valid: track, FR takes G and ``trk_start_o`` pulses. Otherwise
       as at 2,048 symbols.
   * - blind track
     - ``trk_lock_i``
     - track

The lead-in time counts from the entry to the search state. Both hand-off
bounds count from the entry to a track state, from the last ``trk_start_o``
and from the last ``trk_lock_i``, and the bound of 2,048 symbols also from
the last ``marker_lock_i``. All three are counted in power blocks of 32 CIC
samples and compared at the end of each block, so a bound ends at the first
power block by which its time has passed.

The two bounds keep a hand-off to noise, or a loop that never locks, from
holding the receiver in the track state for good. If neither ``trk_lock_i``
nor ``marker_lock_i`` has been high for 2,048 symbols (two windows of the
default lock detector), the FLL starts in the pull state when the burst is
detected at the end of a power block, and otherwise the search starts again
at E. Marker lock holds this bound off, because the framer may follow the
burst before the lock detector confirms it. It holds it off for four
windows at most. If ``trk_lock_i`` has not been high for 4,096 symbols
(four windows of the default lock detector), tracking starts again from G
even while ``marker_lock_i`` is high: FR takes G and ``trk_start_o`` pulses,
which resets the loops of ``mg_trk`` and returns the framer to its search,
so marker lock drops with it. The bound counts again from that start.
Without a valid G the hand-off ends as at 2,048 symbols instead, because G
is then the channel frequency and the hand-off itself was the best estimate
there was. Such a hand-off is seen when the carrier loop is loaded far off
the carrier while the marker search, whose frequency bins reach further,
still finds markers now and then (``make test T=phy_rx_carrier_bound``,
2.2 MHz at 25 Msym/s).

Below the hailing rate the FLL cannot pull in 1 MHz, so the search steps FR
through ``E``, ``E + STEP``, ``E - STEP``, ``E + 2 STEP``, ``E - 2 STEP``
and so on, while the step stays within ``SPAN``, and then starts again at
E. FR moves to the next step after 12 power blocks without detection. No
blind hand-off is made there.

A detection there does not start the FLL at once. The power detector sees
the whole CIC band, which reaches 2.4 Rs (large build) or 4 Rs (small build)
to either side of the NCO, while the band-edge discriminator pulls in only
about 1 Rs and settles falsely on a carrier further out. The state becomes
locate, and the candidates ``S - K STEP`` to ``S + K STEP`` around the
current step S are measured in turn, from the lowest, with K = 3 in the large
build and 4 in the small build. A candidate further than ``SPAN`` from E is
passed over. For each candidate FR takes its frequency, the next two FLL
blocks are skipped, and the two after them are scored by the sum of their
``64 q + m``, with q and m of ``Su + Sl`` as in the discriminator. Then FR
takes the candidate with the highest score (the first one on a tie, and S
when no score is above 0), and the FLL starts in the pull state. The
band-edge power is high only while the carrier is within about 1 Rs of the
NCO, so the FLL starts within its pull-in range.

In the track group FR follows the corrections of ``mg_trk``, saturating at
the 32-bit range, and every clock with ``trk_lock_i`` high copies FR into
the last good frequency G.

Re-entry
--------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - ``trk_loss_i`` in the track or blind track state
     - E and FR take G. While the burst is still detected at or above the
       hailing rate, the state becomes track and ``trk_start_o`` pulses at
       once, so the carrier loop is loaded again from the next marker.
       Otherwise the search starts again at step 0. The power blocks, level
       and floor continue.
   * - ``restart_i``, or a change of ``rate_div`` or ``rolloff``
     - E and FR take G, the search starts again at step 0. The power
       blocks, level, floor, band-edge delay line and sample counts start
       again.
   * - a power block with ``blank_i`` high, in any state but search
     - E and FR take G, the search starts again at step 0, also while the
       level is still detected. The power blocks, level and floor continue.
   * - ``rst_ni``
     - every register clears, G, E and FR are 0

``trk_loss_i`` in any other state is ignored, the wait states included,
because a wait ends in a start anyway. Outside the track group the
corrections of ``mg_trk`` are ignored too. The rate and roll-off in the
first clock after reset are taken without a restart.

A blanked input ends every state but the search, because the lock detector
of ``mg_trk`` counts the zeros and the DC residue of a blanked input as good
symbols and stays high. Held in the track state, the receiver would ignore
the detection of the peer's next lead-in until the detector dropped, two to
three windows of the default detector after the blank. In the search the
blanked blocks leave the floor and the lead-in time as they are, so the
peer's next burst is detected against the floor of the noise before the
blank. Below the hailing rate the search steps go on. The level takes some
blocks to fall at the start of a blank, and a detection in that time can
still start a hand-off, which the next blanked block ends before any start.

Structure
---------

One multiplier forms the sample powers, two run the band-edge filters (the
sine part of the taps is odd and the cosine part even, so each pair of taps
needs four products) and then square their outputs, one scales the
detection threshold and one forms the discriminator and the FLL step. All
five are 18 x 18 bits or smaller with two pipeline stages. A band-edge
output takes 19 clocks in the large build and 25 in the small build.

No adder is wider than 32 bits. The power sums, the level and the floor are
formed in a low half of 19 bits and a high half that follows one clock later
with the registered carry. The band-edge accumulators are split at bit 14,
the rounding point of the outputs, and the sums Su and Sl and the sum and
difference in the FLL at bit 20. The FLL also gives its leading-one search
and its normalizing shift a clock each, and registers the operands of its
multiplier. These steps add some clocks to the detector and the FLL, which
act once per block of 32 samples or outputs.

FR is never written from a sum formed in the same clock. The bounds of an
FLL step (E plus and minus the limit) and the room between them and FR are
formed in halves a clock ahead. The FLL is done 17 clocks after the
band-edge unit completes an FLL block, and FR takes the step in the next
clock. The FLL marks its step ready a clock before it is done, and FR plus
the step and the comparisons of the step with that room are registered
then. The high half of that sum is formed for both carries of the low half,
which picks one. A search step reaches FR two clocks after the dwell ends,
and the locate state waits one clock after each move of its candidate before
it reads the sums formed from it.

``mg_acq_step`` holds the search step, the dwell count and the candidates of
the locate state, with a state for each of these steps: dwell, step wait and
step apply for the search, then rewind, move, measure and end for the
locate state, each move followed by a wait state. It hands the main machine
a write of FR and, at the end of the locate state, a pulse that starts the
FLL. A restart or a loss of lock returns it to step 0.

Acquisition at low Es/N0
------------------------

At Es/N0 3 dB the band-edge FLL gives a coarse estimate only. Its residual
must stay within the tolerance of the marker search of ``mg_dmp`` (about 0.06
Rs), and the fine frequency and phase come from data-aided estimates in
``mg_dmp`` and ``mg_trk``. The hand-off is built around that.

Where the FLL runs, ``mg_trk`` starts once the FLL has settled, and the FLL
keeps running until the first marker, so markers found during the pull
count. After the start the gear goes up to 5 instead of 4, which halves the
last steps. A step of the FLL within the 32 symbols of a marker moves the
carrier under the data-aided estimate of ``mg_dmp``. At gear 5 that estimate
spreads 0.0035 Rs at 1 Msym/s, against 0.0019 Rs at 25 Msym/s where no FLL
runs, and the FLL still closes in after the start.

At R = 1 in the large build, 1 MHz is 0.04 Rs, so no FLL is needed. Tracking
then waits for the AGC instead, because the equalizer of ``mg_trk``, started
while the AGC still ramps, can converge by CMA to a mixture of I and Q in
BPSK.

For Es/N0 3 dB you program two fields differently from the suggested values
above. ``settle_symbols`` is 300, so that the FLL averages longer before
``mg_trk`` starts. ``detect_ratio`` is 4710 (1.15). At 1.25 the level of a 3
dB burst over a floor that has averaged only a few hundred symbols of noise
crosses the threshold late or not at all, and many bursts then wait for the
blind pull. The price is a higher rate of false detections on noise alone
(10.4% of power blocks in the model). Where the FLL runs, each of them starts
a pull, which ends at the first eight power blocks in a row without
detection. Where it does not, each leads to a wait and a start. A start on
noise whose detection has gone by the end of the wait is blind, and the next
detection without a lock begins the wait again. A start whose detection
lasted to the end of the wait is ended by the next new detection, or else by
the bound of 2,048 symbols.

The idle-block payload (see the on-air format) keeps the discriminator
unbiased on a lead-in. Measured with the model of the current RTL (commit
``b06b312``, ``make phy-model``), 200 bursts at Es/N0 3 dB, QPSK, 1 MHz and
200 ppm, the carrier error at the hand-off is as follows.

.. list-table::
   :header-rows: 1

   * - Rate
     - Mean
     - Standard deviation
     - Within ±0.05 Rs
   * - 1 Msym/s (R = 25), when the FLL ends
     - +0.0038 Rs
     - 0.0169 Rs
     - 200 of 200
   * - 25 Msym/s (R = 1), no FLL
     - +0.040 Rs (the raw offset)
     - 0
     - 200 of 200

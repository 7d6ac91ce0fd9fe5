Known issues
============

Each entry is a test that fails, a target that is not met or not yet
measured, or a feature that is not built yet. Failing tests named here stay in
the suite and are listed in ``KNOWN_FAILING``, so ``make test`` runs them and
reports them without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``acq_search_large``
     - The stepped frequency search below the hailing rate does not work yet. At 0.25 Msym/s with +0.9 MHz the frequency loop reports settled on the weak tail of its discriminator and hands off 1.75 Rs off. At 0.125 Msym/s the 160-symbol dwell per step is too slow to finish within the test.
   * - ``phy_rx_qpsk_1m``, ``phy_rx_bpsk_1m``
     - The receive chain at 1 Msym/s decodes every block, but the ``info_overrun`` assertion of ``mg_dmp`` fails once per idle block of the lead-in (first at about 1,580 symbols into the burst for BPSK). At 25 Msym/s it does not fire.

Timing
------

Nothing has been synthesized against the 480 MHz clock yet, so no unit's
timing is measured. Paths that are known not to follow the rule that adders
wider than about 32 bits are split:

* ``mg_acq``: the 37 to 41-bit level, floor, band-edge and discriminator sums finish in one clock.
* ``mg_dfe``: the AGC's 37-bit block sum and the 34-bit FIR accumulator.
* ``mg_trk``: a 37-bit add, compare and saturate in the timing loop, and a three-operand 32-bit add with a clamp in the carrier loop.
* ``mg_dmp``: two 48-bit leading-one searches and a 48-bit barrel shift in the Es/N0 estimator, and a 35-bit round and shift in the LLR stage.

Targets not yet measured
------------------------

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2.
* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm.
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock.
* Carrier pull-in over the full ±1 MHz and tracking of ±200 ppm through the whole receive chain; the units meet them only in their own tests.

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
   * - ``link_arq``
     - ``mg_arq`` delivers many accepted frames from ``OWN_RX_ASSEMBLY`` and frees them there, without the move to ``OWN_RX_DELIVERY`` that the link chapter states, so the scrub never reads them while they wait.
   * - ``link_arq_hold``
     - With its window full after a go-back to a frame that is lost again, ``mg_arq``'s sender timer never expires, although frames are unacknowledged and no go-back is pending. The peer's flagged PLCWs are ignored as held, so the session stalls. Seed 5 of ``tb_mg_arq`` shows it.
   * - ``top_large_registers``, ``top_small_registers``, ``top_large_session``, ``top_small_session``, ``top_large_hail_reply``, ``top_large_reset``, ``top_large_dma_error``, ``top_large_random_init``
     - ``mg_modem`` does not elaborate yet, because ``mg_arq`` and ``mg_mac`` are not in RTL.

Timing
------

Units have been synthesized only one at a time (``make synth-unit``), not as
the whole design, so the timing of the top against the 480 MHz clock is not
measured yet.

Targets not yet measured
------------------------

* Implementation loss within 0.5 dB of the floating-point model at FER 1e-2.
* Acquisition within 1,500 symbols in 95% of 200 bursts at Es/N0 3 dB with 1 MHz and 200 ppm.
* Recovery of SEQ delivery within four sender timeouts after a forced loss of lock.
* Carrier pull-in over the full ±1 MHz and tracking of ±200 ppm through the whole receive chain; the units meet them only in their own tests.

Link layer not yet built
------------------------

* ``mg_mac`` does not renegotiate symbol rate or modulation when the code rate has stayed at its lowest or highest. Proposals come only from the programmed parameters and the steps after a failed switch.
* The frame tables of ``mg_arq`` (SEQ frames held, frames waiting for delivery, EXP queues, pending buffer transfers) are plain flip-flops. Only the protocol state of ``mg_arq`` and ``mg_mac`` is triplicated.
* Bursts, turns and lead-ins of ``mg_mac`` have run only against the channel model of its unit test, not against ``mg_tx`` and ``mg_acq``.

#!/usr/bin/env python3
# Self-tests of the physical-layer model
import itertools
import sys
from multiprocessing import Pool

import numpy as np

from mgphy import onair
from mgphy.acquisition import POWER_BLOCK, Acquisition
from mgphy.scenario import Scenario

RATES = [onair.UNCODED, onair.RATE_1_2, onair.RATE_2_3, onair.RATE_4_5]
RATIO_ENDS = {"large": (1, 200), "small": (1, 32)}
HAILING = {"large": 25, "small": 4}

# An all-zero converter stream before the burst winds the AGC up to full gain and
# saturates the matched filter when the burst starts, so the loopbacks keep a noise floor
# as every receiver input has.
ESN0 = 30.0


def run(case):
    """One burst, in which every data block must decode to the sent bits, except as many
    as the case allows."""
    name, options = case
    options = dict(options)
    allowed = options.pop("allowed_errors", 0)
    expect_loss = options.pop("expect_loss", False)
    settings = dict(esn0_db=ESN0, data_blocks=len(RATES), rate=RATES)
    settings.update(options)
    scenario = Scenario(**settings)
    result = scenario.evaluate(scenario.receive(scenario.transmit()))
    good = result["errors"] <= allowed and result["lock_symbols"] is not None
    if expect_loss:
        good &= any(e[0] == "loss" for e in scenario.events)
    return name, good, result


def cases():
    # loopback at both ends of the rate range, every modulation and code rate
    for build, modulation in itertools.product(("large", "small"), onair.MODULATIONS):
        for ratio in RATIO_ENDS[build]:
            yield (f"loopback {build} R={ratio} {modulation}",
                   dict(build=build, ratio=ratio, modulation=modulation, seed=ratio))

    # carrier offset of 1 MHz either way at the hailing rate
    for build, modulation, offset in itertools.product(("large", "small"), ("bpsk", "qpsk"),
                                                       (1.0e6, -1.0e6)):
        yield (f"offset {build} {offset / 1e6:+.0f} MHz {modulation}",
               dict(build=build, ratio=HAILING[build], modulation=modulation, cfo_hz=offset,
                    seed=3))


def dropout_cases():
    # dropouts in mid-stream at Es/N0 6 dB: 3,000 symbols end the carrier lock, so the
    # receiver re-enters from the last good frequency and loads the carrier loop from the
    # next marker, and 1,200 symbols cost the framer its marker but not the carrier lock
    for ratio, symbols, allowed, loss in ((1, 3000, 4, True), (25, 3000, 4, True),
                                          (25, 1200, 2, False)):
        sps = 4.8 * ratio
        start = int((256 + 1824 + 4000) * sps)
        yield (f"dropout of {symbols} symbols large R={ratio} qpsk",
               dict(build="large", ratio=ratio, modulation="qpsk", rate=[onair.RATE_1_2],
                    data_blocks=12, esn0_db=6.0, cfo_hz=1.0e6, ppm=200.0, seed=5,
                    dropouts=[(start, int(symbols * sps))], allowed_errors=allowed,
                    expect_loss=loss))


def wait_gap_case():
    """A detection after a gap of three power blocks inside the wait begins the wait again.
    A spike is detected at block 40 and decays, eight quiet blocks follow, and the burst
    is first detected at block 55, so the hand-off must begin again there."""
    acquisition = Acquisition("large", 1, leadin_symbols=0)
    levels = [1.0] * 40 + [3.0] + [1.0] * 14 + [2.0] * 80
    rng = np.random.default_rng(1)
    for block, level in enumerate(levels):
        acquisition.block(level * np.exp(2j * np.pi * rng.random(POWER_BLOCK)), block, False)
    handoffs = [event[1] for event in acquisition.events if event[0] == "handoff"]
    return "detection after a gap in the wait", handoffs == [40, 55], handoffs


def main():
    passed = failed = 0

    # hand-off rule of the acquisition model alone
    name, good, handoffs = wait_gap_case()
    print(f"{'pass' if good else 'FAIL'}: {name}: hand-offs at blocks {handoffs}, expected [40, 55]",
          flush=True)
    passed += good
    failed += not good

    print(f"model self-test: loopbacks at Es/N0 {ESN0:.0f} dB, dropouts at 6 dB", flush=True)
    with Pool(3) as pool:
        for name, good, result in pool.imap(run, list(cases()) + list(dropout_cases())):
            lock = result["lock_symbols"]
            lock_text = "no marker lock" if lock is None else f"marker lock at {lock:.0f} symbols"
            print(f"{'pass' if good else 'FAIL'}: {name}: {result['blocks'] - result['errors']} of "
                  f"{result['blocks']} blocks, {lock_text}", flush=True)
            passed += good
            failed += not good
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

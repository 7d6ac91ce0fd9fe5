# Burst detection and band-edge frequency-locked loop
import numpy as np

SEARCH, PULL, BLIND, TRACK, LOCATE = 0, 1, 2, 3, 4

# band-edge taps, hailing divisor, pull limit and search span in NCO units, and the
# candidates measured to each side of a detection below the hailing rate
BUILD_CONSTANTS = {
    "large": dict(taps=11, hail=25, limit=44739243, span=35791394, sps=4.8, candidates=3),
    "small": dict(taps=17, hail=4, limit=167772160, span=134217728, sps=8.0, candidates=4),
}
POWER_BLOCK = 32
FLL_BLOCK = 32
SETTLED = 0.2
UNSETTLED = 0.4
GEAR_MAX = 4
# gear limit once tracking has started, so the FLL averages longer and its steps stay
# small against the data-aided estimate over a marker
GEAR_TRACKING = 5
PULL_MISSES = 8
SEARCH_DWELL = 12
LOCATE_SKIP = 2
LOCATE_SCORED = 2
# widest raw offset, in symbol rates, at which tracking starts at detection
EARLY_LIMIT = 0.05
# power blocks of the wait before a start without the FLL: at least EARLY_WAIT, then until
# the AGC has reported a settled block at that power block or one of the two before it,
# WAIT_LIMIT at most
EARLY_WAIT = 16
WAIT_LIMIT = 64
# power blocks in a row without detection that make a gap before a new burst
GAP_BLOCKS = 3


def band_edge_decimation(build, ratio):
    if build == "small":
        return 2 if ratio == 1 else 1
    return {1: 8, 2: 4, 3: 2, 4: 2}.get(ratio, 1)


def band_edge_taps(rolloff, taps, sps):
    """Upper band-edge filter, whose conjugate is the lower one."""
    centre = (taps - 1) / 2
    offset = np.arange(taps) - centre
    k = offset * 2 / sps
    prototype = np.sinc(rolloff * k - 0.5) + np.sinc(rolloff * k + 0.5)
    prototype /= np.sum(prototype)
    edge = (1 + rolloff) / (2 * sps)
    return prototype * np.exp(2j * np.pi * edge * offset)


class Acquisition:
    def __init__(self, build="large", ratio=1, rolloff=0.35, detect_ratio=4710 / 4096,
                 fll_gain=0.15, settle_symbols=300, leadin_symbols=1500,
                 tracking_gear=GEAR_TRACKING, trace=False):
        constants = BUILD_CONSTANTS[build]
        self.ratio = ratio
        self.sps = constants["sps"]
        self.limit = constants["limit"]
        self.below_hailing = ratio > constants["hail"]
        self.decimation = band_edge_decimation(build, ratio)
        self.upper = band_edge_taps(rolloff, constants["taps"], self.sps)
        self.lower = np.conj(self.upper)
        self.detect_ratio = detect_ratio
        self.fll_gain = fll_gain
        self.tracking_gear = tracking_gear
        self.settle_samples = settle_symbols * self.sps
        self.leadin_samples = leadin_symbols * self.sps

        # one symbol rate in NCO units, and the search offsets around E
        self.symbol_rate = 2.0 ** 32 / (self.sps * ratio)
        offsets = [0.0]
        m = 1
        while m * self.symbol_rate <= constants["span"]:
            offsets += [m * self.symbol_rate, -m * self.symbol_rate]
            m += 1
        self.search_offsets = offsets if self.below_hailing else [0.0]
        self.span = constants["span"]
        self.candidates = constants["candidates"]
        self.early = not self.below_hailing and self.span <= EARLY_LIMIT * self.symbol_rate

        self.good = 0.0
        self.run_detected = False
        self.marker_lock = False
        self.settled_recent = [False, False]
        self.events = []
        self.trace = [] if trace else None
        self.restart()

    def restart(self):
        """Parameter switch: acquire again from the last good frequency."""
        self.level = 0.0
        self.floor = 0.0
        self.blocks = 0
        self.floor_count = 0
        self.detect = False
        self.edge_history = np.zeros(len(self.upper) - 1, dtype=np.complex128)
        self.edge_count = 0
        self.enter_search()

    def enter_search(self):
        self.entry = self.good
        self.frequency = self.good
        self.state = SEARCH
        self.step_index = 0
        self.dwell = 0
        self.search_samples = 0
        self.misses = 0
        self.blind_handoff = False
        self.lock_seen = False
        self.tracking = False
        self.start_request = False
        self.waiting = False
        self.wait_blocks = 0
        self.quiet = 0
        self.run_locked = False

    def start_fll(self, state):
        self.state = state
        self.quiet = 0
        self.run_locked = False
        self.began = True
        self.smoothed = 0.0
        self.gear = 0
        self.settled_samples = 0
        self.settled_blocks = 0
        self.fll_outputs = 0
        self.fll_upper = 0.0
        self.fll_lower = 0.0
        self.misses = 0

    def block(self, cic, sample, agc_settled):
        """One power block of 32 CIC samples and the AGC report at its end, True when
        tracking must (re)start."""
        self.band_edge(cic, sample)
        self.power(cic)
        agc_ready = agc_settled or any(self.settled_recent)
        self.settled_recent = [agc_settled, self.settled_recent[0]]
        self.transitions(sample, agc_ready)
        start, self.start_request = self.start_request, False
        return start

    def request_start(self, sample):
        self.start_request = True
        self.quiet = 0
        self.run_locked = False
        self.began = True
        self.tracking = True
        self.run_detected = not (self.blind_handoff and not self.lock_seen)
        self.events.append(("start", sample, self.frequency))

    def band_edge(self, cic, sample):
        line = np.concatenate([self.edge_history, cic])
        self.edge_history = line[len(cic):]
        first = (self.decimation - 1 - self.edge_count) % self.decimation
        self.edge_count = (self.edge_count + len(cic)) % self.decimation
        if self.state not in (PULL, BLIND, LOCATE):
            return False

        # filter on samples D-1, 2D-1 and so on after the restart
        upper = np.convolve(line, self.upper, "valid")
        lower = np.convolve(line, self.lower, "valid")
        handoff = False
        for up, low in zip(upper[first::self.decimation], lower[first::self.decimation]):
            self.fll_upper += up.real ** 2 + up.imag ** 2
            self.fll_lower += low.real ** 2 + low.imag ** 2
            self.fll_outputs += 1
            if self.fll_outputs < FLL_BLOCK:
                continue
            if self.state == LOCATE:
                self.locate_update(sample)
            else:
                handoff = self.fll_update(sample) or handoff
        return handoff

    def start_locate(self):
        """Measure the band-edge power at the steps around a detection below the hailing rate."""
        centre = self.search_offsets[self.step_index]
        self.locate_offsets = [centre + k * self.symbol_rate
                               for k in range(-self.candidates, self.candidates + 1)
                               if abs(centre + k * self.symbol_rate) <= self.span]
        self.locate_scores = []
        self.locate_centre = centre
        self.state = LOCATE
        self.next_candidate()

    def next_candidate(self):
        self.frequency = self.entry + self.locate_offsets[len(self.locate_scores)]
        self.locate_blocks = 0
        self.locate_score = 0.0
        self.fll_outputs = 0
        self.fll_upper = 0.0
        self.fll_lower = 0.0

    def locate_update(self, sample):
        total = self.fll_upper + self.fll_lower
        self.fll_outputs = 0
        self.fll_upper = 0.0
        self.fll_lower = 0.0
        self.locate_blocks += 1
        if self.locate_blocks <= LOCATE_SKIP:
            return

        # score by the band-edge power in 1/64 octave, the first best on a tie
        self.locate_score += 64 * np.log2(total) if total >= 1 else 0.0
        if self.locate_blocks < LOCATE_SKIP + LOCATE_SCORED:
            return
        self.locate_scores.append(self.locate_score)
        if len(self.locate_scores) < len(self.locate_offsets):
            self.next_candidate()
            return
        best = int(np.argmax(self.locate_scores))
        chosen = self.locate_offsets[best] if self.locate_scores[best] > 0 else self.locate_centre
        self.frequency = self.entry + chosen
        self.events.append(("located", sample, self.frequency))
        self.start_fll(PULL)

    def fll_update(self, sample):
        total = self.fll_upper + self.fll_lower
        r = (self.fll_upper - self.fll_lower) / total if total > 0 else 0.0
        self.fll_outputs = 0
        self.fll_upper = 0.0
        self.fll_lower = 0.0

        # steer FR and lower the gear as the loop settles
        step = r * self.fll_gain / 2 ** self.gear * self.symbol_rate
        self.frequency = min(max(self.frequency + step, self.entry - self.limit),
                             self.entry + self.limit)
        self.smoothed += (r - self.smoothed) / 8
        if abs(self.smoothed) < SETTLED:
            self.settled_samples += FLL_BLOCK * self.decimation
            self.settled_blocks += 1
            if self.settled_blocks % 6 == 0:
                self.gear = min(self.gear + 1, self.tracking_gear if self.tracking else GEAR_MAX)
        else:
            self.settled_samples = 0
            self.settled_blocks = 0
            if abs(self.smoothed) >= UNSETTLED:
                self.gear = 0

        # start tracking once settled long enough, and keep pulling until the search finds
        # a marker
        if self.settled_samples >= self.settle_samples and not self.tracking:
            self.blind_handoff = self.state == BLIND
            self.lock_seen = False
            self.events.append(("handoff", sample, self.frequency))
            self.request_start(sample)
            return True
        return False

    def power(self, cic):
        total = float(np.sum(cic.real ** 2 + cic.imag ** 2))
        self.blocks += 1
        if self.blocks == 1:
            self.level = total
        else:
            self.level += (total - self.level) / 8
        if self.state == SEARCH:
            if self.floor_count == 0:
                self.floor = total
                self.floor_count = 1
            else:
                self.floor_count = min(self.floor_count + 1, 256)
                if self.level < self.floor:
                    self.floor = self.level
                else:
                    shift = min(8, int(np.floor(np.log2(self.floor_count))))
                    self.floor += (total - self.floor) / 2 ** shift
        self.detect = self.floor_count >= 8 and self.level > self.floor * self.detect_ratio

    def transitions(self, sample, agc_ready):
        # a detection after a gap of GAP_BLOCKS power blocks without one, with neither
        # lock, is a new burst, and the hand-off begins again from it, unless the run
        # of tracking has locked since its start (the waits have no run of their own)
        unlocked = not self.lock_seen and not self.marker_lock
        gap = self.quiet == GAP_BLOCKS
        again = self.detect and gap and unlocked and not self.run_locked
        if self.running() and (self.lock_seen or self.marker_lock):
            self.run_locked = True
        state = self.state
        blind_again = self.state == TRACK and self.blind_handoff and unlocked and self.detect
        self.began = False
        self.hand_off(sample, agc_ready, again, unlocked)

        # count power blocks in a row without detection since the last start of the
        # wait, the FLL or tracking, and hold the count at a gap
        if self.state in (SEARCH, LOCATE):
            self.quiet = 0
        elif state in (PULL, BLIND, TRACK) and not self.began and not gap:
            self.quiet = 0 if self.detect else self.quiet + 1
        if not self.running():
            self.run_locked = False

        # keep the state of every power block and the rule that began a hand-off again
        if self.trace is not None:
            self.trace.append({
                "sample": sample, "before": state, "state": self.state, "waiting": self.waiting,
                "tracking": self.tracking, "detect": self.detect, "level": self.level,
                "floor": self.floor, "quiet": self.quiet,
                "gap": gap, "again": again and state in (PULL, TRACK),
                "blind_again": blind_again, "blind": self.blind_handoff,
                "lock_seen": self.lock_seen, "marker_lock": self.marker_lock,
                "run_locked": self.run_locked, "frequency": self.frequency})

    def running(self):
        """Tracking runs from a start of this hand-off (not in a wait)."""
        return (self.state == TRACK and not self.waiting
                or self.state in (PULL, BLIND) and self.tracking)

    def hand_off(self, sample, agc_ready, again, unlocked):
        if self.state == SEARCH:
            self.search_samples += POWER_BLOCK
            if self.detect:
                self.events.append(("detect", sample, self.frequency))
                if self.below_hailing:
                    self.start_locate()
                elif self.early:
                    self.start_early(sample, blind=False)
                else:
                    self.start_fll(PULL)
            elif self.below_hailing:
                self.dwell += 1
                if self.dwell >= SEARCH_DWELL:
                    self.dwell = 0
                    self.step_index = (self.step_index + 1) % len(self.search_offsets)
                    self.frequency = self.entry + self.search_offsets[self.step_index]
            elif self.leadin_samples and self.search_samples >= self.leadin_samples:
                self.events.append(("blind", sample, self.frequency))
                if self.early:
                    self.start_early(sample, blind=True)
                else:
                    self.start_fll(BLIND)
        elif self.state == PULL and again:
            # the pull, or the start made in it, may have run on noise
            self.events.append(("detect", sample, self.frequency))
            if self.tracking:
                self.run_detected = False
            self.start_fll(PULL)
            self.tracking = False
        elif self.state == PULL:
            self.misses = 0 if self.detect else self.misses + 1
            if self.misses >= PULL_MISSES:
                self.frequency = self.entry + self.search_offsets[self.step_index]
                self.tracking = False
                self.state = SEARCH
                self.dwell = 0
                self.events.append(("pull ended", sample, self.frequency))
        elif self.state == BLIND:
            # a start in the blind state ran on noise, so the pull and its start begin again
            if self.detect:
                self.events.append(("detect", sample, self.frequency))
                self.start_fll(PULL)
                self.tracking = False
        elif self.state == TRACK:
            if self.blind_handoff and unlocked and self.detect or again:
                self.events.append(("detect", sample, self.frequency))
                if self.early:
                    self.start_early(sample, blind=False)
                else:
                    self.start_fll(PULL)
                    self.tracking = False
                    self.run_detected = False
            elif self.waiting:
                self.wait_blocks += 1
                if (self.wait_blocks >= EARLY_WAIT and agc_ready
                        or self.wait_blocks >= WAIT_LIMIT):
                    self.waiting = False
                    # start blind where the detection has gone by the end of the wait
                    if not self.detect and not self.lock_seen:
                        self.blind_handoff = True
                    self.request_start(sample)

    def start_early(self, sample, blind):
        """Track from FR, without the FLL, when the widest raw offset is within the tolerance
        of the marker search. The start waits for the AGC to settle."""
        self.state = TRACK
        self.frequency = self.entry
        self.quiet = 0
        self.run_locked = False
        self.began = True
        self.blind_handoff = blind
        self.lock_seen = False
        self.waiting = True
        self.wait_blocks = 0
        self.events.append(("handoff", sample, self.frequency))

    def adjust(self, amount):
        """Frequency offload of the tracking loop."""
        if self.state == TRACK:
            self.frequency = min(max(self.frequency + amount, -2.0 ** 31), 2.0 ** 31 - 1)

    def lock(self, locked):
        if locked and self.state == TRACK:
            self.good = self.frequency
            self.lock_seen = True

    def freeze(self, sample):
        """A marker found by the search ends the pull: the data-aided estimate takes over.
        Before this pull's own start, the marker counts only when the tracker runs from a
        start that was not blind, because after a blind start its loops adapted to noise."""
        if self.state in (PULL, BLIND) and (self.tracking or self.run_detected):
            self.state = TRACK
            self.blind_handoff = False
            self.lock_seen = False
            self.events.append(("frozen", sample, self.frequency))

    def loss(self, sample):
        """Re-enter from the last good frequency, without the FLL while the burst is detected."""
        if self.state == TRACK:
            self.events.append(("loss", sample, self.good))
            self.enter_search()
            if self.detect and not self.below_hailing:
                self.state = TRACK
                self.request_start(sample)

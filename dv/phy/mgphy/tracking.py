# Timing, equalizer and carrier tracking
import cmath
import math

import numpy as np

SYMBOL_RADIUS = 2896.0
CYCLE = 2.0 ** 32
PHASE_TO_RADIANS = 2 * math.pi / CYCLE

# nominal interpolator step, offload quantum and the amount it removes per unit of R
BUILD_CONSTANTS = {
    "large": dict(step=0x1333333 / 2 ** 24, quantum=2560, removed=12288, threshold=24576),
    "small": dict(step=2.0, quantum=2048, removed=16384, threshold=32768),
}
DEFAULTS = {
    "large": dict(timing_kp=6, timing_ki=8),
    "small": dict(timing_kp=5, timing_ki=7),
}
# The saturation limits of the datapath are kept, because they bound the loops while
# the AGC settles after a burst starts out of silence.
SAMPLE_LIMIT = 32767.0
WIDE_LIMIT = 131071.0
TAP_LIMIT = 8.0
TIMING_INTEGRAL_LIMIT = 2.0 ** 22
TIMING_ADJUST_LIMIT = 2.0 ** 20
CARRIER_FREQUENCY_LIMIT = 2.0 ** 28
OFFLOAD_SPACING = 16
REFINE_LAGS = 64
REFINE_PARTS = 4
REFINE_DELAY = 2

# carrier loop modes: held until a data-aided load, open over known symbols, then
# decision directed
HELD, REFINE, DIRECTED = 0, 1, 2


def clamp(x, limit):
    return -limit if x < -limit else (limit if x > limit else x)


def saturate(z, limit):
    if -limit <= z.real <= limit and -limit <= z.imag <= limit:
        return z
    return complex(clamp(z.real, limit), clamp(z.imag, limit))


def lr_frequency(z, lags):
    """Luise-Reggiannini estimate without lag weights, in cycles per symbol."""
    z = np.asarray(z, dtype=np.complex128)
    n = len(z)
    total = 0j
    for m in range(1, min(lags, n - 1) + 1):
        total += np.sum(z[m:] * np.conj(z[:-m]))
    # the slope of the unweighted sum is its mean lag
    lag = range(1, lags + 1)
    mean_lag = sum(m * (n - m) for m in lag) / sum(n - m for m in lag)
    return float(np.angle(total)) / (2 * np.pi * mean_lag)


def wrap(phase):
    """Phase in 2^-32 cycles to the signed range."""
    return (phase + CYCLE / 2) % CYCLE - CYCLE / 2


class Tracker:
    def __init__(self, build="large", modulation="qpsk", ratio=1, timing_kp=None, timing_ki=None,
                 carrier_kp=3, carrier_ki=10, cma_step=8, lms_step=10, lock_threshold=568,
                 lock_symbols=1024):
        constants = BUILD_CONSTANTS[build]
        self.nominal = constants["step"]
        self.quantum = constants["quantum"]
        self.removed = constants["removed"] * max(ratio, 1)
        self.threshold = max(constants["threshold"] * max(ratio, 1), 2.0 ** 22)
        self.qpsk = modulation in ("qpsk", "dqpsk")
        timing_kp = DEFAULTS[build]["timing_kp"] if timing_kp is None else timing_kp
        timing_ki = DEFAULTS[build]["timing_ki"] if timing_ki is None else timing_ki
        self.timing_kp = 2.0 ** -timing_kp
        self.timing_ki = 2.0 ** -timing_ki
        self.carrier_kp = 2.0 ** (16 - carrier_kp)
        self.carrier_ki = 2.0 ** (16 - carrier_ki)
        self.cma_gain = 2.0 ** -(23 + cma_step)
        self.lms_gain = 2.0 ** -(23 + lms_step)
        self.lock_threshold = lock_threshold
        self.lock_symbols = max(lock_symbols, 1)
        self.slip_limit = 2.0 ** 29 if self.qpsk else 2.0 ** 30
        self.started = False
        self.loads = []
        self.locked = False
        self.symbols = 0
        self.slips = 0

    def start(self):
        """Reset every loop, without reporting a loss when locked."""
        self.started = True
        self.position = 4.0
        self.history = [0j, 0j, 0j, 0j]
        self.strobe = True
        self.window = [0j] * 5
        self.timing_integral = 0.0
        self.adjustment = 0.0
        self.taps = [0j, 0j, 1 + 0j, 0j, 0j]
        self.theta = 0.0
        self.frequency = 0.0
        self.reference = 0.0
        self.good = 0
        self.window_count = 0
        self.below = 0
        self.locked = False
        self.since_offload = 0
        self.mode = HELD
        self.known = None
        self.products = []

    def load(self, frequency, phase, known=None):
        """Carrier loop from a data-aided estimate, from the next symbol on.

        frequency is in cycles per symbol and phase in radians at the next symbol. With
        known symbols the loop stays open over them, and a second estimate over their
        products replaces the first before the loop runs decision directed.
        """
        self.frequency = clamp(frequency * CYCLE, CARRIER_FREQUENCY_LIMIT)
        self.theta = (phase / (2 * math.pi) * CYCLE) % CYCLE
        self.reference = self.theta
        self.good = 0
        self.window_count = 0
        self.below = 0
        self.loads.append((self.symbols, frequency, phase, known is not None))
        if known is not None and len(known):
            self.mode = REFINE
            self.known = list(known)
            self.products = []
        else:
            self.mode = DIRECTED

    def hold(self):
        """Back to the held carrier loop when the framer searches again before lock."""
        if not self.locked:
            self.mode = HELD
            self.theta = 0.0
            self.frequency = 0.0
            self.reference = 0.0
            self.known = None

    def refine(self, z):
        """Collect one product over the known symbols, then load the second estimate
        REFINE_DELAY symbols after the last one."""
        if self.known is not None:
            self.products.append(z * self.known[len(self.products)].conjugate())
            if len(self.products) == len(self.known):
                self.known = None
                self.delay = REFINE_DELAY
            return
        self.delay -= 1
        if self.delay > 0:
            return

        # frequency over the products, phase from the quarter sums turned to the centre
        products = np.array(self.products)
        count = len(products)
        residual = lr_frequency(products, REFINE_LAGS)
        quarters = products.reshape(REFINE_PARTS, -1).sum(axis=1)
        part = count // REFINE_PARTS
        centre = (count - 1) / 2
        middles = np.arange(REFINE_PARTS) * part + (part - 1) / 2
        phase = float(np.angle(np.sum(quarters * np.exp(-2j * np.pi * residual *
                                                        (middles - centre)))))

        # theta already stands at the next symbol, count + REFINE_DELAY after the first
        correction = phase + 2 * np.pi * residual * (count + REFINE_DELAY - centre)
        self.loads.append((self.symbols + 1, residual, correction, False))
        self.frequency = clamp(self.frequency + residual * CYCLE, CARRIER_FREQUENCY_LIMIT)
        self.theta = (self.theta + correction / (2 * math.pi) * CYCLE) % CYCLE
        self.reference = self.theta
        self.mode = DIRECTED

    def run(self, samples, first_index, sink=None):
        """Matched-filter samples from index first_index to symbols, times and events."""
        symbols, times, events = [], [], []
        if not self.started:
            return symbols, times, events
        xm1, x0, x1, x2 = self.history
        position = self.position
        for n, sample in enumerate(samples):
            xm1, x0, x1, x2 = x0, x1, x2, sample
            position -= 1.0
            if position >= 1.0:
                continue

            # cubic Lagrange interpolation between x(0) and x(1)
            mu = position
            c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
            c2 = xm1 / 2 - x0 + x1 / 2
            c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
            y = saturate(((c3 * mu + c2) * mu + c1) * mu + x0, SAMPLE_LIMIT)
            window = self.window
            window.insert(0, y)
            window.pop()
            if self.strobe:
                count = len(events)
                z = self.symbol(events)
                symbols.append(z)
                times.append(first_index + n)
                if sink is not None:
                    sink(z, first_index + n, any(e[0] == "loss" for e in events[count:]))
            self.strobe = not self.strobe
            position += self.nominal + self.adjustment / 2 ** 24
        self.history = [xm1, x0, x1, x2]
        self.position = position
        return symbols, times, events

    def symbol(self, events):
        x = self.window
        taps = self.taps

        # timing loop on the samples before the equalizer
        gardner = ((x[4] - x[2]) * x[3].conjugate()).real
        self.timing_integral = clamp(self.timing_integral + gardner * self.timing_ki,
                                     TIMING_INTEGRAL_LIMIT)
        self.adjustment = clamp(clamp(gardner * self.timing_kp, TIMING_ADJUST_LIMIT)
                                + clamp(self.timing_integral / 256, TIMING_ADJUST_LIMIT),
                                TIMING_ADJUST_LIMIT)

        # equalize, derotate and decide
        y = saturate(taps[0] * x[0] + taps[1] * x[1] + taps[2] * x[2] + taps[3] * x[3]
                     + taps[4] * x[4], WIDE_LIMIT)
        rotor = cmath.exp(1j * self.theta * PHASE_TO_RADIANS)
        z = saturate(y / rotor, SAMPLE_LIMIT)
        if self.qpsk:
            sign_re = 1.0 if z.real >= 0 else -1.0
            sign_im = 1.0 if z.imag >= 0 else -1.0
            decision = complex(2048.0 * sign_re, 2048.0 * sign_im)
            error = sign_re * z.imag - sign_im * z.real
            good = abs(error) <= (abs(z.real) + abs(z.imag)) * 53 / 128
        else:
            sign_re = 1.0 if z.real >= 0 else -1.0
            decision = complex(2896.0 * sign_re, 0.0)
            error = sign_re * z.imag * 181 / 128
            good = abs(z.imag) <= abs(z.real)

        # CMA until lock, decision-directed LMS after
        if self.locked:
            update = saturate((decision - z) * rotor, WIDE_LIMIT) * self.lms_gain
        else:
            modulus = clamp((y * y.conjugate()).real - SYMBOL_RADIUS ** 2, WIDE_LIMIT * 256)
            update = saturate(-y * modulus / 2 ** 23, WIDE_LIMIT) * self.cma_gain
        self.taps = [saturate(w + update * v.conjugate(), TAP_LIMIT) for w, v in zip(taps, x)]

        # carrier loop, open until loaded and over known symbols
        old_frequency = self.frequency
        if self.mode != DIRECTED:
            self.theta = (self.theta + self.frequency) % CYCLE
            self.reference = self.theta
            if self.mode == REFINE:
                self.refine(z)
            self.symbols += 1
            return z
        self.theta = (self.theta + self.frequency + error * self.carrier_kp) % CYCLE
        self.frequency = clamp(self.frequency + error * self.carrier_ki, CARRIER_FREQUENCY_LIMIT)

        # cycle-slip detector
        if self.locked:
            deviation = wrap(self.theta - (self.reference + old_frequency))
            if abs(deviation) <= self.slip_limit:
                self.reference += old_frequency + deviation / 64
            else:
                self.reference += old_frequency + 2 * self.slip_limit * math.copysign(1, deviation)
                self.slips += 1
                events.append(("slip", self.symbols))
            self.reference %= CYCLE
        else:
            self.reference = self.theta

        # lock detector over windows of lock_symbols
        self.good += good
        self.window_count += 1
        if self.window_count >= self.lock_symbols:
            if self.good >= self.lock_threshold:
                if not self.locked:
                    events.append(("lock", self.symbols))
                self.locked = True
                self.below = 0
            else:
                self.below += 1
                if self.locked and self.below >= 2:
                    self.locked = False
                    events.append(("loss", self.symbols))
            self.good = 0
            self.window_count = 0

        # move the integrator to the NCO in quanta
        self.since_offload += 1
        if self.locked and self.since_offload >= OFFLOAD_SPACING and \
                abs(self.frequency) >= self.threshold:
            sign = 1.0 if self.frequency > 0 else -1.0
            self.frequency -= sign * self.removed
            events.append(("adjust", sign * self.quantum))
            self.since_offload = 0

        self.symbols += 1
        return z

# Timing, equalizer and carrier tracking
import cmath
import math

import numpy as np


def loop_gains(bandwidth, damping=0.707, detector_gain=1.0):
    """Proportional and integral gains of a second-order loop, bandwidth as Bn*T."""
    theta = bandwidth / (damping + 1 / (4 * damping))
    scale = 1 + 2 * damping * theta + theta * theta
    return (4 * damping * theta / scale / detector_gain,
            4 * theta * theta / scale / detector_gain)


class Tracker:
    def __init__(self, mf_sps, qm, timing_bn=(0.005, 0.002), carrier_bn=(0.02, 0.008),
                 timing_kd=1.0, cma_mu=2e-3, lms_mu=5e-4, frequency_window=None, frequency_settle=64, lock_on=None,
                 lock_off=None, lock_average=1 / 512):
        self.half_step = mf_sps / 2
        self.qm = qm
        self.timing = [loop_gains(b, detector_gain=timing_kd) for b in timing_bn]
        self.carrier = [loop_gains(b) for b in carrier_bn]
        self.cma_mu = cma_mu
        self.lms_mu = lms_mu
        self.frequency_window = frequency_window if frequency_window is not None else (
            512 if qm == 2 else 256)
        self.frequency_settle = frequency_settle
        self.lock_on = lock_on if lock_on is not None else (0.25 if qm == 1 else 0.1)
        self.lock_off = lock_off if lock_off is not None else (0.1 if qm == 1 else 0.03)
        self.lock_average = lock_average
        self.trace = None
        self.reset(0.0)

    def reset(self, position):
        self.position = position
        self.on_time = False
        self.line = [0j] * 5
        self.timing_integral = 0.0
        self.taps = [0j, 0j, 1 + 0j, 0j, 0j]
        self.phase = 0.0
        self.carrier_integral = 0.0
        self.powers = []
        self.acquired = self.frequency_window == 0
        self.lock_power = 0.0
        self.lock_moment = 0.0
        self.locked = False
        self.lost = False
        self.symbols = 0

    def acquire_frequency(self, order):
        """Residual carrier frequency from the peak of the M-th power periodogram."""
        size = 4 * len(self.powers)
        spectrum = np.abs(np.fft.fft(np.array(self.powers), size))
        peak = int(np.argmax(spectrum))
        if peak >= size // 2:
            peak -= size
        self.carrier_integral = 2 * math.pi * peak / size / order
        self.acquired = True
        self.powers = []

    def lock_metric(self):
        if self.lock_power <= 0:
            return 0.0
        return self.lock_moment / self.lock_power

    def run(self, buffer, offset):
        """Consume matched-filter samples buffer[k] = sample offset + k; returns symbols and times."""
        out, times = [], []
        position = self.position
        line = self.line
        taps = self.taps
        timing_kp, timing_ki = self.timing[1 if self.locked else 0]
        carrier_kp, carrier_ki = self.carrier[1 if self.locked else 0]
        adjust = self.timing_integral
        qpsk = self.qm == 2
        order = 4 if qpsk else 2
        scale = 1 / math.sqrt(2)
        end = len(buffer) + offset - 3
        while position < end:
            base = int(position)
            mu = position - base
            k = base - offset
            xm1, x0, x1, x2 = buffer[k - 1], buffer[k], buffer[k + 1], buffer[k + 2]

            # cubic Farrow interpolation
            c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
            c2 = xm1 / 2 - x0 + x1 / 2
            c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
            y = ((c3 * mu + c2) * mu + c1) * mu + x0
            line = [y] + line[:4]

            if self.on_time:
                # Gardner detector on the last three T/2 samples
                error = ((line[2] - y) * line[1].conjugate()).real
                self.timing_integral += timing_ki * error
                adjust = timing_kp * error + self.timing_integral

                # equalizer, centre tap on the previous on-time sample
                u = sum(w * x for w, x in zip(taps, line))
                rotor = cmath.exp(-1j * self.phase)
                z = u * rotor
                if qpsk:
                    d = complex(scale if z.real >= 0 else -scale, scale if z.imag >= 0 else -scale)
                else:
                    d = 1.0 if z.real >= 0 else -1.0

                # open-loop frequency estimate first, then the decision-directed loop
                if not self.acquired:
                    if self.symbols >= self.frequency_settle:
                        self.powers.append(z * z if not qpsk else (z * z) * (z * z))
                        if len(self.powers) == self.frequency_window:
                            self.acquire_frequency(order)
                    phase_error = 0.0
                else:
                    phase_error = (z * d.conjugate()).imag
                    self.carrier_integral += carrier_ki * phase_error
                self.phase += carrier_kp * phase_error + self.carrier_integral
                if self.phase > math.pi:
                    self.phase -= 2 * math.pi
                elif self.phase < -math.pi:
                    self.phase += 2 * math.pi

                # CMA until lock, decision-directed LMS after
                if self.locked:
                    error_eq = d / rotor - u
                    step = self.lms_mu * error_eq
                else:
                    step = self.cma_mu * u * (1.0 - (u * u.conjugate()).real)
                taps = [w + step * x.conjugate() for w, x in zip(taps, line)]

                # lock detector: moments of equal order, so the average needs no warm-up
                power = (z * z.conjugate()).real
                if qpsk:
                    moment = -((z * z) * (z * z)).real
                    power = power * power
                else:
                    moment = (z * z).real
                self.lock_power += self.lock_average * (power - self.lock_power)
                self.lock_moment += self.lock_average * (moment - self.lock_moment)
                self.symbols += 1
                metric = self.lock_metric()
                if not self.locked and self.acquired and metric > self.lock_on and \
                        self.symbols > 1 / self.lock_average:
                    self.locked = True
                    timing_kp, timing_ki = self.timing[1]
                    carrier_kp, carrier_ki = self.carrier[1]
                elif self.locked and metric < self.lock_off:
                    self.locked = False
                    self.lost = True
                out.append(z)
                if self.trace is not None:
                    self.trace.append((position, self.timing_integral, self.carrier_integral,
                                       metric, self.locked, abs(u)))
                times.append(position - 2 * self.half_step)
            self.on_time = not self.on_time
            position += self.half_step * (1.0 + adjust)
        self.position = position
        self.line = line
        self.taps = taps
        return out, times

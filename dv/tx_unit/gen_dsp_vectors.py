#!/usr/bin/env python3
"""Pulse shaper, ramp and NCO: symbol streams and expected converter samples.

Each case gets two references: the integer arithmetic of the specification,
and an ideal floating-point chain (exact pulse, sine and cosine) that the
converter samples must match within the stated bound.
"""
import argparse
import os

import numpy as np

SPAN = 8
PHASES = 64
ROLLOFFS = (0.25, 0.35, 0.5)


def rrc(t, beta):
    t = np.atleast_1d(np.asarray(t, float))
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            out[i] = 1.0 - beta + 4.0 * beta / np.pi
        elif abs(abs(x) - 1.0 / (4.0 * beta)) < 1e-12:
            out[i] = beta / np.sqrt(2.0) * (
                (1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * beta)) + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * beta))
            )
        else:
            out[i] = (np.sin(np.pi * x * (1.0 - beta)) + 4.0 * beta * x * np.cos(np.pi * x * (1.0 + beta))) / (
                np.pi * x * (1.0 - (4.0 * beta * x) ** 2)
            )
    return out


def step_of(small, rate_div):
    return (1 << 32) // (8 * rate_div) if small else (5 << 32) // (24 * rate_div)


def run_case(small, rate_div, rolloff, qpsk, gain, freq, ramp, nsym, down_at, rng):
    beta = ROLLOFFS[rolloff]
    peak = rrc(0.0, beta)[0]
    table = np.rint(16384 * rrc(np.arange(SPAN * PHASES + 1) / PHASES - SPAN / 2, beta) / peak).astype(np.int64)
    sine = np.rint(8191 * np.sin(2 * np.pi * np.arange(1025) / 4096)).astype(np.int64)
    ramp_table = np.rint(4096 * 0.5 * (1 - np.cos(np.pi * np.arange(256) / 256))).astype(np.int64)

    sym_i = rng.choice([-1, 1], nsym)
    sym_q = rng.choice([-1, 1], nsym) if qpsk else np.zeros(nsym, int)

    step = step_of(small, rate_div)
    delta = step // ramp if ramp else 0
    geff = (gain * 181) >> 8 if qpsk else gain
    freq_s = freq - (1 << 32) if freq >= (1 << 31) else freq

    phase = (1 << 32) - step
    line_i = np.zeros(SPAN, np.int64)
    line_q = np.zeros(SPAN, np.int64)
    taken = 0
    state, r = ("full" if ramp == 0 else "up"), 0
    theta = 0
    out = []
    n = 0
    while True:
        # Phase and symbol entry
        phase += step
        take = phase >= (1 << 32)
        phase &= (1 << 32) - 1
        down = False
        if take:
            line_i = np.roll(line_i, 1)
            line_q = np.roll(line_q, 1)
            line_i[0] = sym_i[taken]
            line_q[0] = sym_q[taken]
            down = taken == down_at
            taken += 1

        # Envelope
        if n > 0:
            if down:
                r = 0
                state = "off" if ramp == 0 else "down"
            elif state in ("up", "down"):
                r += delta
                if r >= (1 << 32):
                    r -= 1 << 32
                    state = "full" if state == "up" else "off"
        if state == "off":
            break
        env = {"up": lambda: ramp_table[r >> 24], "down": lambda: 4096 - ramp_table[r >> 24],
               "full": lambda: 4096}[state]()

        # Integer chain
        p = phase >> 26
        f = (phase >> 16) & 1023
        idx = np.arange(SPAN) * PHASES + p
        ys = []
        for line in (line_i, line_q):
            y0 = int(np.sum(line * table[idx]))
            y1 = int(np.sum(line * table[idx + 1]))
            ys.append(y0 + (((y1 - y0) * f) >> 10))
        g = (geff * env) >> 12
        z = [(y * g) >> 12 for y in ys]
        k = ((theta + (1 << 19)) >> 20) & 4095
        quad, j = k >> 10, k & 1023
        s_j, s_c = int(sine[j]), int(sine[1024 - j])
        cos, sin = [(s_c, s_j), (-s_j, s_c), (-s_c, -s_j), (s_j, -s_c)][quad]
        re = z[0] * cos - z[1] * sin
        im = z[0] * sin + z[1] * cos
        dac = [min(max((x + (1 << 15)) >> 16, -2048), 2047) for x in (re, im)]

        # Ideal chain
        mu = phase / 2.0**32
        pulse = np.where(np.abs(np.arange(SPAN) + mu - 4) <= 4, rrc(np.arange(SPAN) + mu - 4, beta), 0.0) / peak
        yf = [16384.0 * float(np.sum(line * pulse)) for line in (line_i, line_q)]
        scale = geff * env / 4096.0 / 32768.0
        ang = 2 * np.pi * theta / 2.0**32
        cf = complex(yf[0], yf[1]) * scale * np.exp(1j * ang)
        ideal = [min(max(v, -2048.0), 2047.0) for v in (cf.real, cf.imag)]

        out.append((dac[0], dac[1], ideal[0], ideal[1], yf[0] - ys[0], yf[1] - ys[1]))
        theta = (theta + freq_s) % (1 << 32)
        n += 1
    return sym_i, sym_q, step, delta, out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--small", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # rate divisor, roll-off, QPSK, gain, frequency, ramp symbols, symbols
    if args.small:
        cases = [(1, 0, False, 2896, 0x0400_0000, 8, 160), (2, 2, True, 3500, 0xF300_0000, 3, 90)]
    else:
        cases = [
            (1, 0, False, 2896, 0, 16, 300),
            (3, 1, True, 2000, 0x0CCC_CCCD, 8, 200),
            (2, 2, True, 4095, 0xE3D7_0A3D, 0, 200),
            (7, 0, False, 1000, int(rng.integers(0, 1 << 32)), 3, 120),
            (1, 1, True, 2896, 0x2000_0000, 255, 600),
        ]

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "dsp_cases.txt")
    worst_y = 0.0
    worst_dac = 0.0
    with open(path, "w") as handle:
        handle.write(f"{len(cases)}\n")
        for rate_div, rolloff, qpsk, gain, freq, ramp, nsym in cases:
            down_at = nsym - ramp - 12
            sym_i, sym_q, step, delta, out = run_case(
                args.small, rate_div, rolloff, qpsk, gain, freq, ramp, nsym, down_at, rng
            )
            handle.write(
                f"{rate_div} {rolloff} {int(qpsk)} {gain} {freq} {ramp} {nsym} {down_at} {step} {delta} {len(out)}\n"
            )
            for a, b in zip(sym_i, sym_q):
                handle.write(f"{int(a < 0)} {int(b < 0)}\n")
            for dac_re, dac_im, ideal_re, ideal_im, err_i, err_q in out:
                handle.write(f"{dac_re} {dac_im} {ideal_re:.3f} {ideal_im:.3f}\n")
                worst_y = max(worst_y, abs(err_i), abs(err_q))
                worst_dac = max(worst_dac, abs(dac_re - ideal_re), abs(dac_im - ideal_im))
            print(f"gen_dsp_vectors: R {rate_div}, roll-off {ROLLOFFS[rolloff]}, {'QPSK' if qpsk else 'BPSK'}, "
                  f"{len(out)} samples")
    print(f"gen_dsp_vectors: integer model against ideal: y within {worst_y:.2f}/16384, "
          f"converter within {worst_dac:.2f} LSB")
    if worst_y > 10 or worst_dac > 3:
        raise SystemExit("gen_dsp_vectors: the integer model exceeds the stated bound")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Write converter samples of noisy BPSK bursts for the acquisition testbench.

Each case is noise alone, then an RRC-shaped BPSK burst with a carrier
offset. The testbench checks detection, hand-off time and the frequency
estimate against the offset written here.
"""
import argparse
import os

import numpy as np
from scipy import signal

FS = {"large": 120e6, "small": 32e6}
SYM_MAX = {"large": 25e6, "small": 4e6}
HAIL = {"large": 25, "small": 4}
ROLLOFFS = (0.25, 0.35, 0.5)


def rrc_taps(sps, rolloff, span=16):
    t = np.arange(-span * sps // 2, span * sps // 2 + 1) / sps
    taps = np.empty(len(t))
    for i, x in enumerate(t):
        if abs(x) < 1e-9:
            taps[i] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * x) - 1) < 1e-9:
            taps[i] = rolloff / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff))
            )
        else:
            taps[i] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) / (
                np.pi * x * (1 - (4 * rolloff * x) ** 2)
            )
    return taps / np.sqrt(np.sum(taps**2) / sps)


def burst(rng, build, rate_div, rolloff, offset_hz, esn0_db, pre_symbols, symbols, rms=40.0):
    sps = int(round(FS[build] * rate_div / SYM_MAX[build]))
    data = rng.integers(0, 2, symbols) * 2 - 1
    impulses = np.zeros(symbols * sps)
    impulses[::sps] = data
    shaped = signal.fftconvolve(impulses, rrc_taps(sps, ROLLOFFS[rolloff]))[: symbols * sps]
    shaped *= rms / np.sqrt(np.mean(shaped**2))
    shaped = shaped * np.exp(2j * np.pi * offset_hz / FS[build] * np.arange(len(shaped)))
    wave = np.concatenate([np.zeros(pre_symbols * sps, complex), shaped])
    sigma = np.sqrt(rms**2 * sps / 10 ** (esn0_db / 10))
    wave += sigma * (rng.standard_normal(len(wave)) + 1j * rng.standard_normal(len(wave))) / np.sqrt(2)
    re = np.clip(np.round(wave.real), -2048, 2047).astype(int)
    im = np.clip(np.round(wave.imag), -2048, 2047).astype(int)
    return re, im, sps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--set", choices=["hail", "search", "early"], default="hail")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    hail = HAIL[args.build]

    # R, roll-off code, offset Hz, Es/N0 dB, pre symbols, symbols, tolerance in Rs, hand-off limit
    if args.set == "hail":
        cases = [
            (hail, 0, 1.0e6, 6.0, 300, 900, 0.08, 700),
            (hail, 2, -1.0e6, 6.0, 300, 900, 0.08, 700),
            (hail, 1, 0.35e6, 3.0, 300, 1100, 0.12, 900),
        ]
    elif args.set == "early":
        # at the highest rate tracking starts without the FLL, so FR is the raw offset
        cases = [
            (1, 1, 0.6e6, 6.0, 300, 900, 0.05, 700),
            (1, 0, -0.9e6, 5.0, 300, 900, 0.05, 700),
        ]
    else:
        # below the hailing rate the stepped search must find the carrier
        cases = [
            (4 * hail, 1, 0.9e6, 8.0, 200, 1500, 0.12, 1450),
            (8 * hail, 0, -0.8e6, 8.0, 200, 1500, 0.12, 1450),
        ]
    lines = []
    with open(os.path.join(args.out, "inputs.hex"), "w") as handle:
        for rate_div, rolloff, offset_hz, esn0, pre, symbols, tolerance, limit in cases:
            re, im, sps = burst(rng, args.build, rate_div, rolloff, offset_hz, esn0, pre, symbols)
            handle.writelines(f"{((r & 0xFFF) << 12) | (i & 0xFFF):06x}\n" for r, i in zip(re, im))
            rs = SYM_MAX[args.build] / rate_div
            word = int(round(offset_hz / FS[args.build] * 2**32))
            lines.append(f"{rate_div} {rolloff} {word} {pre * sps} {len(re)} "
                         f"{int(tolerance * rs / FS[args.build] * 2**32)} {limit * sps}")
            print(f"case: R={rate_div} offset {offset_hz / 1e3:.0f} kHz ({offset_hz / rs:+.2f} Rs) at "
                  f"Es/N0 {esn0} dB, burst after {pre} symbols, {len(re)} samples")
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        handle.writelines(line + "\n" for line in lines)


if __name__ == "__main__":
    main()

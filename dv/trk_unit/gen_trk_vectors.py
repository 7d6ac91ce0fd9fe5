#!/usr/bin/env python3
"""Matched-filter-rate test signals for the mg_trk unit tests."""
import argparse
import pathlib

import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "phy"))

SYM_RADIUS = 2896
OVERSAMPLE = 120


def rrc(t, beta):
    """Root-raised-cosine impulse response, t in symbols."""
    t = np.asarray(t, dtype=np.float64)
    out = np.empty_like(t)
    zero = np.isclose(t, 0.0)
    edge = np.isclose(np.abs(t), 1.0 / (4.0 * beta))
    rest = ~(zero | edge)
    out[zero] = 1.0 + beta * (4.0 / np.pi - 1.0)
    out[edge] = beta / np.sqrt(2.0) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
        np.pi * x * (1 - (4 * beta * x) ** 2))
    return out


def main():
    p = argparse.ArgumentParser()
    p.add_argument("--out", required=True)
    p.add_argument("--build", choices=["large", "small"], default="large")
    p.add_argument("--mod", choices=["bpsk", "qpsk"], default="qpsk")
    p.add_argument("--symbols", type=int, default=6000)
    p.add_argument("--esn0", type=float, default=20.0)
    p.add_argument("--ppm", type=float, default=0.0)
    p.add_argument("--freq", type=float, default=0.0, help="carrier offset, cycles per symbol")
    p.add_argument("--phase", type=float, default=0.3, help="carrier phase, radians")
    p.add_argument("--delay", type=float, default=0.37, help="timing offset, symbols")
    p.add_argument("--gain", type=float, default=1.0, help="amplitude relative to nominal")
    p.add_argument("--rolloff", type=float, default=0.35)
    p.add_argument("--isi", type=float, default=0.0, help="echo at T/2, relative amplitude")
    p.add_argument("--jump-at", type=int, default=-1, help="symbol of a phase jump")
    p.add_argument("--jump", type=float, default=0.0, help="phase jump, radians")
    p.add_argument("--step-at", type=int, default=-1, help="symbol of a frequency step")
    p.add_argument("--step", type=float, default=0.0, help="frequency step, cycles per symbol")
    p.add_argument("--drop-at", type=int, default=-1, help="symbol where the signal ends")
    p.add_argument("--idle", action="store_true", help="send idle blocks, from a block start")
    p.add_argument("--seed", type=int, default=1)
    args = p.parse_args()

    rng = np.random.default_rng(args.seed)
    sps = 2.4 if args.build == "large" else 4.0
    n = args.symbols

    # Symbols, m counts quadrants from 45 degrees (QPSK) or is 0/1 (BPSK)
    if args.idle:
        from mgphy import onair
        from mgphy.demapper import reference_symbols
        block = reference_symbols(onair.idle_block().bits(args.mod), args.mod)
        block = np.tile(block, n // len(block) + 1)[:n]
        if args.mod == "qpsk":
            m = np.round((np.angle(block) - np.pi / 4) / (np.pi / 2)).astype(int) % 4
            sym = np.exp(1j * (np.pi / 4 + np.pi / 2 * m))
        else:
            m = (block.real < 0).astype(int)
            sym = np.where(m == 0, 1.0, -1.0).astype(np.complex128)
    elif args.mod == "qpsk":
        m = rng.integers(0, 4, n)
        sym = np.exp(1j * (np.pi / 4 + np.pi / 2 * m))
    else:
        m = rng.integers(0, 2, n)
        sym = np.where(m == 0, 1.0, -1.0).astype(np.complex128)

    # Transmit and receive root-raised-cosine filters at a fine rate
    span = 8
    t = np.arange(-span * OVERSAMPLE // 2, span * OVERSAMPLE // 2 + 1) / OVERSAMPLE
    h = rrc(t, args.rolloff)
    h /= np.sqrt(np.sum(h ** 2))
    up = np.zeros(n * OVERSAMPLE, dtype=np.complex128)
    up[::OVERSAMPLE] = sym
    tx = np.convolve(up, h)
    if args.isi:
        shift = OVERSAMPLE // 2
        tx[shift:] += args.isi * tx[:-shift]
    fine_t = np.arange(len(tx)) / OVERSAMPLE
    phase = 2 * np.pi * args.freq * fine_t + args.phase
    if args.jump_at >= 0:
        phase = phase + np.where(fine_t >= args.jump_at + span / 2, args.jump, 0.0)
    if args.step_at >= 0:
        late = np.maximum(fine_t - (args.step_at + span / 2), 0.0)
        phase = phase + 2 * np.pi * args.step * late
    tx = tx * np.exp(1j * phase)
    if args.drop_at >= 0:
        tx[int((args.drop_at + span / 2) * OVERSAMPLE):] = 0.0
    n0 = 10 ** (-args.esn0 / 10)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal(len(tx)) + 1j * rng.standard_normal(len(tx)))
    rx = np.convolve(tx + noise, h)

    # Sample at the matched-filter rate with the clock offset
    step = OVERSAMPLE / sps * (1 + args.ppm * 1e-6)
    start = span * OVERSAMPLE + args.delay * OVERSAMPLE
    pos = start + step * np.arange(int((len(rx) - start - 2 * span * OVERSAMPLE) / step))
    base = np.floor(pos).astype(int)
    frac = pos - base
    mf = rx[base] * (1 - frac) + rx[base + 1] * frac
    mf *= SYM_RADIUS * args.gain
    mf = np.clip(np.round(mf.real), -32768, 32767) + 1j * np.clip(np.round(mf.imag), -32768, 32767)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "samples.txt", "w") as f:
        for v in mf:
            f.write(f"{int(v.real)} {int(v.imag)}\n")
    with open(out / "symbols.txt", "w") as f:
        for v in m:
            f.write(f"{int(v)}\n")
    with open(out / "info.txt", "w") as f:
        f.write(f"{len(mf)} {n}\n")
    print(f"gen_trk_vectors: {len(mf)} samples, {n} symbols, {args.mod}, Es/N0 {args.esn0} dB, "
          f"{args.ppm} ppm, {args.freq} cycles/symbol into {out}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Write stimulus and expected outputs for the receive front-end testbench.

Each case is a stretch between two flushes with its own parameters. The
expected CIC and matched-filter samples and the settled flag of each AGC
block come from the model in dfe_model.py.
The script also checks the model itself: the NCO against a floating-point
mixer, the AGC settling on every drained case, and the settled flag of the
AGC over a burst that follows silence.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dfe_model  # noqa: E402

START = {"reset": 0, "restart": 1, "change": 2}
END = {"drain": 0, "kill": 1, "cut": 2, "reset": 3}
SYM_MAX = {"large": 25e6, "small": 4e6}
FS = {"large": 120e6, "small": 32e6}


def freq_word(freq, build):
    return int(round(freq / FS[build] * 2**32)) % (1 << 32)


def rrc_pulse(t, rolloff):
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-9:
            out[i] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * x) - 1) < 1e-9:
            out[i] = rolloff / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff))
            )
        else:
            out[i] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) / (
                np.pi * x * (1 - (4 * rolloff * x) ** 2)
            )
    return out


def qpsk_signal(rng, count, sps, rolloff, freq_norm, amplitude, noise_rms, dc):
    """Converter samples of an RRC-shaped QPSK burst, 12-bit, clipped."""
    symbols = int(count / sps) + 20
    data = (rng.integers(0, 2, symbols) * 2 - 1 + 1j * (rng.integers(0, 2, symbols) * 2 - 1)) / np.sqrt(2)
    t = np.arange(count) / sps + 8
    signal = np.zeros(count, complex)
    pulse_grid = np.arange(-8 * 64, 8 * 64 + 1) / 64
    pulse = rrc_pulse(pulse_grid, rolloff)
    for k in range(symbols):
        offset = t - k
        mask = np.abs(offset) <= 8
        if mask.any():
            signal[mask] += data[k] * np.interp(offset[mask], pulse_grid, pulse)
    signal *= amplitude * np.exp(2j * np.pi * freq_norm * np.arange(count))
    signal += noise_rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
    signal += dc
    re = np.clip(np.round(signal.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(signal.imag), -2048, 2047).astype(np.int64)
    return np.stack([re, im], axis=1)


def case_list(build):
    rate_max = dfe_model.BUILDS[build]["rate_max"]
    hail = 25 if build == "large" else 4
    return [
        # start, end, R, roll-off code, channel Hz, offset Hz, dc_shift, target, step, mf outputs,
        # silent mf outputs before the burst
        ("reset", "drain", 1, 0, 3.0e6, 1.0e4, 8, 4096, 2, 700, 0),
        ("change", "kill", 2, 1, -1.5e6, -2.0e4, 10, 4096, 2, 500, 0),
        ("restart", "cut", hail, 2, 0.5e6, 3.0e4, 12, 6000, 3, 160, 0),
        ("reset", "drain", rate_max, 3, 0.0, 5.0e3, 12, 4096, 2, 70, 0),
        ("change", "drain", 3, 0, 1.0e6, 0.0, 0, 8192, 2, 640, 0),
        ("restart", "reset", 7, 1, -2.0e6, 1.0e3, 9, 4096, 2, 200, 0),
        ("reset", "drain", 0, 1, -0.25e6, -4.0e4, 6, 2048, 3, 800, 0),
        ("reset", "drain", 1, 1, 1.0e6, 2.0e3, 8, 4096, 2, 2048, 16 * 32),
    ]


def check_nco(build):
    """Mix a tone to DC and measure the worst spur against the float mixer."""
    freq = freq_word(1.234e6, build)
    count = 4096
    n = np.arange(count)
    tone = 3000 * np.exp(2j * np.pi * freq / 2**32 * n)
    a = np.stack([np.round(tone.real), np.round(tone.imag)], axis=1).astype(np.int64)
    m = dfe_model.mix(a, freq)
    z = (m[:, 0] + 1j * m[:, 1]) / 4
    ideal = (a[:, 0] + 1j * a[:, 1]) * np.exp(-2j * np.pi * (((n * freq) % 2**32) >> 20) * 2**20 / 2**32)
    ideal *= np.exp(-2j * np.pi * 0.5 / 4096)
    error = np.abs(z - ideal)
    spur_db = 20 * np.log10(np.max(error) / 3000)
    mean = np.mean(z)
    drift = np.max(np.abs(z - mean))
    print(f"nco check: max error {np.max(error):.3f} LSB ({spur_db:.1f} dBc), tone at DC within {drift:.2f} LSB")
    if spur_db > -60 or drift > 4:
        raise SystemExit("nco check failed")


def check_agc(target, agc, label):
    power = agc[-256:, 0].astype(float) ** 2 + agc[-256:, 1].astype(float) ** 2
    rms = np.sqrt(np.mean(power))
    error_db = 20 * np.log10(rms / target)
    print(f"agc check {label}: output rms {rms:.0f} for target {target} ({error_db:+.2f} dB)")
    if abs(error_db) > 1.0:
        raise SystemExit(f"agc check {label} failed")


def check_settled_ramp(settled, silent_blocks, label):
    """The flag stays low while the gain falls from its top to the burst, then rises."""
    ramp = settled[silent_blocks:]
    low = next((k for k, flag in enumerate(ramp) if flag), len(ramp))
    print(f"settled check {label}: low in all {silent_blocks} silent blocks: {not any(settled[:silent_blocks])}, "
          f"low for {low} blocks of the burst, high in {sum(ramp[low:])} of the {len(ramp) - low} after")
    if any(settled[:silent_blocks]) or low < 10 or not all(ramp[-8:]):
        raise SystemExit(f"settled check {label} failed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    check_nco(args.build)

    model = dfe_model.Dfe(args.build)
    inputs, cic_words, mf_words, settled_flags, lines = [], [], [], [], []
    for index, case in enumerate(case_list(args.build)):
        start, end, rate_div, rolloff, chan_hz, offset_hz, dc_shift, target, step, mf_count, silent = case
        rate = dfe_model.effective_rate(rate_div, args.build)
        if start == "reset":
            model.reset()
        count = 2 * rate * mf_count + 2 * rate
        sps_conv = FS[args.build] / (SYM_MAX[args.build] / rate)
        amplitude = rng.uniform(150, 900)
        noise = rng.uniform(20, 200)
        dc = complex(rng.uniform(-60, 60), rng.uniform(-60, 60))
        samples = qpsk_signal(rng, count, sps_conv, [0.25, 0.35, 0.5, 0.5][rolloff],
                              (chan_hz + offset_hz * 0.7) / FS[args.build], amplitude, noise, dc)
        # Hold the input at zero so that the gain climbs to its top before the burst
        samples[: 2 * rate * silent] = 0
        cfg = {
            "rate_div": rate_div,
            "rolloff": rolloff,
            "chan_freq": freq_word(chan_hz, args.build),
            "freq_offset": freq_word(offset_hz, args.build),
            "dc_shift": dc_shift,
            "agc_target": target,
            "agc_step": step,
        }
        if end == "kill":
            result = model.run(samples[:-1], cfg, dc_samples=samples[-1:])
        else:
            result = model.run(samples, cfg)
        if end == "drain" and mf_count >= 384:
            check_agc(target, result["agc"], f"case {index}")
        if silent:
            check_settled_ramp(result["settled"], silent // 32, f"case {index}")
        inputs.append(samples)
        settled_flags += result["settled"]
        cic_words += [((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF) for re, im in result["cic"]]
        mf_words += [((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF) for re, im in result["mf"]]
        lines.append(
            f"{START[start]} {END[end]} {rate_div} {rolloff} {cfg['chan_freq']} {cfg['freq_offset']} "
            f"{dc_shift} {target} {step} {count} {len(result['cic'])} {len(result['mf'])} "
            f"{result['final_gain']} {len(result['settled'])}"
        )
        print(f"case {index}: {start}/{end} R={rate_div} roll-off code {rolloff}, {count} inputs, "
              f"{len(result['cic'])} CIC and {len(result['mf'])} matched-filter outputs, "
              f"gain {result['final_gain']}, AGC settled in {sum(result['settled'])} of "
              f"{len(result['settled'])} blocks")

    samples = np.concatenate(inputs)
    with open(os.path.join(args.out, "inputs.hex"), "w") as handle:
        for re, im in samples:
            handle.write(f"{((int(re) & 0xFFF) << 12) | (int(im) & 0xFFF):06x}\n")
    for name, words in (("cic.hex", cic_words), ("mf.hex", mf_words)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.writelines(f"{word:08x}\n" for word in words)
    with open(os.path.join(args.out, "settled.mem"), "w") as handle:
        handle.writelines(f"{int(flag)}\n" for flag in settled_flags)
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        handle.writelines(line + "\n" for line in lines)
    print(f"wrote {len(samples)} input samples, {len(cic_words)} CIC and {len(mf_words)} matched-filter "
          f"samples and {len(settled_flags)} AGC settled flags to {args.out}")


if __name__ == "__main__":
    main()

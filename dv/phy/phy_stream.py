#!/usr/bin/env python3
# Converter stream and expected blocks for the receive-chain testbench
import argparse
import os

import numpy as np

from mgphy import onair
from mgphy.channel import Channel, write_samples
from mgphy.scenario import LOCK_DELAY, POSITION_TOLERANCE, Scenario

MODULATION_CODES = {"bpsk": 0, "qpsk": 1, "dbpsk": 2, "dqpsk": 3}
ROLLOFF_CODES = {0.25: 0, 0.35: 1, 0.5: 2}

# Noise ahead of each burst in symbols, before a timing delay of up to one symbol. The
# start phase and delay take a seed sequence of their own, apart from the payload and
# noise generators.
PRE_SYMBOLS = 256
START_DRAW = 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="large")
    parser.add_argument("--ratio", type=int, default=1)
    parser.add_argument("--modulation", default="qpsk", choices=sorted(MODULATION_CODES))
    parser.add_argument("--rolloff", type=float, default=0.35)
    parser.add_argument("--rates", default="1", help="code rates cycled over the data blocks")
    parser.add_argument("--blocks", type=int, default=4)
    parser.add_argument("--esn0", type=float, default=None)
    parser.add_argument("--esn0-file", help="take Es/N0 from the first number in this file")
    parser.add_argument("--esn0-offset", type=float, default=0.0)
    parser.add_argument("--cfo", type=float, default=0.0)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=1)
    parser.add_argument("--lead", type=int, default=1500)
    parser.add_argument("--acquire-esn0", type=float, default=None,
                        help="Es/N0 up to --acquire-symbols after burst start, then --esn0")
    parser.add_argument("--acquire-symbols", type=int, default=0)
    parser.add_argument("--phase-jump", default="",
                        help="BLOCK:DEGREES,... jumps in the middle of data block codeblocks")
    parser.add_argument("--dropout", default="",
                        help="START:LENGTH,... dropouts in symbols from burst start")
    parser.add_argument("--transmit-only", action="store_true",
                        help="write the noise-free transmitter samples for the channel class")
    parser.add_argument("--channel-reference", action="store_true",
                        help="write the reference for the channel class test instead")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.channel_reference:
        channel_reference(args.out, args.seed)
        return
    if args.transmit_only:
        transmit_only(args)
        return
    rates = [int(r) for r in args.rates.split(",")]
    esn0 = args.esn0
    if args.esn0_file:
        with open(args.esn0_file) as source:
            esn0 = float(source.read().split()[0])
    if esn0 is not None:
        esn0 += args.esn0_offset
        print(f"Es/N0 {esn0:.2f} dB")

    # write each burst with its expected blocks
    for burst in range(args.bursts):
        seed = args.seed + burst

        # draw the carrier phase and symbol timing of the burst from its seed
        start = np.random.default_rng([seed, START_DRAW])
        phase = start.uniform(0.0, 2.0 * np.pi)
        delay = start.uniform(0.0, 1.0)
        scenario = Scenario(args.build, args.ratio, args.modulation, args.rolloff, rates,
                            data_blocks=args.blocks, lead_symbols=args.lead, seed=seed,
                            esn0_db=esn0, cfo_hz=args.cfo, ppm=args.ppm,
                            pre_symbols=PRE_SYMBOLS + delay,
                            acquire_esn0_db=args.acquire_esn0, acquire_symbols=args.acquire_symbols)
        scenario.channel.phase_jumps.append((0, phase))
        events = place_events(scenario, args.phase_jump, args.dropout)
        samples = scenario.transmit()
        stem = os.path.join(args.out, f"burst{burst}")
        write_events(stem, scenario, events)
        write_samples(stem + "_samples.txt", samples)
        with open(stem + "_blocks.txt", "w") as out:
            for block in scenario.data:
                words = np.packbits(block.info, bitorder="little").view("<u8")
                out.write(f"{block.word:02x} " + " ".join(f"{w:016x}" for w in words) + "\n")
        with open(stem + "_info.txt", "w") as out:
            # burst start, samples per symbol times 1000, data blocks, samples, noise step
            out.write(f"{scenario.pre} {int(round(scenario.sps * 1000))} {len(scenario.data)} "
                      f"{len(samples)} {scenario.step_sample or 0}\n")
        print(f"burst {burst}: {len(samples)} samples, {len(scenario.data)} data blocks, "
              f"seed {seed}, carrier phase {np.degrees(phase):.1f} degrees, "
              f"start {scenario.pre} samples")
    with open(os.path.join(args.out, "config.txt"), "w") as out:
        out.write(f"{args.bursts} {args.ratio} {MODULATION_CODES[args.modulation]} "
                  f"{ROLLOFF_CODES[args.rolloff]}\n")


def burst_sample(scenario, symbol):
    """Receiver converter sample at the centre of a burst symbol."""
    position = scenario.pre + (symbol + scenario.modulator.span // 2) * scenario.sps
    return int(round(position / scenario.channel.ratio))


def place_events(scenario, jumps, dropouts):
    """Puts phase jumps and dropouts into the channel, in receiver samples."""
    qm = onair.bits_per_symbol(scenario.modulation)
    first_data = len(scenario.lead)
    events = []

    # jump at the middle symbol of the codeblock
    for item in filter(None, jumps.split(",")):
        block, degrees = item.split(":")
        block = int(block)
        sent = scenario.data[block]
        codeblock = onair.codeblock_length(sent.rate, sent.size_class) // qm
        symbol = scenario.burst.block_start[first_data + block] + 96 // qm + codeblock // 2
        sample = burst_sample(scenario, symbol)
        scenario.channel.phase_jumps.append((sample, np.deg2rad(float(degrees))))
        events.append(f"jump {sample} {block}")
        print(f"  {float(degrees):+.0f} degrees in data block {block}")

    for item in filter(None, dropouts.split(",")):
        start, length = (int(v) for v in item.split(":"))
        first = burst_sample(scenario, start)
        end = burst_sample(scenario, start + length)
        scenario.channel.dropouts.append((first, end - first))
        events.append(f"dropout {first} {end}")
    return events


def write_events(stem, scenario, events):
    """Channel events and the receiver samples of each data block's first and last symbol."""
    first_data = len(scenario.lead)
    starts = list(scenario.burst.block_start) + [len(scenario.burst.symbols)]
    with open(stem + "_events.txt", "w") as out:
        out.write(f"{len(events)}\n")
        for event in events:
            out.write(event + "\n")
            print(f"  {event}")
        for k in range(len(scenario.data)):
            first = burst_sample(scenario, starts[first_data + k])
            last = burst_sample(scenario, starts[first_data + k + 1] - 1)
            out.write(f"{first} {last}\n")


def transmit_only(args):
    """Transmitter samples of one burst and the settings the channel class needs."""
    scenario = Scenario(args.build, args.ratio, args.modulation, args.rolloff, [1],
                        data_blocks=args.blocks, lead_symbols=args.lead, seed=args.seed)
    wave, power = scenario.modulator.burst(scenario.burst.symbols, lead=scenario.pre)
    write_samples(os.path.join(args.out, "tx.txt"), wave)
    with open(os.path.join(args.out, "channel.txt"), "w") as out:
        out.write(f"{len(wave)} {scenario.pre} {int(round(scenario.sps * 1000))} "
                  f"{scenario.fs!r} {scenario.rs!r} {power!r} {args.esn0!r} {args.cfo!r} "
                  f"{args.ppm!r} {args.bursts}\n")
    with open(os.path.join(args.out, "config.txt"), "w") as out:
        out.write(f"{args.bursts} {args.ratio} {MODULATION_CODES[args.modulation]} "
                  f"{ROLLOFF_CODES[args.rolloff]}\n")
    write_markers(os.path.join(args.out, "markers.txt"), scenario)
    print(f"transmitter burst: {len(wave)} samples, power {power:.0f}")


def write_markers(path, scenario):
    """Last marker symbol and header word of every sent block, for the lock position check."""
    qm = onair.bits_per_symbol(scenario.modulation)
    ends = scenario.burst.block_start + 64 // qm - 1
    with open(path, "w") as out:
        # blocks, marker event delay behind the last marker symbol, tolerance, in symbols
        out.write(f"{len(ends)} {LOCK_DELAY} {POSITION_TOLERANCE}\n")
        for end, block in zip(ends, scenario.burst.blocks):
            out.write(f"{int(end)} {block.word:02x}\n")


def channel_reference(out, seed):
    """Noise-free channel output of a modulated burst and the noise statistics."""
    scenario = Scenario("large", 2, "qpsk", 0.35, [0], data_blocks=1, lead_symbols=0,
                        pre_symbols=0, post_symbols=0, seed=seed)
    scenario.modulator.quantize = False
    wave, power = scenario.modulator.burst(scenario.burst.symbols)
    channel = Channel(scenario.fs, scenario.rs, None, cfo_hz=1.0e6, drift_hz_s=5.0e6, ppm=200.0,
                      phase_jumps=[(1000, 0.7)], dropouts=[(2000, 100)], rms_lsb=None, adc=False)
    expected = channel.apply(wave, power)
    np.savetxt(os.path.join(out, "input.txt"), np.stack([wave.real, wave.imag], 1), fmt="%.17e")
    np.savetxt(os.path.join(out, "output.txt"), np.stack([expected.real, expected.imag], 1),
               fmt="%.17e")

    # noise of the same channel on a silent input
    count = 40000
    noisy = Channel(scenario.fs, scenario.rs, 3.0, rms_lsb=None, adc=False, seed=seed)
    noise = noisy.apply(np.zeros(count), power)
    with open(os.path.join(out, "config.txt"), "w") as config:
        config.write(f"{scenario.fs!r} {scenario.rs!r} {channel.cfo_hz!r} {channel.drift_hz_s!r} "
                     f"{channel.ppm!r} 1000 0.7 2000 100 {len(wave)} {len(expected)}\n")
        config.write(f"3.0 {power!r} {noisy.noise_power(power)!r} "
                     f"{float(np.mean(np.abs(noise) ** 2))!r} {count}\n")
    print(f"channel reference: {len(wave)} samples in, {len(expected)} out, "
          f"noise power {noisy.noise_power(power):.1f}")


if __name__ == "__main__":
    main()

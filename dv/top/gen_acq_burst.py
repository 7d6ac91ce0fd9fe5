#!/usr/bin/env python3
# Converter samples of one burst from a second transmitter
import argparse
import os
import zlib

import numpy as np

from mgphy import onair
from mgphy.modulator import Modulator, rrc
from mgphy.receiver import Receiver, decode_blocks

ROLLOFFS = {0: 0.25, 1: 0.35, 2: 0.5, 3: 0.5}


def control_info(words):
    """Information bits of a control block: 15 words, then the CRC-32 of their 60 bytes."""
    words = list(words) + [0] * (15 - len(words))
    crc = zlib.crc32(b"".join(word.to_bytes(4, "little") for word in words))
    return np.array([(word >> k) & 1 for word in words + [crc] for k in range(32)], dtype=np.int8), crc


def read_burst(path):
    words = np.array([int(line, 16) for line in open(path)], dtype=np.int64)
    re = words >> 12
    im = words & 0xFFF
    return (re - ((re >> 11) << 12)) + 1j * (im - ((im >> 11) << 12))


# Check the file with the model receiver, after a short quiet lead and with 2 LSB of noise. The
# lead is kept short, because the model receiver in the large build also loses some bursts that
# follow 400 to 800 symbols of noise. Idle blocks do not leave the model receiver, so it must
# give exactly the other blocks of the burst.
def check_burst(path, build, ratio, rolloff, sent):
    rng = np.random.default_rng(1)
    samples = np.concatenate([np.zeros(500), read_burst(path), np.zeros(4000)])
    samples += np.round(2.0 * (rng.standard_normal(len(samples)) + 1j * rng.standard_normal(len(samples))))
    receiver = Receiver(build, ratio, "qpsk", rolloff=rolloff)
    blocks = decode_blocks(receiver.run(samples), "qpsk")
    expected = [block for block in sent if block.block_type != onair.IDLE]
    good = [b for b, block in zip(blocks, expected)
            if b["type"] == block.block_type and b["rate"] == block.rate and not b["uncorrectable"]
            and np.array_equal(b["bits"], block.info)]
    print(f"model receiver: {len(blocks)} blocks decoded, {len(good)} of {len(expected)} as sent")
    if len(blocks) != len(expected) or len(good) != len(expected):
        raise SystemExit("the model receiver did not decode the blocks sent")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="large", choices=("large", "small"))
    parser.add_argument("--ratio", type=int, default=1)
    parser.add_argument("--rolloff", type=int, default=0, help="roll-off code of the PHY register")
    parser.add_argument("--leadin-blocks", type=int, default=5)
    parser.add_argument("--gain", type=int, default=0x0B50, help="transmit gain, CFG_TX1 [11:0]")
    parser.add_argument("--ramp", type=int, default=16, help="ramp symbols, CFG_TX0 [23:16]")
    parser.add_argument("--replace-control", choices=("idle", "frame"),
                        help="send an idle block, or a frame continuation of the same length and "
                             "contents, where the control block belongs")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Lead-in, a control block of null words at rate 1/2, then one idle block
    info, crc = control_info([])
    control = onair.Block(onair.RATE_1_2, onair.CONTROL, 0, info)
    blocks = [onair.idle_block() for _ in range(args.leadin_blocks)]
    if args.replace_control == "idle":
        blocks.append(onair.idle_block())
    elif args.replace_control == "frame":
        blocks.append(onair.Block(onair.RATE_1_2, onair.FRAME_CONT, 0, info))
    else:
        blocks.append(control)
    blocks.append(onair.idle_block())
    burst = onair.Burst(blocks, "qpsk")

    # Pad symbols are the scrambler sequence mapped as codeblock bits. The
    # ramp-down starts as the eighth enters the shaper, four symbols ahead of
    # the output, so ramp - 1 of them end the burst as the transmitter does.
    pads = onair.map_bits(onair.SCRAMBLER[:2 * (args.ramp - 1)], "qpsk")
    symbols = np.concatenate([burst.symbols, pads])

    # Mean power of the transmitter at this gain: each rail of a lone QPSK
    # pulse peaks at half the gain G, and the pulse has unit energy
    rolloff = ROLLOFFS[args.rolloff]
    qpsk_gain = args.gain * 181 // 256
    level = np.sqrt(2.0) * (qpsk_gain / 2.0) / rrc(np.zeros(1), rolloff)[0]
    modulator = Modulator(args.build, args.ratio, rolloff, level=level, ramp_symbols=args.ramp)
    wave, power = modulator.burst(symbols)

    # Symbol k is centred at (k + 4) samples per symbol
    span = modulator.span // 2
    control_start = int(round((burst.block_start[args.leadin_blocks] + span) * modulator.sps))
    control_end = int(round((burst.block_start[args.leadin_blocks + 1] + span) * modulator.sps))

    re = np.real(wave).astype(np.int64) & 0xFFF
    im = np.imag(wave).astype(np.int64) & 0xFFF
    with open(os.path.join(args.out, "burst.hex"), "w") as out:
        for a, b in zip(re, im):
            out.write(f"{(a << 12) | b:06x}\n")
    with open(os.path.join(args.out, "burst_info.txt"), "w") as out:
        out.write(f"{len(wave)} {control_start} {control_end} {len(burst.symbols)} {power:.1f}\n")

    # Write the control block as the decoder must give it, header word then eight beats
    with open(os.path.join(args.out, "control_block.hex"), "w") as out:
        out.write(f"{control.word:016x}\n")
        for beat in range(8):
            out.write(f"{sum(int(bit) << k for k, bit in enumerate(info[64 * beat:64 * beat + 64])):016x}\n")

    check_burst(os.path.join(args.out, "burst.hex"), args.build, args.ratio, rolloff, blocks)

    peak = max(np.max(np.abs(np.real(wave))), np.max(np.abs(np.imag(wave))))
    print(f"{args.build} build, R = {args.ratio}, QPSK, roll-off {rolloff}, ramp {args.ramp} symbols")
    if args.replace_control == "idle":
        middle = "idle in place of the control block"
    elif args.replace_control == "frame":
        middle = "frame continuation (rate 1/2, the control block's bits) in place of the control block"
    else:
        middle = f"control (rate 1/2, null words, CRC {crc:08x})"
    print(f"blocks: {args.leadin_blocks} idle, {middle}, idle")
    print(f"{len(burst.symbols)} symbols, {len(wave)} samples at {modulator.sps} per symbol")
    print(f"control block {'window ' if args.replace_control else ''}in samples {control_start} to {control_end}")
    print(f"mean power {power:.0f} ({np.sqrt(power):.0f} rms), largest rail {peak:.0f}")


if __name__ == "__main__":
    main()

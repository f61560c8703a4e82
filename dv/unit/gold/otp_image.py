#!/usr/bin/env python3

import argparse
import random
import struct
import zlib

SETS = 32
SET_WORDS = 256
INTERVALS = 64


def crc(words):
    return zlib.crc32(b''.join(struct.pack('<I', word) for word in words))


def record_set(rng):
    words = [rng.getrandbits(32) for _ in range(SET_WORDS)]
    seed = 0
    while seed == 0:
        seed = rng.getrandbits(64)
    mask = rng.getrandbits(160)
    seed_record = [seed & 0xFFFFFFFF, seed >> 32] + [(mask >> (32 * n)) & 0xFFFFFFFF for n in range(5)]
    words[0:8] = seed_record + [crc(seed_record)]
    final = [rng.getrandbits(32), rng.getrandbits(32)]
    words[8:11] = final + [crc(final)]
    for k in range(INTERVALS):
        interval = [rng.getrandbits(32), rng.getrandbits(32)]
        words[16 + 3 * k:19 + 3 * k] = interval + [crc(interval)]
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    with open(args.out, 'w') as image:
        for _ in range(SETS):
            for word in record_set(rng):
                image.write(f'{word:08x}\n')


if __name__ == '__main__':
    main()

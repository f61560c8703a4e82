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


def tp_record_set(words, rng):
    """The same set with CFG_TP.TP_ENABLE layout: tp_en and obs_mask after the mask,
    the CRC at word 9 and the final signature record at words 10 to 12."""
    words = list(words)
    final = words[8:10]
    seed_record = words[0:7] + [rng.getrandbits(32), rng.getrandbits(32)]
    words[0:10] = seed_record + [crc(seed_record)]
    words[10:13] = final + [crc(final)]
    words[13:16] = [rng.getrandbits(32) for _ in range(3)]
    return words


def tp_path(path):
    stem, dot, ext = path.rpartition('.')
    return f'{stem}_tp.{ext}' if dot else f'{path}_tp'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sets = [record_set(rng) for _ in range(SETS)]
    with open(args.out, 'w') as image:
        for words in sets:
            for word in words:
                image.write(f'{word:08x}\n')
    # a second image of the same sets for the benches' test-point runs
    tp_rng = random.Random(args.seed + 0x7470)
    with open(tp_path(args.out), 'w') as image:
        for words in sets:
            for word in tp_record_set(words, tp_rng):
                image.write(f'{word:08x}\n')


if __name__ == '__main__':
    main()

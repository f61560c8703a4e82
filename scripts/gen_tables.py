#!/usr/bin/env python3
"""Writes rtl/wtn_tables_pkg.sv and doc/tables.rst from fixed seeds."""
import random
import sys
from pathlib import Path

import galois
import numpy as np

WIDTH = 64
CHAINS = 160
MISR_INPUTS = 64
MAX_PER_INPUT = 8
ATE_CHANNELS = 8
# longest KEYON session that RUN accepts, in PRPG steps: 32 x 1025 x 150
MIN_SEPARATION = 32 * 1025 * 150
PRPG_SEED = 20261
SC_SEED = 20263
OC_SEED = 20264
# observation compactor: each test point feeds three misr inputs, no input more than two
TEST_POINTS = 32
OC_MAX_PER_INPUT = 2

# x^64 + x^4 + x^3 + x + 1
POLY_EXPS = (64, 4, 3, 1, 0)


PERIOD = 2**WIDTH - 1
# 2^64 - 1 factored
PERIOD_FACTORS = (3, 5, 17, 257, 641, 65537, 6700417)
POLY_LOW = sum(1 << e for e in POLY_EXPS if e < WIDTH)


def char_poly():
    coeffs = [0] * (WIDTH + 1)
    for e in POLY_EXPS:
        coeffs[WIDTH - e] = 1
    return galois.Poly(coeffs, field=galois.GF(2))


def gf_mul(a, b):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a >> WIDTH:
            a ^= (1 << WIDTH) | POLY_LOW
    return result


def gf_pow(a, e):
    result = 1
    while e:
        if e & 1:
            result = gf_mul(result, a)
        a = gf_mul(a, a)
        e >>= 1
    return result


class DiscreteLog:
    """Pohlig-Hellman over the factors of 2^64 - 1, base alpha = x."""

    def __init__(self):
        self.tables = []
        for q in PERIOD_FACTORS:
            gen = gf_pow(2, PERIOD // q)
            step = int(q**0.5) + 1
            baby = {}
            value = 1
            for j in range(step):
                baby.setdefault(value, j)
                value = gf_mul(value, gen)
            giant = gf_pow(gen, q - step)
            self.tables.append((q, step, baby, giant))

    def __call__(self, value):
        residues = []
        for q, step, baby, giant in self.tables:
            target = gf_pow(value, PERIOD // q)
            for i in range(step + 1):
                if target in baby:
                    residues.append((i * step + baby[target]) % q)
                    break
                target = gf_mul(target, giant)
            else:
                raise ValueError("no logarithm")
        # chinese remainder
        result = 0
        for (q, *_), r in zip(self.tables, residues):
            m = PERIOD // q
            result += r * m * pow(m, -1, q)
        return result % PERIOD


ALPHA_INV = gf_pow(2, PERIOD - 1)
LOG = None


def phase_of(taps):
    # stage k carries x(t-k), so XOR of stages {a,b,c} is x(t-d)
    # with alpha^-d = alpha^-a + alpha^-b + alpha^-c
    total = 0
    for k in taps:
        total ^= gf_pow(ALPHA_INV, k)
    return -LOG(total) % PERIOD


def min_separation(phases):
    order = sorted(phases)
    period = PERIOD
    gaps = [b - a for a, b in zip(order, order[1:])]
    gaps.append(order[0] + period - order[-1])
    return min(gaps)


def draw_shifter(seed):
    # stage triples that are shifts of each other lie a few steps apart,
    # so draw greedily and keep a triple only if it is far from the rest
    rng = random.Random(seed)
    table = []
    phases = []
    while len(table) < CHAINS:
        taps = tuple(sorted(rng.sample(range(WIDTH), 3)))
        if taps in table:
            continue
        phase = phase_of(taps)
        if phases and min_separation(phases + [phase]) <= MIN_SEPARATION:
            continue
        table.append(taps)
        phases.append(phase)
    return table, phases, min_separation(phases)


def draw_compactor(seed):
    rng = random.Random(seed)
    while True:
        load = [0] * MISR_INPUTS
        sets = []
        seen = set()
        ok = True
        for _ in range(CHAINS):
            free = [i for i in range(MISR_INPUTS) if load[i] < MAX_PER_INPUT]
            for _ in range(200):
                pick = tuple(sorted(rng.sample(free, 3)))
                if pick not in seen:
                    break
            else:
                ok = False
                break
            seen.add(pick)
            sets.append(pick)
            for i in pick:
                load[i] += 1
        if ok:
            return sets


def draw_obs_compactor(seed, chain_sets):
    """Three misr inputs per observation point, no triple equal to another point's
    or to a chain's, so one point with one chain never cancels."""
    rng = random.Random(seed)
    while True:
        load = [0] * MISR_INPUTS
        seen = set(chain_sets)
        sets = []
        for _ in range(TEST_POINTS):
            free = [i for i in range(MISR_INPUTS) if load[i] < OC_MAX_PER_INPUT]
            for _ in range(200):
                pick = tuple(sorted(rng.sample(free, 3)))
                if pick not in seen:
                    break
            else:
                break
            seen.add(pick)
            sets.append(pick)
            for i in pick:
                load[i] += 1
        if len(sets) == TEST_POINTS:
            return sets


def sv_table(name, table, index_bits):
    rows = []
    for i, t in enumerate(table):
        items = ", ".join(f"{index_bits}'d{v}" for v in t)
        sep = "," if i < len(table) - 1 else ""
        rows.append(f"      '{{{items}}}{sep}")
    body = "\n".join(rows)
    return (f"  localparam logic [{index_bits - 1}:0] {name}[{len(table)}][3] = '{{\n"
            f"{body}\n  }};\n")


def rst_table(title, header, table):
    lines = [title, "^" * len(title), "", ".. list-table::", "   :header-rows: 1", ""]
    lines.append("   * - " + header[0])
    for h in header[1:]:
        lines.append("     - " + h)
    for i, t in enumerate(table):
        lines.append(f"   * - {i}")
        lines.append("     - " + ", ".join(str(v) for v in t))
    lines.append("")
    return "\n".join(lines)


def main():
    root = Path(__file__).resolve().parent.parent
    poly = char_poly()
    if not poly.is_primitive():
        sys.exit("characteristic polynomial is not primitive")
    global LOG
    LOG = DiscreteLog()
    assert gf_pow(2, PERIOD) == 1 and LOG(gf_pow(2, 123456789)) == 123456789
    prpg_ps, _, prpg_sep = draw_shifter(PRPG_SEED)
    sc = draw_compactor(SC_SEED)
    assert len(set(sc)) == CHAINS
    assert max(np.bincount(np.array(sc).ravel(), minlength=MISR_INPUTS)) <= MAX_PER_INPUT
    oc = draw_obs_compactor(OC_SEED, sc)
    assert len(set(oc) | set(sc)) == CHAINS + TEST_POINTS
    assert max(np.bincount(np.array(oc).ravel(), minlength=MISR_INPUTS)) <= OC_MAX_PER_INPUT

    sv = ["// generated by scripts/gen_tables.py, do not edit",
          "package wtn_tables_pkg;", "",
          "  // prpg phase shifter: chain i = xor of three prpg stages",
          sv_table("PRPG_SHIFTER", prpg_ps, 6),
          "  // space compactor: chain i feeds three misr inputs",
          sv_table("SPACE_COMPACTOR", sc, 6),
          "  // observation compactor: observation point k feeds three misr inputs",
          sv_table("OBS_COMPACTOR", oc, 6),
          "endpackage", ""]
    (root / "rtl" / "wtn_tables_pkg.sv").write_text("\n".join(sv))

    rst = [".. generated by scripts/gen_tables.py, do not edit", "",
           "Constant tables", "===============", "",
           "The tables below are drawn from fixed seeds by scripts/gen_tables.py, which also",
           "writes the RTL package wtn_tables_pkg. The characteristic polynomial",
           "x^64 + x^4 + x^3 + x + 1 is checked to be primitive. For the PRPG phase",
           "shifter, which also loads the chains in ATE decompression, the generator",
           "computes every chain's phase by a discrete logarithm in GF(2^64) and checks",
           f"the smallest distance between two chains, which is {prpg_sep:,} PRPG steps",
           f"(required: above {MIN_SEPARATION:,}).", "",
           rst_table("PRPG phase shifter", ["chain", "PRPG stages"], prpg_ps),
           rst_table("Space compactor", ["chain", "MISR inputs"], sc),
           rst_table("Observation compactor", ["observation point", "MISR inputs"], oc)]
    (root / "doc" / "tables.rst").write_text("\n".join(rst))
    print(f"prpg separation {prpg_sep}")


if __name__ == "__main__":
    main()

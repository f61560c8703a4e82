import math

import galois
import numpy as np

import wtn_model

ORDER = (1 << 64) - 1
ORDER_PRIMES = (3, 5, 17, 257, 641, 65537, 6700417)

# x^64 + x^4 + x^3 + x + 1, the recurrence of every prpg bit
PRPG_POLY = galois.Poly.Degrees([64, 4, 3, 1, 0])

_field = None


def field():
    global _field
    if _field is None:
        _field = galois.GF(2**64, irreducible_poly=PRPG_POLY, verify=False)
    return _field


def element(value):
    return field()(np.array([value], dtype=object))[0]


def log_x(targets):
    """Discrete logarithms to base x of nonzero field elements by Pohlig-Hellman with baby-step giant-step.

    galois 0.4.12 overflows in its own log() for GF(2^64), so the group order's factors are used here.
    """
    gf = field()
    targets = gf(np.array([int(value) for value in targets], dtype=object))
    if (targets == 0).any():
        raise ValueError('logarithm of zero')
    base = element(2)
    residues = []
    for prime in ORDER_PRIMES:
        cofactor = ORDER // prime
        generator = base ** cofactor
        images = targets ** cofactor
        steps = math.isqrt(prime) + 1
        table = {}
        power = element(1)
        for index in range(steps):
            table.setdefault(int(power), index)
            power = power * generator
        stride = (generator ** steps) ** -1
        found = [None] * len(images)
        current = images.copy()
        for giant in range(steps + 1):
            for position, value in enumerate(current.tolist()):
                if found[position] is None and int(value) in table:
                    found[position] = giant * steps + table[int(value)]
            if all(item is not None for item in found):
                break
            current = current * stride
        if any(item is None for item in found):
            raise ArithmeticError(f'no logarithm modulo {prime}')
        residues.append([item % prime for item in found])
    logs = []
    for position in range(len(targets)):
        value = 0
        for prime, residue in zip(ORDER_PRIMES, residues):
            cofactor = ORDER // prime
            value += residue[position] * cofactor * pow(cofactor, -1, prime)
        logs.append(value % ORDER)
    return logs


def shifter_phases(table):
    """Phase of each chain's stream relative to prpg bit 0: chain i sees bit 0 advanced by phase i."""
    # bit k at step t equals bit 0 at step t-k, so stage k is x^-k and a chain is the sum of its stages
    gf = field()
    inverse = element(2) ** -1
    values = []
    for stages in table:
        total = gf(0)
        for stage in stages:
            total = total + inverse ** int(stage)
        values.append(int(total))
    return log_x(values)


def min_separation(phases):
    ordered = sorted(phases)
    gaps = [ordered[index + 1] - ordered[index] for index in range(len(ordered) - 1)]
    gaps.append(ORDER - ordered[-1] + ordered[0])
    return min(gaps)


# plain gf(2) matrices for the independent cross-check

def prpg_matrix():
    matrix = np.zeros((64, 64), dtype=np.uint8)
    for bit in range(1, 64):
        matrix[bit, bit - 1] = 1
    for tap in wtn_model.PRPG_TAPS:
        matrix[0, tap] = 1
    return matrix


def matrix_power(matrix, exponent):
    result = np.eye(matrix.shape[0], dtype=np.int64)
    base = matrix.astype(np.int64)
    while exponent:
        if exponent & 1:
            result = (result @ base) & 1
        base = (base @ base) & 1
        exponent >>= 1
    return result.astype(np.uint8)


def functional_after(exponent, row):
    """Row functional of the prpg state after 'exponent' steps: row . A^exponent."""
    return (row.astype(np.int64) @ matrix_power(prpg_matrix(), exponent)) & 1

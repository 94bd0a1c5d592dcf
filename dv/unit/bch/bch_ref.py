#!/usr/bin/env python3
# =============================================================================
# bch_ref.py : reference BCH pair codec and test vector writer
# =============================================================================
"""Reference BCH code of a line pair and its bench vectors.

Writes the vector file, or with --check recomputes every line of an existing
file and exits 1 on the first difference.
"""

import argparse
import random
import sys

# -----------------------------------------------------------------------------
# Code parameters
# -----------------------------------------------------------------------------
FIELD_M      = 9
FIELD_POLY   = 0x211
FIELD_ORDER  = (1 << FIELD_M) - 1
LINE_DATA_W  = 128
LINE_CHECK_W = 9
LINE_W       = LINE_DATA_W + LINE_CHECK_W
DATA_W       = 2 * LINE_DATA_W
CHECK_W      = 2 * LINE_CHECK_W
LENGTH       = DATA_W + CHECK_W
PAIR_W       = 2 * LINE_W
GENERATOR    = 0x495C9
MASK         = 0x1FEDB
ALL_DATA     = (1 << DATA_W) - 1
ALL_PAIR     = (1 << PAIR_W) - 1

# -----------------------------------------------------------------------------
# Field
# -----------------------------------------------------------------------------
EXP = [0] * (2 * FIELD_ORDER)
LOG = [-1] * (1 << FIELD_M)
_element = 1
for _power in range(FIELD_ORDER):
    EXP[_power] = _element
    EXP[_power + FIELD_ORDER] = _element
    LOG[_element] = _power
    _element <<= 1
    if _element >> FIELD_M:
        _element ^= FIELD_POLY


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_pow(a, exponent):
    if a == 0:
        return 0
    return EXP[(LOG[a] * exponent) % FIELD_ORDER]


# -----------------------------------------------------------------------------
# Generator from the minimal polynomials
# -----------------------------------------------------------------------------
def poly_mul_field(p, q):
    """Product of two polynomials with field coefficients, lowest degree first."""
    result = [0] * (len(p) + len(q) - 1)
    for i, a in enumerate(p):
        for j, b in enumerate(q):
            result[i + j] ^= gf_mul(a, b)
    return result


def minimal_polynomial(power):
    """Minimal polynomial of alpha^power as a bit vector, bit i for x^i."""
    conjugates = []
    exponent = power % FIELD_ORDER
    while exponent not in conjugates:
        conjugates.append(exponent)
        exponent = (2 * exponent) % FIELD_ORDER
    poly = [1]
    for exponent in conjugates:
        poly = poly_mul_field(poly, [EXP[exponent], 1])
    if any(c not in (0, 1) for c in poly):
        raise ValueError("minimal polynomial with coefficients outside GF(2)")
    return sum(c << i for i, c in enumerate(poly))


def poly_mul_gf2(p, q):
    result = 0
    while q:
        if q & 1:
            result ^= p
        p <<= 1
        q >>= 1
    return result


def poly_mod_gf2(p, divisor):
    degree = divisor.bit_length() - 1
    while p.bit_length() - 1 >= degree:
        p ^= divisor << (p.bit_length() - 1 - degree)
    return p


M1 = minimal_polynomial(1)
M3 = minimal_polynomial(3)
G = poly_mul_gf2(M1, M3)

# -----------------------------------------------------------------------------
# Pair layout
# -----------------------------------------------------------------------------
# Codeword position of every bit of the packed pair {code[1], code[0]}.
PAIR_POSITION = [0] * PAIR_W
for _bit in range(LINE_DATA_W):
    PAIR_POSITION[_bit] = CHECK_W + _bit
    PAIR_POSITION[LINE_W + _bit] = CHECK_W + LINE_DATA_W + _bit
for _bit in range(LINE_CHECK_W):
    PAIR_POSITION[LINE_DATA_W + _bit] = _bit
    PAIR_POSITION[LINE_W + LINE_DATA_W + _bit] = LINE_CHECK_W + _bit
PAIR_BIT = [0] * LENGTH
for _bit, _position in enumerate(PAIR_POSITION):
    PAIR_BIT[_position] = _bit


def pair_to_poly(pair):
    poly = 0
    for bit in range(PAIR_W):
        if (pair >> bit) & 1:
            poly |= 1 << PAIR_POSITION[bit]
    return poly


def poly_to_pair(poly):
    pair = 0
    for position in range(LENGTH):
        if (poly >> position) & 1:
            pair |= 1 << PAIR_BIT[position]
    return pair


def pair_data(pair):
    low = pair & ((1 << LINE_DATA_W) - 1)
    high = (pair >> LINE_W) & ((1 << LINE_DATA_W) - 1)
    return (high << LINE_DATA_W) | low


# -----------------------------------------------------------------------------
# Encoder
# -----------------------------------------------------------------------------
def linear_check(data):
    return poly_mod_gf2(data << CHECK_W, G)


def encode(data):
    """Stored pair, packed as {code[1], code[0]}."""
    return poly_to_pair((data << CHECK_W) | (linear_check(data) ^ MASK))


# -----------------------------------------------------------------------------
# Bounded-distance decoder
# -----------------------------------------------------------------------------
def syndromes(pair):
    poly = pair_to_poly(pair) ^ MASK
    s1 = 0
    s3 = 0
    for position in range(LENGTH):
        if (poly >> position) & 1:
            s1 ^= EXP[position]
            s3 ^= EXP[(3 * position) % FIELD_ORDER]
    return s1, s3


def locate(s1, s3):
    """Error positions for the syndromes, or None when uncorrectable.

    Two errors are found by taking each first position and solving
    X1 + X2 = S1 for the second, then testing X1^3 + X2^3 = S3.
    """
    if s1 == 0:
        return [] if s3 == 0 else None
    if s3 == gf_pow(s1, 3):
        position = LOG[s1]
        return [position] if position < LENGTH else None
    found = []
    for first in range(LENGTH):
        other = s1 ^ EXP[first]
        second = LOG[other] if other else -1
        if first < second < LENGTH and EXP[3 * first] ^ EXP[3 * second] == s3:
            found.append((first, second))
    if len(found) != 1:
        return None
    return list(found[0])


def decode(pair):
    """Returns (out_code, flip, corrected, uncorrectable, s1, s3)."""
    s1, s3 = syndromes(pair)
    positions = locate(s1, s3)
    if positions is None:
        return pair, 0, 0, 1, s1, s3
    flip = 0
    for position in positions:
        flip |= 1 << PAIR_BIT[position]
    return pair ^ flip, flip, len(positions), 0, s1, s3


# -----------------------------------------------------------------------------
# Vectors
# -----------------------------------------------------------------------------
def flip_positions(pair, positions):
    for position in positions:
        pair ^= 1 << PAIR_BIT[position]
    return pair


def build_vectors(rng):
    data_words = [0, ALL_DATA]
    data_words += [1 << i for i in range(DATA_W)]
    data_words += [rng.getrandbits(DATA_W) for _ in range(200)]

    reads = []

    # erased pair, all-zero cells and their near neighbours
    reads += [(ALL_PAIR, 0), (0, bin(MASK).count("1")), (encode(0), 0)]
    reads += [(flip_positions(ALL_PAIR, [p]), 1) for p in (0, 8, 9, 17, 18, 145, 146, 273)]
    reads += [(flip_positions(ALL_PAIR, rng.sample(range(LENGTH), 2)), 2) for _ in range(20)]

    # a single-error syndrome with its root outside the 274 positions
    for position in rng.sample(range(LENGTH, FIELD_ORDER), 12):
        residue = poly_mod_gf2(1 << position, G)
        pattern = [p for p in range(CHECK_W) if (residue >> p) & 1]
        reads.append((flip_positions(encode(rng.getrandbits(DATA_W)), pattern), len(pattern)))

    # a two-error syndrome with one root outside
    for position in rng.sample(range(LENGTH, FIELD_ORDER), 12):
        residue = poly_mod_gf2(1 << position, G)
        pattern = [p for p in range(CHECK_W) if (residue >> p) & 1]
        inside = rng.choice([p for p in range(LENGTH) if p not in pattern])
        reads.append((flip_positions(encode(rng.getrandbits(DATA_W)), pattern + [inside]),
                      len(pattern) + 1))

    # random data with 0 to 6 errors
    for weight in range(7):
        count = 40 if weight < 3 else 300
        for _ in range(count):
            code = encode(rng.getrandbits(DATA_W))
            reads.append((flip_positions(code, rng.sample(range(LENGTH), weight)), weight))

    # edge positions
    edges = [0, 1, 8, 9, 17, 18, 19, 145, 146, 272, 273]
    for first in edges:
        for second in edges:
            if first < second:
                code = encode(rng.getrandbits(DATA_W))
                reads.append((flip_positions(code, [first, second]), 2))
    return data_words, reads


HEADER = """\
# E data {code[1], code[0]}
# D read out_code out_flip corrected uncorrectable s1 s3 errors
# Pairs are packed as {code[1], code[0]} (274 bits). errors is the number of
# bits flipped from a codeword (or 274 ones) to make the read pair.
"""


def format_encode(data):
    return "E %064x %069x" % (data, encode(data))


def format_decode(read, errors):
    out_code, flip, corrected, uncorrectable, s1, s3 = decode(read)
    return "D %069x %069x %069x %d %d %03x %03x %d" % (
        read, out_code, flip, corrected, uncorrectable, s1, s3, errors)


def self_check():
    """Construction facts that the specification states."""
    problems = []
    if M1 != 0x211 or M3 != 0x259:
        problems.append("minimal polynomials %x %x" % (M1, M3))
    if G != GENERATOR:
        problems.append("generator %x, specified %x" % (G, GENERATOR))
    if (~linear_check(ALL_DATA)) & ((1 << CHECK_W) - 1) != MASK:
        problems.append("mask differs from the inverted check of all-ones data")
    if encode(ALL_DATA) != ALL_PAIR:
        problems.append("all-ones data does not encode to the erased pair")
    return problems


def check_file(path):
    """Returns the number of lines compared; raises on a difference."""
    compared = 0
    with open(path, encoding="ascii") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if fields[0] == "E" and len(fields) == 3:
                expected = format_encode(int(fields[1], 16))
            elif fields[0] == "D" and len(fields) == 9:
                expected = format_decode(int(fields[1], 16), int(fields[8]))
            else:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            if expected != text:
                raise ValueError("%s:%d: differs, recomputed\n%s" % (path, number, expected))
            compared += 1
    if compared == 0:
        raise ValueError("%s: no vectors" % path)
    return compared


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=274)
    parser.add_argument("--out", default="dv/cases/bch_vectors.txt")
    parser.add_argument("--check", action="store_true", help="recompute the file and compare")
    args = parser.parse_args()

    problems = self_check()
    if problems:
        for problem in problems:
            print("FAIL bch_ref: %s" % problem)
        return 1

    if args.check:
        try:
            compared = check_file(args.out)
        except (OSError, ValueError) as error:
            print("FAIL bch_ref: %s" % error)
            return 1
        print("PASS bch_ref: %d vectors of %s" % (compared, args.out))
        return 0

    rng = random.Random(args.seed)
    data_words, reads = build_vectors(rng)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# generated by dv/unit/bch/bch_ref.py --seed %d\n" % args.seed)
        out.write(HEADER)
        for data in data_words:
            out.write(format_encode(data) + "\n")
        for read, errors in reads:
            out.write(format_decode(read, errors) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

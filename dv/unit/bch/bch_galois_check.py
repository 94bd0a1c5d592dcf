#!/usr/bin/env python3
# =============================================================================
# bch_galois_check.py : BCH vector set against the galois package
# =============================================================================
"""Check the BCH pair code and its committed vectors with the galois package.

The code is rebuilt from galois alone: the field, the generator of the
(511, 493) BCH code, the mask and the pair layout. Every encode and decode
line of the vector file is then recomputed and compared. Exits 1 on any
difference, an unparsed line, an empty file or a missing package.
"""

import argparse
import sys

import numpy as np

try:
    import galois
except ImportError:
    print("FAIL bch_galois_check: the galois package is not installed")
    sys.exit(1)

FULL_N       = 511
FULL_K       = 493
LINE_DATA_W  = 128
LINE_CHECK_W = 9
LINE_W       = LINE_DATA_W + LINE_CHECK_W
DATA_W       = 2 * LINE_DATA_W
CHECK_W      = 2 * LINE_CHECK_W
LENGTH       = DATA_W + CHECK_W
PAD          = FULL_N - LENGTH
GENERATOR    = 0x495C9
MASK         = 0x1FEDB
CHECK_ALL    = (1 << CHECK_W) - 1

GF2 = galois.GF(2)
FIELD = galois.GF(2**9, irreducible_poly="x^9 + x^4 + 1")
ALPHA = FIELD(2)


class Mismatch(Exception):
    pass


def require(condition, what):
    if not condition:
        raise Mismatch(what)


# -----------------------------------------------------------------------------
# Code from galois
# -----------------------------------------------------------------------------
def build_code():
    require(FIELD.irreducible_poly.is_primitive(), "x^9 + x^4 + 1 is not primitive")
    require(int(FIELD.irreducible_poly) == 0x211, "field polynomial")
    m1 = ALPHA.minimal_poly()
    m3 = (ALPHA**3).minimal_poly()
    require(int(m1) == 0x211, "m1 is %x" % int(m1))
    require(int(m3) == 0x259, "m3 is %x" % int(m3))
    require(int(m1 * m3) == GENERATOR, "m1 m3 is %x" % int(m1 * m3))

    code = galois.BCH(FULL_N, FULL_K, extension_field=FIELD, alpha=ALPHA)
    require(code.t == 2 and code.d == 5, "designed distance %d" % code.d)
    require(int(code.generator_poly) == GENERATOR,
            "galois generator %x, specified %x" % (int(code.generator_poly), GENERATOR))
    return code


def check_bit_order(code):
    """Index 0 of a galois vector must be the highest degree, parity last.

    A message with a one at index i must give a codeword that holds x^(n-1-i)
    and is a multiple of g(x) when index t is read as degree n-1-t.
    """
    g = galois.Poly.Int(GENERATOR)
    for index in (0, 1, FULL_K // 2, FULL_K - 1):
        message = GF2.Zeros(FULL_K)
        message[index] = 1
        codeword = code.encode(message)
        require(np.array_equal(codeword[:FULL_K], message), "systematic part not first")
        poly = galois.Poly(codeword)
        require(poly.degree == FULL_N - 1 - index, "message index %d degree" % index)
        require(poly % g == galois.Poly.Zero(), "codeword not a multiple of g")


# -----------------------------------------------------------------------------
# Pair layout
# -----------------------------------------------------------------------------
def pair_to_positions(pair):
    """Codeword bits of a packed pair {code[1], code[0]} by position."""
    positions = [0] * LENGTH
    for line in range(2):
        word = (pair >> (line * LINE_W)) & ((1 << LINE_W) - 1)
        for bit in range(LINE_DATA_W):
            positions[CHECK_W + line * LINE_DATA_W + bit] = (word >> bit) & 1
        for bit in range(LINE_CHECK_W):
            positions[line * LINE_CHECK_W + bit] = (word >> (LINE_DATA_W + bit)) & 1
    return positions


def positions_to_pair(positions):
    pair = 0
    for line in range(2):
        word = 0
        for bit in range(LINE_DATA_W):
            word |= positions[CHECK_W + line * LINE_DATA_W + bit] << bit
        for bit in range(LINE_CHECK_W):
            word |= positions[line * LINE_CHECK_W + bit] << (LINE_DATA_W + bit)
        pair |= word << (line * LINE_W)
    return pair


def to_vector(positions):
    """Full-length galois vector, highest degree first, shortened part zero."""
    return GF2([0] * PAD + positions[::-1])


def from_vector(vector):
    values = np.asarray(vector).astype(int).tolist()
    return values[PAD:][::-1], values[:PAD]


def apply_mask(positions):
    return [bit ^ ((MASK >> position) & 1) if position < CHECK_W else bit
            for position, bit in enumerate(positions)]


# -----------------------------------------------------------------------------
# Encode and decode with galois
# -----------------------------------------------------------------------------
def galois_positions(code, data):
    message = GF2([0] * (FULL_K - DATA_W) + [(data >> i) & 1 for i in range(DATA_W)][::-1])
    positions, padded = from_vector(code.encode(message))
    require(not any(padded), "shortened part of a codeword not zero")
    return positions


def galois_encode(code, data):
    return positions_to_pair(apply_mask(galois_positions(code, data)))


def check_mask(code):
    positions = galois_positions(code, (1 << DATA_W) - 1)
    linear = sum(bit << position for position, bit in enumerate(positions[:CHECK_W]))
    require(~linear & CHECK_ALL == MASK, "mask %x, specified %x" % (~linear & CHECK_ALL, MASK))
    require(galois_encode(code, (1 << DATA_W) - 1) == (1 << (2 * LINE_W)) - 1,
            "all-ones data is not the erased pair")


POWERS_1 = ALPHA ** np.arange(LENGTH)
POWERS_3 = ALPHA ** (3 * np.arange(LENGTH))


def galois_syndromes(positions):
    bits = FIELD(positions)
    return int(np.sum(bits * POWERS_1)), int(np.sum(bits * POWERS_3))


def galois_decode_all(code, pairs):
    """Returns (out_code, flip, corrected, uncorrectable, s1, s3) of each pair."""
    reads = [apply_mask(pair_to_positions(pair)) for pair in pairs]
    vectors = GF2(np.stack([to_vector(read) for read in reads]))
    decoded, errors = code.decode(vectors, output="codeword", errors=True)
    results = []
    for pair, read, row, count in zip(pairs, reads, decoded, errors):
        s1, s3 = galois_syndromes(read)
        positions, padded = from_vector(row)
        # A correction in the shortened part is a locator root outside the pair.
        if count < 0 or any(padded):
            results.append((pair, 0, 0, 1, s1, s3))
            continue
        flip = positions_to_pair([a ^ b for a, b in zip(read, positions)])
        corrected = bin(flip).count("1")
        require(corrected == count, "galois error count %d, flips %d" % (count, corrected))
        results.append((pair ^ flip, flip, corrected, 0, s1, s3))
    return results


# -----------------------------------------------------------------------------
# Vector file
# -----------------------------------------------------------------------------
def check_file(code, path):
    encodes = 0
    decode_lines = []
    with open(path, encoding="ascii") as handle:
        lines = handle.readlines()
    require(lines and lines[0].startswith("# generated by dv/unit/bch/bch_ref.py --seed "),
            "%s: banner line missing" % path)
    for number, text in enumerate(lines, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split()
        where = "%s:%d" % (path, number)
        if fields[0] == "E" and len(fields) == 3:
            data = int(fields[1], 16)
            expected = int(fields[2], 16)
            seen = galois_encode(code, data)
            require(seen == expected, "%s: encode %069x, file %069x" % (where, seen, expected))
            encodes += 1
        elif fields[0] == "D" and len(fields) == 9:
            expected = (int(fields[2], 16), int(fields[3], 16), int(fields[4]),
                        int(fields[5]), int(fields[6], 16), int(fields[7], 16))
            decode_lines.append((where, int(fields[1], 16), expected))
        else:
            raise Mismatch("%s: unparsed line" % where)
    require(encodes > 0 and decode_lines, "%s: no encode or no decode vectors" % path)

    results = galois_decode_all(code, [read for _, read, _ in decode_lines])
    for (where, _, expected), seen in zip(decode_lines, results):
        require(seen == expected, "%s: decode %s, file %s"
                % (where, [hex(v) for v in seen], [hex(v) for v in expected]))
    return encodes, len(decode_lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", nargs="?", default="dv/cases/bch_vectors.txt")
    args = parser.parse_args()
    try:
        code = build_code()
        check_bit_order(code)
        check_mask(code)
        encodes, decodes = check_file(code, args.vectors)
    except (OSError, ValueError, Mismatch) as error:
        print("FAIL bch_galois_check: %s" % error)
        return 1
    print("PASS bch_galois_check: generator %x, mask %x, %d encode and %d decode vectors"
          % (GENERATOR, MASK, encodes, decodes))
    return 0


if __name__ == "__main__":
    sys.exit(main())

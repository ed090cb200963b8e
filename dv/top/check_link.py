import random
import sys

import galois
import numpy as np
import reedsolo

MARKER = 0x5A5AA5A5
BLOCK_WORDS = 64
DATA_WORDS = 59
PARITY_WORDS = 4
PARITY_BYTES = 16
MAX_BYTE_ERRORS = 8
GF_POLY = 0x11D


def word_bytes(words):
    out = bytearray()
    for word in words:
        out += word.to_bytes(4, "big")
    return out


# FIELD CROSS-CHECK
def check_field():
    field = galois.GF(2**8, irreducible_poly=GF_POLY, compile="python-calculate")
    rng = random.Random(11)
    left = [rng.randrange(256) for _ in range(4096)]
    right = [rng.randrange(256) for _ in range(4096)]
    expected = np.array(field(left) * field(right), dtype=int)
    for a, b, product in zip(left, right, expected):
        if reedsolo.gf_mul(a, b) != product:
            return f"field mismatch: {a:#04x} * {b:#04x} is {reedsolo.gf_mul(a, b):#04x}, galois gives {product:#04x}"

    # The generator polynomial has the roots alpha^0 to alpha^15, built here in galois.
    generator = galois.Poly([1], field=field)
    for i in range(PARITY_BYTES):
        generator *= galois.Poly([1, int(field(2) ** i)], field=field)
    theirs = [int(c) for c in generator.coeffs]
    ours = list(reedsolo.rs_generator_poly(PARITY_BYTES, fcr=0, generator=2))
    if theirs != ours:
        return "galois and reedsolo disagree on the generator polynomial"
    return None


# LINK FILE
def parse(path):
    segments = [[]]
    end_count = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if end_count is not None:
                raise ValueError(f"line {number}: text after the end line")
            if fields == ["reset"]:
                segments.append([])
            elif len(fields) == 2 and fields[0] == "end":
                end_count = int(fields[1])
            elif len(fields) == 2 and all(len(f) == 8 for f in fields):
                segments[-1].append((int(fields[0], 16), int(fields[1], 16)))
            else:
                raise ValueError(f"line {number}: cannot parse {line.rstrip()!r}")
    if end_count is None:
        raise ValueError("no end line, the simulation did not finish the file")
    total = sum(len(s) for s in segments)
    if total != end_count:
        raise ValueError(f"end line counts {end_count} words, file holds {total}")
    return segments


# BLOCK CHECKS
def check_block(codec, block, where):
    sent = [pair[0] for pair in block]
    flipped = [pair[1] for pair in block]
    if sent[0] != MARKER or flipped[0] != MARKER:
        return f"{where}: word 0 is {sent[0]:08x}, not the marker"

    data = word_bytes(sent[1 : 1 + DATA_WORDS])
    parity = word_bytes(sent[1 + DATA_WORDS :])
    expected = bytes(codec.encode(data))[len(data) :]
    if parity != expected:
        return f"{where}: parity {parity.hex()} differs from reedsolo {expected.hex()}"

    received = word_bytes(flipped[1:])
    errors = sum(1 for a, b in zip(received, data + parity) if a != b)
    if errors > MAX_BYTE_ERRORS:
        return f"{where}: {errors} byte errors injected, more than the code corrects"
    try:
        decoded = bytes(codec.decode(received)[0])
    except reedsolo.ReedSolomonError as error:
        return f"{where}: decode failed ({error})"
    if decoded != bytes(data):
        return f"{where}: decoded data differs from the sent data"
    return None


def main():
    if len(sys.argv) != 2:
        print("usage: check_link.py <name>.link")
        return 2
    path = sys.argv[1]
    codec = reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=GF_POLY, generator=2)

    problem = check_field()
    if problem:
        print(f"FAIL {path}: {problem}")
        return 1

    try:
        segments = parse(path)
    except (OSError, ValueError) as error:
        print(f"FAIL {path}: {error}")
        return 1

    # A block cut by a reset is expected, every other block must be complete.
    blocks = 0
    corrected = 0
    for index, segment in enumerate(segments):
        whole = len(segment) - len(segment) % BLOCK_WORDS
        if whole != len(segment) and index == len(segments) - 1:
            print(f"FAIL {path}: {len(segment) % BLOCK_WORDS} words of a block left at the end")
            return 1
        for start in range(0, whole, BLOCK_WORDS):
            block = segment[start : start + BLOCK_WORDS]
            problem = check_block(codec, block, f"segment {index} block {start // BLOCK_WORDS}")
            if problem:
                print(f"FAIL {path}: {problem}")
                return 1
            corrected += sum(1 for sent, flipped in block if sent != flipped)
            blocks += 1

    print(f"PASS {path}: {blocks} blocks decoded, {corrected} flipped words corrected, field checked")
    return 0


if __name__ == "__main__":
    sys.exit(main())

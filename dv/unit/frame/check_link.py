import sys

import reedsolo

MARKER = 0x5A5AA5A5
PAD = 0x00000000
DATA_WORDS = 59
PARITY_WORDS = 4
BLOCK_WORDS = 1 + DATA_WORDS + PARITY_WORDS
PARITY_BYTES = 16


def read_words(path):
    with open(path) as f:
        return [int(line, 16) for line in f if line.strip()]


def word_bytes(words):
    return b"".join(w.to_bytes(4, "big") for w in words)


def main() -> int:
    link = read_words(sys.argv[1])
    expected = read_words(sys.argv[2])
    codec = reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=0x11D, generator=2)
    errors = []

    if len(link) % BLOCK_WORDS != 0:
        errors.append(f"{len(link)} link words is not a whole number of blocks")

    payload = []
    pads = 0
    blocks = len(link) // BLOCK_WORDS
    for b in range(blocks):
        block = link[b * BLOCK_WORDS:(b + 1) * BLOCK_WORDS]
        if block[0] != MARKER:
            errors.append(f"block {b}: marker {block[0]:08x}")
        data = block[1:1 + DATA_WORDS]
        parity = block[1 + DATA_WORDS:]
        codeword = word_bytes(data + parity)

        # Parity against the reference encoder
        reference = bytes(codec.encode(word_bytes(data)))[-PARITY_BYTES:]
        if word_bytes(parity) != reference:
            errors.append(f"block {b}: parity {word_bytes(parity).hex()} expected {reference.hex()}")

        # Whole block decodes clean
        try:
            decoded, _, errata = codec.decode(codeword)
            if bytes(decoded) != word_bytes(data) or len(errata) != 0:
                errors.append(f"block {b}: decoder corrected {len(errata)} bytes")
        except reedsolo.ReedSolomonError as exc:
            errors.append(f"block {b}: does not decode ({exc})")

        for w in data:
            if w == PAD:
                pads += 1
            else:
                payload.append(w)

    if payload != expected:
        first = next((i for i, (a, e) in enumerate(zip(payload, expected)) if a != e),
                     min(len(payload), len(expected)))
        errors.append(f"payload differs at word {first}: {len(payload)} words sent, "
                      f"{len(expected)} expected")

    for line in errors[:20]:
        print("ERROR", line)
    if errors:
        print(f"FAIL check_link: {len(errors)} errors")
        return 1
    print(f"check_link: {blocks} blocks decode, {len(payload)} words in order, {pads} pads")
    return 0


if __name__ == "__main__":
    sys.exit(main())

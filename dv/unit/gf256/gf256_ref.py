import random
import sys
from pathlib import Path

import galois
import reedsolo

PRIM_POLY = 0x11D
PARITY_BYTES = 16
DATA_BYTES = 236
NUM_MESSAGES = 24


def main() -> int:
    out = Path(sys.argv[1])
    field = galois.GF(2**8, irreducible_poly=PRIM_POLY, primitive_element=2)
    alpha = field(2)

    # Products
    values = field(list(range(256)))
    table = values[:, None] * values[None, :]
    with open(out / "products.hex", "w") as f:
        for row in table:
            f.writelines(f"{int(v):02x}\n" for v in row)

    # Generator polynomial, lowest power first
    gen = galois.Poly([1], field=field)
    for i in range(PARITY_BYTES):
        gen *= galois.Poly([1, alpha**i], field=field)
    code = galois.ReedSolomon(255, 255 - PARITY_BYTES, field=field, alpha=alpha, c=0)
    if gen != code.generator_poly:
        print("galois generator polynomials disagree")
        return 1
    with open(out / "generator.hex", "w") as f:
        f.writelines(f"{int(v):02x}\n" for v in reversed(gen.coeffs))

    # Messages and their parity
    rng = random.Random(11)
    codec = reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=PRIM_POLY, generator=2)
    messages = [bytes(DATA_BYTES), bytes([0xFF] * DATA_BYTES)]
    messages += [bytes(rng.randrange(256) for _ in range(DATA_BYTES))
                 for _ in range(NUM_MESSAGES - len(messages))]
    with open(out / "messages.hex", "w") as fm, open(out / "parity.hex", "w") as fp:
        for message in messages:
            parity = bytes(codec.encode(message))[DATA_BYTES:]
            check = code.encode(field(list(message)))[DATA_BYTES:]
            if list(parity) != [int(v) for v in check]:
                print("reedsolo and galois parity disagree")
                return 1
            fm.writelines(message[i:i + 4].hex() + "\n" for i in range(0, DATA_BYTES, 4))
            fp.writelines(parity[i:i + 4].hex() + "\n" for i in range(0, PARITY_BYTES, 4))
    return 0


if __name__ == "__main__":
    sys.exit(main())

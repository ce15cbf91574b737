#!/usr/bin/env python3
"""Flits encoded and decoded with galois, for the lane monitor's check of its own code.

Each line holds a clear flit (parity bytes zero), its 16 parity bytes, a received flit with
at most one symbol error per codeword, and the number of symbols galois corrects in it.
"""
import random
import sys

import galois

FLIT_BYTES = 256
PARITY_FIRST = 236
PARITY_BYTES = 16
CODEWORDS = 8


def symbol_bytes(codeword):
    data = [b for b in range(codeword, FLIT_BYTES, CODEWORDS)
            if not PARITY_FIRST <= b < PARITY_FIRST + PARITY_BYTES]
    parity = [b for b in range(codeword, FLIT_BYTES, CODEWORDS)
              if PARITY_FIRST <= b < PARITY_FIRST + PARITY_BYTES]
    return data + parity


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    count = int(sys.argv[2]) if len(sys.argv) > 2 else 64
    rng = random.Random(seed)
    # Pure Python is quicker than numba's compile for the few flits of a check
    field = galois.GF(2**8, compile="python-calculate")
    code = galois.ReedSolomon(255, 253, field=field)
    layout = [symbol_bytes(i) for i in range(CODEWORDS)]

    def encode(flit):
        coded = list(flit)
        for symbols in layout:
            codeword = code.encode(field([flit[b] for b in symbols[:30]]))
            for b, value in zip(symbols, codeword):
                coded[b] = int(value)
        return coded

    # The example of the specification: a lone type byte of 0x01
    example = [0] * FLIT_BYTES
    example[0] = 1
    coded = encode(example)
    if coded[240] != 0x05 or coded[248] != 0xCA or sum(1 for v in coded[PARITY_FIRST:252] if v) != 2:
        sys.exit(f"galois parity of a lone type byte 0x01: {bytes(coded[PARITY_FIRST:252]).hex()}")

    for n in range(count):
        if n == 0:
            flit = [0] * FLIT_BYTES
        elif n == 1:
            flit = example
        elif n == 2:
            flit = [0xFF] * FLIT_BYTES
        else:
            flit = [rng.randrange(256) for _ in range(FLIT_BYTES)]
        flit = [0 if PARITY_FIRST <= b < PARITY_FIRST + PARITY_BYTES else v for b, v in enumerate(flit)]
        coded = encode(flit)
        received = list(coded)
        for symbols in layout:
            if n >= 3 and rng.random() < 0.5:
                received[rng.choice(symbols)] ^= rng.randrange(1, 256)
        corrected = 0
        for symbols in layout:
            _, errors = code.decode(field([received[b] for b in symbols]), errors=True)
            if errors < 0:
                corrected = -1
                break
            corrected += int(errors)
        print(bytes(flit).hex(), bytes(coded[PARITY_FIRST:PARITY_FIRST + PARITY_BYTES]).hex(),
              bytes(received).hex(), corrected)


if __name__ == "__main__":
    main()

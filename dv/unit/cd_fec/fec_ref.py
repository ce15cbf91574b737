#!/usr/bin/env python3
"""galois reference for the cd_fec testbench: flits, parity, errors and decoder outcomes."""

import argparse
import os
import random
import sys
import zlib

try:
    import numpy as np
    import galois
except ImportError as error:
    print(f"ERROR fec_ref.py cannot import {error.name}; install it with pip install galois")
    sys.exit(2)

FLIT_BYTES = 256
BEAT_BYTES = 64
PARITY_FIRST = 236
PARITY_LAST = 251
CODEWORDS = 8
# Beats out of data mode after which the design has drained its hold buffer
# (the checker bounds the drain at 32 cycles, and every beat takes one or more)
DRAIN_BEATS = 32

# Window outcomes, as the testbench numbers them
CLEAN = 0
CORRECTED = 1
UNCORRECTABLE = 2
ZERO_TYPE = 3

# The field starts in galois's pure-Python mode, which needs no numba compile (about
# 10 s of CPU per run). A case with many symbol errors switches to numba before it
# decodes, because pure Python takes about 50 ms per corrected window. Both modes
# give the same values.
GF = galois.GF(2**8, compile="python-calculate")
RS = galois.ReedSolomon(255, 253, field=GF)
JIT_ERRORS = 500


def is_parity(byte):
    return PARITY_FIRST <= byte <= PARITY_LAST


# Symbol order per codeword: covered bytes in wire order, then the two parity bytes
SYMBOLS = []
for index in range(CODEWORDS):
    wire = range(index, FLIT_BYTES, CODEWORDS)
    SYMBOLS.append([b for b in wire if not is_parity(b)] + [b for b in wire if is_parity(b)])
assert all(len(symbols) == 32 for symbols in SYMBOLS)
assert sorted(b for symbols in SYMBOLS for b in symbols) == list(range(FLIT_BYTES))


def set_crc(flit):
    """CRC fields as cd_rtx writes them, with the parity bytes taken as zero."""
    body = bytearray(flit)
    body[PARITY_FIRST:PARITY_LAST + 1] = bytes(PARITY_LAST - PARITY_FIRST + 1)
    first = zlib.crc32(bytes(body[0:124]))
    second = zlib.crc32(bytes(body[128:252]), first)
    flit[124:128] = first.to_bytes(4, "little")
    flit[252:256] = second.to_bytes(4, "little")


def crc_good(flit):
    check = bytearray(flit)
    set_crc(check)
    return check[124:128] == flit[124:128] and check[252:256] == flit[252:256]


def encode(flit):
    """Copy of the flit with galois's parity in bytes 236 to 251."""
    messages = GF(np.array([[flit[b] for b in SYMBOLS[i][:30]] for i in range(CODEWORDS)]))
    codewords = RS.encode(messages)
    out = bytearray(flit)
    for i in range(CODEWORDS):
        out[SYMBOLS[i][30]] = int(codewords[i][30])
        out[SYMBOLS[i][31]] = int(codewords[i][31])
    return out


def decode(window):
    """Outcome, symbols corrected and the window after correction."""
    received = GF(np.array([[window[b] for b in SYMBOLS[i]] for i in range(CODEWORDS)]))
    decoded, counts = RS.decode(received, output="codeword", errors=True)
    if any(int(n) < 0 for n in counts):
        return UNCORRECTABLE, 0, bytearray(window)
    fixed = bytearray(window)
    for i in range(CODEWORDS):
        for symbol, byte in enumerate(SYMBOLS[i]):
            fixed[byte] = int(decoded[i][symbol])
    corrected = sum(int(n) for n in counts)
    if fixed[0] == 0:
        return ZERO_TYPE, corrected, fixed
    return (CORRECTED if corrected else CLEAN), corrected, fixed


def opens_window(beat):
    return beat[0] != 0 or sum(bin(b).count("1") for b in beat[1:8]) >= 2


def hex_bytes(data):
    return bytes(reversed(data)).hex()


class Stream:
    """Received beats and mode changes, with the flits they were made from."""

    def __init__(self, rng):
        self.rng = rng
        self.events = []
        self.sent = {}
        self.single = set()
        self.flits = 0
        self.errors_put = 0
        self.marked = False
        self.resets = 0

    def random_flit(self, type_byte=None):
        flit = bytearray(self.rng.getrandbits(8) for _ in range(FLIT_BYTES))
        flit[0] = type_byte if type_byte is not None else self.rng.randrange(1, 256)
        set_crc(flit)
        return encode(flit)

    def idle(self, count=1):
        for _ in range(count):
            beat = bytearray(BEAT_BYTES)
            if self.marked:
                beat[8:] = bytes(self.rng.getrandbits(8) for _ in range(BEAT_BYTES - 8))
            self.events.append(("beat", beat))

    def flit(self, flit, errors=()):
        """Send a flit with (byte, xor value) errors; the start beat's index marks it."""
        self.sent[len(self.events)] = bytes(flit)
        per_codeword = [0] * CODEWORDS
        for byte, _ in errors:
            per_codeword[byte % CODEWORDS] += 1
        if max(per_codeword) <= 1:
            self.single.add(len(self.events))
        wire = bytearray(flit)
        for byte, value in errors:
            wire[byte] ^= value
        self.errors_put += len(errors)
        self.flits += 1
        for beat in range(4):
            self.events.append(("beat", wire[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]))

    def beat(self, data):
        self.events.append(("beat", bytearray(data)))

    def mode(self, on):
        self.events.append(("mode", on))

    def fec(self, on):
        self.events.append(("fec", on))

    def reset(self, cycles, mode, fec):
        """Link reset held for some cycles, with data mode and FEC as they are during it."""
        self.events.append(("reset", (cycles, mode, fec)))
        self.resets += 1

    def value(self):
        return self.rng.randrange(1, 256)

    def symbol_error(self, codeword, symbol):
        return (SYMBOLS[codeword][symbol], self.value())


def frame(stream, fec_on):
    """Framing and decoding of the received stream, window by window.

    A window is tagged fast when no window since data mode began has had a
    non-zero syndrome, so the design must still be on its fast path for it.
    A drain of the segment before can still be under way when data mode comes
    back, so that segment's errors count too unless data mode was off for
    DRAIN_BEATS beats or more.
    """
    expected = []
    window = None
    start = None
    mode = False
    dirty = False
    gap = DRAIN_BEATS
    stats = {"miscorrected": 0, "miscorrected_crc_bad": 0, "not_restored": 0}
    for index, (kind, data) in enumerate(stream.events):
        if kind == "fec":
            fec_on = data
            continue
        if kind == "reset":
            expected.append(("rst",))
            _, mode, fec_on = data
            window = None
            dirty = False
            gap = DRAIN_BEATS
            continue
        if kind == "mode":
            if mode and not data:
                if window is not None:
                    expected.append(("cut", not dirty, bytes(window[:BEAT_BYTES])))
                expected.append(("seg",))
                gap = 0
            if data and not mode and gap >= DRAIN_BEATS:
                dirty = False
            mode = data
            window = None
            continue
        if not mode:
            gap += 1
            continue
        if window is None:
            opens = opens_window(data) if fec_on else data[0] != 0
            if opens:
                window = bytearray(data)
                start = index
            else:
                expected.append(("idle", data))
            continue
        window += data
        if len(window) < FLIT_BYTES:
            continue
        if fec_on:
            outcome, corrected, fixed = decode(window)
        else:
            outcome, corrected, fixed = CLEAN, 0, bytearray(window)
        sent = stream.sent.get(start)
        if outcome == CORRECTED and sent is not None and fixed != sent:
            stats["miscorrected"] += 1
            if not crc_good(fixed):
                stats["miscorrected_crc_bad"] += 1
        if fec_on and start in stream.single and fixed != sent:
            stats["not_restored"] += 1
        expected.append(("win", outcome, corrected, not dirty, bytes(window), fixed))
        if fec_on and fixed != window or outcome == UNCORRECTABLE:
            dirty = True
        window = None
    return expected, stats


# Receive cases

def case_single(stream):
    rng = stream.rng
    for codeword in range(CODEWORDS):
        for symbol in range(32):
            stream.flit(stream.random_flit(), [stream.symbol_error(codeword, symbol)])
            stream.idle(rng.randrange(1, 4))
    for _ in range(16):
        errors = [stream.symbol_error(i, rng.randrange(32)) for i in range(CODEWORDS)]
        stream.flit(stream.random_flit(), errors)
        stream.idle(rng.randrange(1, 4))
        stream.flit(stream.random_flit())
        stream.idle(rng.randrange(1, 4))


def case_double(stream):
    rng = stream.rng
    for _ in range(400):
        codeword = rng.randrange(CODEWORDS)
        first, second = rng.sample(range(32), 2)
        errors = [stream.symbol_error(codeword, first), stream.symbol_error(codeword, second)]
        if rng.random() < 0.3:
            other = rng.choice([i for i in range(CODEWORDS) if i != codeword])
            errors.append(stream.symbol_error(other, rng.randrange(32)))
        stream.flit(stream.random_flit(), errors)
        stream.idle(rng.randrange(1, 4))


def case_parity_crc(stream):
    rng = stream.rng
    fields = list(range(PARITY_FIRST, PARITY_LAST + 1)) + list(range(124, 128)) + list(range(252, 256))
    for byte in fields:
        stream.flit(stream.random_flit(), [(byte, stream.value())])
        stream.idle(rng.randrange(1, 4))
    for _ in range(64):
        chosen = {}
        for byte in rng.sample(fields, rng.randrange(2, 9)):
            chosen.setdefault(byte % CODEWORDS, byte)
        stream.flit(stream.random_flit(), [(byte, stream.value()) for byte in chosen.values()])
        stream.idle(rng.randrange(1, 4))


def random_errors(stream, kind):
    rng = stream.rng
    if kind == "clean":
        return []
    if kind == "double":
        codeword = rng.randrange(CODEWORDS)
        first, second = rng.sample(range(32), 2)
        return [stream.symbol_error(codeword, first), stream.symbol_error(codeword, second)]
    codewords = rng.sample(range(CODEWORDS), rng.randrange(1, CODEWORDS + 1))
    return [stream.symbol_error(i, rng.randrange(32)) for i in codewords]


def case_b2b(stream):
    rng = stream.rng
    patterns = [["single", "single", "single", "single"], ["single", "clean", "clean", "clean"],
                ["clean", "single", "clean"], ["single", "double", "single", "clean"],
                ["double", "clean", "single"]]
    for run in range(60):
        kinds = patterns[run] if run < len(patterns) else [
            rng.choice(["clean", "single", "single", "double"]) for _ in range(rng.randrange(2, 9))]
        for kind in kinds:
            stream.flit(stream.random_flit(), random_errors(stream, kind))
        stream.idle(rng.randrange(1, 7))


def case_burst(stream):
    rng = stream.rng
    for run in range(8):
        count = rng.randrange(20, 64)
        if run % 2 == 0:
            kinds = ["single"] + ["clean"] * (count - 1)
        else:
            kinds = [rng.choice(["clean", "single", "single", "double"]) for _ in range(count)]
        for kind in kinds:
            stream.flit(stream.random_flit(), random_errors(stream, kind))
        stream.idle(rng.randrange(1, 9))


def case_short_idle(stream):
    """Erred flits with idle runs too short for the design to drop an idle beat."""
    rng = stream.rng
    for gap in (1, 2, 3, 4, 4, 3, 2, 1):
        for _ in range(30):
            kind = rng.choice(["single", "single", "double", "clean"])
            stream.flit(stream.random_flit(), random_errors(stream, kind))
            stream.idle(gap)
        stream.idle(rng.randrange(5, 12))


def case_toggle(stream):
    """FEC switched on and off while data mode is low."""
    rng = stream.rng
    for _ in range(24):
        for _ in range(rng.randrange(4, 12)):
            kind = rng.choice(["clean", "single", "double"])
            stream.flit(stream.random_flit(), random_errors(stream, kind))
            stream.idle(rng.randrange(0, 3))
            if rng.random() < 0.2:
                beat = bytearray(BEAT_BYTES)
                first, second = rng.sample(range(8, 64), 2)
                beat[first // 8] ^= 1 << (first % 8)
                beat[second // 8] ^= 1 << (second % 8)
                stream.beat(beat)
                stream.idle(3)
        stream.idle(rng.randrange(1, 6))
        stream.mode(0)
        stream.idle(1)
        stream.fec(rng.random() < 0.5)
        stream.idle(2)
        stream.mode(1)
        stream.idle(2)


def one_bit(rng, low, high):
    bit = rng.randrange(low * 8, high * 8 + 8)
    return bit // 8, 1 << (bit % 8)


def case_idle(stream):
    rng = stream.rng
    for _ in range(24):
        # Idle beat with a type bit flipped: four idle beats that decode to zero
        stream.idle(rng.randrange(1, 3))
        beat = bytearray(BEAT_BYTES)
        byte, value = one_bit(rng, 0, 0)
        beat[byte] ^= value
        stream.beat(beat)
        stream.idle(3 + rng.randrange(0, 3))

        # One set bit in bytes 1 to 7 opens no window
        beat = bytearray(BEAT_BYTES)
        byte, value = one_bit(rng, 1, 7)
        beat[byte] ^= value
        stream.beat(beat)
        stream.idle(rng.randrange(1, 3))

        # Two set bits in bytes 1 to 7 open one
        beat = bytearray(BEAT_BYTES)
        first, second = rng.sample(range(8, 64), 2)
        beat[first // 8] ^= 1 << (first % 8)
        beat[second // 8] ^= 1 << (second % 8)
        stream.beat(beat)
        stream.idle(3 + rng.randrange(0, 3))

        # Flit whose type byte loses its only set bit
        type_byte = 1 << rng.randrange(8)
        stream.flit(stream.random_flit(type_byte), [(0, type_byte)])
        stream.idle(rng.randrange(1, 3))

        # Flit whose type byte takes one bit error and stays non-zero
        flit = stream.random_flit()
        byte, value = one_bit(rng, 0, 0)
        if flit[0] ^ value == 0:
            value ^= 0x81
        stream.flit(flit, [(0, value)])
        stream.idle(rng.randrange(1, 3))

    # Flit with a zeroed type byte and header bytes too sparse to frame it
    for _ in range(4):
        flit = bytearray(stream.rng.getrandbits(8) for _ in range(FLIT_BYTES))
        flit[0] = 0x10
        flit[1:8] = bytes(7)
        flit[1 + rng.randrange(7)] = 1 << rng.randrange(8)
        set_crc(flit)
        stream.flit(encode(flit), [(0, 0x10)])
        stream.idle(6)

    # An erred idle beat that runs into a flit
    for _ in range(4):
        beat = bytearray(BEAT_BYTES)
        beat[0] = 1 << rng.randrange(8)
        stream.beat(beat)
        stream.idle(rng.randrange(0, 3))
        stream.flit(stream.random_flit())
        stream.idle(6)


def case_mode_end(stream):
    rng = stream.rng
    for _ in range(40):
        stream.flit(stream.random_flit(), random_errors(stream, rng.choice(["clean", "single"])))
        stream.idle(rng.randrange(0, 3))
        flit = stream.random_flit()
        wire = encode(flit)
        if rng.random() < 0.5:
            wire[SYMBOLS[rng.randrange(CODEWORDS)][rng.randrange(32)]] ^= stream.value()
        for beat in range(rng.randrange(1, 4)):
            stream.beat(wire[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES])
        stream.mode(0)
        stream.idle(rng.randrange(1, 4))
        stream.mode(1)
        stream.idle(rng.randrange(1, 4))


def case_random(stream):
    rng = stream.rng
    for _ in range(600):
        if rng.random() < 0.05:
            beat = bytearray(BEAT_BYTES)
            byte, value = one_bit(rng, 0, 7)
            beat[byte] ^= value
            stream.beat(beat)
        kind = rng.choices(["clean", "single", "double"], [6, 3, 1])[0]
        stream.flit(stream.random_flit(), random_errors(stream, kind))
        if rng.random() < 0.4:
            stream.idle(rng.randrange(1, 8))
        if rng.random() < 0.02:
            stream.mode(0)
            stream.idle(2)
            stream.mode(1)


def case_reset(stream):
    """Link resets at random points of the traffic, some with the correction path busy.

    Idle beats carry random bytes past the header, so a beat from before a reset
    that comes out after it cannot pass for one of the new idle beats.
    """
    rng = stream.rng
    stream.marked = True
    fec_on = stream.fec_at_start
    for episode in range(48):
        for _ in range(rng.randrange(2, 10)):
            kind = rng.choices(["clean", "single", "double"], [5, 4, 1])[0]
            stream.flit(stream.random_flit(), random_errors(stream, kind))
            stream.idle(rng.choice([0, 0, 1, 2, 5]))

        # Where the reset falls
        place = episode % 4
        if place == 0:
            # Inside a window
            wire = stream.random_flit()
            if rng.random() < 0.5:
                wire[SYMBOLS[rng.randrange(CODEWORDS)][rng.randrange(32)]] ^= stream.value()
            for beat in range(rng.randrange(1, 4)):
                stream.beat(wire[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES])
        elif place == 1:
            # Just behind an erred flit, while it waits for its decoder or is resent
            stream.flit(stream.random_flit(), random_errors(stream, "single"))
            for _ in range(rng.randrange(0, 6)):
                if rng.random() < 0.5:
                    stream.flit(stream.random_flit())
                else:
                    stream.idle()
        elif place == 2:
            # Inside an idle run on the correction path
            stream.flit(stream.random_flit(), random_errors(stream, "single"))
            stream.flit(stream.random_flit())
            stream.idle(rng.randrange(1, 4))
        else:
            stream.idle(rng.randrange(0, 3))

        # Data mode either stays up through the reset, or drops and may bring a new FEC mode
        if rng.random() < 0.5:
            stream.reset(rng.randrange(2, 6), True, fec_on)
        else:
            if rng.random() < 0.4:
                fec_on = not fec_on
            stream.reset(rng.randrange(2, 6), False, fec_on)
            stream.idle(rng.randrange(0, 3))
            stream.mode(1)
        stream.idle(rng.randrange(0, 4))


def case_drain(stream):
    """Data mode ends behind erred windows that wait for their corrections.

    The traffic is that of a link with a symbol error in every codeword and a
    second one in 30 % of the flits. Data mode comes back either at once, while
    the design still drains the windows before the end, or after the drain,
    and now and then FEC goes off in a short gap.
    """
    rng = stream.rng
    stream.marked = True
    fec_on = stream.fec_at_start

    def erred_flit():
        if not fec_on:
            return stream.flit(stream.random_flit())
        errors = [stream.symbol_error(i, rng.randrange(32)) for i in range(CODEWORDS)]
        if rng.random() < 0.3:
            codeword = rng.randrange(CODEWORDS)
            symbol = rng.choice([j for j in range(32) if SYMBOLS[codeword][j] != errors[codeword][0]])
            errors.append(stream.symbol_error(codeword, symbol))
        if rng.random() < 0.2:
            errors = []
        stream.flit(stream.random_flit(), errors)

    for episode in range(48):
        for _ in range(rng.randrange(2, 9)):
            erred_flit()
            stream.idle(rng.choice([0, 0, 0, 1, 2]))

        # What the end of data mode finds
        place = episode % 4
        if place == 0 or place == 3:
            if place == 3:
                stream.idle(rng.randrange(1, 3))
            wire = stream.random_flit()
            if fec_on and rng.random() < 0.5:
                wire[SYMBOLS[rng.randrange(CODEWORDS)][rng.randrange(32)]] ^= stream.value()
            for beat in range(rng.randrange(1, 4)):
                stream.beat(wire[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES])
        elif place == 1:
            erred_flit()
        else:
            erred_flit()
            stream.idle(rng.randrange(1, 6))

        stream.mode(0)
        if episode % 8 < 4:
            stream.idle(rng.randrange(1, 4))
            if rng.random() < 0.25:
                fec_on = not fec_on
                stream.fec(fec_on)
                stream.idle(1)
        else:
            stream.idle(rng.randrange(DRAIN_BEATS, DRAIN_BEATS + 8))
        stream.mode(1)
        stream.idle(rng.choice([0, 1, 2, 5]))


RECEIVE_CASES = {
    "single": case_single,
    "double": case_double,
    "parity_crc": case_parity_crc,
    "b2b": case_b2b,
    "burst": case_burst,
    "idle": case_idle,
    "mode_end": case_mode_end,
    "random": case_random,
    "short_idle": case_short_idle,
    "toggle": case_toggle,
    "reset": case_reset,
    "drain": case_drain,
}


# Transmit case

def write_encode(rng, out, count):
    flits = [bytearray(FLIT_BYTES), bytearray(b"\xff" * FLIT_BYTES)]
    for _ in range(count):
        flit = bytearray(rng.getrandbits(8) for _ in range(FLIT_BYTES))
        flit[0] = rng.randrange(1, 256)
        set_crc(flit)
        # The encoder must ignore what arrives in the parity bytes
        for byte in range(PARITY_FIRST, PARITY_LAST + 1):
            flit[byte] = rng.getrandbits(8)
        flits.append(flit)
    for flit in flits:
        out.write(f"tx {hex_bytes(flit)} {hex_bytes(encode(flit))}\n")


def check_code():
    """galois's code is the one the design uses: generator roots alpha and alpha^2 of 0x11D."""
    if int(GF.irreducible_poly) != 0x11D or int(GF.primitive_element) != 2:
        return "field is not GF(2^8) with x^8+x^4+x^3+x^2+1 and alpha 2"
    if list(RS.roots) != [GF(2), GF(4)] or not RS.is_systematic:
        return "generator is not (x - alpha)(x - alpha^2) in systematic form"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(list(RECEIVE_CASES) + ["encode"]))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--flits", type=int, default=300)
    parser.add_argument("--fec", choices=["on", "off"], default="on")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    problem = check_code()
    if problem:
        print(f"ERROR fec_ref.py: {problem}")
        return 1

    # Rows that differ only in plusargs share a file, so it appears whole or not at all
    rng = random.Random(args.seed)
    partial = f"{args.out}.{os.getpid()}"
    with open(partial, "w") as out:
        if args.case == "encode":
            write_encode(rng, out, args.flits)
        else:
            stream = Stream(rng)
            stream.fec_at_start = args.fec == "on"
            stream.mode(1)
            stream.idle(4)
            RECEIVE_CASES[args.case](stream)
            stream.idle(40)
            if stream.errors_put >= JIT_ERRORS:
                GF.compile("jit-lookup")
            expected, stats = frame(stream, args.fec == "on")
            for kind, data in stream.events:
                if kind == "mode":
                    out.write(f"mode {int(data)}\n")
                elif kind == "fec":
                    out.write(f"fec {int(data)}\n")
                elif kind == "reset":
                    out.write(f"reset {data[0]} {int(data[1])} {int(data[2])}\n")
                else:
                    out.write(f"rx {hex_bytes(data)}\n")
            for record in expected:
                if record[0] == "idle":
                    out.write(f"idle {hex_bytes(record[1])}\n")
                elif record[0] == "cut":
                    out.write(f"cut {int(record[1])} {hex_bytes(record[2])}\n")
                elif record[0] == "seg":
                    out.write("seg\n")
                elif record[0] == "rst":
                    out.write("rst\n")
                else:
                    _, outcome, corrected, fast, window, fixed = record
                    out.write(f"win {outcome} {corrected} {int(fast)} {hex_bytes(window)} {hex_bytes(fixed)}\n")
            outcomes = [record[1] for record in expected if record[0] == "win"]
            cuts = sum(1 for record in expected if record[0] == "cut")
            print(f"fec_ref.py {args.case}: {stream.flits} flits, {stream.errors_put} symbol errors, "
                  f"{outcomes.count(CLEAN)} clean, {outcomes.count(CORRECTED)} corrected, "
                  f"{outcomes.count(UNCORRECTABLE)} uncorrectable, {outcomes.count(ZERO_TYPE)} zero type, "
                  f"{cuts} cut, {stream.resets} resets, {stats['miscorrected']} miscorrected "
                  f"({stats['miscorrected_crc_bad']} with a CRC error)")
            if stats["not_restored"]:
                print(f"ERROR fec_ref.py: {stats['not_restored']} flits with one error per codeword "
                      "do not decode to the flit sent")
                return 1
            if stats["miscorrected"] != stats["miscorrected_crc_bad"]:
                print("ERROR fec_ref.py: a miscorrected flit passes both CRC fields")
                return 1
        out.write("end\n")
    os.replace(partial, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())

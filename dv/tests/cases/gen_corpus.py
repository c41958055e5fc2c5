#!/usr/bin/env python3
"""Writes the granule and block corpus for the decoder and encoder tests."""

import math
import random
import struct
import sys
from pathlib import Path

GRANULE = 1024
MATCH_START_MAX = GRANULE - 12
MATCH_END_MAX = GRANULE - 5
SEED = 20261220

WORDS = (
    "the of and to in is that for it as was with be by on not he this are or his from at which "
    "but have an they you were her all she there would their we him been has when who will more "
    "no if out so said what up its about into than them can only other new some could time these "
    "two may then do first any my now such like our over man me even most made after also did "
    "many before must through back years where much your way well down should because each just "
    "memory granule sector buffer cache read write line block compress decode table entry pointer"
).split()


# lz4 block building

def ext_bytes(value):
    out = []
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)
    return out


def encode(sequences, final):
    """Builds a block from (literals, offset, match length) sequences and the final literals."""
    out = []
    for lits, offset, mlen in sequences:
        lit_len = len(lits)
        mcode = mlen - 4
        out.append((min(lit_len, 15) << 4) | min(mcode, 15))
        if lit_len >= 15:
            out += ext_bytes(lit_len - 15)
        out += lits
        out += [offset & 0xFF, offset >> 8]
        if mcode >= 15:
            out += ext_bytes(mcode - 15)
    lit_len = len(final)
    out.append(min(lit_len, 15) << 4)
    if lit_len >= 15:
        out += ext_bytes(lit_len - 15)
    out += final
    return bytes(out)


def decode(block):
    """Decodes a 1 KB granule by the strict rules, or returns None for a malformed block."""
    out = bytearray()
    pos = 0
    end = len(block)

    def ext(p):
        total = 0
        while True:
            if p >= end:
                return None, p
            b = block[p]
            p += 1
            total += b
            if b != 255:
                return total, p

    while True:
        if pos >= end:
            return None
        token = block[pos]
        pos += 1
        lit_len = token >> 4
        if lit_len == 15:
            extra, pos = ext(pos)
            if extra is None:
                return None
            lit_len += extra
        if pos + lit_len > end:
            return None
        out += block[pos:pos + lit_len]
        pos += lit_len
        if pos == end:
            return bytes(out) if len(out) == GRANULE else None
        if pos + 2 > end:
            return None
        offset = block[pos] | (block[pos + 1] << 8)
        pos += 2
        mlen = token & 15
        if mlen == 15:
            extra, pos = ext(pos)
            if extra is None:
                return None
            mlen += extra
        mlen += 4
        start = len(out)
        if start > MATCH_START_MAX or offset == 0 or offset > start or start + mlen > MATCH_END_MAX:
            return None
        for _ in range(mlen):
            out.append(out[-offset])


# granules

def g_zero(rng):
    return bytes(GRANULE)


def g_smallint(rng):
    kind = rng.randrange(5)
    if kind == 0:
        vals = [rng.randrange(256) for _ in range(256)]
    elif kind == 1:
        vals = [rng.randrange(16) for _ in range(256)]
    elif kind == 2:
        start = rng.randrange(1000)
        vals = [start + i * rng.choice((1, 2, 4)) for i in range(256)]
    elif kind == 3:
        vals = [rng.choice((0, 0, 0, 1, 2, 3, 7, 100)) for _ in range(256)]
    else:
        return struct.pack("<512H", *[rng.randrange(64) for _ in range(512)])
    return struct.pack("<256I", *vals)


def g_pointer(rng):
    base = 0x00007F0000000000 | (rng.randrange(1 << 24) << 12)
    spread = rng.choice((1 << 12, 1 << 16, 1 << 20))
    vals = []
    for _ in range(128):
        if rng.random() < 0.15:
            vals.append(0)
        else:
            vals.append(base + (rng.randrange(spread) & ~7))
    return struct.pack("<128Q", *vals)


def g_text(rng):
    out = []
    size = 0
    while size < GRANULE:
        word = rng.choice(WORDS)
        if rng.random() < 0.08:
            word = word.capitalize()
        sep = ". " if rng.random() < 0.07 else " "
        piece = word + sep
        out.append(piece)
        size += len(piece)
    return "".join(out).encode()[:GRANULE]


def g_float(rng):
    kind = rng.randrange(4)
    if kind == 0:
        step = rng.uniform(0.001, 0.1)
        return struct.pack("<128d", *[math.sin(i * step) for i in range(128)])
    if kind == 1:
        x = 0.0
        vals = []
        for _ in range(256):
            x += rng.gauss(0.0, 1.0)
            vals.append(x)
        return struct.pack("<256f", *vals)
    if kind == 2:
        return struct.pack("<128d", *[float(rng.randrange(100)) for _ in range(128)])
    return struct.pack("<256f", *[round(rng.uniform(0, 10), 1) for _ in range(256)])


def g_random(rng):
    data = bytearray(rng.randbytes(GRANULE))
    if rng.random() < 0.3:
        # a few short repeats, still too dense to store compressed
        for _ in range(8):
            src = rng.randrange(GRANULE - 16)
            dst = rng.randrange(GRANULE - 16)
            data[dst:dst + 8] = data[src:src + 8]
    return bytes(data)


def g_trivial(rng):
    fill = rng.randrange(256)
    return bytes([fill]) * 1019 + rng.randbytes(5)


def limit_granules(rng):
    out = []
    # a match ending exactly at the end-of-block limit
    for _ in range(3):
        data = bytearray(rng.randbytes(GRANULE))
        src = rng.randrange(100, 600)
        data[1003:1019] = data[src:src + 16]
        out.append(bytes(data))
    # runs of 4-byte matches
    for _ in range(4):
        words = [rng.randbytes(4) for _ in range(24)]
        data = bytearray()
        while len(data) < GRANULE:
            data += rng.choice(words)
            if rng.random() < 0.3:
                data.append(rng.randrange(256))
        out.append(bytes(data[:GRANULE]))
    # overlapping matches at every offset
    for dist in range(1, 17):
        period = rng.randbytes(dist)
        data = (period * (GRANULE // dist + 1))[:1019] + rng.randbytes(5)
        out.append(data)
    # long literal runs
    for run in (300, 700, 1000):
        out.append(rng.randbytes(run) + bytes(GRANULE - run))
    # literal and match lengths around the extension boundaries
    for lens in ((14, 15, 18, 19), (270, 271, 14, 15), (19, 270, 18, 271)):
        data = bytearray()
        i = 0
        while len(data) < GRANULE:
            length = lens[i % len(lens)]
            data += rng.randbytes(length)
            if len(data) > 32:
                src = rng.randrange(len(data) - 24)
                mlen = lens[(i + 1) % len(lens)]
                for _ in range(mlen):
                    data.append(data[src])
                    src += 1
            i += 1
        out.append(bytes(data[:GRANULE]))
    return out


GRANULE_COUNTS = (
    ("zero", g_zero, 4),
    ("smallint", g_smallint, 32),
    ("pointer", g_pointer, 32),
    ("text", g_text, 32),
    ("float", g_float, 32),
    ("random", g_random, 12),
    ("trivial", g_trivial, 10),
)


# hand-built blocks

def review_worst(rng):
    head = list(rng.randbytes(128))
    seqs = []
    pos = 128
    for k in range(111):
        src = 16 * (k % 8)
        seqs.append((head if k == 0 else [], pos - src, 8))
        pos += 8
    return encode(seqs, list(rng.randbytes(GRANULE - pos)))


def short_sequences(rng, lit_len, mlen):
    seqs = []
    pos = 0
    while pos + lit_len + mlen <= MATCH_END_MAX and pos + lit_len <= MATCH_START_MAX:
        lits = list(rng.randbytes(lit_len))
        start = pos + lit_len
        offset = rng.randrange(1, min(start, 64) + 1) if start > 0 else 0
        if offset == 0:
            break
        seqs.append((lits, offset, mlen))
        pos = start + mlen
    return encode(seqs, list(rng.randbytes(GRANULE - pos)))


def match_run(rng, mlen):
    head = list(rng.randbytes(16))
    seqs = [(head, 16, mlen)]
    pos = 16 + mlen
    while pos + mlen <= MATCH_END_MAX and pos <= MATCH_START_MAX:
        seqs.append(([], rng.choice([d for d in (4, 8, 12, 16, 100, pos) if d <= pos]), mlen))
        pos += mlen
    return encode(seqs, list(rng.randbytes(GRANULE - pos)))


def overlap_long(rng, dist):
    return encode([(list(rng.randbytes(dist)), dist, MATCH_END_MAX - dist)],
                  list(rng.randbytes(5)))


def overlap_short(rng, dist):
    seqs = [(list(rng.randbytes(dist)), dist, 4 + dist % 7)]
    pos = dist + 4 + dist % 7
    while True:
        mlen = 4 + rng.randrange(12)
        if pos + 1 + mlen > MATCH_END_MAX or pos + 1 > MATCH_START_MAX:
            break
        seqs.append(([rng.randrange(256)], dist, mlen))
        pos += 1 + mlen
    return encode(seqs, list(rng.randbytes(GRANULE - pos)))


def ext_lengths(rng, lit_lens, match_lens):
    seqs = []
    pos = 0
    i = 0
    while True:
        lit_len = lit_lens[i % len(lit_lens)]
        mlen = match_lens[i % len(match_lens)]
        if pos == 0 and lit_len == 0:
            lit_len = 1
        start = pos + lit_len
        if start > MATCH_START_MAX or start + mlen > MATCH_END_MAX:
            break
        seqs.append((list(rng.randbytes(lit_len)), rng.randrange(1, start + 1), mlen))
        pos = start + mlen
        i += 1
    return encode(seqs, list(rng.randbytes(GRANULE - pos)))


def ok_blocks(rng):
    blocks = [("review_worst", review_worst(rng))]
    blocks.append(("lit1_match4", short_sequences(rng, 1, 4)))
    blocks.append(("lit1_match5", short_sequences(rng, 1, 5)))
    blocks.append(("lit0_match4_run", match_run(rng, 4)))
    blocks.append(("lit0_match5_run", match_run(rng, 5)))
    blocks.append(("lit2_match4", short_sequences(rng, 2, 4)))
    for dist in range(1, 17):
        blocks.append((f"overlap_long_{dist}", overlap_long(rng, dist)))
        blocks.append((f"overlap_short_{dist}", overlap_short(rng, dist)))
    for length in (14, 15, 18, 19, 270, 271):
        mlens = (4, 5) if length < 100 else (200, 300)
        blocks.append((f"lit_len_{length}", ext_lengths(rng, (length,), mlens)))
        blocks.append((f"match_len_{length}", ext_lengths(rng, (1, 0), (length,))))
    blocks.append(("match_len_274", ext_lengths(rng, (3,), (274,))))
    blocks.append(("lit_run_990", encode([(list(rng.randbytes(990)), 990, 18)],
                                          list(rng.randbytes(16)))))
    blocks.append(("match_at_limits", encode([(list(rng.randbytes(1000)), 900, 12),
                                              (list(rng.randbytes(0)), 5, 7)],
                                             list(rng.randbytes(5)))))
    blocks.append(("mixed_ext", ext_lengths(rng, (0, 15, 1, 300, 2), (4, 19, 255, 4, 40))))
    # the longest short sequences, two of which give 64 output bytes; drawn from a generator of
    # their own so that the blocks above stay as they were
    blocks.append(("lit14_match18", short_sequences(random.Random(SEED + 1), 14, 18)))
    return blocks


def one_match(rng, offset, mlen, final_len):
    return encode([(list(rng.randbytes(8)), offset, mlen)], list(rng.randbytes(final_len)))


def bad_blocks(rng, good):
    base = good
    blocks = []
    blocks.append(("truncated_1", base[:-1]))
    blocks.append(("truncated_mid", base[:len(base) // 2]))
    blocks.append(("truncated_offset", encode([(list(rng.randbytes(8)), 4, 8)], [])[:10]))
    blocks.append(("offset_zero", one_match(rng, 0, 1000, 16)))
    blocks.append(("offset_before_start", one_match(rng, 9, 1000, 16)))
    blocks.append(("offset_far", one_match(rng, 40000, 1000, 16)))
    blocks.append(("output_long", one_match(rng, 8, 1000, 17)))
    blocks.append(("output_short", one_match(rng, 8, 1000, 15)))
    blocks.append(("lits_only_short", encode([], list(rng.randbytes(1000)))))
    blocks.append(("last_lits_4", one_match(rng, 8, 1012, 4)))
    blocks.append(("last_match_late", encode([(list(rng.randbytes(8)), 8, 997),
                                              (list(rng.randbytes(8)), 8, 4)],
                                             list(rng.randbytes(7)))))
    blocks.append(("no_final_literals", encode([(list(rng.randbytes(8)), 8, GRANULE - 8)], [])[:-1]))
    blocks.append(("trailing_bytes", base + bytes([0x10, 0x41])))
    blocks.append(("lit_ext_overflow", bytes([0xF0, 255, 255, 255, 255, 255]) + rng.randbytes(100)))
    blocks.append(("match_ext_overflow", bytes([0x1F, 0x41, 0x01, 0x00, 255, 255, 255, 255, 255])
                   + rng.randbytes(40)))
    blocks.append(("lit_overrun", bytes([0x80]) + rng.randbytes(4)))
    blocks.append(("output_long_ext", encode([(list(rng.randbytes(8)), 8, 1100)],
                                             list(rng.randbytes(8)))))
    return blocks


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).resolve().parent
    rng = random.Random(SEED)
    note = "# written by gen_corpus.py, do not edit\n"

    lines = [note]
    for name, func, count in GRANULE_COUNTS:
        for _ in range(count):
            data = func(rng)
            assert len(data) == GRANULE
            lines.append(f"{name} {data.hex()}\n")
    for data in limit_granules(rng):
        assert len(data) == GRANULE
        lines.append(f"limit {data.hex()}\n")
    (out_dir / "corpus_granules.hex").write_text("".join(lines))

    lines = [note]
    good = ok_blocks(rng)
    for name, block in good:
        assert decode(block) is not None, name
        assert len(block) <= GRANULE, name
        lines.append(f"{name} ok {len(block)} {block.hex()}\n")
    for name, block in bad_blocks(rng, good[0][1]):
        assert decode(block) is None, name
        assert 0 < len(block) <= GRANULE, name
        lines.append(f"{name} bad {len(block)} {block.hex()}\n")
    (out_dir / "corpus_blocks.hex").write_text("".join(lines))


if __name__ == "__main__":
    main()

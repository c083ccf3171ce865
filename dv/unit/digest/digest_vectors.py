#!/usr/bin/env python3
"""Expected SHA-256 results for tb_digest, from hashlib.

Writes three files into --out:
  blocks.txt  one padded block per line, 16 words, then the 8 hash words
  messages.txt  word count, message words (big-endian), then the 8 hash words
  image.txt  register steps for the table image test, with the hash of the
             idle epoch's image (table, stage, index, 0, then the image words
             least significant byte first) after every digest step
"""

import argparse
import hashlib
import pathlib
import random
import struct

SEED = 20262

# FIPS 180-4 examples (the published digests check hashlib itself)
ABC_DIGEST = "ba7816bf8f01cfea414140de5dae2223b00361a396177a9cb410ff61f20015ad"
TWO_BLOCK = b"abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq"
TWO_BLOCK_DIGEST = "248d6a61d20638b8e5c026930c3e6039a33ce45964ff2167f6ecedd419db06c1"
EMPTY_DIGEST = "e3b0c44298fc1c149afbf4c8996fb92427ae41e4649b934ca495991b7852b855"

TABLES = [
    # code, stages, entries, image bits
    (0, 12, 32, 395),
    (1, 1, 8, 373),
    (2, 1, 8, 310),
    (3, 1, 4, 490),
    (4, 1, 8, 372),
]
SMALL_STAGES = 2
SMALL_ENTRIES = 4
MATCH = 0
ROOT = 1
HASH = 4

# descriptor fields at the bottom of match and root images, and the bytes each validator reads
VALIDATOR_LSB = 316
MIN_LEN_LSB = 291
CSUM_LSB = 308
VALIDATOR_MIN_LEN = [0, 4, 40, 13, 6, 2, 8, 1]
# the ipv4 and ipv6 validators need the checksum kind of the same number
IP_VALIDATORS = (1, 2)

# hash profile fields: four of 13 bits from bit 0, each enable, area, offset, len_m1 from the top
HASH_FIELDS = 4
HASH_FIELD_BITS = 13
HASH_INPUT_LIMIT = 36
AREA_LIMIT = 4
AREA_BYTES = 32


def hash_field(enable, area, offset, length):
    return (enable << 12) | (area << 9) | (offset << 4) | (length - 1)


def breaks_limit(image):
    total = 0
    for field in range(HASH_FIELDS):
        bits = (image >> (HASH_FIELD_BITS * field)) & ((1 << HASH_FIELD_BITS) - 1)
        if not bits >> 12:
            continue
        area, offset, length = (bits >> 9) & 7, (bits >> 4) & 31, (bits & 15) + 1
        total += length
        if area > AREA_LIMIT or offset + length > AREA_BYTES:
            return True
    return total > HASH_INPUT_LIMIT


def descriptor_refused(image):
    validator = (image >> VALIDATOR_LSB) & 7
    kind = (image >> CSUM_LSB) & 15
    if validator in IP_VALIDATORS and kind != validator:
        return True
    return (image >> MIN_LEN_LSB) & 0xFF < VALIDATOR_MIN_LEN[validator]


def with_descriptor(image, validator, min_len, kind=None):
    if kind is None:
        kind = validator if validator in IP_VALIDATORS else (image >> CSUM_LSB) & 15
    image &= ~((7 << VALIDATOR_LSB) | (0xFF << MIN_LEN_LSB) | (15 << CSUM_LSB))
    return image | (validator << VALIDATOR_LSB) | (min_len << MIN_LEN_LSB) | (kind << CSUM_LSB)


def legal_fields(rng):
    fields, total = 0, 0
    for field in range(HASH_FIELDS):
        length = rng.randrange(1, 17)
        if rng.randrange(5) and total + length <= HASH_INPUT_LIMIT:
            bits = hash_field(1, rng.randrange(AREA_LIMIT + 1), rng.randrange(AREA_BYTES - length + 1),
                              length)
            total += length
        else:
            bits = rng.getrandbits(HASH_FIELD_BITS - 1)
        fields |= bits << (HASH_FIELD_BITS * field)
    return fields


def hash_words(data):
    return struct.unpack(">8I", hashlib.sha256(data).digest())


def words_line(words):
    return " ".join(f"{w:08x}" for w in words)


def padded_block(message):
    assert len(message) <= 55
    data = message + b"\x80" + bytes(55 - len(message)) + struct.pack(">Q", 8 * len(message))
    return struct.unpack(">16I", data)


def message_vectors(rng):
    lengths = [0, 14, 1, 13, 14, 15, 16, 17, 29, 30, 31, 32, 33, 300]
    lengths += [rng.randrange(0, 48) for _ in range(20)]
    lines = []
    for position, count in enumerate(lengths):
        if position == 1:
            data = TWO_BLOCK
        else:
            data = bytes(rng.randrange(256) for _ in range(4 * count))
        words = struct.unpack(f">{count}I", data)
        lines.append(" ".join([str(count), *(f"{w:08x}" for w in words + hash_words(data))]))
    return lines


class Image:
    """Table entries, membership and the staging image, as the driver sees them."""

    def __init__(self):
        self.active = 0
        self.staging = 0
        self.image = {}
        self.member = {}

    def idle(self):
        return 1 - self.active

    def write(self, table, stage, index):
        key = (table, stage, index)
        assert not (self.member.get(key, 0) >> self.active) & 1
        assert table != HASH or not breaks_limit(self.staging)
        assert table not in (MATCH, ROOT) or not descriptor_refused(self.staging)
        bits = TABLES[table][3]
        self.image[key] = self.staging & ((1 << bits) - 1)

    def set_idle(self, key, value):
        member = self.member.get(key, 0) & ~(1 << self.idle())
        self.member[key] = member | (value << self.idle())

    def message(self):
        data = bytearray()
        for table, stages, entries, bits in TABLES:
            for stage in range(stages):
                for index in range(entries):
                    key = (table, stage, index)
                    if not (self.member.get(key, 0) >> self.idle()) & 1:
                        continue
                    data += bytes([table, stage, index, 0])
                    value = self.image.get(key, 0)
                    for word in range((bits + 31) // 32):
                        data += struct.pack("<I", (value >> (32 * word)) & 0xFFFFFFFF)
        return bytes(data)


def all_keys():
    return [(t, s, i) for t, stages, entries, _ in TABLES for s in range(stages) for i in range(entries)]


def image_steps(rng):
    model = Image()
    steps = []
    stages, entries = TABLES[MATCH][1], TABLES[MATCH][2]

    # match keys folded into the configuration's tables
    def fold(key):
        table, stage, index = key
        return (table, stage % stages, index % entries) if table == MATCH else key

    def stage_all():
        model.staging = rng.getrandbits(512)
        for word in range(16):
            steps.append(f"T {word} {(model.staging >> (32 * word)) & 0xFFFFFFFF:08x}")

    def stage_word(word):
        value = rng.getrandbits(32)
        model.staging &= ~(0xFFFFFFFF << (32 * word))
        model.staging |= value << (32 * word)
        steps.append(f"T {word} {value:08x}")

    # words 0 and 1 hold the fields, so only they change
    def stage_fields(fields):
        mask = (1 << (HASH_FIELDS * HASH_FIELD_BITS)) - 1
        model.staging = (model.staging & ~mask) | fields
        for word in range(2):
            steps.append(f"T {word} {(model.staging >> (32 * word)) & 0xFFFFFFFF:08x}")

    # word 9 holds the validator, the checksum kind and min_len
    def stage_descriptor(validator, min_len, kind=None):
        model.staging = with_descriptor(model.staging, validator, min_len, kind)
        steps.append(f"T 9 {(model.staging >> 288) & 0xFFFFFFFF:08x}")

    def write(key):
        if key[0] == HASH and breaks_limit(model.staging):
            stage_fields(legal_fields(rng))
        if key[0] in (MATCH, ROOT) and descriptor_refused(model.staging):
            validator = (model.staging >> VALIDATOR_LSB) & 7
            stage_descriptor(validator, VALIDATOR_MIN_LEN[validator])
        model.write(*key)
        steps.append(f"W {key[0]} {key[1]} {key[2]}")

    # a hash profile past a limit is refused and leaves the image as it was
    def refused_write(key, fields):
        stage_fields(fields)
        assert breaks_limit(model.staging)
        steps.append(f"X {key[0]} {key[1]} {key[2]}")

    # so is a descriptor whose validator reads past its min_len, or an ip validator
    # without its own checksum kind
    def refused_descriptor(key, validator, min_len, kind=None):
        stage_descriptor(validator, min_len, kind)
        assert descriptor_refused(model.staging)
        steps.append(f"X {key[0]} {key[1]} {key[2]}")

    def set_idle(key, value):
        model.set_idle(key, value)
        steps.append(f"{'S' if value else 'C'} {key[0]} {key[1]} {key[2]}")

    def digest(poke):
        message = model.message()
        steps.append(f"D {poke} {len(message) // 4} {words_line(hash_words(message))}")

    # empty image after reset
    digest(0)

    # a few entries of every table, one written but left out of the epoch
    picks = [(0, 0, 0), (0, 0, 31), (0, 5, 7), (0, 11, 31), (1, 0, 0), (1, 0, 7), (2, 0, 3),
             (3, 0, 0), (3, 0, 3), (4, 0, 0), (4, 0, 5), (4, 0, 7)]
    for key in map(fold, picks):
        stage_all()
        write(key)
        set_idle(key, 1)
    stage_all()
    write(fold((0, 6, 6)))
    digest(1)

    # membership toggled, a rewrite, and a READ-free refresh
    set_idle(fold((0, 5, 7)), 0)
    stage_word(3)
    write((1, 0, 7))
    digest(0)

    # refused hash profiles: 37 input bytes, area 5, and a field past its area
    refused_write((4, 0, 5), hash_field(1, 1, 0, 16) | hash_field(1, 2, 0, 16) << 13
                  | hash_field(1, 4, 27, 5) << 26)
    refused_write((4, 0, 0), hash_field(1, 5, 0, 4) << 39)
    refused_write((4, 0, 2), hash_field(1, 0, 17, 16) << 13)
    stage_word(9)
    write((4, 0, 5))
    set_idle((4, 0, 7), 0)
    digest(0)

    # each validator with min_len one byte short of its reads, then at its bound
    for validator in range(1, 8):
        key = fold([(0, 0, 0), (1, 0, 7), (0, 3, 4)][validator % 3])
        refused_descriptor(key, validator, VALIDATOR_MIN_LEN[validator] - 1)
    for validator, kind in [(1, 0), (1, 2), (2, 0), (2, 1), (2, 3)]:
        refused_descriptor(fold((validator - 1, 0, 5)), validator, VALIDATOR_MIN_LEN[validator], kind)
    digest(0)
    for validator in range(1, 8):
        stage_descriptor(validator, VALIDATOR_MIN_LEN[validator])
        write(fold((0, 3, validator)))
        set_idle(fold((0, 3, validator)), 1)
    stage_descriptor(2, 40)
    write((1, 0, 2))
    digest(0)

    # the other epoch after a commit: old members are active, a shared entry and new ones are idle
    steps.append("K")
    model.active ^= 1
    set_idle(fold((0, 0, 31)), 1)
    for key in map(fold, [(0, 2, 9), (2, 0, 7), (3, 0, 1), (4, 0, 3), (4, 0, 7)]):
        stage_all()
        write(key)
        set_idle(key, 1)
    digest(0)

    # every entry a member, the longest message
    for key in all_keys():
        if (model.member.get(key, 0) >> model.active) & 1:
            set_idle(key, 1)
            continue
        stage_word(rng.randrange(16))
        write(key)
        set_idle(key, 1)
    digest(0)
    return steps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--small", action="store_true", help="match tables of the small configuration")
    args = parser.parse_args()
    if args.small:
        TABLES[MATCH] = (MATCH, SMALL_STAGES, SMALL_ENTRIES, TABLES[MATCH][3])
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    assert hashlib.sha256(b"abc").hexdigest() == ABC_DIGEST
    assert hashlib.sha256(TWO_BLOCK).hexdigest() == TWO_BLOCK_DIGEST
    assert hashlib.sha256(b"").hexdigest() == EMPTY_DIGEST

    # seed 1 keeps the vectors drawn before the seed could be chosen
    rng = random.Random(SEED if args.seed == 1 else SEED * 1000003 + args.seed)
    blocks = [padded_block(b"abc"), padded_block(b""), padded_block(TWO_BLOCK[:52])]
    messages = [b"abc", b"", TWO_BLOCK[:52]]
    (out / "blocks.txt").write_text(
        "".join(f"{words_line(b)} {words_line(hash_words(m))}\n" for b, m in zip(blocks, messages)))
    (out / "messages.txt").write_text("".join(line + "\n" for line in message_vectors(rng)))
    (out / "image.txt").write_text("".join(line + "\n" for line in image_steps(rng)) + "E\n")


if __name__ == "__main__":
    main()

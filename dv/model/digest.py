import hashlib

from cpl import STAGES
from cpl_regs import TABLE_SIZE, TBL_MATCH, TBL_ROOT, TBL_FLAG, TBL_TLV, TBL_HASH

REG_DIGEST_CTRL = 0x0C0
REG_DIGEST_STATUS = 0x0C4
REG_DIGEST0 = 0x0E0
DIGEST_WORDS = 8

DIGEST_BUSY = 1 << 0
DIGEST_VALID = 1 << 1

IMAGE_WORDS = {TBL_MATCH: 13, TBL_ROOT: 12, TBL_FLAG: 10, TBL_TLV: 16, TBL_HASH: 12}
TABLE_ORDER = (TBL_MATCH, TBL_ROOT, TBL_FLAG, TBL_TLV, TBL_HASH)


def entry_keys():
    """Every table entry in digest order."""
    for table in TABLE_ORDER:
        for stage in range(STAGES if table == TBL_MATCH else 1):
            for index in range(TABLE_SIZE[table]):
                yield table, stage, index


def image(entries, epoch):
    """Message hashed for epoch: a header and the image words of every member entry.

    entries maps (table, stage, index) to an object with image and member, as cpl_regs.Loader keeps them.
    """
    message = bytearray()
    for key in entry_keys():
        entry = entries[key]
        if not entry.member[epoch]:
            continue
        table, stage, index = key
        words = IMAGE_WORDS[table]
        if entry.image >> (32 * words):
            raise ValueError(f"entry {key} image wider than {words} words")
        message += bytes((table, stage, index, 0))
        message += entry.image.to_bytes(4 * words, "little")
    return bytes(message)


def digest_words(message):
    """H0 to H7 of the SHA-256 of message (FIPS 180-4), H0 from the first four bytes."""
    value = hashlib.sha256(message).digest()
    return [int.from_bytes(value[4 * i:4 * i + 4], "big") for i in range(DIGEST_WORDS)]


def idle_digest(loader):
    return digest_words(image(loader.entries, loader.idle))


def reads(words):
    return [f"R {REG_DIGEST0 + 4 * i:03x} {word:x} ffffffff 0" for i, word in enumerate(words)]

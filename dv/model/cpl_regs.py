import argparse
import sys

sys.dont_write_bytecode = True

from cpl import (SOURCES, COUNT_OPS, CSUM_KINDS, HASH_FIELDS, HASH_KEY_BYTES, HASH_PROFILES, STAGES, VALIDATORS,
                 VALIDATOR_CSUM, VALIDATOR_MIN_LEN, hash_profile, load_graph)
from rpe_config import ENTRIES, SMALL
from rpe_model import Faults

REG_CAPS = 0x00C
CAPS_SEGMENTS_SHIFT = 0
CAPS_LANES_SHIFT = 8
CAPS_PASS_LANES_SHIFT = 12
REG_COMMIT = 0x014
REG_PASS_CTRL = 0x018
REG_PASS_STATUS = 0x01C
REG_TBL_CMD = 0x020
REG_TBL_TAG = 0x024
REG_TBL_DATA = 0x040
STAGING_WORDS = 16

CMD_READ = 1
CMD_WRITE = 2
CMD_WRITE_BAD = 3
CMD_SET_IDLE = 4
CMD_CLEAR_IDLE = 5

TBL_MATCH = 0
TBL_ROOT = 1
TBL_FLAG = 2
TBL_TLV = 3
TBL_HASH = 4

TABLE_SIZE = {TBL_MATCH: ENTRIES, TBL_ROOT: 8, TBL_FLAG: 8, TBL_TLV: 4, TBL_HASH: HASH_PROFILES}

RESP_OKAY = 0
RESP_SLVERR = 2

DESC_BITS = 319
MATCH_BITS = 395
ROOT_BITS = 373


def caps_value(segments):
    """CAPS of a build with this many segments per beat: one head lane per segment, one
    second-pass lane per pair."""
    if segments not in (2, 4):
        raise ValueError(f"{segments} segments per beat, expected 2 or 4")
    return (segments << CAPS_SEGMENTS_SHIFT | segments << CAPS_LANES_SHIFT
            | (segments // 2) << CAPS_PASS_LANES_SHIFT)


class Image:
    def __init__(self, width):
        self.width = width
        self.value = 0

    def put(self, msb, lsb, value):
        bits = msb - lsb + 1
        if not 0 <= value < (1 << bits):
            raise ValueError(f"value {value} does not fit in [{msb}:{lsb}]")
        if msb >= self.width:
            raise ValueError(f"bit {msb} outside a {self.width}-bit image")
        self.value |= value << lsb
        return self


def parity(value):
    return bin(value).count("1") & 1


def condition_image(cond):
    if cond is None:
        return 0
    return (1 << 43 | int(cond.negate) << 42 | cond.field_off << 36 | cond.mask << 20 | cond.value << 4 | cond.code)


def rule_image(rule):
    source = SOURCES.index(rule.source)
    return (1 << 29 | int(rule.frame) << 28 | rule.md_off << 23 | (rule.length - 1) << 19 | source << 16 | rule.arg)


def descriptor(node, flag_index, tlv_index, hash_index=None):
    image = Image(DESC_BITS)
    image.put(318, 316, VALIDATORS.index(node.validator))
    if node.hash is not None:
        image.put(315, 315, 1)
        image.put(314, 312, hash_index[node.hash])
    image.put(311, 308, CSUM_KINDS.index(node.csum))
    image.put(307, 302, node.node_id)
    image.put(301, 301, int(node.leaf))
    image.put(300, 300, int(node.overlay))
    image.put(299, 299, int(node.encap))
    image.put(298, 291, node.min_len)
    func = node.length
    if func is not None:
        image.put(290, 290, 1)
        image.put(289, 284, func.field_off)
        image.put(283, 281, func.field_len)
        image.put(280, 249, func.mask)
        image.put(248, 248, int(func.swap))
        image.put(247, 244, func.multiplier)
        image.put(243, 236, func.add)
    if node.flags is not None:
        image.put(235, 235, 1)
        image.put(234, 232, flag_index[node.flags])
    if not node.leaf:
        image.put(231, 226, node.next_off)
        image.put(225, 223, node.next_bytes)
    conds = node.conditions + [None] * (2 - len(node.conditions))
    image.put(178, 135, condition_image(conds[0]))
    image.put(222, 179, condition_image(conds[1]))
    image.put(134, 133, COUNT_OPS.index(node.count_op))
    image.put(132, 131, node.count_idx)
    if node.tlvs is not None:
        image.put(130, 130, 1)
        image.put(129, 128, tlv_index[node.tlvs])
        image.put(127, 120, node.tlv_off)
    for index, rule in enumerate(node.rules):
        image.put(30 * index + 29, 30 * index, rule_image(rule))
    return image.value


def match_image(source_id, entry, action):
    image = Image(MATCH_BITS)
    image.put(394, 389, source_id)
    image.put(388, 383, 0x3F)
    image.put(382, 351, entry.key & entry.mask)
    image.put(350, 319, entry.mask)
    image.put(318, 0, action)
    return image.value


def root_image(parser, action):
    image = Image(ROOT_BITS)
    image.put(372, 357, parser.ports)
    image.put(356, 353, parser.header_limit)
    image.put(352, 351, parser.encap_limit)
    for index, limit in enumerate(parser.count_limits):
        image.put(8 * index + 326, 8 * index + 319, limit)
    image.put(318, 0, action)
    return image.value


def flag_image(prof):
    image = Image(310)
    image.put(309, 304, prof.word_off)
    for index, flag in enumerate(prof.flags):
        image.put(38 * index + 37, 38 * index + 37, 1)
        image.put(38 * index + 36, 38 * index + 21, flag.mask)
        image.put(38 * index + 20, 38 * index + 5, flag.value)
        image.put(38 * index + 4, 38 * index, flag.size)
    return image.value


def tlv_image(prof):
    image = Image(490)
    if prof.pad1 is not None:
        image.put(489, 489, 1)
        image.put(488, 481, prof.pad1)
    if prof.end is not None:
        image.put(480, 480, 1)
        image.put(479, 472, prof.end)
    image.put(471, 470, prof.type_off)
    image.put(469, 462, prof.type_mask)
    image.put(461, 460, prof.len_off)
    image.put(459, 452, prof.len_mask)
    image.put(451, 448, prof.len_mult)
    image.put(447, 440, prof.len_add)
    image.put(439, 437, prof.min_tlv)
    image.put(436, 432, prof.count_limit)
    for index, entry in enumerate(prof.types):
        value = (1 << 26 | entry.tlv_type << 18 | int(entry.frame) << 17 | entry.md_off << 12
                 | (entry.length - 1) << 8 | entry.src_off)
        image.put(27 * index + 26, 27 * index, value)
    return image.value


def hash_image(prof):
    """Image of a hash profile, checked for field widths only, so a profile over a limit can be written."""
    image = Image(372)
    if len(prof.key) != HASH_KEY_BYTES or len(prof.fields) > HASH_FIELDS:
        raise ValueError("hash profile key or field count out of range")
    for index, byte in enumerate(prof.key):
        image.put(371 - 8 * index, 364 - 8 * index, byte)
    for index, item in enumerate(prof.fields):
        value = int(item.enable) << 12 | item.area << 9 | item.offset << 4 | (item.length - 1)
        image.put(13 * index + 12, 13 * index, value)
    return image.value


def hash_limit_broken(image):
    """True when the table command must refuse this hash profile image with SLVERR."""
    total = 0
    for index in range(HASH_FIELDS):
        value = image >> (13 * index) & 0x1FFF
        if not value >> 12:
            continue
        area, offset, length = value >> 9 & 7, value >> 4 & 0x1F, (value & 0xF) + 1
        if area > 4 or offset + length > 32:
            return True
        total += length
    return total > 36


def descriptor_refused(desc):
    """True when a table write must refuse this descriptor.

    Its validator reads past min_len, or it is an IP validator without the checksum kind of its own IP version.
    """
    validator = VALIDATORS[desc >> 316 & 7]
    if (desc >> 291 & 0xFF) < VALIDATOR_MIN_LEN[validator]:
        return True
    return validator in VALIDATOR_CSUM and (desc >> 308 & 0xF) != CSUM_KINDS.index(VALIDATOR_CSUM[validator])


def entry_refused(table, image):
    """True when the limit checks of a WRITE refuse this staged image for table (range and membership aside)."""
    if table in (TBL_MATCH, TBL_ROOT):
        return descriptor_refused(image & ((1 << DESC_BITS) - 1))
    if table == TBL_HASH:
        return hash_limit_broken(image)
    return False


def table_command(command, table, stage, index):
    return command << 28 | table << 24 | stage << 16 | index


class Entry:
    def __init__(self):
        self.image = 0
        self.member = [0, 0]
        self.bad = False
        self.role = None


class Loader:
    """Shadow of the table contents, membership and staging registers, as the driver keeps it."""

    # the small configuration keeps plan order, the order its planted faults were caught under
    def __init__(self, keep_idle=False, by_image=not SMALL):
        self.keep_idle = keep_idle
        self.by_image = by_image
        self.reset()

    def reset(self):
        self.active = 0
        self.staging = [0] * STAGING_WORDS
        self.entries = {}
        self.roles = {}
        for table, size in TABLE_SIZE.items():
            stages = STAGES if table == TBL_MATCH else 1
            for stage in range(stages):
                for index in range(size):
                    self.entries[(table, stage, index)] = Entry()
        self.ops = []

    @property
    def idle(self):
        return 1 - self.active

    def write_reg(self, addr, data, resp=0):
        self.ops.append(f"W {addr:03x} {data:x} {resp}")

    def stage_image(self, image):
        for word in range(STAGING_WORDS):
            value = (image >> (32 * word)) & 0xFFFFFFFF
            if self.staging[word] != value:
                self.write_reg(REG_TBL_DATA + 4 * word, value)
                self.staging[word] = value

    def command(self, command, table, stage, index):
        self.write_reg(REG_TBL_CMD, table_command(command, table, stage, index))

    def free_indices(self, table, stage):
        size = TABLE_SIZE[table]
        return [i for i in range(size) if not self.entries[(table, stage, i)].member[self.active]]

    def compile(self, graph):
        """Lists each table's images in priority order, with profile slots allocated first."""
        plan = {}
        flag_index, tlv_index = {}, {}
        hash_index = graph.hash_profiles()
        rows = []
        for prof, slot in sorted(hash_index.items(), key=lambda item: item[1]):
            in_use = self.entries[(TBL_HASH, 0, slot)].member[self.active]
            if in_use and not prof.unloaded and not self.reusable(TBL_HASH, slot, prof):
                raise ValueError(f"{graph.name}: hash profile index {slot} is in use by the active epoch")
            rows.append((slot, None if prof.unloaded else hash_image(prof)))
            self.roles[(TBL_HASH, 0, slot)] = ("profile", prof)
        plan[(TBL_HASH, 0)] = rows
        for table, profiles, index_map, image_of in (
                (TBL_FLAG, graph.flag_profiles(), flag_index, flag_image),
                (TBL_TLV, graph.tlv_profiles(), tlv_index, tlv_image)):
            free = self.free_indices(table, 0)
            if len(profiles) > len(free):
                raise ValueError(f"{graph.name}: table {table} needs {len(profiles)} free entries")
            rows = []
            for prof, slot in zip(profiles, free):
                index_map[prof] = slot
                rows.append((slot, None if prof.unloaded else image_of(prof)))
                self.roles[(table, 0, slot)] = ("profile", prof)
            plan[(table, 0)] = rows

        def desc(node):
            reason = node.breaks_limit()
            if reason is not None:
                raise ValueError(f"{graph.name}: {node.name}: {reason}")
            return descriptor(node, flag_index, tlv_index, hash_index)

        images, roles = [], []
        for parser in graph.parsers:
            images.append(root_image(parser, desc(graph.nodes[parser.root])))
            roles.append(("root", parser.name))
        plan[(TBL_ROOT, 0)] = self.place(TBL_ROOT, 0, images, graph.name, roles)

        for stage, names in enumerate(graph.stage_sets()):
            images, roles = [], []
            for name in names:
                node = graph.nodes[name]
                for position, entry in enumerate(graph.entries(node)):
                    images.append(match_image(node.node_id, entry, desc(graph.nodes[entry.node])))
                    roles.append(("match", stage, name, position))
            plan[(TBL_MATCH, stage)] = self.place(TBL_MATCH, stage, images, f"{graph.name} stage {stage}", roles)
        return plan

    def reusable(self, table, index, prof):
        """An active-epoch hash profile that already holds prof's image only needs its idle membership."""
        entry = self.entries[(table, 0, index)]
        return not entry.bad and entry.image == hash_image(prof)

    def place(self, table, stage, images, what, roles):
        free = self.free_indices(table, stage)
        if len(images) > len(free):
            raise ValueError(f"{what}: {len(images)} entries, {len(free)} free")
        for index, role in zip(free, roles):
            self.roles[(table, stage, index)] = role
        return list(zip(free, images))

    def load(self, graph):
        """Fills the idle epoch with graph. Returns the register writes."""
        self.ops = []
        plan = self.compile(graph)
        idle = self.idle
        wanted = set()
        for (table, stage), rows in plan.items():
            for index, image in rows:
                if image is not None:
                    wanted.add((table, stage, index))

        # stale idle members first
        for key, entry in self.entries.items():
            if entry.member[idle] and key not in wanted:
                self.command(CMD_CLEAR_IDLE, *key)
                entry.member[idle] = 0

        rows = [((table, stage, index), image) for (table, stage), table_rows in sorted(plan.items())
                for index, image in table_rows if image is not None]
        # equal images in a row, so that the staging registers change as little as possible
        if self.by_image:
            rows.sort(key=lambda row: row[1])

        for key, image in rows:
            entry = self.entries[key]
            if self.keep_idle and entry.member[idle] and entry.image == image and not entry.bad:
                entry.role = self.roles[key]
                continue
            if not (entry.member[self.active] and entry.image == image and not entry.bad):
                self.stage_image(image)
                self.command(CMD_WRITE, *key)
            self.command(CMD_SET_IDLE, *key)
            entry.image = image
            entry.member[idle] = 1
            entry.bad = False
            entry.role = self.roles[key]
        return self.ops

    def locate(self, role):
        """Key of the idle-epoch entry that holds role."""
        for key, entry in self.entries.items():
            if entry.member[self.idle] and entry.role == role:
                return key
        raise KeyError(role)

    def write_bad(self, table, stage, index):
        """Rewrites an entry with its own image and inverted parity."""
        self.ops = []
        entry = self.entries[(table, stage, index)]
        self.stage_image(entry.image)
        self.command(CMD_WRITE_BAD, table, stage, index)
        entry.bad = True
        return self.ops

    def faults(self, epoch):
        """Bad-parity member entries of epoch, in the graph terms the model walks."""
        found = Faults()
        for entry in self.entries.values():
            if not (entry.bad and entry.member[epoch]):
                continue
            kind = entry.role[0]
            if kind == "root":
                found.root = True
            elif kind == "match":
                found.matches.add(entry.role[1:])
            else:
                found.profiles.add(entry.role[1])
        return found

    def write_hash_raw(self, index, spec, command=CMD_WRITE):
        """Writes of one hash profile object, limits unchecked, with the response the block must give.

        A refused write leaves the entry unchanged, an accepted one is kept in the shadow.
        """
        self.ops = []
        prof = spec if not isinstance(spec, dict) else hash_profile(spec, strict=False)
        image = hash_image(prof)
        key = (TBL_HASH, 0, index)
        entry = self.entries[key]
        self.stage_image(image)
        refused = hash_limit_broken(image) or entry.member[self.active]
        self.write_reg(REG_TBL_CMD, table_command(command, TBL_HASH, 0, index), RESP_SLVERR if refused else RESP_OKAY)
        if not refused:
            entry.image = image
            entry.bad = command == CMD_WRITE_BAD
            entry.role = ("profile", prof)
            self.roles[key] = entry.role
        return self.ops

    def write_entry_raw(self, table, stage, index, image, command=CMD_WRITE):
        """Writes of one match or root image, with the response the block must give.

        A refused write leaves the entry unchanged. An accepted one keeps the entry's role in the shadow.
        """
        self.ops = []
        entry = self.entries[(table, stage, index)]
        self.stage_image(image)
        refused = entry_refused(table, image) or entry.member[self.active]
        self.write_reg(REG_TBL_CMD, table_command(command, table, stage, index), RESP_SLVERR if refused else RESP_OKAY)
        if not refused:
            entry.image = image
            entry.bad = command == CMD_WRITE_BAD
        return self.ops

    def commit(self):
        self.ops = []
        self.write_reg(REG_COMMIT, 1)
        self.active = self.idle
        return self.ops

    def readback(self, table, stage, index):
        """READ of one entry and checks of its staging image and tag."""
        self.ops = []
        entry = self.entries[(table, stage, index)]
        self.command(CMD_READ, table, stage, index)
        for word in range(STAGING_WORDS):
            value = (entry.image >> (32 * word)) & 0xFFFFFFFF
            self.ops.append(f"R {REG_TBL_DATA + 4 * word:03x} {value:x} ffffffff 0")
            self.staging[word] = value
        member = entry.member[0] | entry.member[1] << 1
        tag = member | member << 2 | (parity(entry.image) ^ entry.bad) << 4
        self.ops.append(f"R {REG_TBL_TAG:03x} {tag:x} 1f 0")
        return self.ops


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("graphs", nargs="+")
    args = parser.parse_args()
    loader = Loader()
    for path in args.graphs:
        graph = load_graph(path)
        print(f"# {graph.name}")
        print("\n".join(loader.load(graph)))
        print("\n".join(loader.commit()))
    return 0


if __name__ == "__main__":
    sys.exit(main())

from dataclasses import dataclass, field, replace

import rpe_config
from cpl import STAGES, VALIDATORS

WINDOW_BYTES = 256
SEG_BYTES = 128
SEGMENTS = rpe_config.SEGMENTS
BEAT_BYTES = SEGMENTS * SEG_BYTES
MD_BYTES = 128
AREA_BYTES = 32
MAX_DEPTH = 2
HOLD_WAIT = rpe_config.HOLD_WAIT
TLV_REGION_BYTES = rpe_config.TLV_REGION_BYTES
TLV_ENGINES = 2

NONE = 0
NO_ROOT = 1
PARITY = 2
CONFIG = 3
LENGTH = 4
TRUNCATED = 5
CONDITION = 6
COUNTER_LIMIT = 7
ENCAP_LIMIT = 8
NO_TRANSITION = 9
HEADER_LIMIT = 10
TLV_LENGTH = 11
TLV_LIMIT = 12
VALIDATION = 13

# validator codes of the descriptor and status word
VALID_NONE = 0
VALID_IPV4 = 1
VALID_IPV6 = 2
VALID_TCP = 3
VALID_UDP = 4
VALID_GRE = 5
VALID_VXLAN = 6
VALID_GENEVE = 7

# failing rule of each validator, the first in this order
RULE_NONE = 0
RULE_IPV4_VERSION = 1
RULE_IPV4_IHL = 2
RULE_IPV4_TOTAL_LENGTH = 3
RULE_IPV4_END = 4
RULE_IPV6_VERSION = 1
RULE_IPV6_SOURCE = 2
RULE_IPV6_DESTINATION = 3
RULE_IPV6_END = 4
RULE_TCP_OFFSET = 1
RULE_TCP_END = 2
RULE_UDP_LENGTH = 1
RULE_UDP_END = 2
RULE_GRE_VERSION = 1
RULE_GRE_ROUTING = 2
RULE_VXLAN_FLAG = 1
RULE_VXLAN_RESERVED = 2
RULE_GENEVE_VERSION = 1

# outer ip length at the packet end
IPLEN_NONE = 0
IPLEN_GOOD = 1
IPLEN_BAD = 2
IPLEN_UNVERIFIED = 3

IPV6_HEADER = 40
LOOPBACK6 = bytes(15) + b"\x01"

# checksum results
CSUM_NONE = 0
CSUM_GOOD = 1
CSUM_BAD = 2
CSUM_UNVERIFIED = 3
IP4_CHECKS = 2
L4_CHECKS = 2
L4_KINDS = ("tcp", "udp", "icmpv4", "icmpv6")
PROTOCOL = {"tcp": 6, "udp": 17, "icmpv6": 58}
UDP_HEADER = 8
STATUS_BYTES = 48

TABLE_MATCH = 0
TABLE_ROOT = 1
TABLE_FLAG = 2
TABLE_TLV = 3
TABLE_HASH = 4

HASH_AREA_CURRENT = 4

EXCEPTION_NAMES = {
    NONE: "NONE", NO_ROOT: "NO_ROOT", PARITY: "PARITY", CONFIG: "CONFIG", LENGTH: "LENGTH",
    TRUNCATED: "TRUNCATED", CONDITION: "CONDITION", COUNTER_LIMIT: "COUNTER_LIMIT",
    ENCAP_LIMIT: "ENCAP_LIMIT", NO_TRANSITION: "NO_TRANSITION", HEADER_LIMIT: "HEADER_LIMIT",
    TLV_LENGTH: "TLV_LENGTH", TLV_LIMIT: "TLV_LIMIT", VALIDATION: "VALIDATION",
}


@dataclass
class Head:
    window: bytes
    win_len: int
    whole: bool
    full: bool
    trunc: bool
    gap: bool
    mac_err: bool
    out_len: int
    cut: bool = False
    # bytes that leave, and the MAC error on their end
    data: bytes = b""
    err_end: bool = False


def start_beat_bytes(seg):
    """Bytes of a packet starting in segment seg that its start beat can hold."""
    assert 0 <= seg < SEGMENTS, f"segment {seg} of {SEGMENTS}"
    return (SEGMENTS - seg) * SEG_BYTES


@dataclass
class Place:
    beat: int
    seg: int
    end_beat: int
    end_seg: int

    @property
    def pass_lane(self):
        return self.seg // 2


def place(packets):
    """Start and end of each (length, seg) packet queued back to back, seg "a" taking the next free segment.

    A forced segment is taken in the beat being built while it is free, otherwise in the next beat.
    """
    beat, free = 0, 0
    places = []
    for length, seg in packets:
        if free == SEGMENTS:
            beat, free = beat + 1, 0
        if seg != "a":
            if int(seg) < free:
                beat += 1
            free = int(seg)
        last = free + max(1, -(-length // SEG_BYTES)) - 1
        places.append(Place(beat, free, beat + last // SEGMENTS, last % SEGMENTS))
        beat, free = beat + last // SEGMENTS, last % SEGMENTS + 1
    return places


def end_sidebands(places, results):
    """m_axis_tl4 and m_axis_tiplen of every beat that holds an end, by beat."""
    beats = {}
    for where, result in zip(places, results):
        l4, ip_length = beats.get(where.end_beat, (0, 0))
        beats[where.end_beat] = (l4 | result.l4_code << 4 * where.end_seg,
                                 ip_length | result.ip_length_code << 2 * where.end_seg)
    return beats


def capture(data, err=0, seg=0, hold=0, open_end=False, hold_beat=1):
    # a packet without an end is closed at its last segment by the next start
    if open_end:
        assert len(data) % SEG_BYTES == 0 and hold == 0, "an open packet fills its segments"
        win_len = min(len(data), WINDOW_BYTES)
        inside = len(data) <= WINDOW_BYTES
        window = bytes(data[:win_len]) + bytes(WINDOW_BYTES - win_len)
        return Head(window=window, win_len=win_len, whole=False, full=not inside, trunc=inside, gap=False,
                    mac_err=False, out_len=len(data), cut=True, data=bytes(data))

    # a later beat held past HOLD_WAIT ends the packet there, after its window
    first_beat = start_beat_bytes(seg)
    if hold_beat > 1:
        beat_end = first_beat + BEAT_BYTES * (hold_beat - 1)
        cut = len(data) > beat_end and hold >= HOLD_WAIT
        head = capture(data, err, seg)
        if cut:
            head.out_len, head.cut, head.mac_err = beat_end, True, False
            head.data, head.err_end = bytes(data[:beat_end]), False
        return head

    # HOLD_WAIT idle cycles after a start beat end the packet at that beat
    cut = len(data) > first_beat and hold >= HOLD_WAIT
    out_len = first_beat if cut else len(data)
    gap = cut and first_beat < WINDOW_BYTES
    win_size = SEG_BYTES if gap else WINDOW_BYTES
    win_len = min(out_len, win_size)
    ends_inside = out_len <= win_size
    window = bytes(data[:win_len]) + bytes(WINDOW_BYTES - win_len)
    return Head(
        window=window,
        win_len=win_len,
        whole=ends_inside and not cut,
        full=not ends_inside,
        trunc=cut and ends_inside,
        gap=gap,
        mac_err=bool(err) and ends_inside and not cut,
        out_len=out_len,
        cut=cut,
        data=bytes(data[:out_len]),
        err_end=bool(err) and not cut,
    )


@dataclass
class Faults:
    root: bool = False
    matches: set = field(default_factory=set)
    profiles: set = field(default_factory=set)
    # table indices of the bad entries, for the parity report
    root_index: int = 0
    match_index: dict = field(default_factory=dict)
    profile_index: dict = field(default_factory=dict)

    def stage_failed(self, stage):
        return any(where[0] == stage for where in self.matches)


@dataclass
class Step:
    node: str
    node_id: int
    stage: int
    cursor: int
    length: int = 0
    depth: int = 0
    passed: bool = False
    second: bool = False
    # ip end this node offers as the outer check, when it passes
    outer: int = None


@dataclass
class Result:
    md: bytes
    status: int
    out_len: int
    trunc: bool
    exception: int
    trace: list = field(default_factory=list)
    nodes: list = field(default_factory=list)
    par: tuple = None
    tlv: list = field(default_factory=list)
    ip4: list = field(default_factory=list)
    l4: list = field(default_factory=list)
    hash: object = None
    resumed: bool = False
    resume_stage: int = 0
    resume_cursor: int = 0
    validator: int = VALID_NONE
    validation_rule: int = RULE_NONE
    # outer ip end compared with the packet length at its end segment, or None
    outer_end: int = None
    ip_length_code: int = IPLEN_NONE

    @property
    def ip4_bad(self):
        return any(check.result == CSUM_BAD for check in self.ip4)

    @property
    def l4_code(self):
        """m_axis_tl4 bits of the packet's end segment, check 0 in bits 1:0."""
        code = 0
        for index, check in enumerate(self.l4):
            code |= check.result << 2 * index
        return code

    def status_hex(self):
        return self.status.to_bytes(STATUS_BYTES, "little").hex()

    def md_hex(self):
        return self.md.hex()


@dataclass
class IpLayer:
    ipv6: bool
    cursor: int
    end: int
    fragmented: bool = False
    unverifiable: bool = False
    second: bool = False
    end_unknown: bool = False

    @property
    def end_usable(self):
        return not (self.fragmented or self.end_unknown)


@dataclass
class Ip4Check:
    start: int
    length: int
    total: int
    result: int


@dataclass
class L4Check:
    kind: str
    start: int
    stop: int = None
    pseudo: int = None
    words: int = None
    total: int = None
    result: int = CSUM_NONE
    rule: int = 0


@dataclass
class HashOutcome:
    index: int
    node: str
    depth: int
    data: bytes
    value: int


def toeplitz(key, data):
    """32-bit Toeplitz hash, input bit i (msb of byte 0 first) selecting key bits i to i + 31."""
    width = 8 * len(key)
    if 8 * len(data) + 31 > width:
        raise ValueError(f"{len(data)} input bytes need a longer key")
    key_bits = int.from_bytes(key, "big")
    value = 0
    for bit in range(8 * len(data)):
        if data[bit // 8] >> (7 - bit % 8) & 1:
            value ^= key_bits >> (width - 32 - bit) & 0xFFFFFFFF
    return value


def hash_input(md, prof, depth):
    """Bytes of the enabled fields of prof, field 0 first, with the current frame at depth."""
    data = bytearray()
    for item in prof.fields:
        if not item.enable:
            continue
        frame = depth if item.area == HASH_AREA_CURRENT else item.area - 1
        base = 0 if item.area == 0 else AREA_BYTES * (frame + 1)
        data += md[base + item.offset:base + item.offset + item.length]
    return bytes(data)


def fold(total):
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ones_sum(data, start, stop):
    """Ones' complement sum of data[start:stop] in packet alignment, the byte at an even offset high."""
    chunk = bytes(data[start:stop])
    chunk += bytes(max(stop - start - len(chunk), 0))
    high, low = (chunk[0::2], chunk[1::2]) if start % 2 == 0 else (chunk[1::2], chunk[0::2])
    return fold((sum(high) << 8) + sum(low))


def swap16(value):
    return (value >> 8 | value << 8) & 0xFFFF


def pseudo_header(window, layer, kind, length):
    """Pseudo-header sum in L4 alignment: addresses, protocol and the 32-bit L4 length."""
    if kind == "icmpv4":
        return 0
    if layer.ipv6:
        addresses = read(window, layer.cursor + 8, 32)
    else:
        addresses = read(window, layer.cursor + 12, 8)
    total = ones_sum(addresses, 0, len(addresses)) + PROTOCOL[kind] + (length >> 16) + (length & 0xFFFF)
    return fold(total)


def length_function(window, cursor, func):
    nbytes = func.field_len
    start = cursor + func.field_off
    value = int.from_bytes(read(window, start, nbytes), "little")
    value &= func.mask
    if func.mask:
        value >>= (func.mask & -func.mask).bit_length() - 1
    if func.swap:
        value = int.from_bytes((value & ((1 << (8 * nbytes)) - 1)).to_bytes(nbytes, "little"), "big")
    return value * func.multiplier + func.add


# a view is addressed by packet offset, and bytes past its end read as zero
def read(window, start, count):
    out = bytearray(count)
    for i in range(count):
        if 0 <= start + i < len(window):
            out[i] = window[start + i]
    return bytes(out)


def big_endian(window, start, count):
    return int.from_bytes(read(window, start, count), "big") if count else 0


@dataclass
class TlvOutcome:
    stage: int
    offset: int
    length: int
    exception: int = NONE
    starts: list = field(default_factory=list)
    records: list = field(default_factory=list)
    region: bytes = b""


def tlv_walk(prof, region):
    """Serial walk of one region. Returns the exception, the TLV starts and (start, type entry) records."""
    size = len(region)
    limit = prof.count_limit if 1 <= prof.count_limit <= 16 else 16
    least = prof.min_tlv if prof.min_tlv else 1
    header = max(prof.type_off, prof.len_off) + 1
    starts, records = [], []
    position = 0
    count = 0
    while position < size:
        starts.append(position)
        count += 1
        if count > limit:
            return TLV_LIMIT, starts, records
        byte = region[position]
        if prof.pad1 is not None and byte == prof.pad1:
            position += 1
            continue
        if prof.end is not None and byte == prof.end:
            return NONE, starts, records
        if position + header > size:
            return TLV_LENGTH, starts, records
        tlv_len = (region[position + prof.len_off] & prof.len_mask) * prof.len_mult + prof.len_add
        if tlv_len < least or position + tlv_len > size:
            return TLV_LENGTH, starts, records
        tlv_type = region[position + prof.type_off] & prof.type_mask
        for entry in prof.types:
            if entry.tlv_type == tlv_type:
                if entry.src_off + entry.length > tlv_len:
                    return TLV_LENGTH, starts, records
                records.append((position, entry))
                break
        position += tlv_len
    return NONE, starts, records


class Walk:
    def __init__(self, graph, head, port, faults=None, second_pass=False):
        self.graph = graph
        self.head = head
        self.port = port
        self.faults = faults or Faults()
        self.second_pass = second_pass
        self.md = bytearray(MD_BYTES)
        self.exception = NONE
        self.cond_code = 0
        self.validator = VALID_NONE
        self.validation_rule = RULE_NONE
        self.stop_node = 0
        self.stop_cursor = 0
        self.headers = 0
        self.depth = 0
        self.counters = [0] * 4
        self.regions = {}
        self.registered = 0
        self.engines = []
        self.walk_exception = None
        self.records = []
        self.trace = []
        self.par = None
        self.ip4 = []
        self.l4 = []
        self.hash = None
        self.hash_index = graph.hash_profiles() if graph is not None else {}
        self.resume = None
        self.second_view = b""
        self.second_len = 0
        self.second_whole = False

    # records wait for the stop point, which is final only once the regions are walked
    def write(self, frame, md_off, data, stage=None):
        stage = self.trace[-1].stage if stage is None else stage
        self.records.append((stage, frame, self.depth, md_off, data))

    def merge(self):
        for _, frame, depth, md_off, data in self.records:
            base = AREA_BYTES * (depth + 1) if frame else 0
            for i, byte in enumerate(data):
                if md_off + i < AREA_BYTES:
                    self.md[base + md_off + i] = byte

    def run(self):
        self.stage_walk()
        self.tlv_stop()
        self.merge()
        self.checksums()
        self.steering_hash()

    def view(self, second):
        return self.second_view if second else self.head.window

    # the last node up to the final stop point that passed and names a profile
    def steering_hash(self):
        self.hash = None
        for step in reversed(self.trace):
            prof = self.graph.nodes[step.node].hash
            if step.passed and prof is not None:
                data = hash_input(self.md, prof, step.depth)
                self.hash = HashOutcome(self.hash_index[prof], step.node, step.depth, data, toeplitz(prof.key, data))
                return

    # counting nodes in walk order: those that passed, up to the final stop point
    def checksums(self):
        self.ip4, self.l4 = [], []
        layer = None
        for step in self.trace:
            if not step.passed:
                continue
            window = self.view(step.second)
            node = self.graph.nodes[step.node]
            kind = node.csum
            cursor = step.cursor
            if kind == "ipv4" and len(self.ip4) < IP4_CHECKS:
                total = ones_sum(window, cursor, cursor + step.length)
                self.ip4.append(Ip4Check(cursor, step.length, total, CSUM_GOOD if total == 0xFFFF else CSUM_BAD))
            elif kind in L4_KINDS and len(self.l4) < L4_CHECKS:
                self.l4.append(self.l4_check(node, step, layer))
            layer = self.next_layer(layer, step)

    def next_layer(self, layer, step):
        """IP layer of the checksum state after a counting node."""
        window = self.view(step.second)
        kind = self.graph.nodes[step.node].csum
        cursor = step.cursor
        if kind == "ipv4":
            fragment = big_endian(window, cursor + 6, 2) & 0x3FFF
            return IpLayer(False, cursor, cursor + big_endian(window, cursor + 2, 2), fragmented=bool(fragment),
                           second=step.second)
        if kind == "ipv6":
            payload = big_endian(window, cursor + 4, 2)
            return IpLayer(True, cursor, cursor + IPV6_HEADER + payload, second=step.second, end_unknown=payload == 0)
        if layer is None:
            return None
        if kind == "ipv6-fragment":
            return replace(layer, fragmented=True)
        if kind == "ipv6-routing" and big_endian(window, cursor + 3, 1) != 0:
            return replace(layer, unverifiable=True)
        return layer

    def current_layer(self):
        """IP layer before the node of the last step, from the nodes that passed ahead of it."""
        layer = None
        for step in self.trace[:-1]:
            if step.passed:
                layer = self.next_layer(layer, step)
        return layer

    def ip_end_rule(self, end, layer, whole, packet_end, rule):
        """Rule of an IP end against the enclosing layer, the packet held whole, or else the outer check."""
        if layer is not None:
            return (rule if layer.end_usable and end > layer.end else RULE_NONE), None
        if whole:
            return (rule if end > packet_end else RULE_NONE), None
        return RULE_NONE, end

    def validate(self, node, window, cursor, whole, packet_end):
        """Failing rule of the node's validator (0 when it passes), and the ip end it offers as the outer check."""
        kind = node.validator
        layer = self.current_layer()
        usable = layer is not None and layer.end_usable
        first = big_endian(window, cursor, 1)

        if kind == "ipv4":
            ihl = first & 0xF
            total = big_endian(window, cursor + 2, 2)
            if first >> 4 != 4:
                return RULE_IPV4_VERSION, None
            if ihl < 5:
                return RULE_IPV4_IHL, None
            if total < 4 * ihl:
                return RULE_IPV4_TOTAL_LENGTH, None
            return self.ip_end_rule(cursor + total, layer, whole, packet_end, RULE_IPV4_END)

        if kind == "ipv6":
            source = read(window, cursor + 8, 16)
            destination = read(window, cursor + 24, 16)
            payload = big_endian(window, cursor + 4, 2)
            if first >> 4 != 6:
                return RULE_IPV6_VERSION, None
            if source[0] == 0xFF or source == LOOPBACK6:
                return RULE_IPV6_SOURCE, None
            if destination == LOOPBACK6 or (destination[0] == 0xFF and (destination[1] & 0xF) <= 1):
                return RULE_IPV6_DESTINATION, None
            # a jumbogram has no end to check
            if payload == 0:
                return RULE_NONE, None
            return self.ip_end_rule(cursor + IPV6_HEADER + payload, layer, whole, packet_end, RULE_IPV6_END)

        if kind == "tcp":
            offset = big_endian(window, cursor + 12, 1) >> 4
            if offset < 5:
                return RULE_TCP_OFFSET, None
            if usable and cursor + 4 * offset > layer.end:
                return RULE_TCP_END, None
            return RULE_NONE, None

        if kind == "udp":
            length = big_endian(window, cursor + 4, 2)
            # the ip payload length stands in for a zero udp length over ipv6
            if layer is not None and layer.ipv6 and length == 0:
                return RULE_NONE, None
            if length < UDP_HEADER:
                return RULE_UDP_LENGTH, None
            if usable and cursor + length > layer.end:
                return RULE_UDP_END, None
            return RULE_NONE, None

        if kind == "gre":
            if big_endian(window, cursor + 1, 1) & 0x7:
                return RULE_GRE_VERSION, None
            if first & 0x40:
                return RULE_GRE_ROUTING, None
            return RULE_NONE, None

        if kind == "vxlan":
            if not first & 0x08:
                return RULE_VXLAN_FLAG, None
            if first & ~0x08 or big_endian(window, cursor + 1, 3) or big_endian(window, cursor + 7, 1):
                return RULE_VXLAN_RESERVED, None
            return RULE_NONE, None

        if kind == "geneve":
            return (RULE_GENEVE_VERSION if first >> 6 else RULE_NONE), None
        return RULE_NONE, None

    def outer_check(self):
        """Outer ip end of the first counting node that offers one, or None."""
        for step in self.trace:
            if step.passed and step.outer is not None:
                return step.outer
        return None

    def l4_check(self, node, step, layer):
        head = self.head
        window = self.view(step.second)
        start = step.cursor
        kind = node.csum
        packet_len = head.out_len
        if step.second:
            capacity = self.resume[1] + WINDOW_BYTES
        else:
            capacity = SEG_BYTES if head.gap else WINDOW_BYTES
        check = L4Check(kind, start)

        # range
        udp_len = big_endian(window, start + 4, 2) if kind == "udp" else None
        if layer is None:
            if kind != "icmpv4":
                check.result, check.rule = CSUM_UNVERIFIED, 1
                return check
            check.stop = packet_len
        else:
            check.stop = start + udp_len if kind == "udp" else layer.end

        # rule 1, the range cannot be known or summed
        if layer is not None:
            ip_end = layer.end
            if (layer.fragmented or layer.unverifiable or ip_end < start + node.min_len
                    or (kind == "udp" and (udp_len < UDP_HEADER or start + udp_len > ip_end))):
                check.result, check.rule = CSUM_UNVERIFIED, 1
                return check

        # rule 2, no checksum
        if kind == "udp" and big_endian(window, start + 6, 2) == 0:
            check.result, check.rule = CSUM_NONE, 2
            return check

        # rule 3, the packet's own bytes do not give the range
        stop = check.stop
        if head.err_end or head.cut or packet_len < stop or not (packet_len == stop or packet_len <= capacity):
            check.result, check.rule = CSUM_UNVERIFIED, 3
            return check

        # rule 4
        pseudo = 0
        if layer is not None:
            pseudo = pseudo_header(self.view(layer.second), layer, kind, stop - start)
        check.pseudo = pseudo
        if start % 2:
            pseudo = swap16(pseudo)
        check.words = ones_sum(head.data, start, stop)
        check.total = fold(pseudo + check.words)
        check.result, check.rule = (CSUM_GOOD if check.total == 0xFFFF else CSUM_BAD), 4
        return check

    # a TLV exception ends the walk at the region's node, whatever ended the stage walk
    def tlv_stop(self):
        failed = [engine for engine in self.engines if engine.exception != NONE]
        if not failed:
            return
        engine = failed[0]
        self.walk_exception = self.exception
        step = self.trace[engine.stage]
        self.trace = self.trace[:engine.stage + 1]
        self.records = [record for record in self.records if record[0] <= engine.stage]
        self.regions = {slot: region for slot, region in self.regions.items() if slot <= engine.stage}
        self.exception = engine.exception
        self.cond_code = 0
        self.validator = VALID_NONE
        self.validation_rule = RULE_NONE
        self.stop_node = step.node_id
        self.stop_cursor = step.cursor
        self.headers = engine.stage + 1
        self.depth = step.depth
        # a first-pass walk that resumed met no parity error, so any report is the discarded pass's own
        if self.resume is not None and engine.stage < self.resume[0]:
            self.resume = None
            self.par = None

    def root(self):
        for parser in self.graph.parsers:
            if parser.ports >> self.port & 1:
                return parser
        return None

    # a first-pass bound failure past byte 256 hands the walk over once
    def can_resume(self, second):
        head = self.head
        return self.second_pass and not second and self.resume is None and head.full and not head.gap

    def open_second_window(self, cursor):
        data = self.head.data
        size = max(0, min(len(data), cursor + WINDOW_BYTES) - cursor)
        self.second_len = size
        self.second_view = bytes(cursor) + bytes(data[cursor:cursor + size]) + bytes(WINDOW_BYTES - size)
        self.second_whole = len(data) <= cursor + WINDOW_BYTES and not self.head.cut

    def stage_walk(self):
        if self.faults.root:
            self.exception = PARITY
            self.par = (TABLE_ROOT, 0, self.faults.root_index)
            return
        parser = self.root()
        if parser is None:
            self.exception = NO_ROOT
            return
        handover = self.run_stages(parser, 0, self.graph.nodes[parser.root], 0, False)
        if handover is None:
            return
        stage, node, cursor = handover
        self.resume = (stage, cursor)
        self.open_second_window(cursor)
        self.run_stages(parser, stage, node, cursor, True)

    def run_stages(self, parser, first, node, cursor, second):
        """Stages from first on, in one window. Returns (stage, node, cursor) of a handover, else None."""
        limit = parser.header_limit if 1 <= parser.header_limit <= STAGES else STAGES
        encap_limit = min(parser.encap_limit, MAX_DEPTH)
        window = self.view(second)
        if second:
            bound = cursor + self.second_len
            bound_code = LENGTH if self.second_whole else TRUNCATED
        else:
            bound = self.head.win_len
            bound_code = LENGTH if self.head.whole else TRUNCATED

        for stage in range(first, STAGES):
            step = Step(node.name, node.node_id, stage, cursor, depth=self.depth, second=second)
            self.trace.append(step)
            self.stop_node = node.node_id
            self.stop_cursor = cursor

            # profile parity in flag, tlv, hash order, then membership
            named = [(TABLE_FLAG, node.flags), (TABLE_TLV, node.tlvs), (TABLE_HASH, node.hash)]
            named = [(table, prof) for table, prof in named if prof is not None]
            for table, prof in named:
                if prof in self.faults.profiles:
                    self.exception = PARITY
                    default = self.hash_index[prof] if table == TABLE_HASH else 0
                    self.par = (table, stage, self.faults.profile_index.get(prof, default))
                    return None
            if any(prof.unloaded for _, prof in named):
                self.exception = CONFIG
                return None

            # minimum bound, then length function
            if cursor + node.min_len > bound:
                return self.bound_failed(stage, node, cursor, second, bound_code)
            base = node.min_len
            if node.length is not None:
                base = length_function(window, cursor, node.length)
                if base < node.min_len:
                    self.exception = LENGTH
                    return None

            # flag fields
            length = base
            flag_offsets = {}
            if node.flags is not None:
                word = big_endian(window, cursor + node.flags.word_off, 2)
                for index, flag in enumerate(node.flags.flags):
                    if word & flag.mask == flag.value:
                        flag_offsets[index] = length
                        length += flag.size
            step.length = length

            if cursor + length > bound:
                return self.bound_failed(stage, node, cursor, second, bound_code)

            # validator
            if node.validator != "none":
                whole = self.second_whole if second else self.head.whole
                rule, step.outer = self.validate(node, window, cursor, whole, bound)
                if rule != RULE_NONE:
                    self.exception = VALIDATION
                    self.validator = VALIDATORS.index(node.validator)
                    self.validation_rule = rule
                    return None

            # conditions
            for cond in node.conditions:
                value = big_endian(window, cursor + cond.field_off, 2)
                if ((value & cond.mask) == cond.value) == cond.negate:
                    self.exception = CONDITION
                    self.cond_code = cond.code
                    return None

            # counter
            index = node.count_idx
            if node.count_op == "increment":
                self.counters[index] = min(self.counters[index] + 1, 255)
                if self.counters[index] > parser.count_limits[index]:
                    self.exception = COUNTER_LIMIT
                    return None
            elif node.count_op == "decrement":
                self.counters[index] = max(self.counters[index] - 1, 0)
            elif node.count_op == "clear":
                self.counters[index] = 0

            # encapsulation
            if node.encap:
                if self.depth + 1 > encap_limit:
                    self.exception = ENCAP_LIMIT
                    return None
                self.depth += 1
                step.depth = self.depth

            self.headers += 1
            step.passed = True

            # records
            for rule in node.rules:
                data = self.rule_bytes(rule, node, cursor, length, flag_offsets, window)
                if data is not None:
                    self.write(rule.frame, rule.md_off, data)

            # tlv region
            if node.tlvs is not None:
                start = cursor + node.tlv_off
                end = cursor + length
                if end > start:
                    self.tlv_region(stage, node, start, end - start, window)

            if node.leaf:
                return None

            # every member entry of the stage is checked, so a bad one fails a miss or a hit
            if self.faults.stage_failed(stage):
                self.exception = PARITY
                self.par = (TABLE_MATCH, stage, self.faults.match_index.get(stage, 0))
                return None
            key = big_endian(window, cursor + node.next_off, node.next_bytes)
            target = None
            for entry in self.graph.entries(node):
                if (key ^ entry.key) & entry.mask == 0:
                    target = entry.node
                    break
            if target is None:
                self.exception = NO_TRANSITION
                return None
            if self.headers >= limit:
                self.exception = HEADER_LIMIT
                return None
            if not node.overlay:
                cursor += length
            node = self.graph.nodes[target]

        raise AssertionError("walk ran past the last stage")

    # the handover node is neither a visit nor a stop of the first pass
    def bound_failed(self, stage, node, cursor, second, code):
        if code == TRUNCATED and self.can_resume(second):
            self.trace.pop()
            return stage, node, cursor
        self.exception = code
        return None

    def rule_bytes(self, rule, node, cursor, length, flag_offsets, window):
        if rule.source == "header":
            return read(window, cursor + (rule.arg & 0xFF), rule.length)
        if rule.source == "flag":
            index = rule.arg & 7
            if index not in flag_offsets:
                return None
            return read(window, cursor + flag_offsets[index], rule.length)
        value = {
            "offset": cursor,
            "length": length,
            "node": node.node_id,
            "counter": self.counters[rule.arg & 3],
            "constant": rule.arg,
        }[rule.source] & 0xFFFF
        return (value.to_bytes(2, "little") + bytes(14))[: rule.length]

    def tlv_region(self, stage, node, start, size, window):
        self.registered += 1
        if self.registered > TLV_ENGINES or size > TLV_REGION_BYTES:
            self.regions[stage] = (start, size)
            return
        region = read(window, start, size)
        engine = TlvOutcome(stage, start, size, region=region)
        engine.exception, engine.starts, found = tlv_walk(node.tlvs, region)
        self.engines.append(engine)
        for position, entry in found:
            data = read(window, start + position + entry.src_off, entry.length)
            engine.records.append((position, entry.frame, entry.md_off, data))
            self.write(entry.frame, entry.md_off, data, stage)

    def status(self, epoch):
        head = self.head
        word = self.exception
        word |= self.stop_node << 5
        word |= self.headers << 11
        word |= self.depth << 15
        word |= (epoch & 1) << 17
        word |= self.cond_code << 18
        word |= int(head.trunc) << 22
        word |= int(head.mac_err) << 23
        word |= int(head.gap) << 24
        word |= int(head.full) << 25
        word |= int(self.par is not None) << 26
        word |= int(bool(self.regions)) << 27
        word |= (self.stop_cursor & 0x1FF) << 28
        word |= head.win_len << 37
        if self.resume is not None:
            stage, cursor = self.resume
            word |= 1 << 46 | stage << 47 | cursor << 51
        word |= (self.stop_cursor >> 9 & 1) << 60
        for slot, (offset, size) in self.regions.items():
            word |= 1 << (64 + slot)
            word |= (offset & 0xFF | size << 8 | (offset >> 8 & 1) << 17) << (80 + 20 * slot)
        for index, check in enumerate(self.ip4):
            word |= check.result << (320 + 2 * index)
        word |= self.validator << 324 | self.validation_rule << 327
        if self.hash is not None:
            word |= 1 << 348 | self.hash.index << 349 | self.hash.value << 352
        return word

    def ip_length_code(self, outer):
        """End-segment result of the outer check against the packet length."""
        if outer is None:
            return IPLEN_NONE
        if self.head.cut:
            return IPLEN_UNVERIFIED
        return IPLEN_BAD if outer > self.head.out_len else IPLEN_GOOD

    def result(self, epoch):
        md = bytes(self.md) if self.exception != NO_ROOT else bytes(MD_BYTES)
        stage, cursor = self.resume if self.resume is not None else (0, 0)
        outer = self.outer_check() if self.graph is not None else None
        return Result(md=md, status=self.status(epoch), out_len=self.head.out_len, trunc=self.head.cut,
                      exception=self.exception, trace=self.trace, nodes=[step.node_id for step in self.trace],
                      par=self.par, tlv=self.engines, ip4=self.ip4, l4=self.l4, hash=self.hash,
                      resumed=self.resume is not None, resume_stage=stage, resume_cursor=cursor,
                      validator=self.validator, validation_rule=self.validation_rule, outer_end=outer,
                      ip_length_code=self.ip_length_code(outer))


def run_packet(graph, data, port=0, err=0, seg=0, hold=0, epoch=1, faults=None, open_end=False, hold_beat=1,
               second_pass=False):
    head = capture(data, err, seg, hold, open_end, hold_beat)
    walk = Walk(graph, head, port, faults, second_pass)
    walk.run()
    return walk.result(epoch)


def run_empty(data, err=0, seg=0, hold=0, epoch=0, open_end=False, second_pass=False):
    # no graph loaded in this epoch, so every packet misses the root table
    head = capture(data, err, seg, hold, open_end)
    walk = Walk(None, head, 0, second_pass=second_pass)
    walk.exception = NO_ROOT
    return Result(md=bytes(MD_BYTES), status=walk.status(epoch), out_len=head.out_len,
                  trunc=head.cut, exception=NO_ROOT)

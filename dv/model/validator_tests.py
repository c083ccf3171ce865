import copy
import dataclasses
import random
from collections import Counter
from dataclasses import dataclass

from scapy.all import GRE, IP, IPv6, IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, NoPayload, Raw, TCP, UDP
from scapy.contrib.geneve import GENEVE
from scapy.layers.vxlan import VXLAN

import cpl
import rpe_model
from cpl_regs import (CMD_WRITE, CMD_WRITE_BAD, REG_TBL_CMD, TBL_MATCH, TBL_ROOT, Loader, descriptor, entry_refused,
                      match_image, root_image, table_command)
import counters
import digest
from gen_tests import (REG_VERSION, SEGMENT_LIST, VERSION_VALUE, Stim, blob, digest_invalid, digest_run, ether,
                       ext_raw, fix_ipv4, geneve_option_bytes, geneve_raw, hbh_raw, ipv4, ipv6, model_segment, pad_to,
                       par_check, pass_on, payload, random_hash_graph, random_packet, random_size, set_word, setup,
                       tcp, tcp_raw, test_seed, udp)

# validator and rule codes, the IP length results and the status word fields of the validators
VALIDATORS = {"none": 0, "ipv4": 1, "ipv6": 2, "tcp": 3, "udp": 4, "gre": 5, "vxlan": 6, "geneve": 7}
VALIDATOR_NAMES = {code: name for name, code in VALIDATORS.items()}
VALIDATOR_MIN_LEN = {"none": 0, "ipv4": 4, "ipv6": 40, "tcp": 13, "udp": 6, "gre": 2, "vxlan": 8, "geneve": 1}
RULES = {"ipv4": 4, "ipv6": 4, "tcp": 2, "udp": 2, "gre": 2, "vxlan": 2, "geneve": 1}
VALIDATION = 13
IPLEN_NONE, IPLEN_GOOD, IPLEN_BAD, IPLEN_UNVERIFIED = range(4)
VALIDATOR_BIT = 324
RULE_BIT = 327
COND_BIT = 18

NONE = rpe_model.NONE
LENGTH = rpe_model.LENGTH
TRUNCATED = rpe_model.TRUNCATED
CONFIG = rpe_model.CONFIG
CONDITION = rpe_model.CONDITION
COUNTER_LIMIT = rpe_model.COUNTER_LIMIT
ENCAP_LIMIT = rpe_model.ENCAP_LIMIT
NO_TRANSITION = rpe_model.NO_TRANSITION
HEADER_LIMIT = rpe_model.HEADER_LIMIT

# an IP protocol and an IPv6 next header that no table holds
NO_PROTO = 253
NO_NEXT = 59

# offsets behind Ethernet, IPv4 without options and IPv6
IP_AT = 14
L4_AT4 = 34
L4_AT6 = 54


@dataclass
class Case:
    """A frame and the outcome it is built for: exception, failing validator and rule, IP length result."""
    label: str
    data: bytes
    exc: int
    validator: str = "none"
    rule: int = 0
    iplen: int = IPLEN_NONE
    cond: int = 0
    resumed: object = None
    port: int = None
    err: int = 0
    seg: object = None
    hold: int = 0


def failing(label, data, validator, rule, iplen=IPLEN_NONE, **kw):
    return Case(label, bytes(data), VALIDATION, validator, rule, iplen, **kw)


def passing(label, data, exc=NONE, iplen=IPLEN_NONE, **kw):
    return Case(label, bytes(data), exc, iplen=iplen, **kw)


def outcome(result):
    """Exception, validator name, rule, condition code and IP length result of a walk, from its status word."""
    status = result.status
    return (status & 0x1F, VALIDATOR_NAMES[status >> VALIDATOR_BIT & 7], status >> RULE_BIT & 0xF,
            status >> COND_BIT & 0xF, result.ip_length_code)


def intended(case):
    return (case.exc, case.validator, case.rule, case.cond, case.iplen)


def describe(value):
    exc, validator, rule, cond, iplen = value
    name = rpe_model.EXCEPTION_NAMES.get(exc, str(exc))
    return f"{name} validator {validator} rule {rule} condition {cond} iplen {iplen}"


class Tally:
    """Outcomes the model gave, for the coverage each test asserts."""

    def __init__(self):
        self.failures = Counter()
        self.exceptions = Counter()
        self.iplen = Counter()
        self.resumed = Counter()

    def add(self, result):
        exc, validator, rule, _, iplen = outcome(result)
        self.exceptions[exc] += 1
        self.iplen[iplen] += 1
        if exc == VALIDATION:
            self.failures[(validator, rule)] += 1
        if result.resumed:
            self.resumed[(exc, validator, rule)] += 1
            self.resumed[("iplen", iplen)] += 1

    def need_failures(self, pairs, least=1):
        missing = [pair for pair in pairs if self.failures[pair] < least]
        assert not missing, f"validator rules not failed: {missing}"

    def need_exceptions(self, codes, least=1):
        missing = [rpe_model.EXCEPTION_NAMES[code] for code in codes if self.exceptions[code] < least]
        assert not missing, f"exceptions not seen: {missing}"

    def need_iplen(self, codes, least=1):
        missing = [code for code in codes if self.iplen[code] < least]
        assert not missing, f"ip length results not seen: {missing}"


def every_rule():
    return [(name, rule) for name, count in RULES.items() for rule in range(1, count + 1)]


class Sender:
    """Sends cases on one graph and epoch, each checked against the model before its lines are written."""

    def __init__(self, stim, graph, epoch, faults=None):
        self.stim = stim
        self.graph = graph
        self.epoch = epoch
        self.faults = faults
        self.tally = Tally()

    def result(self, case, port, seg):
        mode = {"second_pass": True} if self.stim.mode else {}
        return rpe_model.run_packet(self.graph, case.data, port, case.err, model_segment(seg), case.hold,
                                    self.epoch, faults=self.faults, **mode)

    def send(self, case):
        rng = self.stim.rng
        port = rng.randrange(16) if case.port is None else case.port
        seg = rng.choice(["a", "a", *SEGMENT_LIST]) if case.seg is None else case.seg
        result = self.result(case, port, seg)
        seen = outcome(result)
        if seen != intended(case):
            raise AssertionError(f"{self.graph.name}: {case.label}: the model gives {describe(seen)}, "
                                 f"built for {describe(intended(case))}")
        if case.resumed is not None and result.resumed != case.resumed:
            raise AssertionError(f"{self.graph.name}: {case.label}: resumed {result.resumed}, built for {case.resumed}")
        self.stim.comment(case.label)
        self.stim.packet(case.data, [(self.graph, self.epoch)], port=port, err=case.err, seg=seg, hold=case.hold,
                         faults=self.faults)
        self.tally.add(result)
        return result

    def send_all(self, cases):
        for case in cases:
            self.send(case)


# frame editing

def put(data, at, value, size=1):
    data = bytearray(data)
    data[at:at + size] = value.to_bytes(size, "big")
    return bytes(data)


def total_length(data, value, at=IP_AT):
    """Frame with the IPv4 total length at offset at set to value and the header checksum recomputed."""
    return fix_ipv4(set_word(data, at + 2, value), at)


def payload_length(data, value, at=IP_AT):
    return set_word(data, at + 4, value)


def noise(rng, size):
    return bytes(rng.randrange(256) for _ in range(max(size, 0)))


def tcp_doff(rng, doff):
    """TCP header of doff words, options as NOP bytes."""
    return tcp_raw(rng, b"\x01" * (4 * (doff - 5)))


def gre_layer(rng, proto, csum=0, key=0, seq=0):
    layer = GRE(proto=proto, chksum_present=csum, key_present=key, seqnum_present=seq)
    if key:
        layer.key = rng.randrange(1 << 32)
    if seq:
        layer.sequence_number = rng.randrange(1 << 32)
    return layer


def vxlan_bytes(rng, flags=0x08, reserved=(0, 0, 0), last=0):
    return bytes([flags, *reserved]) + rng.randrange(1 << 24).to_bytes(3, "big") + bytes([last])


def vxlan_frame(rng, header):
    outer = ether(rng) / ipv4(rng) / udp(rng, 4789)
    inner = ether(rng) / ipv4(rng) / tcp(rng, []) / payload(rng, 8)
    return bytes(outer / Raw(header) / inner)


def geneve_frame(rng, version=0, words=None):
    words = rng.choice([0, 1, 3]) if words is None else words
    layer = geneve_raw(rng, 0x6558, geneve_option_bytes(rng, words))
    layer.version = version
    return bytes(ether(rng) / ipv4(rng) / udp(rng, 6081) / layer / ether(rng) / ipv4(rng) / tcp(rng, []))


OPTS_NODE = {
    "name": "opts", "min-hdr-length": 8,
    "hdr-length": {"field-off": 1, "field-len": 1, "mask": "0xff", "endian-swap": False, "multiplier": 8,
                   "add-length": 8},
    "next-proto": {"field-off": 0, "field-len": 1, "table": "opts_table"},
    "tlvs": {"offset": 2, "pad1": 0, "type-off": 0, "type-mask": "0xff", "len-off": 1, "len-mask": "0xff",
             "len-mult": 1, "len-add": 2, "min-tlv": 2, "count-limit": 16, "types": []},
    "metadata": {"ents": [{"name": "opts_offset", "type": "offset", "md-off": 10, "length": 2}]}}


def with_opts(source):
    """A graph source with opts, an options header with a TLV region on ethertype 0x88b6 that leads to IP."""
    source = copy.deepcopy(source)
    source["parse-nodes"].append(copy.deepcopy(OPTS_NODE))
    tables = {table["name"]: table for table in source["proto-tables"]}
    tables["ether_table"]["ents"].append({"key": "0x88b6", "node": "opts"})
    source["proto-tables"].append({"name": "opts_table", "ents": [{"key": "0x4", "node": "ipv4"},
                                                                  {"key": "0x29", "node": "ipv6"}]})
    return source


def opts_frame(rng, good, upper):
    """Ethernet, an options header of 16 bytes holding a TLV that ends inside it or past it, and upper."""
    region = bytes([0x1E, 4]) + noise(rng, 4) + bytes([1, 6]) + bytes(6) if good else bytes([0x1E, 20]) + bytes(12)
    nh = 4 if isinstance(upper, IP) else 41
    return bytes(ether(rng, 0x88B6) / hbh_raw(region, nh) / upper)


# rules alone and at their boundaries

def ipv4_rule_cases(rng):
    cases = []
    base = bytes(ether(rng) / ipv4(rng) / tcp(rng, []) / payload(rng, 10))
    cases.append(passing("ipv4 version 4, ihl 5", base))
    for version in (0, 5, 6, 15):
        cases.append(failing(f"ipv4 version {version}", fix_ipv4(put(base, IP_AT, version << 4 | 5), IP_AT),
                             "ipv4", 1))
    cases.append(failing("ipv4 ihl 4", put(base, IP_AT, 0x44), "ipv4", 2))
    for ihl in (5, 6, 15):
        data = bytes(ether(rng) / ipv4(rng, option_words=ihl - 5, proto=NO_PROTO) / payload(rng, 30))
        cases.append(passing(f"ipv4 ihl {ihl}, total length {4 * ihl}", total_length(data, 4 * ihl), NO_TRANSITION))
        cases.append(failing(f"ipv4 ihl {ihl}, total length {4 * ihl - 1}", total_length(data, 4 * ihl - 1),
                             "ipv4", 3))
    cases.append(failing("ipv4 total length 0", total_length(base, 0), "ipv4", 3))
    data = bytes(ether(rng) / ipv4(rng, proto=NO_PROTO) / payload(rng, 40))
    size = len(data) - IP_AT
    cases.append(passing("ipv4 ending at the frame end", total_length(data, size), NO_TRANSITION))
    cases.append(passing("ipv4 ending before the frame end", total_length(data, size - 9), NO_TRANSITION))
    cases.append(failing("ipv4 ending one byte past the frame end", total_length(data, size + 1), "ipv4", 4))
    return cases


def ipv6_rule_cases(rng):
    cases = []
    base = bytes(ether(rng) / ipv6(rng, nh=NO_NEXT) / payload(rng, 20))
    cases.append(passing("ipv6 version 6", base, NO_TRANSITION))
    for version in (0, 4, 7, 14):
        cases.append(failing(f"ipv6 version {version}", put(base, IP_AT, version << 4 | base[IP_AT] & 0x0F), "ipv6",
                             1))

    def with_addresses(source=None, destination=None):
        layer = ipv6(rng, nh=NO_NEXT)
        if source is not None:
            layer.src = source
        if destination is not None:
            layer.dst = destination
        return bytes(ether(rng) / layer / payload(rng, 20))

    for source in ("ff02::1", "ff0e::1234", "ff00::", "ff31::8", "::1"):
        cases.append(failing(f"ipv6 source {source}", with_addresses(source=source), "ipv6", 2))
    for source in ("::", "::2", "::100", "::1:0", "fe80::1", "fe00::", "::ffff:127.0.0.1", "2001:db8::1"):
        cases.append(passing(f"ipv6 source {source}", with_addresses(source=source), NO_TRANSITION))
    for destination in ("::1", "ff00::1", "ff01::1", "ff10::1", "ff11::2", "ff31::5", "ff71::1"):
        cases.append(failing(f"ipv6 destination {destination}", with_addresses(destination=destination), "ipv6", 3))
    for destination in ("ff02::1", "ff12::1", "ff32::1", "ff03::1", "ff05::2", "ff0e::1", "ff0f::1", "::", "::2",
                        "fe80::1"):
        cases.append(passing(f"ipv6 destination {destination}", with_addresses(destination=destination),
                             NO_TRANSITION))
    cases.append(failing("ipv6 multicast source and loopback destination", with_addresses("ff02::2", "::1"), "ipv6",
                         2))
    size = len(base) - L4_AT6
    cases.append(passing("ipv6 ending at the frame end", payload_length(base, size), NO_TRANSITION))
    cases.append(passing("ipv6 ending before the frame end", payload_length(base, size - 7), NO_TRANSITION))
    cases.append(failing("ipv6 ending one byte past the frame end", payload_length(base, size + 1), "ipv6", 4))
    cases.append(passing("ipv6 payload length 0, frame longer", payload_length(base, 0), NO_TRANSITION))
    return cases


def tcp_rule_cases(rng):
    cases = []
    for label, net, at in (("ipv4", ipv4(rng), L4_AT4), ("ipv6", ipv6(rng), L4_AT6)):
        base = bytes(ether(rng) / net / tcp(rng, []) / payload(rng, 12))
        cases.append(passing(f"tcp over {label}, data offset 5", base))
        cases.append(failing(f"tcp over {label}, data offset 4", put(base, at + 12, 0x40), "tcp", 1))
        for doff in (5, 6, 15):
            head = ether(rng) / net.copy() / tcp_doff(rng, doff)
            data = bytes(head)
            trailer = noise(rng, 6)
            if label == "ipv4":
                exact = total_length(data + trailer, 20 + 4 * doff)
                short = total_length(data + trailer, 20 + 4 * doff - 1)
            else:
                exact = payload_length(data + trailer, 4 * doff)
                short = payload_length(data + trailer, 4 * doff - 1)
            cases.append(passing(f"tcp over {label}, {4 * doff}-byte header ending at the ip end", exact))
            cases.append(failing(f"tcp over {label}, {4 * doff}-byte header one byte past the ip end", short, "tcp",
                                 2))
    bare = bytes(ether(rng, 0x88B7) / tcp_doff(rng, 15))
    cases.append(passing("tcp without an ip layer, 60-byte header", bare))
    cases.append(failing("tcp without an ip layer, data offset 4", put(bare, 14 + 12, 0x40), "tcp", 1))
    data = bytes(ether(rng) / ipv6(rng) / tcp_doff(rng, 8) / payload(rng, 4))
    cases.append(passing("tcp over an ipv6 payload length 0", payload_length(data, 0)))
    cases.append(failing("tcp data offset 4 over an ipv6 payload length 0", put(payload_length(data, 0), L4_AT6 + 12,
                                                                                 0x40), "tcp", 1))
    return cases


def udp_rule_cases(rng):
    cases = []
    for label, net, at in (("ipv4", ipv4(rng), L4_AT4), ("ipv6", ipv6(rng), L4_AT6)):
        exact = bytes(ether(rng) / net / UDP(sport=rng.randrange(1024, 65536), dport=53) / payload(rng, 12))
        cases.append(passing(f"udp over {label}, length at the ip end", exact, NO_TRANSITION))
        room = len(exact) - at
        cases.append(failing(f"udp over {label}, length one past the ip end", set_word(exact, at + 4, room + 1), "udp",
                             2))
        cases.append(passing(f"udp over {label}, length below the ip end", set_word(exact, at + 4, room - 5),
                             NO_TRANSITION))
        for length in (7, 1):
            cases.append(failing(f"udp over {label}, length {length}", set_word(exact, at + 4, length), "udp", 1))
        eight = bytes(ether(rng) / net.copy() / UDP(sport=9, dport=53))
        cases.append(passing(f"udp over {label}, length 8", eight + noise(rng, 10), NO_TRANSITION))
        zero = set_word(exact, at + 4, 0)
        if label == "ipv4":
            cases.append(failing("udp over ipv4, length 0", zero, "udp", 1))
        else:
            cases.append(passing("udp over ipv6, length 0", zero, NO_TRANSITION))
            cases.append(passing("udp length 0 over an ipv6 payload length 0", payload_length(zero, 0),
                                 NO_TRANSITION))
            cases.append(passing("udp length 9000 over an ipv6 payload length 0",
                                 set_word(payload_length(zero, 0), at + 4, 9000), NO_TRANSITION))
    bare = bytes(ether(rng, 0x88B8) / UDP(sport=7, dport=53) / payload(rng, 20))
    cases.append(passing("udp without an ip layer, length 5000", set_word(bare, 14 + 4, 5000), NO_TRANSITION))
    cases.append(failing("udp without an ip layer, length 7", set_word(bare, 14 + 4, 7), "udp", 1))
    cases.append(failing("udp without an ip layer, length 0", set_word(bare, 14 + 4, 0), "udp", 1))
    return cases


def gre_rule_cases(rng):
    cases = []
    for flags in ((0, 0, 0), (1, 1, 1), (0, 1, 0)):
        pkt = ether(rng) / ipv4(rng) / gre_layer(rng, 0x800, *flags) / ipv4(rng) / tcp(rng, [])
        data = bytes(pkt)
        at = L4_AT4
        cases.append(passing(f"gre {flags}, version 0", data))
        for version in (1, 7):
            cases.append(failing(f"gre {flags}, version {version}", put(data, at + 1, data[at + 1] | version), "gre",
                                 1))
        cases.append(failing(f"gre {flags}, routing bit", put(data, at, data[at] | 0x40), "gre", 2))
        cases.append(failing(f"gre {flags}, routing bit and version 1",
                             put(put(data, at, data[at] | 0x40), at + 1, data[at + 1] | 1), "gre", 1))
        cases.append(passing(f"gre {flags}, strict source route, recursion and flag bits",
                             put(put(data, at, data[at] | 0x0F), at + 1, data[at + 1] | 0xF8)))
    return cases


def vxlan_rule_cases(rng):
    cases = [passing("vxlan", vxlan_frame(rng, vxlan_bytes(rng)))]
    cases.append(failing("vxlan without the I flag", vxlan_frame(rng, vxlan_bytes(rng, 0x00)), "vxlan", 1))
    cases.append(failing("vxlan without the I flag, reserved bits set",
                         vxlan_frame(rng, vxlan_bytes(rng, 0x80, (1, 0, 0), 1)), "vxlan", 1))
    for bit in (0x80, 0x40, 0x20, 0x10, 0x04, 0x02, 0x01):
        cases.append(failing(f"vxlan flag bit {bit:#04x}", vxlan_frame(rng, vxlan_bytes(rng, 0x08 | bit)), "vxlan",
                             2))
    for index in range(3):
        for value in (0x01, 0x80):
            reserved = [0, 0, 0]
            reserved[index] = value
            cases.append(failing(f"vxlan byte {index + 1} {value:#04x}",
                                 vxlan_frame(rng, vxlan_bytes(rng, 0x08, tuple(reserved))), "vxlan", 2))
    for value in (0x01, 0xFF):
        cases.append(failing(f"vxlan byte 7 {value:#04x}", vxlan_frame(rng, vxlan_bytes(rng, last=value)), "vxlan",
                             2))
    header = bytes([0x08, 0, 0, 0, 0xFF, 0xFF, 0xFF, 0])
    cases.append(passing("vxlan network identifier 0xffffff", vxlan_frame(rng, header)))
    return cases


def geneve_rule_cases(rng):
    cases = [passing("geneve version 0", geneve_frame(rng))]
    for version in (1, 2, 3):
        cases.append(failing(f"geneve version {version}", geneve_frame(rng, version), "geneve", 1))
    data = geneve_frame(rng, 0, 2)
    at = L4_AT4 + 8
    cases.append(passing("geneve version 0, oam and critical bits", put(data, at + 1, 0xC0)))
    return cases


RULE_CASES = {"ipv4": ipv4_rule_cases, "ipv6": ipv6_rule_cases, "tcp": tcp_rule_cases, "udp": udp_rule_cases,
              "gre": gre_rule_cases, "vxlan": vxlan_rule_cases, "geneve": geneve_rule_cases}


def rule_cases(rng, layers=tuple(RULE_CASES)):
    cases = []
    for layer in layers:
        cases += RULE_CASES[layer](rng)
    return cases


def test_valid_rules(folder):
    stim = Stim("valid_rules", 170)
    loader = Loader()
    graph = cpl.case("validators")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    sender = Sender(stim, graph, epoch)
    cases = rule_cases(rng)
    for round_index in range(2):
        stim.knobs(idle_pct=30, bp_pct=25, bp_mode=round_index)
        sender.send_all(cases)
    stim.drain()
    stim.check_stats()
    sender.tally.need_failures(every_rule(), 2)
    sender.tally.need_exceptions([NONE, NO_TRANSITION], 20)
    return stim.save(folder)


# fragments, review row 17

def fragment_cases(rng):
    cases = []

    def pair(label, fragment, whole, validator, rule, exc=NO_TRANSITION, iplen=IPLEN_NONE):
        cases.append(passing(f"{label}, fragment", fragment, exc, iplen))
        cases.append(failing(f"{label}, not fragmented", whole, validator, rule, iplen))

    # first fragments, the datagram's udp length past the fragment
    for size, udp_length in ((100, 500), (1500, 3980), (240, 4000)):
        pkt = ether(rng) / ipv4(rng, flags="MF") / UDP(sport=rng.randrange(1024, 65536), dport=53)
        data = pad_to(rng, pkt, IP_AT + size)
        data = set_word(total_length(data, size), L4_AT4 + 4, udp_length)
        whole = total_length(put(data, IP_AT + 6, 0x40), size)
        iplen = IPLEN_GOOD if IP_AT + size > 256 else IPLEN_NONE
        pair(f"ipv4 first fragment of {size} bytes, udp length {udp_length}", data, whole, "udp", 2, iplen=iplen)

    # later fragments, whose payload starts with data read as the l4 header
    for offset, more in ((185, 1), (185, 0), (1, 1), (8191, 0)):
        body = bytearray(noise(rng, 40))
        body[2:4] = (53).to_bytes(2, "big")
        body[4:6] = (900).to_bytes(2, "big")
        pkt = ether(rng) / ipv4(rng, frag=offset, flags="MF" if more else 0, proto=17) / Raw(bytes(body))
        data = bytes(pkt)
        whole = fix_ipv4(put(set_word(data, IP_AT + 6, 0), IP_AT + 6, 0x40), IP_AT)
        pair(f"ipv4 fragment at {offset}, more {more}, udp length 900", data, whole, "udp", 2)
        cases.append(failing(f"ipv4 fragment at {offset}, more {more}, udp length 3", set_word(data, L4_AT4 + 4, 3),
                             "udp", 1))

        body = bytearray(noise(rng, 24))
        body[12] = 0xF0
        pkt = ether(rng) / ipv4(rng, frag=offset, flags="MF" if more else 0, proto=6) / Raw(bytes(body))
        data = bytes(pkt) + noise(rng, 40)
        whole = fix_ipv4(set_word(data, IP_AT + 6, 0), IP_AT)
        pair(f"ipv4 fragment at {offset}, more {more}, 60-byte tcp header past a 24-byte payload", data, whole, "tcp",
             2, exc=NONE)
        cases.append(failing(f"ipv4 fragment at {offset}, more {more}, tcp data offset 4",
                             put(data, L4_AT4 + 12, 0x40), "tcp", 1))

    # ipv6 fragment headers, atomic ones included
    for offset, more in ((0, 1), (100, 1), (100, 0), (0, 0)):
        frag = IPv6ExtHdrFragment(offset=offset, m=more, id=rng.randrange(1 << 32), nh=17)
        udp_layer = UDP(sport=rng.randrange(1024, 65536), dport=53)
        data = bytes(ether(rng) / ipv6(rng) / frag / udp_layer / payload(rng, 30))
        at = L4_AT6 + 8
        past = set_word(data, at + 4, len(data) - at + 1)
        whole = bytes(ether(rng) / ipv6(rng) / udp_layer / payload(rng, 30))
        whole = set_word(whole, L4_AT6 + 4, len(whole) - L4_AT6 + 1)
        cases.append(passing(f"ipv6 fragment at {offset}, more {more}, udp length one past the ip end", past,
                             NO_TRANSITION))
        cases.append(failing(f"ipv6 fragment at {offset}, more {more}, udp length 5", set_word(data, at + 4, 5),
                             "udp", 1))
        cases.append(passing(f"ipv6 fragment at {offset}, more {more}, udp length 0", set_word(data, at + 4, 0),
                             NO_TRANSITION))
        cases.append(failing(f"ipv6 without a fragment header, udp length one past the ip end, case {offset} {more}",
                             whole, "udp", 2))

        frag = IPv6ExtHdrFragment(offset=offset, m=more, id=rng.randrange(1 << 32), nh=6)
        data = bytes(ether(rng) / ipv6(rng) / frag / tcp_doff(rng, 15))
        data = payload_length(data + noise(rng, 10), 8 + 30)
        cases.append(passing(f"ipv6 fragment at {offset}, more {more}, 60-byte tcp header past the ip end", data))
        cases.append(failing(f"ipv6 fragment at {offset}, more {more}, tcp data offset 4",
                             put(data, L4_AT6 + 8 + 12, 0x40), "tcp", 1))

    # an extension header before the fragment header, and long fragments
    for size in (200, 1500):
        hbh = IPv6ExtHdrHopByHop(nh=44, options=[])
        frag = IPv6ExtHdrFragment(offset=0, m=1, id=rng.randrange(1 << 32), nh=17)
        pkt = ether(rng) / ipv6(rng, nh=0) / hbh / frag / UDP(sport=rng.randrange(1024, 65536), dport=53)
        data = pad_to(rng, pkt, size)
        data = set_word(payload_length(data, size - L4_AT6), L4_AT6 + 16 + 4, 8000)
        iplen = IPLEN_GOOD if size > 256 else IPLEN_NONE
        cases.append(passing(f"ipv6 hop-by-hop and fragment, {size} bytes, udp length 8000", data, NO_TRANSITION,
                             iplen))

    # ipv6 payload length 0 leaves no ip end for tcp and udp, and udp length 0 means the ip payload over ipv6 only
    for size in (120, 600):
        udp_layer = UDP(sport=rng.randrange(1024, 65536), dport=53)
        data = payload_length(pad_to(rng, ether(rng) / ipv6(rng) / udp_layer, size), 0)
        cases.append(passing(f"udp length 3000 over an ipv6 payload length 0, {size}-byte frame",
                             set_word(data, L4_AT6 + 4, 3000), NO_TRANSITION))
        cases.append(failing(f"udp length 5 over an ipv6 payload length 0, {size}-byte frame",
                             set_word(data, L4_AT6 + 4, 5), "udp", 1))
        cases.append(passing(f"udp length 0 over an ipv6 payload length 0, {size}-byte frame",
                             set_word(data, L4_AT6 + 4, 0), NO_TRANSITION))
        data = payload_length(pad_to(rng, ether(rng) / ipv6(rng) / tcp_doff(rng, 15), size), 0)
        cases.append(passing(f"60-byte tcp header over an ipv6 payload length 0, {size}-byte frame", data))
        data = bytes(ether(rng) / ipv4(rng, flags="MF") / UDP(sport=9, dport=53) / payload(rng, 20))
        cases.append(failing(f"udp length 0 in a first ipv4 fragment, case {size}", set_word(data, L4_AT4 + 4, 0),
                             "udp", 1))
        data = bytes(ether(rng) / ipv4(rng) / UDP(sport=9, dport=53) / payload(rng, 20))
        cases.append(failing(f"udp length 0 over ipv4, case {size}", set_word(data, L4_AT4 + 4, 0), "udp", 1))
        data = bytes(ether(rng) / ipv6(rng) / UDP(sport=9, dport=53) / payload(rng, 20))
        cases.append(passing(f"udp length 0 over ipv6, case {size}", set_word(data, L4_AT6 + 4, 0), NO_TRANSITION))

    # an inner ip layer longer than a fragmented outer one
    inner = ipv4(rng) / tcp(rng, []) / payload(rng, 30)
    data = bytes(ether(rng) / ipv4(rng, flags="MF") / inner)
    inner_at = L4_AT4
    data = total_length(data, len(data) - inner_at + 40, inner_at)
    cases.append(passing("ipv4 in a first ipv4 fragment, inner longer than the fragment", data))
    whole = total_length(put(data, IP_AT + 6, 0x40), len(data) - IP_AT)
    cases.append(failing("ipv4 in ipv4 not fragmented, inner longer than the outer", whole, "ipv4", 4))
    return cases


def test_valid_fragments(folder):
    stim = Stim("valid_fragments", 171)
    loader = Loader()
    graph = cpl.case("validators")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    sender = Sender(stim, graph, epoch)
    cases = fragment_cases(rng)
    for round_index in range(2):
        stim.knobs(idle_pct=30, bp_pct=20, bp_mode=round_index)
        sender.send_all(cases)
    stim.drain()
    stim.check_stats()
    fragments = [case for case in cases if "fragment" in case.label and "not fragmented" not in case.label
                 and case.exc != VALIDATION]
    assert len(fragments) >= 20, len(fragments)
    sender.tally.need_failures([("udp", 1), ("udp", 2), ("tcp", 1), ("tcp", 2), ("ipv4", 4)], 2)
    sender.tally.need_iplen([IPLEN_GOOD])
    return stim.save(folder)


# ip lengths against the frame and the enclosing layer, review row 18

def outer_frame(rng, version, size, delta, upper=None):
    """Frame of size bytes whose outer IP layer ends delta bytes past the frame end (before it when negative)."""
    net = ipv4(rng) if version == 4 else ipv6(rng)
    upper = tcp(rng, []) if upper is None else upper
    datagram = size - IP_AT - max(0, -delta)
    head = bytes(ether(rng) / net / upper)
    if len(head) > IP_AT + datagram:
        return None
    data = pad_to(rng, head, IP_AT + datagram)
    # the l4 layer ends at the datagram end, so only the ip layer passes the frame
    if isinstance(upper, UDP):
        data = set_word(data, (L4_AT4 if version == 4 else L4_AT6) + 4, datagram - (20 if version == 4 else 40))
    data += noise(rng, max(0, -delta))
    end = datagram + max(0, delta)
    if version == 4:
        return total_length(data, end)
    return payload_length(data, end - 40)


def ip_length_cases(rng):
    cases = []
    for version in (4, 6):
        name = f"ipv{version}"
        for size in (60, 64, 100, 200, 255, 256, 257, 258, 300, 600, 1000, 1514, 4000, 9216):
            for delta in (1, 200, 0, -1, -30):
                data = outer_frame(rng, version, size, delta)
                if data is None:
                    continue
                label = f"outer {name}, {size}-byte frame, ip end {delta:+d} from the frame end"
                if size <= 256:
                    if delta > 0:
                        cases.append(failing(label, data, name, 4))
                    else:
                        cases.append(passing(label, data))
                else:
                    cases.append(passing(label, data, iplen=IPLEN_BAD if delta > 0 else IPLEN_GOOD))
        for size in (300, 1514):
            for delta in (1, 0):
                data = outer_frame(rng, version, size, delta)
                cases.append(passing(f"outer {name}, {size}-byte frame with a MAC error, ip end {delta:+d}", data,
                                     iplen=IPLEN_BAD if delta else IPLEN_GOOD, err=1))

    # ipv6 payload length 0 makes no check and no outer check
    for size in (100, 256, 257, 1000):
        for upper in ("tcp", "udp"):
            layer = tcp(rng, []) if upper == "tcp" else UDP(sport=9, dport=53)
            data = bytes(ether(rng) / ipv6(rng) / layer)
            data = payload_length(pad_to(rng, data, size), 0)
            if upper == "udp":
                data = set_word(data, L4_AT6 + 4, 0)
            cases.append(passing(f"ipv6 payload length 0, {upper}, {size}-byte frame", data,
                                 NONE if upper == "tcp" else NO_TRANSITION))
        inner = bytes(ipv4(rng) / tcp(rng, []) / payload(rng, 20))
        data = pad_to(rng, bytes(ether(rng) / ipv6(rng, nh=4)) + inner, size)
        data = total_length(payload_length(data, 0), len(data) - L4_AT6 + 100, L4_AT6)
        cases.append(passing(f"ipv6 payload length 0 holding a longer ipv4, {size}-byte frame", data))

    # an inner layer against the outer layer's end, with and without bytes after the outer layer
    for size in (120, 256, 400, 1514):
        for trailer in (0, 20):
            cases += inner_cases(rng, size, trailer)

    # later exceptions keep the outer check of a passing outer node
    for delta in (5, 0):
        iplen = IPLEN_BAD if delta else IPLEN_GOOD
        data = outer_frame(rng, 4, 700, delta, UDP(sport=9, dport=53))
        cases.append(failing(f"outer ipv4 ip end {delta:+d}, udp length 7", set_word(data, L4_AT4 + 4, 7), "udp", 1,
                             iplen))
        head = bytes(ether(rng) / ipv4(rng, proto=NO_PROTO))
        data = pad_to(rng, head, 700)
        data = total_length(data, 700 - IP_AT + delta)
        cases.append(passing(f"outer ipv4 ip end {delta:+d}, no transition", data, NO_TRANSITION, iplen))
        data = bytes(ether(rng) / ipv4(rng) / gre_layer(rng, 0x800) / ipv4(rng) / tcp(rng, []))
        data = pad_to(rng, data, 700)
        inner_at = L4_AT4 + 4
        data = total_length(data, 700 - inner_at + 1, inner_at)
        data = total_length(data, 700 - IP_AT + delta)
        if delta:
            cases.append(passing(f"outer ipv4 ip end {delta:+d}, inner ipv4 ending past the frame", data, NONE,
                                 iplen))
        else:
            cases.append(failing("outer ipv4 at the frame end, inner ipv4 one byte past it", data, "ipv4", 4, iplen))
    return cases


def inner_cases(rng, size, trailer):
    """Inner IP layers ending one byte past, at and before the outer layer's end, trailer bytes after the outer."""
    cases = []
    outer_iplen = IPLEN_GOOD if size > 256 else IPLEN_NONE
    stacks = [
        ("ipv4 in gre in ipv4", lambda: ether(rng) / ipv4(rng) / gre_layer(rng, 0x800) / ipv4(rng) / tcp(rng, []),
         4, L4_AT4 + 4, 4, IP_AT),
        ("ipv6 in ipv4", lambda: ether(rng) / ipv4(rng) / ipv6(rng) / tcp(rng, []), 6, L4_AT4, 4, IP_AT),
        ("ipv4 in ipv6", lambda: ether(rng) / ipv6(rng) / ipv4(rng) / tcp(rng, []), 4, L4_AT6, 6, IP_AT),
        ("ipv6 in ipv6", lambda: ether(rng) / ipv6(rng) / ipv6(rng) / tcp(rng, []), 6, L4_AT6, 6, IP_AT),
        ("ipv6 in vxlan over ipv4",
         lambda: (ether(rng) / ipv4(rng) / udp(rng, 4789) / Raw(vxlan_bytes(rng)) / ether(rng) / ipv6(rng)
                  / tcp(rng, [])),
         6, L4_AT4 + 8 + 8 + 14, 4, IP_AT),
    ]
    for label, make, inner_version, inner_at, outer_version, outer_at in stacks:
        head = bytes(make())
        datagram = size - trailer
        if len(head) + 8 > datagram:
            continue
        data = pad_to(rng, head, datagram) + noise(rng, trailer)
        outer_end = datagram - outer_at
        if outer_version == 4:
            data = total_length(data, outer_end, outer_at)
        else:
            data = payload_length(data, outer_end - 40, outer_at)
        if "vxlan" in label:
            data = set_word(data, L4_AT4 + 4, datagram - L4_AT4)
        for delta in (1, 0, -8):
            inner_end = datagram - inner_at + delta
            if inner_version == 4:
                edited = total_length(data, inner_end, inner_at)
            else:
                edited = payload_length(data, inner_end - 40, inner_at)
            text = f"{label}, {size}-byte frame, {trailer} trailer bytes, inner end {delta:+d} from the outer end"
            if delta > 0:
                cases.append(failing(text, edited, f"ipv{inner_version}", 4, outer_iplen))
            else:
                cases.append(passing(text, edited, iplen=outer_iplen))
    return cases


def opts_cases(rng):
    """An outer IP layer behind an options header whose TLV region ends the walk before it, or does not."""
    cases = []
    for size in (200, 700):
        for version in (4, 6):
            net = ipv4(rng) if version == 4 else ipv6(rng)
            name = f"ipv{version}"
            for good in (True, False):
                data = opts_frame(rng, good, net.copy() / tcp(rng, []))
                at = len(data) - (40 if version == 4 else 60)
                data = pad_to(rng, data, size)
                end = size - at + 1
                data = total_length(data, end, at) if version == 4 else payload_length(data, end - 40, at)
                label = f"{name} one byte past a {size}-byte frame behind an options header"
                if not good:
                    cases.append(passing(f"{label} with a TLV past its region", data, rpe_model.TLV_LENGTH))
                elif size > 256:
                    cases.append(passing(label, data, iplen=IPLEN_BAD))
                else:
                    cases.append(failing(label, data, name, 4))
    return cases


def ip_length_graph():
    """validators without extension and fragment headers, with the options header before IP."""
    return cpl.load_graph(with_opts(without(cpl.case("validators").source, ("ext", "frag"))), "valid_ip_length")


def cut_cases(rng):
    """Long packets cut by the block after HOLD_WAIT idle cycles, the outer check unverified."""
    cases = []
    # start beats that hold at most the head window, so that a 300-byte frame is cut too
    short_starts = [seg for seg in SEGMENT_LIST if rpe_model.start_beat_bytes(seg) <= rpe_model.WINDOW_BYTES]
    for size in (300, 1000, 1514):
        for version in (4, 6):
            for delta in (1, 0, -20):
                data = outer_frame(rng, version, size, delta)
                cases.append(passing(f"outer ipv{version}, {size}-byte frame cut by the block, ip end {delta:+d}",
                                     data, iplen=IPLEN_UNVERIFIED, hold=30, seg=rng.choice(short_starts)))
                cases.append(passing("a short packet after it", outer_frame(rng, version, 100, 0), seg=0))
        data = payload_length(pad_to(rng, ether(rng) / ipv6(rng) / tcp(rng, []), size), 0)
        cases.append(passing(f"ipv6 payload length 0, {size}-byte frame cut by the block", data, hold=30,
                             seg=short_starts[0]))
        cases.append(passing("a short packet after it", outer_frame(rng, 4, 64, 0), seg=0))
    return cases


def test_valid_ip_length(folder):
    stim = Stim("valid_ip_length", 172)
    loader = Loader()
    graph = ip_length_graph()
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    sender = Sender(stim, graph, epoch)
    cases = ip_length_cases(rng) + opts_cases(rng)
    for round_index, (bp_pct, rate) in enumerate(((20, 0), (35, 300))):
        stim.knobs(idle_pct=20, bp_pct=bp_pct, rate_gbps=rate, bp_mode=round_index)
        sender.send_all(cases)
    stim.drain()

    # no idle beats here, because one more idle cycle would move a gap across the hold wait
    stim.knobs(bp_pct=30)
    sender.send_all(cut_cases(rng))
    stim.drain()

    # a start while a packet is open ends that packet in segment 0 with the truncated mark, so its
    # unverified result leaves on segment 0 as well
    for version in (4, 6):
        for size, seg in ((384, 0), (640, 0), (512, 1)):
            data = outer_frame(rng, version, size, 0)
            port = rng.randrange(16)
            result = rpe_model.run_packet(graph, data, port, 0, seg, 0, epoch, open_end=True)
            assert result.ip_length_code == IPLEN_UNVERIFIED, f"open ipv{version} {size}: {result.ip_length_code}"
            stim.comment(f"outer ipv{version}, {size}-byte frame left open and closed by the next start")
            stim.packet(data, [(graph, epoch)], port=port, seg=seg, open_end=True)
            sender.tally.add(result)
            sender.send(passing("a short packet after it", outer_frame(rng, version, 100, 0), seg=1))
    stim.drain()
    stim.check_stats()
    tally = sender.tally
    tally.need_failures([("ipv4", 4), ("ipv6", 4)], 10)
    tally.need_iplen([IPLEN_NONE, IPLEN_GOOD, IPLEN_BAD], 20)
    tally.need_iplen([IPLEN_UNVERIFIED], 12)
    tally.need_exceptions([rpe_model.TLV_LENGTH], 4)
    return stim.save(folder)


# ranking against the checks of the same node

def ranking_graph():
    """validators with conditions and a counter, and parsers with a header, counter and encapsulation limit.

    The fragment header makes way for the options header and two gre leaves after Ethernet, one naming a flag-field
    profile that no epoch holds and one naming a profile that the test writes with bad parity.
    """
    source = with_opts(without(cpl.case("validators").source, ("frag",)))
    nodes = {node["name"]: node for node in source["parse-nodes"]}
    # ttl not 0, destination port not 9, window not 0
    nodes["ipv4"]["conditions"] = [{"field-off": 8, "mask": "0xff00", "value": "0x0000", "negate": True, "code": 5}]
    nodes["ipv4"]["counter"] = {"index": 0, "op": "increment"}
    nodes["udp"]["conditions"] = [{"field-off": 2, "mask": "0xffff", "value": 9, "negate": True, "code": 9}]
    nodes["tcp"]["conditions"] = [{"field-off": 14, "mask": "0xffff", "value": 0, "negate": True, "code": 3}]
    tables = {table["name"]: table for table in source["proto-tables"]}
    for name, ethertype in (("gre_unloaded", "0x88be"), ("gre_parity", "0x88bf")):
        leaf = copy.deepcopy(nodes["gre"])
        leaf["name"] = name
        del leaf["next-proto"]
        if name == "gre_unloaded":
            leaf["flag-fields"]["unloaded"] = True
        else:
            leaf["flag-fields"]["flags"] = leaf["flag-fields"]["flags"][:2]
        source["parse-nodes"].append(leaf)
        tables["ether_table"]["ents"].append({"key": ethertype, "node": name})
    source["parsers"] = [
        {"name": "plain", "root-node": "ether", "ports": [0, 1, 2, 3], "limits": {"encaps": 2}},
        {"name": "short", "root-node": "ether", "ports": [4, 5, 6, 7], "limits": {"headers": 2, "encaps": 2}},
        {"name": "counted", "root-node": "ether", "ports": [8, 9, 10, 11],
         "limits": {"encaps": 2, "counters": [0, 255, 255, 255]}},
        {"name": "flat", "root-node": "ether", "ports": [12, 13, 14, 15], "limits": {"encaps": 0}},
    ]
    return cpl.load_graph(source, "valid_ranking")


PLAIN, SHORT, COUNTED, FLAT = 0, 4, 8, 12


def cut_frame(data, size):
    """The first size bytes of an Ethernet, IPv4 and UDP or other frame, with the IPv4 and UDP lengths cut to them."""
    data = total_length(data[:size], size - IP_AT)
    if data[IP_AT + 9] == 17:
        data = set_word(data, L4_AT4 + 4, size - L4_AT4)
    return data


def ranking_cases(rng):
    cases = []

    def port(base):
        return base + rng.randrange(4)

    def add(case, base=PLAIN):
        case.port = port(base)
        cases.append(case)

    v4 = bytes(ether(rng) / ipv4(rng) / tcp(rng, []) / payload(rng, 10))
    v4 = fix_ipv4(put(v4, IP_AT + 8, 64), IP_AT)
    bad_version = fix_ipv4(put(v4, IP_AT, 0x55), IP_AT)

    # bound checks win
    add(passing("ipv4 version 5 ending before its minimum length", bad_version[:IP_AT + 10], LENGTH))
    add(passing("ipv4 version 5, ihl 3", put(v4, IP_AT, 0x53), LENGTH))
    add(passing("ipv4 ihl 3", put(v4, IP_AT, 0x43), LENGTH))
    add(passing("ipv4 version 5, ihl 15 past the frame end", put(v4, IP_AT, 0x5F)[:IP_AT + 50], LENGTH))
    add(failing("ipv4 version 5, ihl 15 inside the frame", pad_to(rng, put(v4, IP_AT, 0x5F), IP_AT + 60), "ipv4", 1))
    tcp_at = L4_AT4
    add(passing("tcp data offset 3", put(v4, tcp_at + 12, 0x30), LENGTH))
    add(passing("tcp data offset 0", put(v4, tcp_at + 12, 0x00), LENGTH))
    short = bytes(ether(rng) / ipv4(rng) / tcp_doff(rng, 15))
    short = total_length(short, 20 + 30)
    add(passing("tcp 60-byte header past the frame and the ip end", short[:tcp_at + 50], LENGTH))
    add(failing("tcp 60-byte header inside the frame, past the ip end", short, "tcp", 2))
    gre_data = bytes(ether(rng) / ipv4(rng) / gre_layer(rng, 0x800, 1, 1, 1) / ipv4(rng) / tcp(rng, []))
    gre_data = put(gre_data, L4_AT4 + 1, 1)
    add(passing("gre version 1, key and sequence past the frame end", cut_frame(gre_data, L4_AT4 + 10), LENGTH))
    add(failing("gre version 1, key and sequence inside the frame", gre_data, "gre", 1))
    gen_data = geneve_frame(rng, 1, 10)
    add(passing("geneve version 1, options past the frame end", cut_frame(gen_data, L4_AT4 + 8 + 30), LENGTH))

    # bounds past the window of a longer packet
    for label, hbh, upper, edit, validator in (
            ("tcp data offset 4 at 246", 192, tcp(rng, []), lambda d: put(d, 246 + 12, 0x40), "tcp"),
            ("udp length 7 at 254", 200, UDP(sport=3, dport=53), lambda d: set_word(d, 254 + 4, 7), "udp"),
            ("tcp 60-byte header at 230 past the ip end", 176, tcp_doff(rng, 15), None, "tcp")):
        proto = 6 if isinstance(upper, TCP) else 17
        pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, hbh, proto) / upper
        data = pad_to(rng, pkt, 600)
        if edit is not None:
            data = payload_length(edit(data), 600 - L4_AT6)
            whole = payload_length(data[:250], 250 - L4_AT6)
            iplen = IPLEN_GOOD
        else:
            data = payload_length(data, 230 + 40 - L4_AT6)
            whole = payload_length(data[:256], 256 - L4_AT6)
            iplen = IPLEN_GOOD
        add(passing(f"{label}, 600-byte frame", data, TRUNCATED, iplen))
        # held whole, the same header gives the length code
        add(passing(f"{label}, frame cut to {len(whole)} bytes", whole, LENGTH))

    # validation wins over the checks after it
    for ttl, version in ((0, 5), (1, 5), (0, 4)):
        data = put(total_length(v4, len(v4) - IP_AT), IP_AT + 8, ttl)
        data = fix_ipv4(put(data, IP_AT, version << 4 | 5), IP_AT)
        label = f"ipv4 ttl {ttl}, version {version}"
        if version == 4:
            add(Case(label, data, CONDITION, cond=5))
        else:
            add(failing(label, data, "ipv4", 1))
    data = total_length(put(v4, IP_AT + 8, 0), 0)
    add(failing("ipv4 ttl 0, total length 0", data, "ipv4", 3))
    udp_data = bytes(ether(rng) / ipv4(rng) / UDP(sport=4, dport=9) / payload(rng, 12))
    add(Case("udp destination port 9", udp_data, CONDITION, cond=9))
    add(failing("udp destination port 9, length 7", set_word(udp_data, L4_AT4 + 4, 7), "udp", 1))
    add(failing("udp destination port 9, length past the ip end", set_word(udp_data, L4_AT4 + 4, 100), "udp", 2))
    tcp_layer = tcp(rng, [])
    tcp_layer.window = 0
    tcp_data = bytes(ether(rng) / ipv4(rng) / tcp_layer / payload(rng, 4))
    add(Case("tcp window 0", tcp_data, CONDITION, cond=3))
    add(failing("tcp window 0, data offset 4", put(tcp_data, L4_AT4 + 12, 0x40), "tcp", 1))
    ipv6_data = bytes(ether(rng) / ipv6(rng) / UDP(sport=4, dport=9) / payload(rng, 12))
    add(Case("udp destination port 9 over ipv6", ipv6_data, CONDITION, cond=9))
    add(failing("udp destination port 9 over ipv6, source ::1", put(ipv6_data, IP_AT + 8, 1, 16), "ipv6", 2))

    # counter, encapsulation and header limits, and a failed lookup
    add(passing("ipv4 over the counter limit", v4, COUNTER_LIMIT), COUNTED)
    add(failing("ipv4 version 5 over the counter limit", bad_version, "ipv4", 1), COUNTED)
    for label, data, validator in (
            ("gre", bytes(ether(rng) / ipv4(rng) / gre_layer(rng, 0x800) / ipv4(rng) / tcp(rng, [])), "gre"),
            ("vxlan", vxlan_frame(rng, vxlan_bytes(rng)), "vxlan"),
            ("geneve", geneve_frame(rng), "geneve")):
        add(passing(f"{label} past the encapsulation limit", data, ENCAP_LIMIT), FLAT)
        at = L4_AT4 if validator == "gre" else L4_AT4 + 8
        broken = put(data, at + 1, 1) if validator == "gre" else put(data, at, 0) if validator == "vxlan" \
            else put(data, at, data[at] | 0x40)
        add(failing(f"{label} past the encapsulation limit, its validator failing", broken, validator, 1), FLAT)
    add(passing("ipv4 at the header limit", v4, HEADER_LIMIT), SHORT)
    add(failing("ipv4 version 5 at the header limit", bad_version, "ipv4", 1), SHORT)
    add(failing("ipv4 ending past the frame at the header limit", total_length(v4, len(v4)), "ipv4", 4), SHORT)
    no_proto = bytes(ether(rng) / ipv4(rng, proto=NO_PROTO) / payload(rng, 20))
    add(passing("ipv4 with an unknown protocol", no_proto, NO_TRANSITION))
    add(failing("ipv4 version 5 with an unknown protocol", fix_ipv4(put(no_proto, IP_AT, 0x55), IP_AT), "ipv4", 1))
    add(failing("tcp data offset 4 at a leaf", put(v4, L4_AT4 + 12, 0x40), "tcp", 1))

    # profiles that fail their parity check or are not members rank first
    for ethertype, exc, what in ((0x88BE, CONFIG, "not loaded"), (0x88BF, rpe_model.PARITY, "of bad parity")):
        data = bytes(ether(rng, ethertype) / gre_layer(rng, 0x800, 0, 1, 0) / ipv4(rng) / tcp(rng, []))
        add(passing(f"gre version 1, its flag-field profile {what}", put(data, 15, 1), exc))
        add(passing(f"gre routing bit, its flag-field profile {what}", put(data, 14, data[14] | 0x40), exc))
        add(passing(f"gre, its flag-field profile {what}", data, exc))

    # a TLV exception at an earlier node replaces the validation code and clears its fields
    for good in (True, False):
        for size in (100, 600):
            data = pad_to(rng, opts_frame(rng, good, ipv4(rng) / tcp(rng, [])), size)
            at = IP_AT + 16
            data = total_length(fix_ipv4(put(data, at, 0x55), at), size - at, at)
            if good:
                add(failing(f"ipv4 version 5 behind an options header, {size}-byte frame", data, "ipv4", 1))
            else:
                add(passing(f"ipv4 version 5 behind a TLV past its region, {size}-byte frame", data,
                            rpe_model.TLV_LENGTH))
    return cases


def test_valid_ranking(folder):
    stim = Stim("valid_ranking", 173)
    loader = Loader()
    graph = ranking_graph()
    stim.comment(f"load {graph.name}, the flag-field profile of gre_parity with bad parity")
    stim.ops(loader.load(graph))
    stim.ops(loader.write_bad(*loader.locate(("profile", graph.nodes["gre_parity"].flags))))
    stim.ops(loader.commit())
    stim.wait(8)
    epoch = loader.active
    rng = stim.rng
    sender = Sender(stim, graph, epoch, counters.parity_faults(loader, epoch))
    cases = ranking_cases(rng)
    for round_index in range(2):
        stim.knobs(idle_pct=25, bp_pct=20, bp_mode=round_index)
        sender.send_all(cases)
    stim.drain()
    stim.check_stats()
    par_check(stim)
    sender.tally.need_exceptions([rpe_model.PARITY, CONFIG, LENGTH, TRUNCATED, CONDITION, COUNTER_LIMIT, ENCAP_LIMIT,
                                  HEADER_LIMIT, NO_TRANSITION, rpe_model.TLV_LENGTH, VALIDATION], 2)
    return stim.save(folder)


# second pass

def without(source, names):
    """A graph source without the nodes names and the table entries that lead to them."""
    source = copy.deepcopy(source)
    source["parse-nodes"] = [node for node in source["parse-nodes"] if node["name"] not in names]
    for table in source["proto-tables"]:
        table["ents"] = [ent for ent in table["ents"] if ent["node"] not in names]
    return source


def pass_graph():
    """validators without gre and vxlan, with a length-field blob before IP, IP after extension headers and a TLV
    region in every extension header."""
    source = without(cpl.case("validators").source, ("gre", "vxlan"))
    ext = next(node for node in source["parse-nodes"] if node["name"] == "ext")
    ext["tlvs"] = copy.deepcopy(OPTS_NODE["tlvs"])
    source["parse-nodes"].insert(1, {
        "name": "blob", "min-hdr-length": 4,
        "hdr-length": {"field-off": 2, "field-len": 2, "mask": "0xffff", "endian-swap": True, "multiplier": 1,
                       "add-length": 0},
        "next-proto": {"field-off": 0, "field-len": 1, "table": "blob_table"},
        "metadata": {"ents": [{"name": "blob_offset", "type": "offset", "md-off": 26, "length": 2}]}})
    tables = {table["name"]: table for table in source["proto-tables"]}
    tables["ether_table"]["ents"].append({"key": "0x88b5", "node": "blob"})
    tables["ext_table"]["ents"] += [{"key": "0x4", "node": "ipv4"}, {"key": "0x29", "node": "ipv6"}]
    source["proto-tables"] = [table for name, table in tables.items() if name not in ("gre_table", "vxlan_table")]
    source["proto-tables"].append({"name": "blob_table", "ents": [{"key": "0x1", "node": "blob"},
                                                                  {"key": "0x4", "node": "ipv4"},
                                                                  {"key": "0x6", "node": "ipv6"}]})
    return cpl.load_graph(source, "pass_validators")


def blob_chain(first, second, next_type):
    """Ethernet, a blob of first bytes and a blob of second bytes that leads to next_type."""
    head = bytes(ether(random.Random(first), 0x88B5))
    return head + blob(1, first, 0x11) + blob(next_type, second, 0x22)


def ext_chain(rng, first, second, nh):
    """IPv6 with a hop-by-hop header of first bytes and a destination options header of second bytes before nh.

    With first + second above 202, the second header crosses byte 256 and the walk resumes at its cursor 54 + first.
    """
    return ipv6(rng, nh=0) / ext_raw(rng, first, 60) / ext_raw(rng, second, nh, "dst")


def pass_cases(rng):
    cases = []

    def deep(label, data, exc, validator="none", rule=0, iplen=IPLEN_NONE, resumed=True):
        cases.append(Case(label, bytes(data), exc, validator, rule, iplen, resumed=resumed))

    # an extension header across byte 256 resumes, and the l4 node after it runs in the second pass
    for size in (400, 1200):
        for first, second in ((16, 192), (48, 176)):
            for upper in ("tcp", "udp"):
                proto = 6 if upper == "tcp" else 17
                layer = tcp(rng, []) if upper == "tcp" else UDP(sport=rng.randrange(1024, 65536), dport=53)
                data = pad_to(rng, ether(rng) / ext_chain(rng, first, second, proto) / layer, size)
                at = L4_AT6 + first + second
                if upper == "udp":
                    data = set_word(data, at + 4, size - at)
                exc = NONE if upper == "tcp" else NO_TRANSITION
                title = f"{upper} at {at} after extension headers, {size}-byte frame"
                deep(f"{title}, ipv6 at the frame end", payload_length(data, size - L4_AT6), exc, iplen=IPLEN_GOOD)
                deep(f"{title}, ipv6 one byte past the frame end", payload_length(data, size - L4_AT6 + 1), exc,
                     iplen=IPLEN_BAD)
                data = payload_length(data, size - L4_AT6)
                if upper == "tcp":
                    short = payload_length(data, at + 19 - L4_AT6)
                    deep(f"{title}, header one byte past the ip end", short, VALIDATION, "tcp", 2, IPLEN_GOOD)
                    deep(f"{title}, header at the ip end", payload_length(data, at + 20 - L4_AT6), NONE,
                         iplen=IPLEN_GOOD)
                    deep(f"{title}, data offset 4", put(data, at + 12, 0x40), VALIDATION, "tcp", 1, IPLEN_GOOD)
                else:
                    deep(f"{title}, length one past the ip end", set_word(data, at + 4, size - at + 1), VALIDATION,
                         "udp", 2, IPLEN_GOOD)
                    deep(f"{title}, length 7", set_word(data, at + 4, 7), VALIDATION, "udp", 1, IPLEN_GOOD)
                    zero = set_word(payload_length(data, 0), at + 4, 0)
                    deep(f"{title}, ipv6 payload length 0 and udp length 0", zero, NO_TRANSITION)

    # a fragment header and an inner ip layer in the second pass
    for size in (500, 1000):
        pkt = (ether(rng) / ext_chain(rng, 16, 192, 44) / IPv6ExtHdrFragment(m=1, nh=17, id=rng.randrange(1 << 32))
               / UDP(sport=5, dport=53))
        data = payload_length(pad_to(rng, pkt, size), size - L4_AT6)
        at = L4_AT6 + 16 + 192 + 8
        deep(f"udp at {at} after a fragment header, {size}-byte frame, length past the ip end",
             set_word(data, at + 4, 3000), NO_TRANSITION, iplen=IPLEN_GOOD)
        for inner_version in (4, 6):
            nh = 4 if inner_version == 4 else 41
            inner = ipv4(rng) if inner_version == 4 else ipv6(rng)
            pkt = ether(rng) / ext_chain(rng, 16, 192, nh) / inner / tcp(rng, [])
            data = payload_length(pad_to(rng, pkt, size), size - L4_AT6)
            at = L4_AT6 + 16 + 192
            for delta in (1, 0, -10):
                if inner_version == 4:
                    edited = total_length(data, size - at + delta, at)
                else:
                    edited = payload_length(data, size - at - 40 + delta, at)
                label = f"ipv{inner_version} at {at}, {size}-byte frame, inner end {delta:+d} from the outer end"
                if delta > 0:
                    deep(label, edited, VALIDATION, f"ipv{inner_version}", 4, IPLEN_GOOD)
                else:
                    deep(label, edited, NONE, iplen=IPLEN_GOOD)

    # a TLV exception of the first pass discards the second pass, its validation included
    for size in (400, 1000):
        for doff in (5, 4):
            bad = bytes([0x1E, 20]) + bytes(12)
            pkt = (ether(rng) / ipv6(rng, nh=0) / hbh_raw(bad, 60) / ext_raw(rng, 192, 6, "dst")
                   / tcp(rng, []))
            data = payload_length(pad_to(rng, pkt, size), size - L4_AT6)
            data = put(data, L4_AT6 + 16 + 192 + 12, doff << 4)
            deep(f"hop-by-hop TLV past its region before a resuming header, tcp data offset {doff}, {size}-byte frame",
                 data, rpe_model.TLV_LENGTH, iplen=IPLEN_GOOD, resumed=False)

    # the node that resumes runs its validator in the second pass
    for hbh, cross in ((192, "minimum"), (176, "header")):
        pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, hbh, 6) / tcp_doff(rng, 15 if cross == "header" else 5)
        data = pad_to(rng, pkt, 700)
        data = payload_length(data, 700 - L4_AT6)
        at = L4_AT6 + hbh
        deep(f"tcp at {at} crossing the window, valid", data, NONE, iplen=IPLEN_GOOD)
        if cross == "minimum":
            deep(f"tcp at {at} crossing the window, data offset 4", put(data, at + 12, 0x40), VALIDATION, "tcp", 1,
                 IPLEN_GOOD)
        else:
            deep(f"tcp at {at} crossing the window, header past the ip end", payload_length(data, at + 59 - L4_AT6),
                 VALIDATION, "tcp", 2, IPLEN_GOOD)
    # geneve at 82 behind 40 bytes of ipv4 options, 184 bytes long
    geneve_at = IP_AT + 60 + 8
    for version in (0, 1):
        layer = geneve_raw(rng, 0x6558, geneve_option_bytes(rng, 44))
        layer.version = version
        pkt = ether(rng) / ipv4(rng, option_words=10) / udp(rng, 6081) / layer / ether(rng) / ipv4(rng) / tcp(rng, [])
        data = pad_to(rng, pkt, 800)
        data = total_length(set_word(data, geneve_at - 8 + 4, 800 - geneve_at + 8), 800 - IP_AT)
        if version:
            deep("geneve crossing the window, version 1", data, VALIDATION, "geneve", 1, IPLEN_GOOD)
        else:
            deep("geneve crossing the window", data, NONE, iplen=IPLEN_GOOD)
            inner_at = geneve_at + 184 + 14
            deep("geneve crossing the window, inner ipv4 past the outer end",
                 total_length(data, 800 - inner_at + 1, inner_at), VALIDATION, "ipv4", 4, IPLEN_GOOD)

    # the outermost ip layer in the second pass, held whole in the second window or longer
    for inner_version in (4, 6):
        head = blob_chain(200, 50, inner_version)
        at = len(head)
        layer = ipv4(rng) if inner_version == 4 else ipv6(rng)
        head += bytes(layer / tcp(rng, []))
        for size in (400, 470, 471, 1000):
            whole = size <= 214 + 256
            for delta in (1, 0, -12):
                data = pad_to(rng, head, size - max(0, -delta)) + noise(rng, max(0, -delta))
                end = size - at + delta
                if inner_version == 4:
                    data = total_length(data, end, at)
                else:
                    data = payload_length(data, end - 40, at)
                label = (f"outermost ipv{inner_version} at {at} in the second pass, {size}-byte frame, "
                         f"ip end {delta:+d} from the frame end")
                if not whole:
                    deep(label, data, NONE, iplen=IPLEN_BAD if delta > 0 else IPLEN_GOOD)
                elif delta > 0:
                    deep(label, data, VALIDATION, f"ipv{inner_version}", 4)
                else:
                    deep(label, data, NONE)
    for size in (300, 700):
        head = blob_chain(100, 136, 4)
        data = pad_to(rng, head + bytes(ipv4(rng) / tcp(rng, [])), size)
        at = len(head)
        data = total_length(data, size - at, at)
        deep(f"ipv4 at {at} resuming on its minimum length, {size}-byte frame", data, NONE,
             iplen=IPLEN_NONE if size <= at + 256 else IPLEN_GOOD)
        deep(f"ipv4 at {at} resuming on its minimum length, version 5, {size}-byte frame",
             fix_ipv4(put(data, at, 0x55), at), VALIDATION, "ipv4", 1)

    # walks that do not resume
    for case in rule_cases(rng, ("ipv4", "ipv6", "tcp", "udp", "geneve"))[::5]:
        case.resumed = False
        cases.append(case)
    return cases


def test_pass_validators(folder):
    stim = Stim("pass_validators", 174)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    graph = pass_graph()
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    sender = Sender(stim, graph, epoch)
    cases = pass_cases(rng)
    for round_index in range(2):
        stim.knobs(idle_pct=35, bp_pct=20, bp_mode=round_index)
        sender.send_all(cases)
    stim.drain()
    stim.check_stats()
    deep = sender.tally.resumed
    for key in ((VALIDATION, "tcp", 1), (VALIDATION, "tcp", 2), (VALIDATION, "udp", 1), (VALIDATION, "udp", 2),
                (VALIDATION, "ipv4", 1), (VALIDATION, "ipv4", 4), (VALIDATION, "ipv6", 4),
                (VALIDATION, "geneve", 1), (NONE, "none", 0), ("iplen", IPLEN_GOOD), ("iplen", IPLEN_BAD),
                ("iplen", IPLEN_NONE)):
        assert deep[key] >= 2, f"resumed walks with {key}: {deep[key]}"
    return stim.save(folder)


# table command refusal

CSUM_BIT = 308
DESC_MASK = (1 << 319) - 1
IP_KIND = {name: cpl.CSUM_KINDS.index(kind) for name, kind in cpl.VALIDATOR_CSUM.items()}


def descriptor_fields(image):
    """Validator code, min_len and checksum kind of a descriptor image, at the bit positions of the interface."""
    return image >> 316 & 7, image >> 291 & 0xFF, image >> CSUM_BIT & 0xF


def with_fields(image, validator, min_len=None, kind=None):
    """Image with the validator code, and optionally min_len and the checksum kind code, of its descriptor replaced."""
    image = image & ~(7 << 316) | VALIDATORS[validator] << 316
    if min_len is not None:
        image = image & ~(0xFF << 291) | min_len << 291
    if kind is not None:
        image = image & ~(0xF << CSUM_BIT) | kind << CSUM_BIT
    return image


def refusal_write(stim, loader, table, stage, index, image, command, expect_refused):
    """A WRITE or WRITE_BAD of a staged image, answered SLVERR and without effect when refused, then a READ."""
    assert entry_refused(table, image) == expect_refused, f"model refusal of table {table} differs"
    entry = loader.entries[(table, stage, index)]
    refused = expect_refused or bool(entry.member[loader.active])
    loader.ops = []
    loader.stage_image(image)
    loader.write_reg(REG_TBL_CMD, table_command(command, table, stage, index), 2 if refused else 0)
    stim.ops(loader.ops)
    if not refused:
        entry.image = image
        entry.bad = command == CMD_WRITE_BAD
    stim.ops(loader.readback(table, stage, index))
    return refused


def refusal_images(node, parser, entry, validator, min_len, kind=None):
    """Match and root images of node's descriptor with another validator, min_len and checksum kind code.

    Without a kind an IP validator takes its own and the others keep the node's.
    """
    action = descriptor(dataclasses.replace(node, validator=validator, min_len=min_len), {}, {}, {})
    kind = IP_KIND.get(validator, descriptor_fields(action)[2]) if kind is None else kind
    action = with_fields(action, validator, kind=kind)
    assert descriptor_fields(action) == (VALIDATORS[validator], min_len, kind), "descriptor field positions"
    return match_image(7, entry, action), root_image(parser, action)


REFUSAL_LAYERS = ("ipv4", "ipv6", "tcp", "udp")
# receive ports of the spare graph's roots
ETHER_PORTS = range(12)
IPV4_PORTS = (12, 13)
IPV6_PORTS = (14, 15)


def refusal_graph(spare=False, ip_validators=True):
    """validators with its ip and l4 layers only.

    The spare copy has one more record at ether and at ipv4 and two more roots, ipv4 on ports 12 and 13 and ipv6 on
    ports 14 and 15, and without ip_validators its ipv4 and ipv6 nodes keep their checksum kinds but no validator.
    """
    source = without(cpl.case("validators").source, ("ext", "frag", "gre", "vxlan", "geneve"))
    name = "valid_refusal"
    if spare:
        name += "_spare"
        for node in source["parse-nodes"]:
            if node["name"] in ("ether", "ipv4"):
                node["metadata"]["ents"].append({"name": "node", "type": "node", "md-off": 31, "length": 1})
            if node["name"] in ("ipv4", "ipv6") and not ip_validators:
                del node["validator"]
        source["parsers"][0]["ports"] = list(ETHER_PORTS)
        source["parsers"] += [{"name": "ipv4_root", "root-node": "ipv4", "ports": list(IPV4_PORTS)},
                              {"name": "ipv6_root", "root-node": "ipv6", "ports": list(IPV6_PORTS)}]
    return cpl.load_graph(source, name)


def nested_ipv4(rng, head, at):
    """IPv4 with total length 100 holding an IPv4 with total length 120 and TCP, in a frame of at + 186 bytes."""
    data = pad_to(rng, head / ipv4(rng, len=100) / ipv4(rng, len=120) / tcp(rng, []), at + 186)
    assert len(data) == at + 186 and data[at + 9] == 4 and data[at + 20] == 0x45
    return data


def nested_cases(rng):
    """IPv4 in IPv4 behind Ethernet in a 200-byte frame: the inner end 34 + 120 passes the outer end 14 + 100."""
    return [failing("ipv4 in ipv4, total lengths 100 and 120, 200-byte frame",
                    nested_ipv4(rng, ether(rng), IP_AT), "ipv4", 4)]


def send_nested(sender, cases, at, port=None):
    for case in cases:
        case.port = port
        result = sender.send(case)
        status = result.status
        headers = 2 if at else 1
        assert (status >> 28 & 0x1FF, status >> 11 & 0xF) == (at + 20, headers), "nested stop cursor and header count"


def root_cases(rng):
    """IP packets without Ethernet for the spare graph's ipv4 and ipv6 roots."""
    cases = []
    for size in (60, 200):
        data = pad_to(rng, ipv4(rng) / tcp(rng, []) / payload(rng, 8), size)
        cases.append(passing(f"ipv4 root, {size}-byte packet", data))
        cases.append(failing(f"ipv4 root, version 6, {size}-byte packet", fix_ipv4(put(data, 0, 0x65), 0),
                             "ipv4", 1))
        cases.append(failing(f"ipv4 root, ihl 4, {size}-byte packet", fix_ipv4(put(data, 0, 0x44), 0), "ipv4", 2))
        cases.append(failing(f"ipv4 root, total length 19, {size}-byte packet", total_length(data, 19, 0),
                             "ipv4", 3))
        cases.append(failing(f"ipv4 root, total length one past the packet, {size}-byte packet",
                             total_length(data, size + 1, 0), "ipv4", 4))
        cases.append(passing(f"ipv4 root, total length at the packet end, {size}-byte packet",
                             total_length(data, size, 0)))
        data = pad_to(rng, ipv6(rng) / tcp(rng, []) / payload(rng, 8), size)
        cases.append(passing(f"ipv6 root, {len(data)}-byte packet", data))
        cases.append(failing(f"ipv6 root, version 4, {size}-byte packet", put(data, 0, 0x40 | data[0] & 0xF),
                             "ipv6", 1))
        cases.append(failing(f"ipv6 root, multicast source, {size}-byte packet",
                             put(data, 8, 0xFF02 << 112 | 1, 16), "ipv6", 2))
        cases.append(failing(f"ipv6 root, loopback destination, {size}-byte packet", put(data, 24, 1, 16),
                             "ipv6", 3))
        cases.append(failing(f"ipv6 root, payload length one past the packet, {len(data)}-byte packet",
                             payload_length(data, len(data) - 39, 0), "ipv6", 4))
    for case in cases:
        case.port = IPV4_PORTS if case.label.startswith("ipv4") else IPV6_PORTS
    return cases


def test_valid_refusal(folder):
    stim = Stim("valid_refusal", 175)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = refusal_graph()
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    node = graph.nodes["ipv6"]
    parser = graph.parsers[0]
    entry = graph.entries(graph.nodes["ether"])[0]
    results = Counter()
    kinds = Counter()
    stim.read(REG_VERSION, VERSION_VALUE)

    stim.comment("writes to entries of no epoch, at each validator's smallest min_len and one byte below")
    writes = []
    for name, least in VALIDATOR_MIN_LEN.items():
        lengths = [least, least + 1, 255] + ([least - 1] if least else [])
        if least > 1:
            lengths.append(0)
        for min_len in lengths:
            match, root = refusal_images(node, parser, entry, name, min_len)
            for table, stage, index, image in ((TBL_MATCH, rng.choice([0, 5, 11]), 30, match),
                                               (TBL_ROOT, 0, 7, root)):
                writes.append((min_len >= least, f"{name} validator, min_len {min_len}", table, stage, index, image))
    # every checksum kind code beside the two ip validators, only their own accepted
    for name, own in IP_KIND.items():
        least = VALIDATOR_MIN_LEN[name]
        for kind in range(16):
            min_len = rng.choice([least, least, 60, 255])
            match, root = refusal_images(node, parser, entry, name, min_len, kind)
            for table, stage, index, image in ((TBL_MATCH, rng.choice([0, 7, 11]), 31, match),
                                               (TBL_ROOT, 0, 6, root)):
                writes.append((kind == own, f"{name} validator, checksum kind {kind}, min_len {min_len}",
                               table, stage, index, image))
                kinds[(name, kind, table)] += 1
    assert len(kinds) == 2 * 16 * 2
    # a refused write stores nothing, so the digest stays valid until the first accepted one
    words = digest_run(stim, loader)
    for accepted in (False, True):
        for _, label, table, stage, index, image in [write for write in writes if write[0] == accepted]:
            command = rng.choice([CMD_WRITE, CMD_WRITE, CMD_WRITE_BAD])
            stim.comment(f"{label}, table {table}, command {command}")
            results[(table, refusal_write(stim, loader, table, stage, index, image, command, not accepted))] += 1
        if not accepted:
            stim.read(digest.REG_DIGEST_STATUS, digest.DIGEST_VALID, 3)
            stim.ops(digest.reads(words))
    digest_invalid(stim)

    stim.comment("traffic on the active graph is unchanged")
    sender = Sender(stim, graph, epoch)
    cases = rule_cases(rng, REFUSAL_LAYERS)[::2]
    sender.send_all(cases)
    send_nested(sender, nested_cases(rng), IP_AT)
    stim.drain()

    stim.comment("a second graph in the idle epoch, its ip nodes without validators, then refused writes")
    bare = refusal_graph(spare=True, ip_validators=False)
    spare = refusal_graph(spare=True)
    stim.ops(loader.load(bare))
    ip_ids = {spare.nodes[name].node_id: name for name in IP_KIND}
    live = sorted(key for key, item in loader.entries.items() if key[0] in (TBL_ROOT, TBL_MATCH) and item.member[loader.idle])
    assert all(not loader.entries[key].member[loader.active] for key in live)
    ip_entries = [key for key in live if loader.entries[key].image >> 302 & 0x3F in ip_ids]
    # the root entry and the match entries of stages 0 and 1 of the idle epoch
    targets = [key for key in live if key[0] == TBL_ROOT or key[1] < 2]
    assert sum(key[0] == TBL_ROOT for key in targets) == 3 and len(targets) >= 6, targets
    assert sum(key[0] == TBL_ROOT for key in ip_entries) == 2 and len(ip_entries) >= 20, ip_entries
    words = digest_run(stim, loader)
    for table, stage, index in ip_entries:
        image = loader.entries[(table, stage, index)].image
        name = ip_ids[image >> 302 & 0x3F]
        others = [kind for kind in range(16) if kind != IP_KIND[name]]
        if table == TBL_MATCH and stage > 1:
            others = rng.sample(others, 3)
        for kind in others:
            command = rng.choice([CMD_WRITE, CMD_WRITE_BAD])
            stim.comment(f"{name} validator with checksum kind {kind} on live entry {table}.{stage}.{index}")
            refused = refusal_write(stim, loader, table, stage, index, with_fields(image, name, kind=kind), command,
                                    True)
            results[(table, refused)] += 1
            kinds[(name, kind, table, "live")] += 1
    for table, stage, index in targets:
        image = loader.entries[(table, stage, index)].image
        for name, least in VALIDATOR_MIN_LEN.items():
            if not least:
                continue
            kind = IP_KIND.get(name)
            stim.comment(f"{name} validator with min_len {least - 1} on live entry {table}.{stage}.{index}")
            refused = refusal_write(stim, loader, table, stage, index, with_fields(image, name, least - 1, kind),
                                    rng.choice([CMD_WRITE, CMD_WRITE_BAD]), True)
            results[(table, refused)] += 1
    stim.read(digest.REG_DIGEST_STATUS, digest.DIGEST_VALID, 3)
    stim.ops(digest.reads(words))

    stim.comment("the ip validators written with their own checksum kinds, then commit")
    for table, stage, index in ip_entries:
        image = loader.entries[(table, stage, index)].image
        name = ip_ids[image >> 302 & 0x3F]
        image = with_fields(image, name)
        assert image & DESC_MASK == descriptor(spare.nodes[name], {}, {}, {}), "descriptor of the spare graph"
        stim.comment(f"{name} validator with its own checksum kind on live entry {table}.{stage}.{index}")
        results[(table, refusal_write(stim, loader, table, stage, index, image, CMD_WRITE, False))] += 1
    stim.ops(loader.commit())
    stim.wait(8)
    sender = Sender(stim, spare, loader.active)
    for case in cases:
        case.port = rng.choice(ETHER_PORTS)
    sender.send_all(cases)
    send_nested(sender, nested_cases(rng), IP_AT, rng.choice(ETHER_PORTS))
    for case in root_cases(rng):
        case.port = rng.choice(case.port)
        sender.send(case)
    send_nested(sender, [failing("ipv4 root, ipv4 in ipv4, total lengths 100 and 120, 186-byte packet",
                                 nested_ipv4(rng, Raw(b""), 0), "ipv4", 4)], 0, rng.choice(IPV4_PORTS))
    stim.drain()
    stim.check_stats()
    for key in ((TBL_MATCH, True), (TBL_MATCH, False), (TBL_ROOT, True), (TBL_ROOT, False)):
        assert results[key] >= 8, f"table writes {key}: {results[key]}"
    for name, own in IP_KIND.items():
        for kind in range(16):
            if kind != own:
                assert kinds[(name, kind, TBL_ROOT, "live")] >= 1, (name, kind)
    sender.tally.need_exceptions([NONE, VALIDATION], 5)
    sender.tally.need_failures([("ipv4", rule) for rule in range(1, 5)] + [("ipv6", rule) for rule in range(1, 5)], 2)
    return stim.save(folder)


# randomized

LAYER_VALIDATORS = {"ipv4": "ipv4", "ipv6": "ipv6", "tcp": "tcp", "udp": "udp", "gre": "gre", "vxlan": "vxlan",
                    "geneve": "geneve"}


def random_valid_graph(rng):
    """The random graph with its hash profiles, its layer nodes naming their validators, most of them."""
    source = copy.deepcopy(random_hash_graph(rng).source)
    for node in source["parse-nodes"]:
        name = node["name"]
        if name in LAYER_VALIDATORS and rng.randrange(6):
            node["validator"] = LAYER_VALIDATORS[name]
        elif name not in ("ether", "vlan") and rng.randrange(4) == 0:
            # a validator of another layer, reading this header, and an ip validator only beside its own kind
            fits = [kind for kind, least in VALIDATOR_MIN_LEN.items()
                    if kind not in ("none", LAYER_VALIDATORS.get(name)) and least <= node["min-hdr-length"]
                    and cpl.VALIDATOR_CSUM.get(kind, node.get("csum", "none")) == node.get("csum", "none")]
            node["validator"] = rng.choice(fits)
    return cpl.load_graph(source, "random_valid")


def layer_offsets(pkt):
    """(layer, offset) of every layer of a scapy packet."""
    total = len(bytes(pkt))
    out = []
    layer = pkt
    while layer is not None and not isinstance(layer, NoPayload):
        out.append((layer, total - len(bytes(layer))))
        layer = layer.payload
    return out


def spoil_layer(rng, data, layer, at):
    """Frame with one field of the layer at offset at changed the way its validator checks it."""
    if at >= len(data):
        return data
    if isinstance(layer, IP):
        kind = rng.randrange(5)
        ihl = data[at] & 0xF
        if kind == 0:
            return put(data, at, rng.choice([0, 5, 6, 7, 15]) << 4 | ihl)
        if kind == 1:
            return set_word(data, at + 2, rng.randrange(max(4 * ihl, 1)))
        if kind == 2:
            grown = int.from_bytes(data[at + 2:at + 4], "big") + rng.choice([1, 2, 40, 3000])
            return set_word(data, at + 2, grown & 0xFFFF)
        if kind == 3:
            return put(data, at, 0x40 | rng.randrange(5))
        return set_word(data, at + 6, rng.choice([0x2000, 0x0001, 0x00B9]))
    if isinstance(layer, IPv6):
        kind = rng.randrange(5)
        if kind == 0:
            return put(data, at, rng.choice([0, 4, 7]) << 4 | data[at] & 0xF)
        if kind == 1:
            return put(data, at + 8, rng.choice([0xFF00 << 112 | rng.randrange(1 << 112), 1]), 16)
        if kind == 2:
            return put(data, at + 24, rng.choice([1, 0xFF00 << 112 | rng.randrange(3) << 112 | 1]), 16)
        if kind == 3:
            return set_word(data, at + 4, 0)
        grown = int.from_bytes(data[at + 4:at + 6], "big") + rng.choice([1, 8, 2000])
        return set_word(data, at + 4, grown & 0xFFFF)
    if isinstance(layer, TCP):
        return put(data, at + 12, rng.randrange(16) << 4 | data[at + 12] & 0xF)
    if isinstance(layer, UDP):
        length = int.from_bytes(data[at + 4:at + 6], "big")
        return set_word(data, at + 4, rng.choice([0, rng.randrange(8), length + 1, length + 100, length - 1]) & 0xFFFF)
    if isinstance(layer, GRE):
        if rng.randrange(2):
            return put(data, at, data[at] | 0x40)
        return put(data, at + 1, data[at + 1] | rng.randrange(1, 8))
    if isinstance(layer, VXLAN):
        place = rng.choice([0, 0, 1, 2, 3, 7])
        return put(data, at + place, rng.randrange(256))
    if isinstance(layer, GENEVE):
        return put(data, at, rng.randrange(1, 4) << 6 | data[at] & 0x3F)
    return data


SPOILED = (IP, IPv6, TCP, UDP, GRE, VXLAN, GENEVE)


def plain_vxlan(pkt, data):
    """Frame with every VXLAN header flagged I alone, where scapy sets the GPE bits for an Ethernet payload."""
    for layer, at in layer_offsets(pkt):
        if isinstance(layer, VXLAN):
            data = put(put(data, at, 0x08), at + 1, 0, 3)
            data = put(data, at + 7, 0)
    return data


def outer_past(rng, pkt, data):
    """Frame whose first IP layer ends a few bytes past the frame end."""
    for layer, at in layer_offsets(pkt):
        if isinstance(layer, (IP, IPv6)):
            end = len(data) - at + rng.choice([1, 1, 2, 64])
            value = end if isinstance(layer, IP) else end - 40
            return set_word(data, at + (2 if isinstance(layer, IP) else 4), value) if 0 < value < 1 << 16 else data
    return data


def test_random_valid(folder):
    name = "random_valid"
    stim = Stim(name, 176)
    stim.knobs(idle_pct=40, bp_pct=10)
    loader = Loader()
    graph = random_valid_graph(random.Random(test_seed(name, 176) + 1))
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    tally = Tally()
    spoiled = 0
    for _ in range(3000):
        pkt = random_packet(rng)
        data = plain_vxlan(pkt, bytes(pkt))
        if rng.randrange(3) == 0:
            targets = [(layer, at) for layer, at in layer_offsets(pkt) if isinstance(layer, SPOILED)]
            for _ in range(rng.choice([1, 1, 2])):
                layer, at = rng.choice(targets)
                data = spoil_layer(rng, data, layer, at)
            spoiled += 1
        size = random_size(rng, len(data))
        data = pad_to(rng, data[:size], size)
        if rng.randrange(8) == 0:
            data = outer_past(rng, pkt, data)
        seg = rng.choice(["a", "a", *SEGMENT_LIST])
        port = rng.randrange(16)
        err = 1 if rng.randrange(50) == 0 else 0
        tally.add(rpe_model.run_packet(graph, data, port, err, model_segment(seg), epoch=epoch))
        stim.packet(data, [(graph, epoch)], port=port, err=err, seg=seg)
    stim.drain()
    stim.check_stats()

    named = {node.validator for node in graph.nodes.values()} - {"none"}
    failed = {validator for validator, _ in tally.failures}
    matching = {node.validator for node in graph.nodes.values() if LAYER_VALIDATORS.get(node.name) == node.validator}
    assert matching <= failed, f"validators never failing: {sorted(matching - failed)}"
    assert failed <= named, f"failures of validators no node names: {sorted(failed - named)}"
    assert tally.exceptions[VALIDATION] >= 150, tally.exceptions[VALIDATION]
    assert len(tally.failures) >= 8, sorted(tally.failures)
    tally.need_iplen([IPLEN_NONE, IPLEN_GOOD, IPLEN_BAD], 20)
    assert spoiled >= 500, spoiled
    return stim.save(folder)


TESTS = {
    "valid_rules": test_valid_rules,
    "valid_fragments": test_valid_fragments,
    "valid_ip_length": test_valid_ip_length,
    "valid_ranking": test_valid_ranking,
    "pass_validators": test_pass_validators,
    "valid_refusal": test_valid_refusal,
    "random_valid": test_random_valid,
}

#!/usr/bin/env python3
import argparse
import copy
import logging
import os
import random
import sys
import tempfile
from collections import Counter

sys.dont_write_bytecode = True
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(1, str(Path(__file__).resolve().parent.parent / "coverage"))
logging.getLogger("scapy").setLevel(logging.ERROR)

from scapy.all import (Dot1AD, Dot1Q, Ether, GRE, ICMP, ICMPv6EchoRequest, IP, IPv6, IPv6ExtHdrDestOpt,  # noqa: E402
                       IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Pad1, Raw, TCP, UDP, ARP,
                       RouterAlert, HBHOptUnknown)
from scapy.utils import checksum  # noqa: E402
from scapy.contrib.geneve import GENEVE, GeneveOptions  # noqa: E402
from scapy.layers.vxlan import VXLAN  # noqa: E402

import counters  # noqa: E402
from cover_lines import cover_line  # noqa: E402
import cpl  # noqa: E402
import digest  # noqa: E402
import rpe_config  # noqa: E402
import rpe_model  # noqa: E402
import skid_load  # noqa: E402
from cpl_regs import (Loader, REG_COMMIT, REG_TBL_CMD, REG_TBL_DATA, REG_TBL_TAG, table_command, CMD_CLEAR_IDLE,  # noqa: E402
                      CMD_READ, CMD_SET_IDLE, CMD_WRITE, CMD_WRITE_BAD, STAGING_WORDS, TBL_HASH, TBL_MATCH, TBL_ROOT,
                      hash_limit_broken, parity)

REG_ID = 0x000
REG_PARAMS = 0x004
REG_VERSION = 0x008
REG_EPOCH = 0x010
REG_PASS_CTRL = 0x018
REG_PASS_STATUS = 0x01C
ID_VALUE = 0x52504531
VERSION_VALUE = 0x00010005
PARAMS_VALUE = (rpe_config.LATENCY << 24 | rpe_config.ENTRIES << 16 | rpe_config.STAGES << 12 | 8 << 8
                | rpe_config.SKID_DEPTH)
REG_CAPS = 0x00C
CAPS_VALUE = rpe_config.PASS_LANES << 12 | rpe_config.LANES << 8 | rpe_config.SEGMENTS

SEGMENTS = rpe_config.SEGMENTS
LAST_SEGMENT = SEGMENTS - 1
SEGMENT_LIST = list(range(SEGMENTS))
SMALL = rpe_config.SMALL

# parity reports sent in one beat. The small builds use every lane, and the full size keeps two so
# that its stimulus does not change.
REPORT_LANES = rpe_config.LANES if SMALL else 2

# ethertype of the small parity graph, which carries gre right behind ethernet to reach it by stage 1
GRE_SMALL_TYPE = 0x88B5


# tests whose testbench overflows the skid FIFO on purpose after the stimulus, with copies of its packets
OVERFLOW_TESTS = {"overflow", "csum_overflow", "pass_gaps"}

# randomized tests draw a fresh stream for each run seed, and seed 1 keeps each test's own seed
SEEDED_TESTS = {"random", "overflow", "throughput", "linerate", "hold", "commit", "stats", "tlv_options",
                "tlv_errors", "random_pass", "random_valid", "x4_hold", "x4_pass_pairs"}
run_seed = int(os.environ.get("SIM_SEED", "1"))


def model_segment(seg):
    """Start segment a packet is given to the model with, segment 0 for one placed in the next free segment."""
    return 0 if seg == "a" else int(seg)


def test_seed(name, seed):
    if name not in SEEDED_TESTS or run_seed == 1:
        return seed
    return seed * 1000003 + run_seed


class Stim:
    def __init__(self, name, seed):
        seed = test_seed(name, seed)
        self.name = name
        self.lines = [f"# {name}", f"M seed {seed}"]
        self.next_id = 0
        self.rng = random.Random(seed)
        self.counts = {}
        self.stats = counters.Stats()
        self.capture = counters.ParityCapture()
        # second pass mode of the packets queued from here on
        self.mode = False

    def knobs(self, idle_pct=0, bp_pct=0, rate_gbps=0, bp_mode=0):
        self.lines += [f"M idle_pct {idle_pct}", f"M bp_pct {bp_pct}", f"M rate_gbps {rate_gbps}",
                       f"M bp_mode {bp_mode}"]

    def comment(self, text):
        self.lines.append(f"# {text}")

    def ops(self, lines):
        self.lines += lines

    def read(self, addr, data, mask=0xFFFFFFFF, resp=0):
        self.lines.append(f"R {addr:03x} {data:x} {mask:x} {resp}")

    def write(self, addr, data, resp=0):
        self.lines.append(f"W {addr:03x} {data:x} {resp}")

    def wait(self, cycles):
        self.lines.append(f"S {cycles}")

    def drain(self):
        self.lines.append("D")

    def reset(self, cycles):
        self.lines.append(f"Z {cycles}")
        self.mode = False

    def check_stats(self):
        self.lines.append("K")

    def pass_mode(self, on, resp=0):
        self.write(REG_PASS_CTRL, int(on), resp)
        if resp == 0:
            self.mode = bool(on)

    def pass_mode_when_empty(self, on):
        """PASS_CTRL written in the first cycle after the last transmit beat, answered OKAY."""
        self.lines.append(f"Q {int(on)}")
        self.mode = bool(on)

    def packet(self, data, expect, port=0, err=0, seg="a", hold=0, faults=None, report=True, open_end=False,
               hold_beat=1, every_beat=False, cuts=False):
        """expect: list of (graph or None, epoch), one E line each.

        every_beat holds the gap after every beat of the packet, so hold must stay below HOLD_WAIT. cuts adds the
        whole expectation of every cut past the window, for packets that the skid FIFO may cut.
        """
        data = bytes(data)
        ident = self.next_id
        self.next_id += 1
        assert not every_beat or hold < rpe_model.HOLD_WAIT
        hold_text = f"{hold}@0" if every_beat else f"{hold}@{hold_beat}" if hold_beat > 1 else f"{hold}"
        self.lines.append(f"P {ident} {port:x} {'o' if open_end else err} {seg} {hold_text} {data.hex()}")
        model_seg = model_segment(seg)
        mode = {"second_pass": True} if self.mode else {}
        for graph, epoch in expect:
            if graph is None:
                result = rpe_model.run_empty(data, err, model_seg, hold, epoch, open_end, **mode)
            else:
                result = rpe_model.run_packet(graph, data, port, err, model_seg, hold, epoch, faults=faults,
                                              open_end=open_end, hold_beat=hold_beat, **mode)
            self.lines.append(f"E {ident} {result.out_len} {int(result.trunc)} {result.md_hex()} {result.status_hex()} "
                              f"{result.l4_code:x} {result.ip_length_code:x}")
            self.counts[result.exception] = self.counts.get(result.exception, 0) + 1
            self.walk_lines(ident, epoch, result, graph, data, port, faults)
            if cuts and graph is not None:
                for cut in range(3 * rpe_model.SEG_BYTES, len(data), rpe_model.SEG_BYTES):
                    cut_walk = counters.cut_result(graph, data, port, cut, epoch, faults, **mode)
                    self.lines.append(f"C {ident} {epoch} {cut} {cut_walk.md_hex()} {cut_walk.status_hex()} "
                                      f"{cut_walk.l4_code:x} {cut_walk.ip_length_code:x}")
                    self.lines.append(walk_line(ident, epoch, cut, cut_walk))
            self.lines.append(cover_line(ident, epoch, graph, result, data, err, model_seg,
                                         hold if hold_beat == 1 else 0))
            use = hash_use(graph, result)
            if use is not None:
                self.lines.append(f"H {ident} {epoch} {use[0]:x} {use[1]}")
            if len(expect) == 1:
                self.stats.add(result)
                if report:
                    self.capture.report(result.par)
        return ident

    def walk_lines(self, ident, epoch, result, graph, data, port, faults):
        """N lines: exception and node visits of the walk, whole and cut at each segment inside the window."""
        self.lines.append(walk_line(ident, epoch, 0, result))
        if graph is None:
            return
        mode = {"second_pass": True} if self.mode else {}
        for cut in (rpe_model.SEG_BYTES, rpe_model.WINDOW_BYTES):
            if len(data) > cut:
                cut_walk = counters.cut_result(graph, data, port, cut, epoch, faults, **mode)
                self.lines.append(walk_line(ident, epoch, cut, cut_walk))

    def stray(self):
        self.lines.append("B")

    def label(self, text):
        self.lines.append(f"L {text}")

    def save(self, folder):
        bound = skid_load.check(self.name, self.lines)
        trials = ", overflow trials of the testbench not checked" if self.name in OVERFLOW_TESTS else ""
        print(f"{self.name}: skid FIFO at most {bound} of {rpe_config.SKID_DEPTH} beats{trials}")
        path = Path(folder) / f"{self.name}.stim"
        path.write_text("\n".join(self.lines) + "\n")
        return path


def packet_runs(lines):
    """Lengths and placements of the packets queued back to back, run by run between other commands."""
    runs = [[]]
    for line in lines:
        if line[0] == "P":
            fields = line.split()
            runs[-1].append((len(fields[6]) // 2, fields[4] if fields[4] == "a" else int(fields[4])))
        elif line[0] not in "ENCVHLM#":
            runs.append([])
    return [(run, rpe_model.place(run)) for run in runs if run]


def beats_with_ends(lines, count):
    """Beats that hold count ends, as packed by the receive driver."""
    beats = 0
    for _, places in packet_runs(lines):
        ends = Counter(where.end_beat for where in places)
        beats += sum(1 for number in ends.values() if number == count)
    return beats


# steering hash, read from the status word and checked against the interface rules

HASH_VALID_BIT = 348
HASH_AREA_CURRENT = 4


def status_hash(result):
    """(valid, profile index, hash) of a status word."""
    word = result.status
    return word >> HASH_VALID_BIT & 1, word >> 349 & 7, word >> 352 & 0xFFFFFFFF


def rss_hash(key, data):
    """Receive-side scaling hash, shifting the key left one bit per input bit."""
    window = int.from_bytes(key[:4], "big")
    rest = key[4:]
    value = 0
    for byte in data:
        for bit in range(7, -1, -1):
            if byte >> bit & 1:
                value ^= window
            window = (window << 1 & 0xFFFFFFFF) | (rest[0] >> 7 if rest else 0)
            rest = (int.from_bytes(rest, "big") << 1 & ((1 << 8 * len(rest)) - 1)).to_bytes(len(rest), "big")
    return value


def hash_choice(graph, result):
    """Profile and depth of the last passed node up to the stop point that names one, or None."""
    for step in reversed(result.trace):
        prof = graph.nodes[step.node].hash
        if step.passed and prof is not None:
            return prof, step.depth
    return None


def hash_use(graph, result):
    """Area bits and current-frame depth of the packet's hash for its H line, after checking the hash."""
    valid, index, value = status_hash(result)
    choice = hash_choice(graph, result) if graph is not None and result.exception != rpe_model.NO_ROOT else None
    if choice is None:
        assert (valid, index, value) == (0, 0, 0), f"{graph and graph.name}: hash without a choosing node"
        return None
    prof, depth = choice
    assert valid and index == graph.hash_profiles()[prof], f"{graph.name}: hash valid {valid} profile {index}"
    data = bytearray()
    areas = 0
    for item in prof.fields:
        if not item.enable:
            continue
        areas |= 1 << item.area
        frame = depth if item.area == HASH_AREA_CURRENT else item.area - 1
        start = (0 if item.area == 0 else 32 * (frame + 1)) + item.offset
        data += result.md[start:start + item.length]
    expect = rss_hash(prof.key, data)
    assert value == expect, f"{graph.name}: model hash {value:08x}, fields give {expect:08x}"
    return areas, depth if areas >> HASH_AREA_CURRENT & 1 else "-"


def walk_line(ident, epoch, cut, result):
    nodes = ",".join(f"{node_id:x}" for node_id in result.nodes) or "-"
    return (f"N {ident} {epoch} {cut} {result.exception:x} {nodes} {int(result.ip4_bad)} {result.l4_code:x} "
            f"{result.ip_length_code:x}")


# graphs that need more than the four entries per stage of the small configuration, and the graph
# that takes their place there
SMALL_CASES = {"random": "geneve", "csum": "csum_bare", "exceptions": "exceptions_small",
               "gre_ipv6_tcp": "gre_small"}


def fitting_case(name):
    return cpl.case(SMALL_CASES.get(name, name) if SMALL else name)


def setup(stim, loader, graph):
    stim.comment(f"load {graph.name}")
    stim.ops(loader.load(graph))
    stim.ops(loader.commit())
    stim.wait(8)
    return loader.active


# packet building

def mac(rng):
    return "02:%02x:%02x:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(5))


def ipv4_addr(rng):
    return "%d.%d.%d.%d" % (rng.randrange(1, 224), rng.randrange(256), rng.randrange(256), rng.randrange(1, 255))


def ipv6_addr(rng):
    return "2001:db8:" + ":".join("%x" % rng.randrange(65536) for _ in range(6))


def payload(rng, size):
    return Raw(bytes(rng.randrange(256) for _ in range(max(size, 0))))


def pad_to(rng, pkt, size):
    data = bytes(pkt)
    if len(data) < size:
        data += bytes(rng.randrange(256) for _ in range(size - len(data)))
    return data


def ether(rng, ethertype=None):
    if ethertype is None:
        return Ether(src=mac(rng), dst=mac(rng))
    return Ether(src=mac(rng), dst=mac(rng), type=ethertype)


def ipv4(rng, **kw):
    options = kw.pop("option_words", 0)
    layer = IP(src=ipv4_addr(rng), dst=ipv4_addr(rng), ttl=rng.randrange(1, 256), id=rng.randrange(65536), **kw)
    if options:
        layer.options = [b"\x01" * (4 * options - 1) + b"\x00"]
    return layer


def ipv4_alert(rng):
    layer = ipv4(rng)
    layer.options = [b"\x94\x04" + rng.randrange(65536).to_bytes(2, "big")]
    return layer


def ipv6(rng, **kw):
    return IPv6(src=ipv6_addr(rng), dst=ipv6_addr(rng), hlim=rng.randrange(1, 256), fl=rng.randrange(1 << 20), **kw)


TCP_OPTION_SETS = [
    [],
    [("MSS", 1460)],
    [("MSS", 1400), ("NOP", None), ("WScale", 7)],
    [("NOP", None), ("NOP", None), ("Timestamp", (12345, 678))],
    [("MSS", 9000), ("SAckOK", b""), ("Timestamp", (1, 2)), ("NOP", None), ("WScale", 14)],
    [("SAckOK", b""), ("EOL", None)],
    [("MSS", 536), ("NOP", None), ("NOP", None), ("SAck", (100, 200, 300, 400)), ("Timestamp", (5, 6)), ("EOL", None)],
    [("WScale", 2), ("NOP", None), ("MSS", 1200), ("NOP", None), ("NOP", None), ("NOP", None), ("NOP", None),
     ("Timestamp", (77, 88)), ("NOP", None), ("NOP", None), ("NOP", None), ("NOP", None), ("NOP", None),
     ("NOP", None), ("EOL", None)],
]


def tcp(rng, options=None):
    if options is None:
        options = rng.choice(TCP_OPTION_SETS)
    return TCP(sport=rng.randrange(1, 65536), dport=rng.randrange(1, 65536), seq=rng.randrange(1 << 32),
               flags=rng.choice(["S", "SA", "A", "PA", "FA", "R"]), window=rng.randrange(65536), options=options)


def udp(rng, dport=None):
    return UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 4000) if dport is None else dport)


def gre(rng, csum, key, seq, proto=0x86DD):
    layer = GRE(proto=proto, chksum_present=csum, key_present=key, seqnum_present=seq)
    if key:
        layer.key = rng.randrange(1 << 32)
    if seq:
        layer.sequence_number = rng.randrange(1 << 32)
    if csum:
        layer.chksum = rng.randrange(65536)
    return layer


def geneve_options(rng, count=None):
    options = []
    for _ in range(rng.randrange(0, 4) if count is None else count):
        words = rng.randrange(0, 4)
        options.append(GeneveOptions(classid=rng.randrange(65536), type=rng.choice([1, 1, 2, 0x81]), length=words,
                                     data=bytes(rng.randrange(256) for _ in range(4 * words))))
    return options


def geneve(rng, proto, options=None):
    options = geneve_options(rng) if options is None else options
    optlen = sum(1 + o.length for o in options)
    return GENEVE(vni=rng.randrange(1 << 24), proto=proto, optionlen=optlen, options=options)


def ip6_options(rng):
    choices = [
        [],
        [Pad1(), Pad1()],
        [PadN(optdata=b"\x00" * 2)],
        [RouterAlert()],
        [HBHOptUnknown(otype=5, optdata=b"\x12\x34")],
        [Pad1(), HBHOptUnknown(otype=5, optdata=b"\xab\xcd"), PadN(optdata=b"")],
        [HBHOptUnknown(otype=0x1e, optdata=bytes(rng.randrange(256) for _ in range(10))), Pad1()],
        [PadN(optdata=bytes(12))],
    ]
    return rng.choice(choices)


def ext_header(rng, kind):
    if kind == "hbh":
        return IPv6ExtHdrHopByHop(options=ip6_options(rng))
    if kind == "dst":
        return IPv6ExtHdrDestOpt(options=ip6_options(rng))
    addresses = [ipv6_addr(rng) for _ in range(rng.randrange(0, 4))]
    return IPv6ExtHdrRouting(addresses=addresses, segleft=len(addresses))


# tests

def test_five_tuple(folder):
    stim = Stim("five_tuple", 101)
    stim.knobs(idle_pct=40, bp_pct=20, bp_mode=1)
    loader = Loader()
    graph = cpl.case("five_tuple")
    epoch = setup(stim, loader, graph)
    stim.read(REG_ID, ID_VALUE)
    stim.read(REG_PARAMS, PARAMS_VALUE)
    if SEGMENTS > 2:
        stim.read(REG_CAPS, CAPS_VALUE)
    stim.read(REG_EPOCH, epoch, 7)
    stim.ops(loader.readback(1, 0, 0))
    stim.ops(loader.readback(0, 1, 0))
    rng = stim.rng
    for index in range(240):
        kind = index % 8
        size = rng.choice([60, 64, 64, 100, 128, 200, 256, 257, 300, 700, 1500])
        if kind < 3:
            pkt = ether(rng) / ipv4(rng, option_words=rng.choice([0, 0, 1, 10])) / tcp(rng, [])
        elif kind < 6:
            pkt = ether(rng) / ipv4(rng) / udp(rng)
        elif kind == 6:
            pkt = ether(rng) / ipv4(rng) / ICMP()
        else:
            pkt = ether(rng) / ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng))
        seg = rng.choice(["a", "a", "a", *SEGMENT_LIST])
        stim.packet(pad_to(rng, pkt, size), [(graph, epoch)], port=rng.randrange(16), seg=seg)
    stim.drain()
    return stim.save(folder)


def test_gre_ipv6_tcp(folder):
    stim = Stim("gre_ipv6_tcp", 102)
    stim.knobs(idle_pct=10, bp_pct=5, bp_mode=1)
    loader = Loader()
    graph = cpl.case("gre_ipv6_tcp")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for index in range(160):
        flags = [rng.randrange(2) for _ in range(3)]
        kind = index % 5
        if kind < 3:
            pkt = ether(rng) / ipv4(rng) / gre(rng, *flags) / ipv6(rng) / tcp(rng)
        elif kind == 3:
            pkt = ether(rng) / ipv4(rng) / gre(rng, *flags, proto=0x800) / ipv4(rng) / udp(rng)
        else:
            pkt = ether(rng) / ipv6(rng) / tcp(rng)
        size = len(pkt) + rng.choice([0, 6, 64, 400, 1400])
        stim.packet(pad_to(rng, pkt, size), [(graph, epoch)], seg=rng.choice(["a", "a", *SEGMENT_LIST]))
    stim.drain()
    return stim.save(folder)


def test_gre_flags(folder):
    stim = Stim("gre_flags", 103)
    stim.knobs(idle_pct=5)
    loader = Loader()
    graph = cpl.case("gre_ipv6_tcp")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for rep in range(6):
        for combo in range(8):
            csum, key, seq = combo >> 2 & 1, combo >> 1 & 1, combo & 1
            if rep % 2 == 0:
                inner = ipv6(rng) / tcp(rng)
                layer = gre(rng, csum, key, seq, 0x86DD)
            else:
                inner = ipv4(rng) / udp(rng)
                layer = gre(rng, csum, key, seq, 0x800)
            pkt = ether(rng) / ipv4(rng) / layer / inner
            stim.packet(pad_to(rng, pkt, 64), [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.comment("routing bit and version other than 0 fail the gre condition")
    for flags in (0x4000, 0x0001, 0xB007):
        raw = bytearray(bytes(ether(rng) / ipv4(rng) / gre(rng, 1, 1, 1, 0x86DD) / ipv6(rng) / tcp(rng)))
        raw[34] |= flags >> 8
        raw[35] |= flags & 0xFF
        stim.packet(raw, [(graph, epoch)])
    stim.comment("gre over gre, then ethernet over gre")
    pkt = ether(rng) / ipv4(rng) / gre(rng, 1, 1, 1, 0x800) / ipv4(rng) / gre(rng, 0, 1, 0, 0x86DD) / ipv6(rng) / tcp(rng)
    stim.packet(bytes(pkt), [(graph, epoch)])
    pkt = ether(rng) / ipv4(rng) / gre(rng, 0, 1, 1, 0x6558) / ether(rng) / ipv4(rng) / tcp(rng)
    stim.packet(bytes(pkt), [(graph, epoch)])
    stim.drain()
    return stim.save(folder)


def test_qinq(folder):
    stim = Stim("qinq", 104)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = cpl.case("qinq")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for index in range(120):
        tags = index % 4
        pkt = ether(rng)
        if tags >= 2:
            pkt = pkt / Dot1AD(vlan=rng.randrange(4096), prio=rng.randrange(8))
        for _ in range(1 if tags == 1 else max(tags - 1, 0)):
            pkt = pkt / Dot1Q(vlan=rng.randrange(4096), prio=rng.randrange(8))
        if rng.randrange(3):
            pkt = pkt / ipv4(rng) / (tcp(rng, []) if rng.randrange(2) else udp(rng))
        else:
            pkt = pkt / ipv6(rng) / udp(rng)
        stim.packet(pad_to(rng, pkt, rng.choice([64, 90, 300])), [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    return stim.save(folder)


def test_vxlan(folder):
    stim = Stim("vxlan", 105)
    stim.knobs(idle_pct=10, bp_pct=5)
    loader = Loader()
    graph = cpl.case("vxlan")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for index in range(120):
        kind = index % 6
        inner = ether(rng) / ipv4(rng) / (tcp(rng) if rng.randrange(2) else udp(rng))
        outer = ether(rng) / ipv4(rng) / udp(rng, 4789)
        if kind < 3:
            pkt = outer / VXLAN(vni=rng.randrange(1 << 24)) / inner
        elif kind == 3:
            middle = ether(rng) / ipv4(rng) / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24))
            pkt = outer / VXLAN(vni=rng.randrange(1 << 24)) / middle / inner
        elif kind == 4:
            pkt = outer / VXLAN(flags=0, vni=rng.randrange(1 << 24)) / inner
        else:
            pkt = ether(rng) / ipv4(rng) / udp(rng)
        size = len(pkt) + rng.choice([0, 10, 300])
        stim.packet(pad_to(rng, pkt, size), [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    return stim.save(folder)


def test_geneve(folder):
    stim = Stim("geneve", 106)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = cpl.case("geneve")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for index in range(120):
        kind = index % 4
        outer = ether(rng) / (ipv4(rng) if kind != 3 else ipv6(rng)) / udp(rng, 6081)
        if kind == 0 or kind == 3:
            pkt = outer / geneve(rng, 0x6558) / ether(rng) / ipv4(rng) / tcp(rng)
        elif kind == 1:
            pkt = outer / geneve(rng, 0x800) / ipv4(rng) / udp(rng)
        else:
            pkt = outer / geneve(rng, 0x86DD, geneve_options(rng, 8)) / ipv6(rng) / tcp(rng)
        stim.packet(pad_to(rng, pkt, len(pkt) + rng.choice([0, 32])), [(graph, epoch)],
                    seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.comment("zero-length option at the region end")
    options = [GeneveOptions(classid=0x0102, type=1, length=1, data=b"\xde\xad\xbe\xef"),
               GeneveOptions(classid=0x0103, type=2, length=0, data=b"")]
    pkt = ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve(rng, 0x800, options) / ipv4(rng) / tcp(rng, [])
    stim.packet(bytes(pkt), [(graph, epoch)])
    stim.drain()
    return stim.save(folder)


def test_ipv6_ext(folder):
    stim = Stim("ipv6_ext", 107)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = cpl.case("ipv6_ext")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    chains = [["hbh"], ["rt"], ["dst"], ["hbh", "dst"], ["hbh", "rt", "dst"], ["hbh", "dst", "rt", "dst"], []]
    for index in range(140):
        chain = chains[index % len(chains)]
        pkt = ether(rng) / ipv6(rng)
        for kind in chain:
            pkt = pkt / ext_header(rng, kind)
        pkt = pkt / (tcp(rng, []) if rng.randrange(2) else udp(rng))
        stim.packet(pad_to(rng, pkt, len(pkt) + rng.choice([0, 20, 200])), [(graph, epoch)],
                    seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.comment("pad1 and padn beside an empty option at the region end")
    options = [Pad1(), PadN(optdata=b"\x00"), HBHOptUnknown(otype=5, optdata=b"")]
    pkt = ether(rng) / ipv6(rng) / IPv6ExtHdrHopByHop(options=options) / udp(rng)
    stim.packet(bytes(pkt), [(graph, epoch)])
    stim.drain()
    return stim.save(folder)


def test_tcp_options(folder):
    stim = Stim("tcp_options", 108)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = cpl.case("tcp_options")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for index in range(120):
        options = TCP_OPTION_SETS[index % len(TCP_OPTION_SETS)]
        network = ipv4(rng) if index % 3 else ipv6(rng)
        pkt = ether(rng) / network / tcp(rng, options)
        stim.packet(pad_to(rng, pkt, len(pkt) + rng.choice([0, 6, 100])), [(graph, epoch)],
                    seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    return stim.save(folder)


def blob(next_type, length, tag=0):
    body = bytearray(length)
    body[0] = next_type
    body[1] = tag
    body[2:4] = length.to_bytes(2, "big")
    for i in range(4, length):
        body[i] = (i * 7) & 0xFF
    return bytes(body)


def far(length):
    body = bytearray(16)
    body[0:4] = b"\xfa\xfa\xfa\xfa"
    body[12] = length
    return bytes(body) + bytes((i * 3) & 0xFF for i in range(max(length - 16, 0)))


def test_bounds(folder):
    stim = Stim("bounds", 109)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("bounds")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    chain = bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02", type=0x88B5))
    single = bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02", type=0x88B7))

    def send(body, total, seg="a", head=chain):
        data = (head + body)[:total]
        if len(data) < total:
            data += bytes(rng.randrange(256) for _ in range(total - len(data)))
        for place in (seg, 1):
            stim.packet(data, [(graph, epoch)], seg=place, port=rng.randrange(16))

    for total in (1000, 256, 257, 250):
        stim.comment(f"packet of {total} bytes")
        # a leaf ending at 256 and one ending at 257
        send(blob(0, 242, 9), total, head=single)
        send(blob(0, 243, 10), total, head=single)
        # a blob ending at 256 followed by another header, and one ending at 257
        send(blob(4, 242, 1) + b"\x99", total)
        send(blob(3, 242, 2) + bytes(8), total)
        send(blob(4, 243, 3) + b"\x99", total)
        send(blob(4, 241, 4) + b"\x99", total)
        # far header starting at 245 to 255 with its length field past the window
        for start in range(240, 256):
            send(blob(2, start - 14, 5) + far(20), total)
        # two blobs, the second cut at the window edge
        send(blob(1, 100, 6) + blob(4, 142, 7) + b"\x42", total)
        send(blob(1, 100, 6) + blob(4, 143, 8) + b"\x42", total)
    stim.drain()
    return stim.save(folder)


def test_runt(folder):
    stim = Stim("runt", 110)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("five_tuple")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    good = bytes(ether(rng) / ipv4(rng) / tcp(rng, []))
    stim.packet(pad_to(rng, good, 64), [(graph, epoch)])
    stim.packet(good[:13], [(graph, epoch)], err=1)
    stim.packet(pad_to(rng, good, 64), [(graph, epoch)])
    stim.packet(good[:13], [(graph, epoch)], err=1, seg=1)
    stim.packet(good[:1], [(graph, epoch)], err=1, seg=0)
    stim.packet(good[:14], [(graph, epoch)], err=1)
    stim.packet(pad_to(rng, good, 64), [(graph, epoch)], err=1)
    stim.packet(pad_to(rng, good, 300), [(graph, epoch)], err=1)
    stim.packet(pad_to(rng, good, 256), [(graph, epoch)], err=1, seg=1)
    stim.packet(pad_to(rng, good, 64), [(graph, epoch)])
    stim.drain()
    return stim.save(folder)


def test_exceptions(folder):
    stim = Stim("exceptions", 111)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("exceptions")
    epoch = setup(stim, loader, graph)
    exception_traffic(stim, graph, epoch)
    stim.drain()
    return stim.save(folder)


def exception_traffic(stim, graph, epoch, seg="a"):
    rng = stim.rng
    expect = [(graph, epoch)]

    def send(pkt, port=0, size=64, **kw):
        kw.setdefault("seg", seg)
        stim.packet(pad_to(rng, pkt, size), expect, port=port, **kw)

    stim.comment("NONE")
    send(ether(rng) / ipv4(rng) / tcp(rng, []))
    stim.comment("NO_ROOT")
    send(ether(rng) / ipv4(rng) / tcp(rng, []), port=9)
    send(ether(rng) / ipv4(rng) / tcp(rng, []), port=15)
    stim.comment("LENGTH")
    raw = bytearray(pad_to(rng, ether(rng) / ipv4(rng) / tcp(rng, []), 64))
    raw[14] = 0x44
    send(raw)
    send(bytes(ether(rng) / ipv4(rng) / tcp(rng, []))[:44], size=0)
    send(bytes(ether(rng) / ipv4(rng, option_words=10))[:60], size=0)
    stim.comment("TRUNCATED")
    pkt = (ether(rng) / ipv4(rng, option_words=10) / gre(rng, 1, 1, 1, 0x800) / ipv4(rng, option_words=10)
           / gre(rng, 1, 1, 1, 0x800) / ipv4(rng, option_words=10) / tcp(rng, TCP_OPTION_SETS[7]))
    send(pkt, size=600)
    send(pkt, size=600, seg=1, hold=4)
    stim.comment("CONDITION")
    raw = bytearray(pad_to(rng, ether(rng) / ipv4(rng) / tcp(rng, []), 64))
    raw[14] = 0x65
    send(raw)
    raw = bytearray(pad_to(rng, ether(rng) / ipv4(rng) / udp(rng), 64))
    raw[22] = 0
    send(raw)
    stim.comment("COUNTER_LIMIT")
    tags = ether(rng, 0x9100) / Dot1Q(type=0x9100) / Dot1Q(type=0x9100) / Dot1Q(type=0x800) / ipv4(rng) / udp(rng)
    send(tags)
    tags = ether(rng, 0x9100) / Dot1Q(type=0x9100) / Dot1Q(type=0x800) / ipv4(rng) / udp(rng)
    send(tags)
    stim.comment("ENCAP_LIMIT")
    chain = ether(rng) / ipv4(rng)
    for _ in range(3):
        chain = chain / gre(rng, 0, 1, 0, 0x800) / ipv4(rng)
    chain = chain / tcp(rng, [])
    send(chain, size=200)
    send(chain, size=200, port=5)
    stim.comment("NO_TRANSITION")
    send(ether(rng, 0x88CC) / payload(rng, 50))
    send(ether(rng) / ipv4(rng) / ICMP())
    stim.comment("HEADER_LIMIT")
    send(ether(rng) / Dot1Q(vlan=5) / ipv4(rng) / tcp(rng, []), port=4)
    many = ether(rng)
    for index in range(12):
        many = many / Dot1Q(vlan=index + 1)
    send(many / ipv4(rng) / udp(rng), size=120)
    few = ether(rng)
    for index in range(10):
        few = few / Dot1Q(vlan=index + 1)
    send(few / ipv4(rng) / udp(rng), size=120)
    stim.comment("CONFIG")
    send(ether(rng, 0x88B6) / payload(rng, 40))
    send(ether(rng) / Dot1Q(vlan=7, type=0x88B6) / payload(rng, 40))


def five_tuple_packet(rng, size):
    pkt = ether(rng) / ipv4(rng) / (tcp(rng, []) if rng.randrange(2) else udp(rng))
    return pad_to(rng, pkt, size)


def vxlan_packet(rng, size):
    pkt = (ether(rng) / ipv4(rng) / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv4(rng)
           / (tcp(rng, []) if rng.randrange(2) else udp(rng)))
    return pad_to(rng, pkt, size)


def test_commit(folder):
    stim = Stim("commit", 112)
    stim.knobs()
    loader = Loader()
    first = cpl.case("five_tuple")
    second = cpl.case("vxlan")
    rng = stim.rng
    epoch_first = setup(stim, loader, first)

    def traffic(count, sizes):
        for _ in range(count):
            size = rng.choice(sizes)
            data = vxlan_packet(rng, size) if rng.randrange(3) == 0 else five_tuple_packet(rng, size)
            yield data

    stim.comment("first graph only")
    for data in traffic(40, [64, 100, 300]):
        stim.packet(data, [(first, epoch_first)])
    stim.comment("second graph loaded into the idle epoch under traffic")
    for data in traffic(150, [64, 128, 200]):
        stim.packet(data, [(first, epoch_first)])
    epoch_second = 1 - epoch_first
    stim.ops(loader.load(second))
    stim.drain()
    stim.wait(10)

    graphs = {epoch_first: first, epoch_second: second}
    for round_index in range(10):
        stim.comment(f"commit round {round_index}")
        stim.knobs(idle_pct=[0, 0, 10, 0, 30][round_index % 5], bp_pct=[0, 5, 0, 0, 10][round_index % 5])
        for data in traffic(90, [64, 64, 64, 100, 128]):
            stim.packet(data, [(graphs[0], 0), (graphs[1], 1)], port=rng.randrange(16))
        for _ in range(2 + round_index):
            stim.read(REG_ID, ID_VALUE)
        stim.ops(loader.commit())
        if round_index == 0:
            stim.write(REG_COMMIT, 1, 2)
            stim.write(REG_TBL_CMD, table_command(CMD_CLEAR_IDLE, TBL_MATCH, 11, 31), 2)
        stim.drain()
        stim.wait(10)
        stim.read(REG_EPOCH, loader.active, 3)
    stim.knobs()
    stim.comment("after the last commit")
    for data in traffic(30, [64, 300]):
        stim.packet(data, [(graphs[loader.active], loader.active)])
    stim.drain()
    return stim.save(folder)


def random_packet(rng, budget=3, depth=0):
    """Random stack over the combined graph, returned as a scapy packet."""
    pkt = ether(rng)
    for _ in range(rng.choice([0, 0, 0, 1, 2])):
        pkt = pkt / (Dot1Q(vlan=rng.randrange(4096)) if rng.randrange(2) else Dot1AD(vlan=rng.randrange(4096)))
    return pkt / network_layers(rng, budget, depth)


def network_layers(rng, budget, depth):
    if rng.randrange(2):
        net = ipv4(rng, option_words=rng.choice([0, 0, 0, 1, 3, 10]))
    else:
        net = ipv6(rng)
        for _ in range(rng.choice([0, 0, 1, 2])):
            net = net / ext_header(rng, rng.choice(["hbh", "rt", "dst"]))
    choice = rng.randrange(10)
    if budget <= 0 or choice < 4:
        return net / tcp(rng)
    if choice < 6:
        return net / udp(rng)
    if choice == 6:
        return net / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / random_packet(rng, budget - 1, depth + 1)
    if choice == 7:
        inner = random_packet(rng, budget - 1, depth + 1)
        return net / udp(rng, 6081) / geneve(rng, 0x6558, geneve_options(rng, rng.randrange(3))) / inner
    if choice == 8:
        flags = [rng.randrange(2) for _ in range(3)]
        inner = network_layers(rng, budget - 1, depth + 1)
        proto = 0x800 if isinstance(inner, IP) else 0x86DD
        return net / gre(rng, *flags, proto=proto) / inner
    return net / ICMP()


def random_size(rng, header):
    size = header + rng.choice([0, 0, 8, 30, 100, 300, 1000])
    if rng.randrange(20) == 0:
        size = rng.randrange(14, max(header, 15))
    return max(size, 1)


def random_hash_graph(rng, case="random"):
    """The random graph with random hash profiles and keys on about five nodes in six, some of them shared."""
    source = copy.deepcopy(fitting_case(case).source)
    specs = []
    for node in source["parse-nodes"]:
        if rng.randrange(6) == 0:
            continue
        if specs and (len(specs) == 8 or rng.randrange(4) == 0):
            node["hash"] = rng.choice(specs)
            continue
        fields, total = [], 0
        for _ in range(rng.choice([0] + [1, 2, 3, 4, 4, 4] * 2)):
            length = rng.randrange(1, min(16, 36 - total) + 1) if total < 36 else 0
            if not length:
                break
            area = rng.choice(list(HASH_AREA_CODES))
            fields.append((area, rng.randrange(33 - length), length))
            total += length
        specs.append(hash_spec(random_key(rng), fields))
        node["hash"] = specs[-1]
    return cpl.load_graph(source, "random_hash")


def random_traffic(folder, name, count):
    stim = Stim(name, 113)
    stim.knobs(idle_pct=40, bp_pct=10)
    loader = Loader()
    # profiles come from their own stream, so the packets stay those of the seed
    graph = random_hash_graph(random.Random(test_seed(name, 113) + 1))
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for _ in range(count):
        pkt = random_packet(rng)
        data = bytes(pkt)
        size = random_size(rng, len(data))
        data = pad_to(rng, data[:size], size)
        seg = rng.choice(["a", "a", *SEGMENT_LIST])
        port = rng.randrange(16)
        err = 1 if rng.randrange(50) == 0 else 0
        stim.packet(data, [(graph, epoch)], port=port, err=err, seg=seg)
    stim.drain()
    return stim.save(folder)


def test_random(folder):
    return random_traffic(folder, "random", 3000)


# the first packets of random, more than the overflow trials take from their pool
def test_overflow(folder):
    return random_traffic(folder, "overflow", 500)


def test_throughput(folder):
    stim = Stim("throughput", 114)
    stim.knobs(idle_pct=0, bp_pct=0)
    loader = Loader()
    graph = fitting_case("csum")
    epoch = setup(stim, loader, graph)
    rng = stim.rng

    # 64-byte frames with every check on, a few of them with a spoiled header or l4 checksum
    templates = []
    for index in range(512):
        kind = rng.choice(["tcp4", "udp4", "udp4", "udp6", "icmp4", "bare_icmp"])
        fault = rng.choice([None] * 12 + ["field", "field", "header", 0])
        data, _, _ = full_frame(rng, kind, rng.choice([54, 60, 64]) if kind == "tcp4" else 64, fault)
        templates.append(pad_to(rng, data, 64))
    for index in range(10000 * SEGMENTS):
        stim.packet(templates[index % len(templates)], [(graph, epoch)], port=index & 15)
    stim.drain()
    return stim.save(folder)


def test_linerate(folder):
    stim = Stim("linerate", 115)
    stim.knobs(rate_gbps=200 * SEGMENTS)
    loader = Loader()
    graph = fitting_case("random")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    filler = bytes(rng.randrange(256) for _ in range(9216))
    for index in range(1250 * SEGMENTS):
        pick = rng.randrange(100)
        if pick < 45:
            size = 64
        elif pick < 80:
            size = rng.randrange(65, 1519)
        elif pick < 95:
            size = rng.randrange(1519, 4000)
        else:
            size = rng.randrange(4000, 9217)
        if index == 7:
            size = 9216
        kind = rng.choice(["tcp4", "udp4", "tcp6", "udp6", "vxlan"])
        if rng.randrange(2) and len(bytes(full_head(rng, kind)[0])) <= size:
            # l4 ranges to the frame's end, summed through every later segment
            data, _, _ = full_frame(rng, kind, size, rng.choice([None, None, None, "field", 0]))
        else:
            data = bytes(random_packet(rng, budget=0))
            if len(data) > size:
                data = bytes(ether(rng) / ipv4(rng) / udp(rng))
            data = (data + filler)[:size]
        stim.packet(data, [(graph, epoch)], port=rng.randrange(12))
    stim.drain()
    return stim.save(folder)


def test_hold(folder):
    stim = Stim("hold", 116)
    stim.knobs()
    loader = Loader()
    graph = fitting_case("random")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    deep = (ether(rng) / ipv4(rng, option_words=10) / gre(rng, 1, 1, 1, 0x86DD) / ipv6(rng)
            / tcp(rng, TCP_OPTION_SETS[7]))
    # the last segment's window takes segment 0 of the next beat
    last = LAST_SEGMENT
    for hold in range(0, 11 if SEGMENTS == 2 else rpe_model.HOLD_WAIT):
        stim.packet(pad_to(rng, random_packet(rng, 1), 200), [(graph, epoch)], seg=last, hold=hold)
        stim.packet(pad_to(rng, deep, 200), [(graph, epoch)], seg=last, hold=hold)
    stim.packet(pad_to(rng, deep, 600), [(graph, epoch)], seg=last, hold=6)
    stim.comment("hold wait boundary, one cycle short of it and at it")
    stim.packet(pad_to(rng, deep, 200), [(graph, epoch)], seg=last, hold=15)
    stim.packet(pad_to(rng, deep, 200), [(graph, epoch)], seg=last, hold=16)
    stim.packet(pad_to(rng, deep, 600), [(graph, epoch)], seg=0, hold=15)
    stim.packet(pad_to(rng, deep, 600), [(graph, epoch)], seg=0, hold=16)
    stim.comment("start beat released by the hold wait")
    stim.packet(pad_to(rng, deep, 200), [(graph, epoch)], seg=last, hold=30)
    stim.packet(pad_to(rng, random_packet(rng, 1), 120), [(graph, epoch)], seg=0)
    stim.packet(pad_to(rng, deep, 600), [(graph, epoch)], seg=0, hold=30)
    stim.packet(pad_to(rng, random_packet(rng, 1), 120), [(graph, epoch)], seg=0)
    stim.packet(pad_to(rng, deep, 200), [(graph, epoch)], seg=last)
    stim.drain()
    return stim.save(folder)


def test_x4_hold(folder):
    stim = Stim("x4_hold", 162)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("bounds")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    wait = rpe_model.HOLD_WAIT

    def send(total, seg, hold=0, hold_beat=1, crossing=None):
        # blob from byte 14 to crossing, so the walk reads segment 0 of the next beat
        crossing = crossing or rng.choice([129, 150, 200, 255, 256])
        data = gap_chain(rng, 14, crossing - 14, total)
        stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=seg, hold=hold, hold_beat=hold_beat)

    stim.comment("segment 3 starts at every wait, alone in the beat and behind three packets")
    for hold in range(wait):
        send(rng.choice([200, 256, 300, 600]), 3, hold)
        send(64, 0, crossing=60)
        send(64, "a", crossing=60)
        send(rng.choice([64, 128]), "a", crossing=60)
        send(rng.choice([200, 256, 600]), 3, hold)
    stim.comment("segment 3 starts released by the hold wait, with the head gap flag")
    for hold in (wait, wait + 1, 30):
        for total in (129, 200, 600):
            send(total, 3, hold)
            send(120, 0, crossing=100)
    stim.comment("one cycle short of the wait and at it after the start beat of every segment")
    for seg in range(SEGMENTS):
        for hold in (wait - 1, wait):
            send(rng.choice([700, 1000]), seg, hold)
            send(64, 0, crossing=60)
    stim.comment("a later beat at the wait and one cycle short of it")
    for seg in (0, 3):
        for hold, hold_beat in ((wait - 1, 2), (wait, 2), (wait, 3)):
            send(2000, seg, hold, hold_beat)
            send(64, 0, crossing=60)
    stim.comment("every beat one cycle short of the wait")
    for seg in range(SEGMENTS):
        data = gap_chain(rng, 14, rng.choice([150, 200, 240]), 1500)
        stim.packet(data, [(graph, epoch)], seg=seg, hold=wait - 1, every_beat=True)
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def test_latency_port(folder):
    stim = Stim("latency_port", 170)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("five_tuple")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    beat_bytes = SEGMENTS * rpe_model.SEG_BYTES
    gaps = sorted({0, 1, 5, 10, 15, rpe_model.HOLD_WAIT - 1})

    def send(size, seg, hold=0):
        stim.packet(five_tuple_packet(rng, size), [(graph, epoch)], port=rng.randrange(16), seg=seg, hold=hold)

    def short():
        return rng.choice([64, 100, 128])

    # each round starts on an empty block, so its figures do not depend on the rounds before
    stim.comment("case 1: packets ending in their start beat, then a longer packet that waits for its next beat")
    for gap in gaps:
        for open_seg in range(1, SEGMENTS):
            stim.label(f"case1 gap{gap} open_seg{open_seg}")
            for seg in range(open_seg):
                send(short(), seg)
            send(400, open_seg, gap)
            stim.drain()
    stim.comment("case 2: a 600-byte packet filling its start beat from segment 0")
    for gap in gaps:
        stim.label(f"case2 gap{gap}")
        send(600, 0, gap)
        stim.drain()
    stim.comment("case 3: back to back, packets ending in their start beat and packets from segment 0 continuing")
    for _ in range(64):
        if rng.randrange(3):
            stim.label("case3 gap0 ends_in_start_beat")
            send(rng.choice([60, 64, 100, 128]), "a")
        else:
            stim.label("case3 gap0 continues")
            send(rng.choice([300, 600, 1000, 1500]), 0)
    stim.drain()
    stim.comment("case 4: the end of a packet, then a packet that waits for its next beat")
    for gap in gaps:
        for open_seg in range(1, SEGMENTS):
            stim.label(f"case4 gap{gap} open_seg{open_seg}")
            send(beat_bytes + open_seg * rpe_model.SEG_BYTES - rng.choice([0, 28, 64]), 0)
            send(400, open_seg, gap)
            stim.drain()
    return stim.save(folder)


def test_reset(folder):
    stim = Stim("reset", 117)
    stim.knobs(idle_pct=5)
    loader = Loader()
    graph = cpl.case("five_tuple")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for _ in range(30):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 300])), [(graph, epoch)])
    stim.drain()
    stim.comment("reset under traffic, register read first")
    for _ in range(200):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 500])), [(graph, epoch)])
    for _ in range(6):
        stim.read(REG_ID, ID_VALUE)
    stim.reset(5)
    stim.read(REG_ID, ID_VALUE)
    stim.read(REG_EPOCH, 0, 7)
    loader.reset()
    for _ in range(4):
        stim.packet(five_tuple_packet(rng, 64), [(None, 0)])
    stim.drain()
    epoch = setup(stim, loader, graph)
    for _ in range(40):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 300])), [(graph, epoch)])
    stim.comment("reset under traffic, packet first")
    for _ in range(100):
        stim.packet(five_tuple_packet(rng, 200), [(graph, epoch)])
    for _ in range(4):
        stim.read(REG_ID, ID_VALUE)
    stim.reset(3)
    loader.reset()
    for _ in range(3):
        stim.packet(five_tuple_packet(rng, 64), [(None, 0)])
    stim.read(REG_ID, ID_VALUE)
    stim.drain()
    epoch = setup(stim, loader, graph)
    for _ in range(40):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 128, 700])), [(graph, epoch)])
    stim.drain()
    return stim.save(folder)


def test_reset_short(folder):
    stim = Stim("reset_short", 171)
    stim.knobs(idle_pct=5)
    loader = Loader()
    graph = cpl.case("five_tuple")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for _ in range(30):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 300])), [(graph, epoch)])
    stim.drain()

    stim.comment("one-cycle reset on an idle block with the second pass on")
    # no admission within L2 cycles of the write
    stim.wait(LATENCY2)
    stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)
    stim.pass_mode(True)
    stim.lines.append("J 5")
    stim.reset(1)
    stim.read(REG_PASS_CTRL, 0, 1)
    stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)
    stim.read(REG_EPOCH, 0, 7)
    loader.reset()
    for _ in range(4):
        stim.packet(five_tuple_packet(rng, 64), [(None, 0)])
    stim.drain()

    stim.comment("one-cycle reset under traffic with the second pass on, register read first")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    for _ in range(200):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 500])), [(graph, epoch)])
    for _ in range(30):
        stim.read(REG_ID, ID_VALUE)
    stim.reset(1)
    stim.read(REG_PASS_CTRL, 0, 1)
    stim.read(REG_ID, ID_VALUE)
    stim.read(REG_EPOCH, 0, 7)
    loader.reset()
    for _ in range(4):
        stim.packet(five_tuple_packet(rng, 64), [(None, 0)])
    stim.drain()

    stim.comment("one-cycle reset under traffic with the second pass on, packet first")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    for _ in range(100):
        stim.packet(five_tuple_packet(rng, 200), [(graph, epoch)])
    for _ in range(4):
        stim.read(REG_ID, ID_VALUE)
    stim.reset(1)
    loader.reset()
    for _ in range(3):
        stim.packet(five_tuple_packet(rng, 64), [(None, 0)])
    stim.read(REG_PASS_CTRL, 0, 1)
    stim.drain()
    epoch = setup(stim, loader, graph)
    for _ in range(40):
        stim.packet(five_tuple_packet(rng, rng.choice([64, 128, 700])), [(graph, epoch)])
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def parity_traffic(stim, graph, epoch, faults):
    rng = stim.rng
    expect = [(graph, epoch)]

    def send(pkt, size=64, **kw):
        stim.packet(pad_to(rng, pkt, size), expect, seg=rng.choice(["a", *SEGMENT_LIST]), port=rng.randrange(16),
                    faults=faults, **kw)

    for _ in range(2):
        flags = [rng.randrange(2) for _ in range(3)]
        send(ether(rng) / ipv4(rng) / gre(rng, *flags) / ipv6(rng) / tcp(rng), size=rng.choice([64, 300]))
        send(ether(rng) / ipv4(rng) / gre(rng, *flags, proto=0x800) / ipv4(rng) / udp(rng))
        send(ether(rng) / ipv4(rng) / gre(rng, 0, 1, 0, 0x6558) / ether(rng) / ipv4(rng) / tcp(rng, []))
        send(ether(rng) / ipv6(rng) / tcp(rng), size=rng.choice([64, 400]))
        send(ether(rng) / ipv4(rng) / udp(rng))
        send(ether(rng) / ipv4(rng) / tcp(rng, []))
    stim.comment("miss at stage 0 and 1, conditions at stage 1 and 2")
    send(ether(rng) / ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng)))
    send(ether(rng) / ipv4(rng) / ICMP())
    raw = bytearray(pad_to(rng, ether(rng) / ipv4(rng) / tcp(rng, []), 64))
    raw[14] = 0x65
    send(raw)
    raw = bytearray(bytes(ether(rng) / ipv4(rng) / gre(rng, 0, 1, 0, 0x86DD) / ipv6(rng) / tcp(rng)))
    raw[34] |= 0x40
    send(raw)
    stim.comment("gre cut short, and a runt")
    send(bytes(ether(rng) / ipv4(rng) / gre(rng, 1, 1, 1, 0x86DD))[:36], size=0)
    stim.packet(bytes(ether(rng) / ipv4(rng))[:13], expect, err=1, faults=faults)
    if SMALL:
        stim.comment("gre behind ethernet, and ipv4 options")
        for _ in range(2):
            flags = [rng.randrange(2) for _ in range(3)]
            send(ether(rng, GRE_SMALL_TYPE) / gre(rng, *flags, proto=0x800) / ipv4(rng) / tcp(rng, []))
            send(ether(rng) / ipv4_alert(rng) / tcp(rng, []))


def test_parity(folder):
    stim = Stim("parity", 118)
    stim.knobs(idle_pct=5)
    loader = Loader(keep_idle=True)
    graph = fitting_case("gre_ipv6_tcp")
    limit = rpe_config.STAGES if SMALL else 3
    source = copy.deepcopy(graph.source)
    source["parsers"][0]["limits"]["headers"] = limit
    limited = cpl.load_graph(source, f"{graph.name}_headers{limit}")
    gre_flags = graph.nodes["gre"].flags
    epoch = setup(stim, loader, graph)
    parity_traffic(stim, graph, epoch, loader.faults(epoch))
    stim.drain()

    cases = [
        ("ipv6 to tcp at stage 3", graph, ("match", 3, "ipv6", 0)),
        ("ipv4 to gre at stage 1", graph, ("match", 1, "ipv4", 2)),
        ("gre to ipv6 at stage 2, matched at the header limit", limited, ("match", 2, "gre", 1)),
        ("gre flag-field profile", graph, ("profile", gre_flags)),
        ("root entry", graph, ("root", "gre_parser")),
    ]
    if SMALL:
        cases = [
            ("ipv4 to tcp at stage 1", graph, ("match", 1, "ipv4", 0)),
            ("ether to gre at stage 0", graph, ("match", 0, "ether", 1)),
            ("gre to ipv4 at stage 1, matched at the header limit", limited, ("match", 1, "gre", 0)),
            ("gre flag-field profile", graph, ("profile", gre_flags)),
            ("root entry", graph, ("root", "gre_parser")),
        ]
    for title, bad_graph, role in cases:
        stim.comment(f"bad parity in {title}")
        stim.ops(loader.load(bad_graph))
        key = loader.locate(role)
        stim.ops(loader.write_bad(*key))
        stim.ops(loader.readback(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        epoch = loader.active
        faults = loader.faults(epoch)
        parity_traffic(stim, bad_graph, epoch, faults)
        stim.drain()

        # the second load lands in the epoch of the bad entry and rewrites it with WRITE
        for _ in range(2):
            stim.comment(f"clean {bad_graph.name}")
            epoch = setup(stim, loader, bad_graph)
            parity_traffic(stim, bad_graph, epoch, loader.faults(epoch))
            stim.drain()
        entry = loader.entries[key]
        assert not entry.bad and entry.member[loader.active], f"{title}: bad entry not rewritten"
        stim.ops(loader.readback(*key))
    return stim.save(folder)


# statistics, digest and parity capture

def stats_traffic(stim, graph, epoch, count):
    rng = stim.rng
    for index in range(count):
        kind = index % 6
        if kind == 0:
            pkt = ether(rng) / ipv4(rng) / tcp(rng, [])
        elif kind == 1:
            pkt = ether(rng) / ipv4(rng) / udp(rng)
        elif kind == 2:
            pkt = ether(rng) / ipv4(rng) / ICMP()
        elif kind == 3:
            pkt = ether(rng, 0x88CC) / payload(rng, 50)
        elif kind == 4:
            pkt = ether(rng) / Dot1Q(vlan=rng.randrange(4096)) / ipv4(rng) / tcp(rng, [])
        else:
            pkt = ether(rng) / ipv4(rng, option_words=10) / gre(rng, 1, 1, 1, 0x800) / ipv4(rng) / udp(rng)
        size = rng.choice([14, 40, 64, 64, 200, 300])
        data = pad_to(rng, pkt, size)[:size]
        stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=rng.choice(["a", "a", *SEGMENT_LIST]),
                    err=int(rng.randrange(20) == 0))


def stats_check(stim):
    stim.drain()
    stim.wait(8)
    stim.ops(stim.stats.reads())


def stats_clear(stim):
    stim.write(counters.REG_STATS_CTRL, 1)
    stim.stats.clear()


def test_stats(folder):
    stim = Stim("stats", 119)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    graph = fitting_case("exceptions")
    stim.comment("every counter reads zero after reset")
    stim.ops(stim.stats.reads())
    epoch = setup(stim, loader, graph)
    stats_traffic(stim, graph, epoch, 200)
    stats_check(stim)

    stim.comment("register block responses")
    stim.read(counters.REG_STATS_CTRL + 4, 0, resp=2)
    stim.read(counters.REG_IP_LENGTH_BAD + 8, 0, resp=2)
    stim.read(counters.REG_EXC + 8 * counters.EXC_COUNTERS, 0, resp=2)
    stim.write(counters.REG_PKT_IN, 0, 2)
    stim.write(counters.REG_EXC + 8 * rpe_model.NONE, 0, 2)
    stim.write(counters.REG_NODE + 8 + 4, 0, 2)
    stim.write(counters.REG_STATS_CTRL, 0)
    stats_check(stim)

    stim.comment("clear on an idle link, then traffic with backpressure")
    stats_clear(stim)
    stim.ops(stim.stats.reads())
    stim.knobs(idle_pct=40, bp_pct=20, bp_mode=1)
    stats_traffic(stim, graph, epoch, 300)
    stats_check(stim)
    stim.knobs(idle_pct=0, bp_pct=0)
    stats_traffic(stim, graph, epoch, 100)
    stats_check(stim)

    stim.comment("reset clears every counter, first read in the first cycle after it")
    stim.reset(3)
    stim.stats.clear()
    loader.reset()
    stim.ops(stim.stats.reads())
    for _ in range(6):
        stim.packet(five_tuple_packet(stim.rng, 64), [(None, 0)])
    stats_check(stim)
    epoch = setup(stim, loader, graph)
    stats_traffic(stim, graph, epoch, 60)
    stats_check(stim)
    return stim.save(folder)


# The checks after the loop run on the last graph, so it is the one with the
# fewest entries, to keep each of their digests and reloads short.
DIGEST_GRAPHS = ["five_tuple", "random", "gre_ipv6_tcp", "qinq", "vxlan", "ipv6_ext", "bounds", "exceptions",
                 "hash_rss", "hash_tunnel", "geneve", "tcp_options"]


def digest_polls(loader):
    """Reads of DIGEST_STATUS that cover a digest with four cycles per entry read and 160 per block."""
    message = digest.image(loader.entries, loader.idle)
    blocks = (len(message) + 9 + 63) // 64
    return (4 * len(loader.entries) + 160 * blocks + 200) // 2


def digest_wait(stim, loader):
    stim.lines.append(f"U {digest.REG_DIGEST_STATUS:03x} {digest.DIGEST_VALID:x} 3 {digest_polls(loader)}")


def digest_run(stim, loader):
    """Starts a digest of the idle epoch, waits for it and checks the hash. Returns the expected words."""
    words = digest.idle_digest(loader)
    stim.write(digest.REG_DIGEST_CTRL, 1)
    digest_wait(stim, loader)
    stim.ops(digest.reads(words))
    stim.read(REG_EPOCH, loader.active, 7)
    return words


def digest_invalid(stim):
    stim.read(digest.REG_DIGEST_STATUS, 0, 3)
    stim.ops(digest.reads([0] * digest.DIGEST_WORDS))


def stage_words(image):
    return " ".join(f"{image >> 32 * word & 0xFFFFFFFF:x}" for word in range(STAGING_WORDS))


def test_tbl_timing(folder):
    stim = Stim("tbl_timing", 131)
    stim.knobs()
    loader = Loader()
    rng = stim.rng
    first = cpl.case("five_tuple")
    second = cpl.case("vxlan")
    epoch_first = setup(stim, loader, first)
    stim.ops(loader.load(second))
    epoch_second = loader.idle

    # the testbench rewrites this root entry with its image in every round and
    # empties it again afterwards, so its ports find no root in the idle epoch between rounds
    parser = second.parsers[0]
    key = loader.locate(("root", parser.name))
    image = loader.entries[key].image
    stim.comment(f"root entry {key} of the idle epoch emptied")
    stim.ops(write_image(loader, key, 0))
    member = 1 << epoch_second
    tag = member | member << 2 | parity(image) << 4
    stim.lines.append(f"X {table_command(CMD_WRITE, *key):x} {table_command(CMD_READ, *key):x} {tag:x} "
                      f"{stage_words(0)} {stage_words(image)}")

    ports = [port for port in range(16) if parser.ports >> port & 1]
    stim.comment("packets for both epochs, on the entry's ports")
    for _ in range(60):
        size = rng.choice([64, 100, 128])
        data = vxlan_packet(rng, size) if rng.randrange(2) else five_tuple_packet(rng, size)
        stim.packet(data, [(first, epoch_first), (second, epoch_second)], port=rng.choice(ports))
    stim.drain()
    return stim.save(folder)


def write_image(loader, key, image):
    """WRITE of one idle entry with a new image."""
    loader.ops = []
    entry = loader.entries[key]
    loader.stage_image(image)
    loader.command(CMD_WRITE, *key)
    entry.image = image
    entry.bad = False
    return loader.ops


def test_digest(folder):
    stim = Stim("digest", 120)
    stim.knobs(idle_pct=20, bp_pct=10)
    loader = Loader()
    rng = stim.rng
    stim.comment("valid clear after reset, then the empty image")
    digest_invalid(stim)
    digest_run(stim, loader)
    base = cpl.case("five_tuple")
    epoch = setup(stim, loader, base)
    digest_run(stim, loader)

    stim.comment("register block responses")
    stim.read(digest.REG_DIGEST_CTRL + 8, 0, resp=2)
    stim.write(digest.REG_DIGEST_STATUS, 1, 2)
    stim.write(digest.REG_DIGEST0, 1, 2)
    stim.write(digest.REG_DIGEST0 + 28, 1, 2)

    previous = None
    for name in DIGEST_GRAPHS:
        graph = cpl.case(name)
        stim.comment(f"digest of {name} in the idle epoch, under traffic")
        for _ in range(30):
            stim.packet(five_tuple_packet(rng, rng.choice([64, 200])), [(base, epoch)], port=rng.randrange(16))
        stim.ops(loader.load(graph))
        words = digest_run(stim, loader)
        assert words != previous, f"{name}: same digest as the graph before"
        previous = words
        stim.drain()

    graph = cpl.case(DIGEST_GRAPHS[-1])
    stim.comment("a one-bit change in one idle entry")
    key = next(key for key, entry in sorted(loader.entries.items())
               if entry.member[loader.idle] and key[0] == TBL_MATCH)
    before = digest.idle_digest(loader)
    stim.ops(write_image(loader, key, loader.entries[key].image ^ 1 << 200))
    digest_invalid(stim)
    after = digest_run(stim, loader)
    assert after != before, "one-bit change left the digest unchanged"

    stim.comment("inverted parity is not part of the image")
    stim.ops(loader.write_bad(*key))
    digest_invalid(stim)
    assert digest_run(stim, loader) == after

    stim.comment("READ leaves the digest valid")
    stim.ops(loader.readback(*key))
    stim.read(digest.REG_DIGEST_STATUS, digest.DIGEST_VALID, 3)
    stim.ops(digest.reads(after))

    stim.comment(f"match commands at stages {rpe_config.STAGES} to 15 are refused")
    for stage in range(rpe_config.STAGES, 16):
        for command in (CMD_READ, CMD_WRITE, CMD_WRITE_BAD, CMD_SET_IDLE, CMD_CLEAR_IDLE):
            stim.write(REG_TBL_CMD, table_command(command, TBL_MATCH, stage, 31 if stage % 2 else 0), 2)
    for word, value in enumerate(loader.staging):
        stim.read(REG_TBL_DATA + 4 * word, value)
    entry = loader.entries[key]
    member = entry.member[0] | entry.member[1] << 1
    stim.read(REG_TBL_TAG, member | member << 2 | (parity(entry.image) ^ entry.bad) << 4, 0x1F)
    stim.read(digest.REG_DIGEST_STATUS, digest.DIGEST_VALID, 3)
    stim.ops(digest.reads(after))

    stim.comment("a commit, table commands and a second start are refused while the digest runs")
    stim.write(digest.REG_DIGEST_CTRL, 1)
    stim.write(REG_COMMIT, 1, 2)
    stim.write(REG_TBL_CMD, table_command(CMD_READ, *key), 2)
    stim.write(REG_TBL_CMD, table_command(CMD_WRITE, *key), 2)
    stim.write(REG_TBL_CMD, table_command(CMD_CLEAR_IDLE, *key), 2)
    stim.write(digest.REG_DIGEST_CTRL, 1, 2)
    stim.read(REG_EPOCH, 4 | loader.active, 7)
    stim.read(digest.REG_DIGEST_STATUS, digest.DIGEST_BUSY, 3)
    stim.read(digest.REG_DIGEST0, 0)
    digest_wait(stim, loader)
    stim.ops(digest.reads(after))

    stim.comment("a table write clears valid")
    stim.ops(write_image(loader, key, loader.entries[key].image ^ 1 << 200))
    digest_invalid(stim)
    digest_run(stim, loader)
    stim.comment("so does a membership command")
    stim.ops(loader.load(graph))
    digest_run(stim, loader)
    spare = next(key for key, entry in sorted(loader.entries.items())
                 if not entry.member[0] and not entry.member[1] and key[0] == TBL_ROOT)
    stim.write(REG_TBL_CMD, table_command(CMD_CLEAR_IDLE, *spare))
    digest_invalid(stim)
    digest_run(stim, loader)

    stim.comment("a commit clears valid, and a start during the drain is refused")
    for _ in range(60):
        stim.packet(five_tuple_packet(rng, 64), [(base, epoch), (graph, 1 - epoch)], port=rng.randrange(16))
    stim.wait(2)
    stim.ops(loader.commit())
    stim.write(digest.REG_DIGEST_CTRL, 1, 2)
    stim.read(REG_EPOCH, 2 | loader.active, 7)
    stim.drain()
    epoch = loader.active
    digest_invalid(stim)
    digest_run(stim, loader)
    for _ in range(30):
        stim.packet(random_packet_bytes(rng), [(graph, epoch)], port=rng.randrange(16))
    stim.check_stats()

    stim.comment("reset in the middle of a digest")
    stim.write(digest.REG_DIGEST_CTRL, 1)
    stim.read(digest.REG_DIGEST_STATUS, digest.DIGEST_BUSY, 3)
    stim.reset(3)
    loader.reset()
    digest_invalid(stim)
    stim.read(REG_EPOCH, 0, 7)
    for _ in range(4):
        stim.packet(five_tuple_packet(rng, 64), [(None, 0)])
    digest_run(stim, loader)
    stim.ops(loader.load(graph))
    digest_run(stim, loader)
    epoch = setup(stim, loader, graph)
    for _ in range(30):
        stim.packet(random_packet_bytes(rng), [(graph, epoch)], port=rng.randrange(16))
    stim.drain()
    return stim.save(folder)


# tlv regions

def ipv6_option_bytes(rng, size):
    """Random well-formed IPv6 options filling size bytes."""
    out = bytearray()
    while len(out) < size:
        room = size - len(out)
        kind = rng.randrange(6)
        if room == 1 or kind == 0:
            out.append(0)
            continue
        if kind == 1:
            data = bytes(min(rng.randrange(0, 6), room - 2))
            out += bytes([1, len(data)]) + data
            continue
        option = rng.choice([0x05, 0x05, 0xC2, 0x1E, 0x07, 0x3F])
        data = bytes(rng.randrange(256) for _ in range(min(rng.choice([0, 1, 2, 4, 6, 10]), room - 2)))
        out += bytes([option, len(data)]) + data
    return bytes(out)


def tcp_option_bytes(rng, size):
    """Random TCP options filling size bytes, at times ended early by EOL and junk."""
    out = bytearray()
    while len(out) < size:
        room = size - len(out)
        kind = rng.randrange(9)
        if room == 1 or kind == 0:
            out.append(1)
        elif kind == 1 and rng.randrange(3) == 0:
            out.append(0)
            out += bytes(rng.randrange(256) for _ in range(room - 1))
        elif kind == 2 and room >= 4:
            out += bytes([2, 4]) + rng.randrange(65536).to_bytes(2, "big")
        elif kind == 3 and room >= 3:
            out += bytes([3, 3, rng.randrange(15)])
        elif kind == 4:
            out += bytes([4, 2])
        elif kind == 5 and room >= 10:
            out += bytes([8, 10]) + bytes(rng.randrange(256) for _ in range(8))
        elif kind == 6 and room >= 10:
            blocks = rng.randrange(1, min(4, (room - 2) // 8) + 1)
            out += bytes([5, 2 + 8 * blocks]) + bytes(rng.randrange(256) for _ in range(8 * blocks))
        else:
            length = rng.randrange(2, room + 1)
            out += bytes([rng.choice([6, 30, 34, 254]), length]) + bytes(rng.randrange(256) for _ in range(length - 2))
    return bytes(out)


def geneve_option_bytes(rng, words):
    """Random Geneve options filling words 4-byte words."""
    out = bytearray()
    while len(out) < 4 * words:
        room = words - len(out) // 4 - 1
        length = min(rng.choice([0, 0, 1, 1, 2, 3, 5, 31]), room)
        kind = rng.choice([0x01, 0x81, 0x02, 0x82, 0x7F, 0x33])
        out += rng.randrange(65536).to_bytes(2, "big") + bytes([kind, rng.randrange(8) << 5 | length])
        out += bytes(rng.randrange(256) for _ in range(4 * length))
    return bytes(out)


def hbh_raw(region, nh):
    return IPv6ExtHdrHopByHop(nh=nh, len=(len(region) + 2) // 8 - 1, autopad=0) / Raw(region)


def dst_raw(region, nh):
    return IPv6ExtHdrDestOpt(nh=nh, len=(len(region) + 2) // 8 - 1, autopad=0) / Raw(region)


def tcp_raw(rng, region):
    layer = tcp(rng, [])
    layer.dataofs = 5 + len(region) // 4
    return layer / Raw(region)


def geneve_raw(rng, proto, region):
    return GENEVE(vni=rng.randrange(1 << 24), proto=proto, optionlen=len(region) // 4) / Raw(region)


def nine_headers(rng, hbh, dst, gen_region, tcp_region):
    """Ethernet, IPv6, HBH, DST, UDP, Geneve, Ethernet, IPv4, TCP, with four TLV regions."""
    return (ether(rng) / ipv6(rng, nh=0) / hbh_raw(hbh, 60) / dst_raw(dst, 17) / udp(rng, 6081)
            / geneve_raw(rng, 0x6558, gen_region) / ether(rng) / ipv4(rng) / tcp_raw(rng, tcp_region))


def corrupt(rng, region, starts):
    """Region with one TLV start's length byte or type byte replaced."""
    data = bytearray(region)
    start = rng.choice(starts) if starts else 0
    place = min(start + rng.randrange(4), len(data) - 1)
    data[place] = rng.choice([0, 1, 0xFF, rng.randrange(256)])
    return bytes(data)


def test_tlv_options(folder):
    stim = Stim("tlv_options", 119)
    stim.knobs(idle_pct=10, bp_pct=5)
    loader = Loader()
    graph = cpl.case("tlv")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    expect = [(graph, epoch)]

    def send(pkt, size=0, **kw):
        data = bytes(pkt)
        stim.packet(pad_to(rng, data, max(size, len(data))), expect, seg=rng.choice(["a", "a", *SEGMENT_LIST]),
                    port=rng.randrange(16), **kw)

    stim.comment("scapy options: geneve, hop-by-hop and destination options, tcp")
    for index in range(60):
        inner = ether(rng) / ipv4(rng) / tcp(rng, TCP_OPTION_SETS[index % len(TCP_OPTION_SETS)])
        send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve(rng, 0x6558, geneve_options(rng, rng.randrange(5)))
             / inner, size=rng.choice([0, 100]))
        send(ether(rng) / ipv6(rng) / IPv6ExtHdrHopByHop(options=ip6_options(rng))
             / IPv6ExtHdrDestOpt(options=ip6_options(rng)) / tcp(rng, TCP_OPTION_SETS[(index + 3) % 8]))
        send(ether(rng) / ipv6(rng) / IPv6ExtHdrDestOpt(options=ip6_options(rng)) / ext_header(rng, "rt")
             / IPv6ExtHdrDestOpt(options=ip6_options(rng)) / udp(rng))
    for options in TCP_OPTION_SETS:
        send(ether(rng) / ipv4(rng) / tcp(rng, options), size=64)
        send(ether(rng) / ipv6(rng) / tcp(rng, options), size=64)

    stim.comment("pad1 and padn beside a zero-length geneve option at the region end")
    for lead in ([Pad1()], [PadN(optdata=b"")], [Pad1(), PadN(optdata=b"\x00\x00")], [PadN(optdata=bytes(3)), Pad1()]):
        hbh = IPv6ExtHdrHopByHop(options=lead + [HBHOptUnknown(otype=5, optdata=b"\x5a\xa5")])
        options = [GeneveOptions(classid=0x0102, type=1, length=1, data=b"\xca\xfe\xf0\x0d"),
                   GeneveOptions(classid=0x0103, type=2, length=0, data=b"")]
        send(ether(rng) / ipv6(rng) / hbh / udp(rng, 6081) / geneve(rng, 0x800, options) / ipv4(rng) / tcp(rng, []))
        options = [GeneveOptions(classid=0x0104, type=0x81, length=0, data=b"")]
        send(ether(rng) / ipv6(rng) / hbh / udp(rng, 6081) / geneve(rng, 0x800, options) / ipv4(rng) / udp(rng))
    stim.comment("pad1 and padn ending a region, and a zero-length option ending it")
    for region in ("0502abcd0000", "0502abcd0100", "000000000000", "010400000000", "000103050000",
                   "0502abcd" "0500"):
        send(ether(rng) / ipv6(rng) / hbh_raw(bytes.fromhex(region), 17) / udp(rng))

    stim.comment("nine headers, four regions, the last two in status slots")
    for _ in range(12):
        hbh = ipv6_option_bytes(rng, rng.choice([6, 14, 22]))
        dst = ipv6_option_bytes(rng, rng.choice([6, 14]))
        gen_region = geneve_option_bytes(rng, rng.randrange(1, 5))
        tcp_region = tcp_option_bytes(rng, 4 * rng.randrange(1, 6))
        send(nine_headers(rng, hbh, dst, gen_region, tcp_region), size=rng.choice([0, 300]))

    stim.comment("16 and 17 tlvs")
    send(ether(rng) / ipv6(rng) / hbh_raw(bytes(15) + bytes.fromhex("01050000000000"), 17) / udp(rng))
    send(ether(rng) / ipv6(rng) / hbh_raw(bytes(16) + bytes.fromhex("010400000000"), 17) / udp(rng))
    send(ether(rng) / ipv6(rng) / hbh_raw(bytes(22), 17) / udp(rng))
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 16)))
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 15 + [0])))
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 16 + [0, 0, 0, 0])))
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 8 + [4, 2] * 4 + [1] * 4)))
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 8 + [4, 2] * 4 + [1] * 5 + [0] * 3)))
    sixteen = bytes.fromhex("01010200") * 16
    send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, sixteen) / ipv4(rng) / udp(rng))
    send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, sixteen[:60]) / ipv4(rng) / udp(rng))
    send(ether(rng) / ipv6(rng) / dst_raw(bytes(6), 17) / udp(rng))
    send(ether(rng) / ipv6(rng) / dst_raw(bytes(7) + bytes.fromhex("01050000000000"), 17) / udp(rng))

    stim.comment("regions of 62, 64 and over 64 bytes")
    big = ipv6_option_bytes(rng, 62)
    send(ether(rng) / ipv6(rng) / hbh_raw(big, 60) / dst_raw(bytes.fromhex("05023344" "0100"), 17) / udp(rng))
    big = ipv6_option_bytes(rng, 70)
    send(ether(rng) / ipv6(rng) / hbh_raw(big, 60) / dst_raw(bytes.fromhex("05023344" "0100"), 17) / udp(rng))
    send(ether(rng) / ipv6(rng) / hbh_raw(bytes.fromhex("0502abcd0100"), 60) / dst_raw(big, 17) / udp(rng))
    send(nine_headers(rng, big, bytes.fromhex("05023344" "0100"), geneve_option_bytes(rng, 2),
                      tcp_option_bytes(rng, 12)))
    send(nine_headers(rng, bytes.fromhex("0502abcd0100"), big, geneve_option_bytes(rng, 2),
                      tcp_option_bytes(rng, 12)))
    for words in (15, 16, 17, 20):
        region = geneve_option_bytes(rng, words)
        send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x6558, region) / ether(rng) / ipv4(rng)
             / tcp_raw(rng, tcp_option_bytes(rng, 20)))

    stim.comment("random options in every region kind")
    for _ in range(300):
        kind = rng.randrange(4)
        if kind == 0:
            pkt = (ether(rng) / ipv6(rng) / hbh_raw(ipv6_option_bytes(rng, 8 * rng.randrange(1, 9) - 2), 60)
                   / dst_raw(ipv6_option_bytes(rng, 8 * rng.randrange(1, 4) - 2), 6)
                   / tcp_raw(rng, tcp_option_bytes(rng, 4 * rng.randrange(0, 11))))
        elif kind == 1:
            pkt = (ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x6558, geneve_option_bytes(rng, rng.randrange(18)))
                   / ether(rng) / ipv6(rng) / tcp_raw(rng, tcp_option_bytes(rng, 4 * rng.randrange(0, 11))))
        elif kind == 2:
            pkt = nine_headers(rng, ipv6_option_bytes(rng, 8 * rng.randrange(1, 4) - 2),
                               ipv6_option_bytes(rng, 8 * rng.randrange(1, 4) - 2),
                               geneve_option_bytes(rng, rng.randrange(6)), tcp_option_bytes(rng, 4 * rng.randrange(6)))
        else:
            pkt = ether(rng) / ipv4(rng) / tcp_raw(rng, tcp_option_bytes(rng, 4 * rng.randrange(0, 11)))
        send(pkt, size=rng.choice([0, 0, 64, 400]))
    stim.drain()
    return stim.save(folder)


def test_tlv_errors(folder):
    stim = Stim("tlv_errors", 120)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    graph = cpl.case("tlv")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    expect = [(graph, epoch)]

    def send(pkt, size=0, **kw):
        data = bytes(pkt)
        stim.packet(pad_to(rng, data, max(size, len(data))), expect, seg=rng.choice(["a", "a", *SEGMENT_LIST]),
                    port=rng.randrange(16), **kw)

    stim.comment("tcp option length 0 and 1, header cut by the region end, end past the region end")
    for region in ("02000000", "01020005b4000000", "02010000", "01010301", "0101010101010102", "01010103",
                   "020405b40308", "0303070101010810", "080a00000001000000020201", "01010404", "02050000"):
        data = bytes.fromhex(region)
        data += bytes(-len(data) % 4)
        send(ether(rng) / ipv4(rng) / tcp_raw(rng, data), size=64)
        send(ether(rng) / ipv6(rng) / tcp_raw(rng, data))
    stim.comment("ipv6 option cut by the region end or passing it")
    for region in ("0502abcd0005", "00000000000c", "050512345678", "0100000001ff", "0000c2040000", "000000000001"):
        send(ether(rng) / ipv6(rng) / hbh_raw(bytes.fromhex(region), 17) / udp(rng))
        send(ether(rng) / ipv6(rng) / dst_raw(bytes.fromhex(region), 6) / tcp(rng, []))
    stim.comment("geneve option passing the region end")
    for region in ("01020102" "00000000", "01020100" "01020102" "00000000", "0102011f" "00000000"):
        send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, bytes.fromhex(region)) / ipv4(rng)
             / udp(rng))

    stim.comment("tlv limits")
    send(ether(rng) / ipv6(rng) / dst_raw(bytes(6), 17) / udp(rng))
    send(ether(rng) / ipv6(rng) / dst_raw(bytes(14), 17) / udp(rng))
    send(ether(rng) / ipv6(rng) / dst_raw(bytes(6) + bytes.fromhex("0106000000000000"), 17) / udp(rng))
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 17 + [0] * 3)))
    send(ether(rng) / ipv6(rng) / hbh_raw(bytes(17) + bytes.fromhex("0103000000"), 17) / udp(rng))
    send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, bytes.fromhex("01010200") * 15
                                                               + bytes.fromhex("01010200")) / ipv4(rng) / udp(rng))

    stim.comment("error in the first region while the walk goes on")
    good_dst = bytes.fromhex("05023344" "0100")
    for bad in ("0502abcd0005", "0502abcd0503", "00" * 5 + "01", "c20501020304"):
        hbh = bytes.fromhex(bad)
        send(nine_headers(rng, hbh, good_dst, geneve_option_bytes(rng, 2), tcp_option_bytes(rng, 8)))
        send(ether(rng) / ipv6(rng) / hbh_raw(hbh, 60) / dst_raw(good_dst, 43) / ext_header(rng, "rt") / udp(rng))
    stim.comment("error in the second region, and in both")
    for bad in ("05023344" "0005", "0000" "c20400"):
        dst = bytes.fromhex(bad).ljust(6, b"\x00")
        send(nine_headers(rng, bytes.fromhex("0502abcd0100"), dst, geneve_option_bytes(rng, 2),
                          tcp_option_bytes(rng, 8)))
        send(nine_headers(rng, bytes.fromhex("0502abcd0006"), dst, geneve_option_bytes(rng, 2),
                          tcp_option_bytes(rng, 8)))
    stim.comment("errors in the third and fourth regions are not parsed")
    send(nine_headers(rng, bytes.fromhex("0502abcd0100"), good_dst, bytes.fromhex("01020103" "00000000"),
                      bytes.fromhex("02000000")))
    stim.comment("error at a node whose stage walk ends another way")
    bad = bytes.fromhex("0502abcd0009")
    send(ether(rng) / ipv6(rng) / hbh_raw(bad, 59) / payload(rng, 20))
    send(ether(rng) / ipv6(rng) / hbh_raw(bad, 17) / payload(rng, 2))
    send(ether(rng) / ipv6(rng) / hbh_raw(bad, 17) / udp(rng, 6081) / geneve_raw(rng, 0x6558, bytes(0))
         / ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x6558, bytes(0)) / ether(rng) / ipv4(rng)
         / udp(rng, 6081) / geneve_raw(rng, 0x800, bytes(0)) / ipv4(rng) / tcp(rng, []))
    chain = ether(rng) / ipv6(rng) / hbh_raw(bad, 43)
    for _ in range(10):
        chain = chain / IPv6ExtHdrRouting(nh=43)
    send(chain / IPv6ExtHdrRouting(nh=17) / udp(rng))
    send(ether(rng) / ipv6(rng) / hbh_raw(bad, 17) / bytes(udp(rng))[:6], size=0)
    send(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes.fromhex("0209000000000000")) / payload(rng, 10))
    stim.comment("error with a truncated window, starting in both segments")
    pkt = (ether(rng) / ipv6(rng) / hbh_raw(bytes(14) + bytes.fromhex("0107000000000000"), 60) / dst_raw(bytes.fromhex("05023344" "0500") + bytes(88), 60)
           / dst_raw(ipv6_option_bytes(rng, 62), 6) / tcp(rng, []))
    send(pkt, size=600)
    stim.packet(pad_to(rng, bytes(pkt), 400), expect, seg=LAST_SEGMENT, hold=30)

    stim.comment("random corruption of every region kind")
    for _ in range(400):
        hbh = ipv6_option_bytes(rng, 8 * rng.randrange(1, 4) - 2)
        dst = ipv6_option_bytes(rng, 8 * rng.randrange(1, 3) - 2)
        gen_region = geneve_option_bytes(rng, rng.randrange(1, 6))
        tcp_region = tcp_option_bytes(rng, 4 * rng.randrange(1, 10))
        which = rng.randrange(5)
        if which == 0:
            hbh = corrupt(rng, hbh, rpe_model.tlv_walk(graph.nodes["hbh"].tlvs, hbh)[1])
        elif which == 1:
            dst = corrupt(rng, dst, rpe_model.tlv_walk(graph.nodes["dst"].tlvs, dst)[1])
        elif which == 2:
            gen_region = corrupt(rng, gen_region, rpe_model.tlv_walk(graph.nodes["geneve"].tlvs, gen_region)[1])
        else:
            tcp_region = corrupt(rng, tcp_region, rpe_model.tlv_walk(graph.nodes["tcp"].tlvs, tcp_region)[1])
        shape = rng.randrange(3)
        if shape == 0:
            pkt = nine_headers(rng, hbh, dst, gen_region, tcp_region)
        elif shape == 1:
            pkt = (ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x6558, gen_region) / ether(rng)
                   / ipv6(rng, nh=60) / dst_raw(dst, 6) / tcp_raw(rng, tcp_region))
        else:
            pkt = ether(rng) / ipv6(rng) / hbh_raw(hbh, 6) / tcp_raw(rng, tcp_region)
        send(pkt, size=rng.choice([0, 0, 200]))
    stim.drain()
    return stim.save(folder)


def epoch_traffic(stim, name, graph, epoch):
    rng = stim.rng
    expect = [(graph, epoch)]
    if name == "exceptions":
        exception_traffic(stim, graph, epoch)
        return
    if name == "random":
        for flags in range(8):
            pkt = ether(rng) / ipv4(rng) / gre(rng, flags >> 2, flags >> 1 & 1, flags & 1) / ipv6(rng) / tcp(rng)
            stim.packet(pad_to(rng, pkt, 64), expect, port=rng.randrange(16))
    else:
        for _ in range(2):
            stim.packet(bytes(ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 17 + [0] * 3))), expect)
    for _ in range(150 if name == "random" else 100):
        seg = rng.choice(["a", "a", *SEGMENT_LIST])
        if name == "random":
            data = bytes(random_packet(rng))
            size = random_size(rng, len(data))
            stim.packet(pad_to(rng, data[:size], size), expect, port=rng.randrange(16), seg=seg)
            continue
        hbh = ipv6_option_bytes(rng, 8 * rng.randrange(1, 4) - 2)
        gen_region = geneve_option_bytes(rng, rng.randrange(1, 6))
        tcp_region = tcp_option_bytes(rng, 4 * rng.randrange(1, 10))
        if rng.randrange(2):
            hbh = corrupt(rng, hbh, rpe_model.tlv_walk(graph.nodes["hbh"].tlvs, hbh)[1])
        else:
            tcp_region = corrupt(rng, tcp_region, rpe_model.tlv_walk(graph.nodes["tcp"].tlvs, tcp_region)[1])
        if rng.randrange(2):
            pkt = ether(rng) / ipv6(rng) / hbh_raw(hbh, 6) / tcp_raw(rng, tcp_region)
        else:
            pkt = (ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x6558, gen_region) / ether(rng)
                   / ipv6(rng, nh=0) / hbh_raw(hbh, 6) / tcp_raw(rng, tcp_region))
        stim.packet(pad_to(rng, bytes(pkt), len(pkt)), expect, port=rng.randrange(16), seg=seg)


def test_epochs(folder):
    stim = Stim("epochs", 122)
    loader = Loader()
    for name in ("exceptions", "random", "tlv"):
        graph = cpl.case(name)
        for first_commit in (False, True):
            stim.knobs()
            stim.drain()
            stim.reset(3)
            stim.stats.clear()
            loader.reset()
            # a commit of the empty tables first puts the graph in epoch 0
            if first_commit:
                stim.ops(loader.commit())
                stim.wait(8)
            epoch = setup(stim, loader, graph)
            for idle_pct, bp_pct in ((0, 0), (40, 30)):
                stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct)
                epoch_traffic(stim, name, graph, epoch)
                stim.drain()
    stim.drain()
    return stim.save(folder)


def random_packet_bytes(rng):
    data = bytes(random_packet(rng, budget=1))
    return pad_to(rng, data, 64)


def par_write(stim, address, data):
    stim.write(address, data)
    if address == counters.REG_PAR_STATUS:
        stim.capture.write_status(data)
    elif address == counters.REG_PAR_COUNT:
        stim.capture.write_count()
    else:
        stim.capture.enable = data & 1


def par_reset(stim):
    par_write(stim, counters.REG_PAR_STATUS, counters.PAR_ERROR | counters.PAR_OVERFLOW)
    par_write(stim, counters.REG_PAR_COUNT, 0)


def par_check(stim):
    stim.drain()
    stim.wait(16)
    stim.ops(stim.capture.reads())


def par_candidates(rng):
    """Packets over gre_ipv6_tcp and tcp_options that end at every stage of those graphs."""
    flags = [rng.randrange(2) for _ in range(3)]
    candidates = [
        ether(rng) / ipv4(rng) / tcp(rng, []),
        ether(rng) / ipv4(rng) / udp(rng),
        ether(rng) / ipv6(rng) / tcp(rng, TCP_OPTION_SETS[2]),
        ether(rng) / ipv4(rng) / tcp(rng, TCP_OPTION_SETS[4]),
        ether(rng) / ipv4(rng) / gre(rng, *flags) / ipv6(rng) / tcp(rng),
        ether(rng) / ipv4(rng) / gre(rng, *flags, proto=0x800) / ipv4(rng) / udp(rng),
        ether(rng) / ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng)),
        ether(rng) / ipv4(rng) / ICMP(),
    ]
    if SMALL:
        candidates += [
            ether(rng, GRE_SMALL_TYPE) / gre(rng, *flags, proto=0x800) / ipv4(rng) / udp(rng),
            ether(rng) / ipv4_alert(rng) / tcp(rng, []),
        ]
    return candidates


def par_packets(stim, graph, epoch, faults, meets, count, seg="a"):
    """Queues count packets whose walk meets (or misses) the bad entry, as the model says."""
    rng = stim.rng
    sent = 0
    for _ in range(200):
        for pkt in par_candidates(rng):
            data = pad_to(rng, pkt, 64)
            port = rng.randrange(16)
            result = rpe_model.run_packet(graph, data, port, epoch=epoch, faults=faults)
            if (result.par is not None) != meets or len(data) > 128:
                continue
            stim.packet(data, [(graph, epoch)], port=port, seg=seg if sent == 0 else "a", faults=faults)
            sent += 1
            if sent == count:
                return
    raise AssertionError(f"{graph.name}: no packet {'meets' if meets else 'misses'} the bad entry")


def test_parity_capture(folder):
    stim = Stim("parity_capture", 121)
    stim.knobs(idle_pct=5)
    loader = Loader(keep_idle=True)
    graph = fitting_case("gre_ipv6_tcp")
    options = cpl.case("tcp_options")
    stim.comment("reset values, and the register block responses")
    stim.ops(stim.capture.reads())
    stim.read(counters.REG_PAR_STATUS + 12, 0, resp=2)
    par_write(stim, counters.REG_PAR_COUNT, 1)
    par_write(stim, counters.REG_IRQ_ENABLE, 1)
    stim.ops(stim.capture.reads())
    setup(stim, loader, graph)

    cases = [
        ("root entry", graph, ("root", "gre_parser"), 1),
        ("ipv4 to gre at stage 1, not the hit", graph, ("match", 1, "ipv4", 2), 0),
        ("ipv4 to tcp at stage 1, the hit", graph, ("match", 1, "ipv4", 0), 1),
        ("ipv6 to tcp at stage 3, the hit", graph, ("match", 3, "ipv6", 0), 0),
        ("gre flag-field profile", graph, ("profile", graph.nodes["gre"].flags), 1),
        ("tcp option profile", options, ("profile", options.nodes["tcp"].tlvs), 0),
    ]
    if SMALL:
        cases = [
            ("root entry", graph, ("root", "gre_parser"), 1),
            ("gre to ipv4 at stage 1, not the hit", graph, ("match", 1, "gre", 0), 0),
            ("ether to ipv4 at stage 0, the hit", graph, ("match", 0, "ether", 0), 1),
            ("ipv4 to tcp at stage 1, the hit", graph, ("match", 1, "ipv4", 0), 0),
            ("gre flag-field profile", graph, ("profile", graph.nodes["gre"].flags), 1),
            ("ipv4 option profile", graph, ("profile", graph.nodes["ipv4"].tlvs), 0),
        ]
    for title, bad_graph, role, enable in cases:
        stim.comment(f"bad parity in the {title}, irq {'enabled' if enable else 'disabled'}")
        stim.ops(loader.load(bad_graph))
        key = loader.locate(role)
        stim.ops(loader.write_bad(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        epoch = loader.active
        faults = counters.parity_faults(loader, epoch)
        par_reset(stim)
        par_write(stim, counters.REG_IRQ_ENABLE, enable)
        par_check(stim)

        if not faults.root:
            stim.comment("walks that miss the bad entry")
            par_packets(stim, bad_graph, epoch, faults, False, 6)
            par_check(stim)
        stim.comment("first error")
        par_packets(stim, bad_graph, epoch, faults, True, 1)
        if not faults.root:
            par_packets(stim, bad_graph, epoch, faults, False, 3)
        par_check(stim)
        stim.comment("second error sets the overflow bit")
        par_packets(stim, bad_graph, epoch, faults, True, 1)
        par_check(stim)
        stim.comment("irq follows the enable")
        par_write(stim, counters.REG_IRQ_ENABLE, 1 - enable)
        stim.ops(stim.capture.reads())
        par_write(stim, counters.REG_IRQ_ENABLE, enable)
        stim.ops(stim.capture.reads())
        stim.comment("zeros clear nothing, bit 0 and bit 1 clear one by one, the count by its own write")
        par_write(stim, counters.REG_PAR_STATUS, 0xFFFFFFFC)
        stim.ops(stim.capture.reads())
        par_write(stim, counters.REG_PAR_STATUS, 1)
        stim.ops(stim.capture.reads())
        par_write(stim, counters.REG_PAR_STATUS, 2)
        stim.ops(stim.capture.reads())
        par_write(stim, counters.REG_PAR_COUNT, 0xFFFFFFFF)
        stim.ops(stim.capture.reads())
        stim.comment("two lanes report in one cycle" if REPORT_LANES == 2 else "every lane reports in one cycle")
        stim.knobs(idle_pct=0)
        par_packets(stim, bad_graph, epoch, faults, True, REPORT_LANES, seg=0)
        stim.knobs(idle_pct=5)
        par_check(stim)
        par_reset(stim)
        par_check(stim)

    stim.comment("clean tables, no further reports")
    for _ in range(2):
        epoch = setup(stim, loader, graph)
    faults = counters.parity_faults(loader, epoch)
    assert not (faults.root or faults.matches or faults.profiles)
    parity_traffic(stim, graph, epoch, faults)
    par_check(stim)
    return stim.save(folder)



# record sources bounded by their tlv

def shim(size, ethertype):
    body = bytearray((i * 5 + 3) & 0xFF for i in range(size))
    body[0] = size - 4
    body[2:4] = ethertype.to_bytes(2, "big")
    return bytes(body)


def shim_head(rng, end, ethertype):
    """Ethernet and a shim header ending at window offset end."""
    return bytes(ether(rng, 0x88B5)) + shim(end - 14, ethertype)


def tcp_fill(rng, size):
    """Few tlvs filling size bytes, of types whose entries read inside them or that have no entry."""
    out = bytearray()
    while len(out) < size:
        room = size - len(out)
        if room >= 4 and rng.randrange(3) == 0:
            out += bytes([2, 4]) + rng.randrange(65536).to_bytes(2, "big")
        elif room >= 2 and rng.randrange(4):
            length = rng.randrange(2, min(room, 14) + 1)
            if room - length == 1:
                length -= 1 if length > 2 else -1
            out += tcp_tlv(rng, 0x42, length)
        else:
            out.append(1)
    return bytes(out)


def ipv6_fill(rng, size):
    out = bytearray()
    while len(out) < size:
        room = size - len(out)
        if room >= 4 and rng.randrange(3) == 0:
            out += bytes([5, 2]) + rng.randrange(65536).to_bytes(2, "big")
        elif room >= 2 and rng.randrange(2) == 0:
            out += bytes([1, room - 2 if room < 8 else rng.randrange(min(room - 2, 6) + 1)])
            out += bytes(out[-1])
        else:
            out.append(0)
    return bytes(out)


def geneve_fill(rng, size):
    out = bytearray()
    while len(out) < size:
        words = min(rng.randrange(3), (size - len(out)) // 4 - 1)
        kind = rng.choice([0x7F, 0x02]) if words >= 1 else 0x7F
        out += rng.randrange(65536).to_bytes(2, "big") + bytes([kind, words])
        out += bytes(rng.randrange(256) for _ in range(4 * words))
    return bytes(out)


def tcp_tlv(rng, kind, length):
    return bytes([kind, length]) + bytes(rng.randrange(256) for _ in range(length - 2))


def ipv6_tlv(rng, kind, length):
    return bytes([kind, length - 2]) + bytes(rng.randrange(256) for _ in range(length - 2))


def geneve_tlv(rng, kind, length):
    return (rng.randrange(65536).to_bytes(2, "big") + bytes([kind | rng.choice([0, 0x80]), length // 4 - 1])
            + bytes(rng.randrange(256) for _ in range(length - 4)))


# type, end of its record source in the tlv, for the bounded entries of tlv_bounds.json
BOUNDED_TCP = [(0x1E, 12), (0x1F, 11), (0x20, 13), (0x08, 10), (0x02, 4), (0xFE, 16)]
BOUNDED_IPV6 = [(0x1E, 12), (0x1F, 11), (0x20, 13), (0x05, 4), (0x23, 1)]
BOUNDED_GENEVE = [(0x02, 8), (0x03, 7), (0x04, 9), (0x01, 12), (0x06, 16)]
PAST_TCP = [0xFD]
PAST_IPV6 = [0x21, 0x22]
PAST_GENEVE = [0x05]


def random_bounded(rng, kind, size):
    """Region of size bytes with tlvs whose lengths lie around their record source end."""
    out = bytearray()
    for _ in range(8):
        if kind == "tcp":
            typ, end = rng.choice(BOUNDED_TCP + [(t, rng.randrange(3, 20)) for t in PAST_TCP])
            tlv = tcp_tlv(rng, typ, max(2, end + rng.choice([-1, 0, 1])))
        elif kind == "ipv6":
            typ, end = rng.choice(BOUNDED_IPV6 + [(t, rng.randrange(3, 20)) for t in PAST_IPV6])
            tlv = ipv6_tlv(rng, typ, max(2, end + rng.choice([-1, 0, 1])))
        else:
            typ, end = rng.choice(BOUNDED_GENEVE + [(t, 8) for t in PAST_GENEVE])
            tlv = geneve_tlv(rng, typ, max(4, end + rng.choice([-4, 0, 4])) // 4 * 4)
        if len(out) + len(tlv) > size:
            break
        out += tlv
        filler = {"tcp": tcp_fill, "ipv6": ipv6_fill, "geneve": geneve_fill}[kind]
        gap = min(size - len(out), rng.choice([0, 0, 1, 4]) if kind != "geneve" else rng.choice([0, 4]))
        out += filler(rng, gap)
    filler = {"tcp": tcp_fill, "ipv6": ipv6_fill, "geneve": geneve_fill}[kind]
    return bytes(out) + filler(rng, size - len(out))


def test_tlv_bounds(folder):
    stim = Stim("tlv_bounds", 122)
    stim.knobs(idle_pct=10, bp_pct=5)
    loader = Loader()
    graph = cpl.case("tlv_bounds")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    expect = [(graph, epoch)]

    def send(data, sizes=(0, 400), segs=("a", 1)):
        data = bytes(data)
        for size, seg in zip(sizes, segs):
            stim.packet(pad_to(rng, data, max(size, len(data))), expect, seg=seg, port=rng.randrange(16))

    # each region kind ends at window byte 256 with its last tlv at bytes 248 to 255
    def tcp_at_end(last, lead=None):
        region = (lead if lead is not None else tcp_fill(rng, 40 - len(last))) + last
        return shim_head(rng, 176, 0x800) + bytes(ipv4(rng) / tcp_raw(rng, region))

    def dst_at_end(last, kind="dst"):
        region = ipv6_fill(rng, 14 - len(last)) + last
        if kind == "dst":
            return shim_head(rng, 200, 0x86DD) + bytes(ipv6(rng, nh=60) / dst_raw(region, 17) / udp(rng))
        return shim_head(rng, 200, 0x86DD) + bytes(ipv6(rng, nh=0) / hbh_raw(region, 17) / udp(rng))

    def geneve_at_end(last):
        region = geneve_fill(rng, 16 - len(last)) + last
        return shim_head(rng, 204, 0x800) + bytes(ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, region)
                                                  / ipv4(rng) / udp(rng))

    stim.comment("8-byte tlv at window bytes 248 to 255 whose entry reads 8 bytes from tlv offset 4")
    for _ in range(2):
        send(tcp_at_end(tcp_tlv(rng, 0x1E, 8)))
        send(dst_at_end(ipv6_tlv(rng, 0x1E, 8)))
        send(dst_at_end(ipv6_tlv(rng, 0x1E, 8), "hbh"))
        send(geneve_at_end(geneve_tlv(rng, 0x01, 8)))

    stim.comment("source end at, one below and one past the tlv end, at the window end")
    for typ, end in BOUNDED_TCP:
        for length in (end - 1, end, end + 1):
            if 2 <= length <= 40:
                send(tcp_at_end(tcp_tlv(rng, typ, length)))
    for typ, end in BOUNDED_IPV6:
        for length in (end - 1, end, end + 1):
            if 2 <= length <= 14:
                send(dst_at_end(ipv6_tlv(rng, typ, length), rng.choice(["dst", "hbh"])))
    for typ, end in BOUNDED_GENEVE:
        for length in (end - 4, end - 1, end, end + 1, end + 4):
            if length % 4 == 0 and 4 <= length <= 16:
                send(geneve_at_end(geneve_tlv(rng, typ, length)))
    stim.comment("sources ending at window byte 256 in 8-bit offset arithmetic")
    send(tcp_at_end(tcp_tlv(rng, 0xFD, 16)))
    send(dst_at_end(ipv6_tlv(rng, 0x21, 8)))
    send(dst_at_end(ipv6_tlv(rng, 0x22, 14)))
    send(geneve_at_end(geneve_tlv(rng, 0x05, 8)))

    stim.comment("source end at, one below and one past the tlv end, inside the window")
    for typ, end in BOUNDED_TCP:
        for length in (end - 1, end, end + 1):
            if length < 2:
                continue
            lead = tcp_fill(rng, 4 * rng.randrange(3))
            region = lead + tcp_tlv(rng, typ, length)
            region += tcp_fill(rng, -len(region) % 4 + 4 * rng.randrange(2))
            send(ether(rng) / ipv4(rng) / tcp_raw(rng, region), sizes=(64, 0), segs=("a", 0))
    for typ, end in BOUNDED_IPV6:
        for length in (end - 1, end, end + 1):
            if length < 2:
                continue
            region = ipv6_fill(rng, rng.randrange(4)) + ipv6_tlv(rng, typ, length)
            region += ipv6_fill(rng, -(len(region) + 2) % 8)
            send(ether(rng) / ipv6(rng) / hbh_raw(region, 60) / dst_raw(ipv6_fill(rng, 6), 17) / udp(rng))
            send(ether(rng) / ipv6(rng) / hbh_raw(ipv6_fill(rng, 6), 60) / dst_raw(region, 6) / tcp(rng, []))
    for typ, end in BOUNDED_GENEVE:
        for length in (end - 4, end, end + 4):
            if length % 4 or not 4 <= length <= 20:
                continue
            region = geneve_fill(rng, 4 * rng.randrange(3)) + geneve_tlv(rng, typ, length) + geneve_fill(rng, 4)
            send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x6558, region) / ether(rng)
                 / ipv4(rng) / tcp(rng, []))

    stim.comment("source failure before and after the count limit point")
    bad = ipv6_tlv(rng, 0x1E, 5)
    for pads in (2, 5, 6, 7):
        region = bytes(pads) + bad
        region += bytes(14 - len(region))
        send(ether(rng) / ipv6(rng) / dst_raw(region, 17) / udp(rng))
    bad = tcp_tlv(rng, 0x20, 12)
    for nops in (3, 15, 16, 17):
        region = bytes([1] * nops) + bad
        region += bytes([1] * (-len(region) % 4))
        send(ether(rng) / ipv4(rng) / tcp_raw(rng, region))
    for count in (3, 15):
        region = geneve_fill(rng, 0)
        region = b"".join(geneve_tlv(rng, 0x7F, 4) for _ in range(count)) + geneve_tlv(rng, 0x01, 8)
        send(ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, region) / ipv4(rng) / udp(rng))

    stim.comment("failure in the second region, and in a third region that is not parsed")
    good = ipv6_fill(rng, 6)
    send(ether(rng) / ipv6(rng) / hbh_raw(good, 60) / dst_raw(ipv6_tlv(rng, 0x1E, 8) + bytes(6), 6)
         / tcp_raw(rng, tcp_fill(rng, 8)))
    send(ether(rng) / ipv6(rng) / hbh_raw(ipv6_tlv(rng, 0x20, 8) + bytes(6), 60) / dst_raw(good, 6)
         / tcp_raw(rng, tcp_fill(rng, 8)))
    send(ether(rng) / ipv6(rng) / hbh_raw(good, 60) / dst_raw(good, 6) / tcp_raw(rng, tcp_tlv(rng, 0x1E, 8)))

    stim.comment("random tlvs around their source ends in every region kind")
    for _ in range(150):
        kind = rng.randrange(3)
        if kind == 0:
            pkt = (ether(rng) / ipv6(rng) / hbh_raw(random_bounded(rng, "ipv6", 8 * rng.randrange(1, 5) - 2), 60)
                   / dst_raw(random_bounded(rng, "ipv6", 8 * rng.randrange(1, 4) - 2), 6)
                   / tcp_raw(rng, random_bounded(rng, "tcp", 4 * rng.randrange(0, 11))))
        elif kind == 1:
            pkt = (ether(rng) / ipv4(rng) / udp(rng, 6081)
                   / geneve_raw(rng, 0x6558, random_bounded(rng, "geneve", 4 * rng.randrange(1, 17)))
                   / ether(rng) / ipv4(rng) / tcp_raw(rng, random_bounded(rng, "tcp", 4 * rng.randrange(0, 11))))
        else:
            pkt = ether(rng) / ipv4(rng) / tcp_raw(rng, random_bounded(rng, "tcp", 4 * rng.randrange(1, 11)))
        data = bytes(pkt)
        stim.packet(pad_to(rng, data, rng.choice([len(data), 64, 300])), expect, seg=rng.choice(["a", *SEGMENT_LIST]),
                    port=rng.randrange(16))
    stim.drain()
    return stim.save(folder)



# parity reports of walks that a tlv exception ends earlier

def tlv_stop_packets(rng, good):
    """Walks over tlv.json with each region good or malformed."""
    def ipv6_region():
        return bytes.fromhex("0502abcd0100") if good() else bytes.fromhex(rng.choice(["0502abcd0005", "00000000000c"]))

    def tcp_region():
        return tcp_option_bytes(rng, 8) if good() else bytes.fromhex(rng.choice(["02000000", "0101010101010102"]))

    def geneve_region():
        return geneve_option_bytes(rng, 2) if good() else bytes.fromhex("0102011f" "00000000")

    return [
        ether(rng) / ipv6(rng) / hbh_raw(ipv6_region(), 60) / dst_raw(ipv6_region(), 17) / udp(rng),
        ether(rng) / ipv6(rng) / hbh_raw(ipv6_region(), 60) / dst_raw(ipv6_region(), 6) / tcp_raw(rng, tcp_region()),
        ether(rng) / ipv6(rng) / hbh_raw(ipv6_region(), 17) / udp(rng, 6081) / geneve_raw(rng, 0x6558, geneve_region())
        / ether(rng) / ipv4(rng) / tcp_raw(rng, tcp_region()),
        ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, geneve_region()) / ipv4(rng)
        / tcp_raw(rng, tcp_region()),
        ether(rng) / ipv6(rng) / hbh_raw(ipv6_region(), 6) / tcp_raw(rng, tcp_region()),
        ether(rng) / ipv4(rng) / tcp_raw(rng, tcp_region()),
    ]


def test_parity_tlv_stop(folder):
    stim = Stim("parity_tlv_stop", 123)
    stim.knobs(idle_pct=5, bp_pct=5)
    loader = Loader()
    rng = stim.rng

    # two tlv profiles and at most half of each stage per graph, so that the idle epoch takes a whole load
    source = cpl.case("tlv").source
    nodes = {node["name"]: node for node in source["parse-nodes"]}
    variants = {}
    for keep, ipv6_next, ext_next in (("tcp", ["hbh", "dst", "tcp", "udp"], ["dst", "tcp", "udp"]),
                                      ("geneve", ["hbh", "tcp", "udp"], ["tcp", "udp"])):
        variant = copy.deepcopy(source)
        keys = {"hbh": "0x0", "dst": "0x3c", "tcp": "0x6", "udp": "0x11"}
        variant["proto-tables"] = [table for table in variant["proto-tables"] if table["name"] != "ext_table"]
        variant["proto-tables"].append({"name": "ipv6_table", "ents": [{"key": keys[n], "node": n} for n in ipv6_next]})
        variant["proto-tables"].append({"name": "ext_table", "ents": [{"key": keys[n], "node": n} for n in ext_next]})
        for node in variant["parse-nodes"]:
            if node["name"] == "ipv6":
                node["next-proto"]["table"] = "ipv6_table"
            elif node["name"] == "dst":
                node["tlvs"] = copy.deepcopy(nodes["hbh"]["tlvs"])
            elif node["name"] == "udp" and keep == "tcp":
                del node["next-proto"]
            if node["name"] in ("tcp", "geneve") and node["name"] != keep:
                del node["tlvs"]
        variants[keep] = cpl.load_graph(variant, f"tlv_ipv6_{keep}")
    graph = variants["tcp"]
    par_write(stim, counters.REG_IRQ_ENABLE, 1)
    setup(stim, loader, graph)

    cases = [
        ("match entry of a later stage", variants["tcp"], ("match", 3, "dst", 2)),
        ("match entry of the failing region's own lookup", variants["tcp"], ("match", 2, "hbh", 2)),
        ("tcp option profile, after one or two regions", variants["tcp"], ("profile", variants["tcp"].nodes["tcp"].tlvs)),
        ("match entry after a geneve region", variants["geneve"], ("match", 5, "ether", 0)),
        ("match entry of the geneve region's own lookup", variants["geneve"], ("match", 4, "geneve", 1)),
    ]
    for title, graph, role in cases:
        stim.comment(f"bad parity in the {title}")
        stim.ops(loader.load(graph))
        key = loader.locate(role)
        stim.ops(loader.write_bad(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        epoch = loader.active
        faults = counters.parity_faults(loader, epoch)
        par_reset(stim)
        par_check(stim)

        # a tlv exception with a report first, then more of those, reports alone, exceptions alone and neither
        wanted = {(True, True): 1}
        for attempt in range(800):
            if not any(wanted.values()):
                if len(wanted) > 1:
                    break
                wanted = {(True, True): 3, (False, True): 2, (True, False): 2, (False, False): 1}
            for pkt in tlv_stop_packets(rng, lambda: rng.randrange(3) != 0):
                data = bytes(pkt)
                port = rng.randrange(16)
                result = rpe_model.run_packet(graph, data, port, epoch=epoch, faults=faults)
                tlv_stop = result.exception in (rpe_model.TLV_LENGTH, rpe_model.TLV_LIMIT)
                kind = (tlv_stop, result.par is not None)
                if not wanted.get(kind):
                    continue
                wanted[kind] -= 1
                stim.packet(pad_to(rng, data, rng.choice([len(data), 300])), [(graph, epoch)], port=port,
                            seg=rng.choice(["a", *SEGMENT_LIST]), faults=faults)
                if kind == (True, True):
                    par_check(stim)
        assert not wanted[(True, True)], f"{title}: no tlv exception meets the bad entry"
        par_check(stim)

    stim.comment("clean tables")
    graph = variants["tcp"]
    for _ in range(2):
        epoch = setup(stim, loader, graph)
    faults = counters.parity_faults(loader, epoch)
    assert not (faults.root or faults.matches or faults.profiles)
    for pkt in tlv_stop_packets(rng, lambda: rng.randrange(2) != 0):
        stim.packet(bytes(pkt), [(graph, epoch)], port=rng.randrange(16), faults=faults)
    par_check(stim)
    return stim.save(folder)


# a second parity report placed against the PAR_STATUS clear, one run per offset

def par_pick(rng, graph, epoch, faults):
    """A packet of at most 128 bytes whose walk meets a bad entry."""
    for _ in range(200):
        for pkt in par_candidates(rng):
            data = pad_to(rng, pkt, 64)
            port = rng.randrange(16)
            result = rpe_model.run_packet(graph, data, port, epoch=epoch, faults=faults)
            if result.par is not None and len(data) <= 128:
                return data, port, result
    raise AssertionError(f"{graph.name}: no packet meets the bad entry")


def timed_write(stim, address, data, reports, offset):
    """T line: the write takes effect offset cycles before the report cycle of the next admitted
    packets, whose reports (in lane order) are applied here with the write. The irq trace covers the
    cycles from three before the write to four after it."""
    def apply(capture, upto):
        events = [(0, "write")] + [(offset, "report")]
        for when, what in sorted(events, key=lambda item: (item[0], item[1] == "report")):
            if when >= upto:
                continue
            if what == "write":
                if address == counters.REG_PAR_STATUS:
                    capture.write_status(data)
                else:
                    capture.write_count()
            else:
                for where in reports:
                    capture.report(where)
        return capture

    trace = "".join(str(apply(copy.deepcopy(stim.capture), cycle).irq) for cycle in range(-3, 5))
    apply(stim.capture, 5)
    stim.lines.append(f"T {address:03x} {data:x} 0 {offset} {trace}")


def test_par_clear(folder):
    stim = Stim("par_clear", 124)
    stim.knobs()
    loader = Loader()
    graph = fitting_case("gre_ipv6_tcp")
    rng = stim.rng

    stim.comment("version and id")
    stim.read(REG_VERSION, VERSION_VALUE)
    stim.read(REG_ID, ID_VALUE)
    stim.write(REG_VERSION, 0, 2)
    stim.read(REG_VERSION, VERSION_VALUE)

    stim.comment("one epoch with a bad stage 1 match entry, the other with a bad gre flag profile")
    bad = {}
    for role in (("profile", graph.nodes["gre"].flags), ("match", 1, "ipv4", 0 if SMALL else 2)):
        stim.ops(loader.load(graph))
        key = loader.locate(role)
        stim.ops(loader.write_bad(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        bad[loader.active] = counters.parity_faults(loader, loader.active)
    first_epoch = loader.active
    par_write(stim, counters.REG_IRQ_ENABLE, 1)
    par_reset(stim)
    par_check(stim)

    for offset in range(-2, 3):
        stim.comment(f"second report {offset:+d} cycles from the write back of the status read")
        data, port, _ = par_pick(rng, graph, loader.active, bad[loader.active])
        stim.packet(data, [(graph, loader.active)], port=port, faults=bad[loader.active])
        par_check(stim)
        seen = stim.capture.status
        assert seen & counters.PAR_ERROR and not seen & counters.PAR_OVERFLOW
        stim.ops(loader.commit())
        stim.wait(8)
        data, port, result = par_pick(rng, graph, loader.active, bad[loader.active])
        stim.packet(data, [(graph, loader.active)], port=port, faults=bad[loader.active], report=False)
        timed_write(stim, counters.REG_PAR_STATUS, seen, [result.par], offset)
        par_check(stim)
        par_reset(stim)
        par_check(stim)
        if loader.active != first_epoch:
            stim.ops(loader.commit())
            stim.wait(8)

    stim.comment("PAR_COUNT written without a report, and around one or two reports")
    data, port, _ = par_pick(rng, graph, loader.active, bad[loader.active])
    stim.packet(data, [(graph, loader.active)], port=port, faults=bad[loader.active])
    par_check(stim)
    par_write(stim, counters.REG_PAR_COUNT, 0)
    par_check(stim)
    for offset in (-1, 0, 1):
        data, port, result = par_pick(rng, graph, loader.active, bad[loader.active])
        stim.packet(data, [(graph, loader.active)], port=port, faults=bad[loader.active], report=False)
        timed_write(stim, counters.REG_PAR_COUNT, 0, [result.par], offset)
        par_check(stim)
    stim.knobs(idle_pct=0)
    reports = []
    for seg in (0, *["a"] * (REPORT_LANES - 1)):
        data, port, result = par_pick(rng, graph, loader.active, bad[loader.active])
        stim.packet(data, [(graph, loader.active)], port=port, seg=seg, faults=bad[loader.active], report=False)
        reports.append(result.par)
    timed_write(stim, counters.REG_PAR_COUNT, 0, reports, 0)
    par_check(stim)
    return stim.save(folder)


def tlv_limit_traffic(stim, graph, epoch, seg):
    rng = stim.rng
    geneve_region = bytes.fromhex("01010200") * 16
    packets = [
        ether(rng) / ipv6(rng) / dst_raw(bytes(6), 17) / udp(rng),
        ether(rng) / ipv6(rng) / dst_raw(bytes(14), 17) / udp(rng),
        ether(rng) / ipv4(rng) / tcp_raw(rng, bytes([1] * 17 + [0] * 3)),
        ether(rng) / ipv6(rng) / hbh_raw(bytes(17) + bytes.fromhex("0103000000"), 17) / udp(rng),
        ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, geneve_region) / ipv4(rng) / udp(rng),
    ]
    for pkt in packets:
        data = bytes(pkt)
        stim.packet(pad_to(rng, data, max(64, len(data))), [(graph, epoch)], seg=seg, port=rng.randrange(16))


def fresh_setup(stim, loader, graph):
    stim.drain()
    stim.reset(3)
    stim.stats.clear()
    stim.capture = counters.ParityCapture()
    loader.reset()
    return setup(stim, loader, graph)


def test_exception_lanes(folder):
    stim = Stim("exception_lanes", 123)
    loader = Loader(keep_idle=True)

    stim.comment("every code on each lane, without and with backpressure")
    for name, traffic in (("exceptions", exception_traffic), ("tlv", tlv_limit_traffic)):
        graph = cpl.case(name)
        stim.knobs(idle_pct=5)
        epoch = fresh_setup(stim, loader, graph)
        for idle_pct, bp_pct in ((5, 0), (0, 30)):
            stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct)
            for seg in (0, 1):
                traffic(stim, graph, epoch, seg)
            stim.drain()

    graph = cpl.case("gre_ipv6_tcp")
    stim.knobs(idle_pct=5)
    fresh_setup(stim, loader, graph)
    cases = [
        ("root entry", ("root", "gre_parser")),
        ("ipv6 to tcp at stage 3", ("match", 3, "ipv6", 0)),
        ("gre flag-field profile", ("profile", graph.nodes["gre"].flags)),
    ]
    for title, role in cases:
        stim.comment(f"bad parity in the {title}")
        stim.ops(loader.load(graph))
        key = loader.locate(role)
        stim.ops(loader.write_bad(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        epoch = loader.active
        faults = counters.parity_faults(loader, epoch)
        par_reset(stim)
        par_check(stim)

        stim.comment("first error from lane 1 alone")
        par_packets(stim, graph, epoch, faults, True, 1, seg=1)
        par_check(stim)

        stim.comment("both lanes under backpressure")
        stim.knobs(idle_pct=0, bp_pct=30)
        for _ in range(3):
            parity_traffic(stim, graph, epoch, faults)
        par_check(stim)
        stim.knobs(idle_pct=5)

    stim.comment("overflow bit cleared alone in the cycle of a report")
    par_write(stim, counters.REG_IRQ_ENABLE, 1)
    par_packets(stim, graph, epoch, faults, True, 2)
    par_check(stim)
    assert stim.capture.status & counters.PAR_OVERFLOW
    data, port, result = par_pick(stim.rng, graph, epoch, faults)
    stim.packet(data, [(graph, epoch)], port=port, faults=faults, report=False)
    timed_write(stim, counters.REG_PAR_STATUS, counters.PAR_OVERFLOW, [result.par], 0)
    par_check(stim)

    stim.comment("clean tables")
    for _ in range(2):
        setup(stim, loader, graph)
    par_reset(stim)
    par_check(stim)
    return stim.save(folder)


# length function widths, overlay, counters, limits, ternary keys, conditions and check order

def test_features(folder):
    stim = Stim("features", 124)
    loader = Loader()
    graph = cpl.case("features")
    rng = stim.rng
    epoch = setup(stim, loader, graph)
    seen = {}

    # every outcome is asserted against the rule it exercises before the packet is queued
    def send(ethertype, body, size=64, ports=(0,), exception=rpe_model.NONE, code=0, depth=None, headers=None):
        head = bytes(Ether(src=mac(rng), dst=mac(rng), type=ethertype))
        data = pad_to(rng, head + bytes(body), size)[:max(size, len(head))]
        results = []
        for port in ports:
            result = rpe_model.run_packet(graph, data, port, epoch=epoch)
            status = result.status
            found = f"{ethertype:x} {bytes(body).hex()} port {port}: exception {result.exception}, status {status:x}"
            assert exception is None or result.exception == exception, found
            assert exception is None or status >> 18 & 0xF == code, found
            assert depth is None or status >> 15 & 3 == depth, found
            assert headers is None or status >> 11 & 0xF == headers, found
            seen[result.exception] = seen.get(result.exception, 0) + 1
            stim.packet(data, [(graph, epoch)], port=port, seg=rng.choice(["a", "a", *SEGMENT_LIST]))
            results.append(result)
        return results

    def filler(count):
        return bytes(rng.randrange(256) for _ in range(count))

    for idle_pct, bp_pct, bp_mode in ((0, 0, 0), (20, 30, 1)):
        stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct, bp_mode=bp_mode)

        stim.comment("four-byte length field, mask from bit 16, F = 4 * byte 6 + 8")
        for value in (0, 1, 10, 11, 58, 59, 63, 255):
            body = filler(4) + bytes([rng.randrange(256), rng.randrange(256), value, rng.randrange(256)])
            end = 14 + 4 * value + 8
            send(0x9001, body, 64, exception=rpe_model.NONE if end <= 64 else rpe_model.LENGTH)
            send(0x9001, body, 256, exception=rpe_model.NONE if end <= 256 else rpe_model.LENGTH)
            send(0x9001, body, 400, exception=rpe_model.NONE if end <= 256 else rpe_model.TRUNCATED)

        stim.comment("three-byte length field swapped, F = bytes 1 to 3 big-endian")
        for high, middle, low, size, exception in (
                (0, 0, 0, 400, rpe_model.LENGTH), (0, 0, 3, 400, rpe_model.LENGTH), (0, 0, 4, 64, rpe_model.NONE),
                (0, 0, 50, 64, rpe_model.NONE), (0, 0, 51, 64, rpe_model.LENGTH), (0, 0, 242, 400, rpe_model.NONE),
                (0, 0, 243, 400, rpe_model.TRUNCATED), (0, 1, 0, 400, rpe_model.TRUNCATED),
                (1, 0, 5, 400, rpe_model.TRUNCATED), (0, 0, 200, 256, rpe_model.NONE)):
            send(0x9002, bytes([rng.randrange(256), high, middle, low]), size, ports=(rng.randrange(10),),
                 exception=exception)

        stim.comment("two-byte length field, mask across the byte boundary, F = 2 * v + 4")
        for _ in range(24):
            first, second = rng.randrange(256), rng.randrange(256)
            value = first >> 4 | (second & 0x0F) << 4
            size = rng.choice([64, 128, 256, 400])
            end = 14 + 2 * value + 4
            exception = rpe_model.NONE
            if end > min(size, 256):
                exception = rpe_model.TRUNCATED if size > 256 else rpe_model.LENGTH
            send(0x9003, bytes([rng.randrange(256), rng.randrange(256), first, second]), size,
                 ports=(rng.randrange(10),), exception=exception)

        stim.comment("multiplier 15, and a result below the minimum in a packet past the window")
        for nibble in range(16):
            body = bytes([rng.randrange(256), nibble << 4 | rng.randrange(16)]) + filler(6)
            send(0x9004, body, 400, exception=rpe_model.LENGTH if nibble == 0 else rpe_model.NONE)
        send(0x9004, bytes([0, 0x10]) + filler(6), 30, exception=rpe_model.LENGTH)

        stim.comment("overlay node, the next node reads the same bytes")
        send(0x9005, bytes([2, 6]) + filler(6), 64, ports=(0, 8), headers=3)
        send(0x9005, bytes([2, 200]) + filler(6), 400, headers=3)
        send(0x9005, bytes([2, 250]) + filler(6), 400, exception=rpe_model.TRUNCATED, headers=1)
        send(0x9005, bytes([2, 60]) + filler(6), 64, exception=rpe_model.LENGTH, headers=1)
        send(0x9005, bytes([2, 1]) + filler(6), 64, exception=rpe_model.LENGTH, headers=1)
        send(0x9005, bytes([3, 6]) + filler(6), 64, exception=rpe_model.NO_TRANSITION, headers=2)
        send(0x9005, bytes([1, 6]) + filler(6), 64, ports=(0, 9), exception=rpe_model.HEADER_LIMIT, headers=12)
        send(0x9005, bytes([1, 6]) + filler(6), 64, ports=(12,), exception=rpe_model.HEADER_LIMIT, headers=2)
        send(0x9005, bytes([1, 6]) + filler(6), 64, ports=(10,), exception=rpe_model.HEADER_LIMIT, headers=1)

        stim.comment("counters: decrement saturating at zero, clear, increment to the limit")
        chains = [
            ([3, 3, 3, 2, 2, 4, 2, 0], (0, 2, 8), rpe_model.NONE),
            ([1, 1, 1, 0], (0, 5), rpe_model.NONE),
            ([1, 1, 1, 1, 0], (0, 7), rpe_model.COUNTER_LIMIT),
            ([1, 1, 1, 1, 0], (8, 9), rpe_model.NONE),
            ([1] * 9 + [0], (8, 9), rpe_model.NONE),
            ([1] * 9 + [0], (0,), rpe_model.COUNTER_LIMIT),
            ([2] * 9 + [0], (0, 9), rpe_model.NONE),
            ([2] * 10 + [0], (0, 8), rpe_model.HEADER_LIMIT),
            ([4, 3, 2, 5], (0,), rpe_model.NO_TRANSITION),
            ([0], (12,), rpe_model.HEADER_LIMIT),
            ([0], (10,), rpe_model.HEADER_LIMIT),
        ]
        for chain, ports, exception in chains:
            body = b"".join(bytes([step, rng.randrange(256)]) for step in chain)
            send(0x9006, body, 64, ports=ports, exception=exception)
        send(0x900B, bytes([0, 0]), 64, ports=(0, 8), exception=rpe_model.NONE)
        send(0x900B, bytes([0, 0]), 64, ports=(12, 15), exception=rpe_model.COUNTER_LIMIT)
        for _ in range(20):
            chain = [rng.choice([1, 2, 2, 3, 3, 4]) for _ in range(rng.randrange(1, 10))] + [0]
            body = b"".join(bytes([step, rng.randrange(256)]) for step in chain)
            send(0x9006, body, 64, ports=(rng.choice([0, 1, 8, 9]),), exception=None)

        stim.comment("encapsulation limits 2, 3 and 0")
        for chain, ports, exception, depth in (
                ([2], (0, 8), rpe_model.NONE, 1), ([1, 2], (0, 8), rpe_model.NONE, 2),
                ([1, 1], (0, 9), rpe_model.ENCAP_LIMIT, 2), ([1, 3], (0,), rpe_model.NO_TRANSITION, 2),
                ([2], (11, 14), rpe_model.ENCAP_LIMIT, 0)):
            body = b"".join(bytes([step]) + filler(3) for step in chain) + filler(4)
            send(0x9007, body, 100, ports=ports, exception=exception, depth=depth)

        stim.comment("three-byte ternary keys in priority order")
        for key, target in ((0xABCDEF, "ty"), (0xAB1234, "tx"), (0xABCDEE, "tx"), (0xAB00EF, "tx"),
                            (0x1234EF, "tz"), (0x00CDEF, "tz"), (0x123456, "tw"), (0xACCDEF, "tz")):
            body = bytes([rng.randrange(256)]) + key.to_bytes(3, "big")
            result, = send(0x9008, body, 64, ports=(rng.randrange(10),))
            stop = result.status >> 5 & 0x3F
            assert stop == graph.nodes[target].node_id, f"{key:x} reaches node {stop}"

        stim.comment("flag fields on a length function, a flag present when its bit is clear")
        for word in (0x0000, 0x8000, 0x0101, 0x8301, 0x7FFF, 0x0100, 0xFFFF, 0x8101):
            for base in (4, 9):
                clear, pair, low = not word & 0x8000, word & 0x0300 == 0x0100, word & 1
                end = 14 + base + 2 * clear + 3 * pair + 5 * low
                body = bytes([rng.randrange(256), base]) + word.to_bytes(2, "big") + filler(20)
                send(0x900C, body, 30, ports=(rng.randrange(10),),
                     exception=rpe_model.NONE if end <= 30 else rpe_model.LENGTH)

        stim.comment("conditions, the first failing one gives its code")
        for first, last, exception, code in ((0x11, 0x33, rpe_model.NONE, 0), (0x12, 0x33, rpe_model.CONDITION, 3),
                                             (0x11, 0x22, rpe_model.CONDITION, 9),
                                             (0x12, 0x22, rpe_model.CONDITION, 3)):
            send(0x9009, bytes([first, rng.randrange(256), rng.randrange(256), last]), 64,
                 ports=(rng.choice([0, 5, 8, 11, 12, 15]),), exception=exception, code=code)

        stim.comment("check order of one node: bounds, conditions, counter, encapsulation")
        good, bad = b"\x55\x55", b"\x55\x54"
        send(0x900A, bytes([0, 8]) + good + filler(4), 64, ports=(0, 8), depth=1)
        send(0x900A, bytes([0, 4]) + bad + filler(4), 400, ports=(0, 12), exception=rpe_model.LENGTH)
        send(0x900A, bytes([0, 250]) + bad + filler(4), 400, ports=(0, 12), exception=rpe_model.TRUNCATED)
        send(0x900A, bytes([0, 60]) + bad + filler(4), 64, ports=(0, 12), exception=rpe_model.LENGTH)
        send(0x900A, bytes([0, 8]) + bad + filler(4), 64, ports=(0, 11, 12), exception=rpe_model.CONDITION, code=5)
        send(0x900A, bytes([0, 8]) + good + filler(4), 64, ports=(12,), exception=rpe_model.COUNTER_LIMIT)
        send(0x900A, bytes([0, 8]) + good + filler(4), 64, ports=(11,), exception=rpe_model.ENCAP_LIMIT)
        send(0x900A, bytes([0, 8]) + good + filler(4), 64, ports=(10,), exception=rpe_model.HEADER_LIMIT)
        send(0x1234, filler(8), 64, ports=(10, 0), exception=rpe_model.NO_TRANSITION)
        stim.drain()

    stim.comment("walks of twelve visits on both lanes in every cycle, for the node counters")
    stim.knobs()
    for index in range(400):
        if index % 2:
            body = b"".join(bytes([step, rng.randrange(256)]) for step in [2, 3, 1, 4, 2, 3, 1, 2, 2, 0])
            data = pad_to(rng, bytes(Ether(src=mac(rng), dst=mac(rng), type=0x9006)) + body, 64)
            port = rng.choice([8, 9])
        else:
            data = pad_to(rng, bytes(Ether(src=mac(rng), dst=mac(rng), type=0x9005)) + bytes([1, 6]), 64)
            port = rng.randrange(8)
        result = rpe_model.run_packet(graph, data, port, epoch=epoch)
        assert len(result.nodes) == rpe_model.STAGES, result.nodes
        stim.packet(data, [(graph, epoch)], port=port)
    stim.drain()

    stim.comment("root table parity, reported as its lowest failing entry whatever the port")
    source = copy.deepcopy(cpl.case("five_tuple").source)
    first = source["parsers"][0]
    source["parsers"] = [dict(first, name=name, ports=ports)
                         for name, ports in (("low_parser", [0, 1, 2, 3]), ("mid_parser", [4]), ("high_parser", [5]))]
    other = cpl.load_graph(source, "five_tuple_ports")
    stim.ops(loader.load(other))
    for name in ("high_parser", "mid_parser"):
        stim.ops(loader.write_bad(*loader.locate(("root", name))))
    stim.ops(loader.commit())
    stim.wait(8)
    epoch = loader.active
    faults = counters.parity_faults(loader, epoch)
    par_reset(stim)
    par_check(stim)
    for port in (5, 9, 0, 4):
        data = pad_to(rng, ether(rng) / ipv4(rng) / tcp(rng, []), 64)
        result = rpe_model.run_packet(other, data, port, epoch=epoch, faults=faults)
        assert result.exception == rpe_model.PARITY and result.par == (rpe_model.TABLE_ROOT, 0, faults.root_index)
        stim.packet(data, [(other, epoch)], port=port, faults=faults)
        par_check(stim)

    stim.comment("a bad match entry at stage 2 is met only by a walk that looks up at stage 2")
    stim.ops(loader.load(graph))
    stim.ops(loader.write_bad(*loader.locate(("match", 2, "enc", 1))))
    stim.ops(loader.commit())
    stim.wait(8)
    epoch = loader.active
    faults = counters.parity_faults(loader, epoch)
    par_reset(stim)
    par_check(stim)
    walks = [
        (0x9007, [1, 0, 0, 0, 2, 0, 0, 0], 64, rpe_model.PARITY),
        (0x9006, [1, 0, 0, 0], 64, rpe_model.PARITY),
        (0x9005, [2, 6], 64, rpe_model.NONE),
        (0x9008, [0, 0xAB, 0xCD, 0xEF], 64, rpe_model.NONE),
        (0x9005, [2, 2], 18, rpe_model.LENGTH),
        (0x9007, [2, 0, 0, 0], 64, rpe_model.NONE),
        (0x9001, [0] * 8, 64, rpe_model.NONE),
        (0x9007, [1, 0, 0, 0, 2, 0, 0, 0], 64, rpe_model.PARITY),
    ]
    for ethertype, body, size, exception in walks:
        data = pad_to(rng, bytes(Ether(src=mac(rng), dst=mac(rng), type=ethertype)) + bytes(body), size)[:size]
        result = rpe_model.run_packet(graph, data, 0, epoch=epoch, faults=faults)
        assert result.exception == exception, (hex(ethertype), result.exception)
        assert (result.par is not None) == (exception == rpe_model.PARITY)
        stim.packet(data, [(graph, epoch)], port=rng.randrange(8), faults=faults)
        par_check(stim)

    stim.comment("address bits 1:0 are ignored")
    for low in (1, 2, 3):
        stim.read(REG_ID + low, ID_VALUE)
        stim.read(REG_EPOCH + low, loader.active, 1)
    stim.write(REG_ID + 2, 0, 2)
    stim.read(REG_ID + 3, ID_VALUE)
    stim.write(REG_CAPS + 1, 0, 2)
    stim.read(REG_CAPS + 3, CAPS_VALUE)
    stim.write(0x028 + 1, 0, 2)
    stim.read(0x028 + 3, 0, resp=2)
    for low, value in ((3, 0x5A5A1234), (1, 0x0BADCAFE)):
        stim.write(REG_TBL_DATA + low, value)
        stim.read(REG_TBL_DATA + (low ^ 2), value)
        stim.read(REG_TBL_DATA, value)
        loader.staging[0] = value

    expected = {rpe_model.NONE, rpe_model.LENGTH, rpe_model.TRUNCATED, rpe_model.CONDITION, rpe_model.COUNTER_LIMIT,
                rpe_model.ENCAP_LIMIT, rpe_model.NO_TRANSITION, rpe_model.HEADER_LIMIT}
    assert expected <= set(seen), sorted(seen)
    return stim.save(folder)


# receive framing the MAC can send: stray beats, packets without an end, counts of 0 and above 128

def test_rx_framing(folder):
    stim = Stim("rx_framing", 125)
    loader = Loader()
    graph = cpl.case("five_tuple")
    rng = stim.rng
    epoch = setup(stim, loader, graph)
    expect = [(graph, epoch)]
    strays = cuts = 0

    def tuple_bytes(size):
        return five_tuple_packet(rng, size)[:size]

    for idle_pct, bp_pct in ((0, 0), (10, 20)):
        stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct)
        stim.lines.append("M count_alias 50")
        for _ in range(3):
            stim.comment("packets ending on a full segment, some with the MAC error")
            for size in (128, 256, 384, 512, 1024):
                stim.packet(tuple_bytes(size), expect, port=rng.randrange(16), err=rng.randrange(2),
                            seg=rng.choice(["a", *SEGMENT_LIST]))

            stim.comment("stray beats between closed packets")
            for count in (1, 2):
                stim.packet(tuple_bytes(rng.choice([64, 200, 300])), expect, port=rng.randrange(16))
                for _ in range(count):
                    stim.stray()
                    strays += 1

            # The next start takes the next free segment at once, so rule 2 closes each of these. An idle
            # segment or a long gap would instead add to the open packet or end it by the hold wait.
            stim.comment("a start while a packet is open, in the same beat and in the next")
            for size, seg in ((128, 0), (128, 1), (256, 0), (256, 1), (384, 0), (384, 1), (640, "a")):
                stim.packet(tuple_bytes(size), expect, port=rng.randrange(16), seg=seg, open_end=True)
                cuts += 1
                stim.packet(tuple_bytes(rng.choice([64, 128, 300])), expect, port=rng.randrange(16))
            stim.packet(tuple_bytes(128), expect, port=rng.randrange(16), seg=0, open_end=True)
            stim.packet(tuple_bytes(256), expect, port=rng.randrange(16), seg=1, open_end=True)
            stim.packet(tuple_bytes(128), expect, port=rng.randrange(16), open_end=True)
            cuts += 3
            stim.packet(tuple_bytes(64), expect, port=rng.randrange(16))
            stim.stray()
            strays += 1
        stim.drain()

    # no idle beats are drawn here, because one more idle cycle would move a gap across the hold wait
    stim.comment("a gap after a later beat, one cycle short of the hold wait, at it and past it")
    stim.knobs()
    for seg in (0, 1):
        for beat, hold in ((2, 15), (2, 16), (3, 16), (2, 30), (3, 15)):
            stim.packet(tuple_bytes(1100), expect, port=rng.randrange(16), seg=seg, err=1, hold=hold,
                        hold_beat=beat)
            cuts += int(hold >= 16)
            stim.packet(tuple_bytes(rng.choice([64, 300])), expect, port=rng.randrange(16))
    stim.drain()

    stim.comment("receive counters")
    stim.read(0x0A0, 0)
    stim.read(0x0A4, cuts)
    stim.read(0x0A8, strays)
    return stim.save(folder)


# checksum tests

CS_GOOD = rpe_model.CSUM_GOOD
CS_BAD = rpe_model.CSUM_BAD
CS_UNVERIFIED = rpe_model.CSUM_UNVERIFIED
CS_NONE = rpe_model.CSUM_NONE
L4_FIELD = {TCP: 16, UDP: 6, ICMP: 2, ICMPv6EchoRequest: 2}


def l4_code(*results):
    return sum(result << 2 * index for index, result in enumerate(results))


def layer_offset(pkt, cls, nth=1):
    return len(bytes(pkt)) - len(bytes(pkt.getlayer(cls, nth)))


def spoil(data, at):
    """Frame with the 16-bit checksum field at offset at changed to a wrong value that is not zero."""
    data = bytearray(data)
    value = int.from_bytes(data[at:at + 2], "big") ^ 0x0101
    data[at:at + 2] = (value or 0x0202).to_bytes(2, "big")
    return bytes(data)


def fix_ipv4(data, at):
    """Frame with the header checksum of the IPv4 header at offset at recomputed."""
    data = bytearray(data)
    size = 4 * (data[at] & 0x0F)
    data[at + 10:at + 12] = bytes(2)
    data[at + 10:at + 12] = checksum(bytes(data[at:at + size])).to_bytes(2, "big")
    return bytes(data)


def set_word(data, at, value):
    data = bytearray(data)
    data[at:at + 2] = value.to_bytes(2, "big")
    return bytes(data)


def icmp6(rng, size=8):
    return ICMPv6EchoRequest(id=rng.randrange(65536), seq=rng.randrange(65536), data=payload(rng, size).load)


def icmp4(rng, size=8):
    return ICMP(id=rng.randrange(65536), seq=rng.randrange(65536)) / payload(rng, size)


def shim_bytes(ethertype):
    return bytes(5 - 2) + ethertype.to_bytes(2, "big")


class CsumCases:
    """Frames over csum.json with the checksum results their construction intends."""

    def __init__(self, rng):
        self.rng = rng
        self.items = []

    def add(self, label, data, l4, ip4=()):
        self.items.append((label, bytes(data), l4, list(ip4)))
        return bytes(data)

    def pair(self, label, pkt, cls, good, bad, ip4=(), nth=1, size=None, prefix=b""):
        """The frame as built and with the checksum of its nth cls layer spoiled."""
        data = prefix + bytes(pkt)
        if size:
            data = pad_to(self.rng, data, size)
        self.add(label, data, good, ip4)
        at = len(prefix) + layer_offset(pkt, cls, nth) + L4_FIELD[cls]
        self.add(label + ", checksum spoiled", spoil(data, at), bad, ip4)
        return data


def csum_layer_cases(rng):
    cases = CsumCases(rng)
    good, bad, unverified, none = CS_GOOD, CS_BAD, CS_UNVERIFIED, CS_NONE

    def body(size=None):
        return payload(rng, rng.randrange(0, 40) if size is None else size)

    # tcp, udp and icmp over ipv4 and ipv6
    for label, pkt, cls in (
            ("tcp over ipv4", ether(rng) / ipv4(rng) / tcp(rng) / body(), TCP),
            ("udp over ipv4", ether(rng) / ipv4(rng) / udp(rng) / body(), UDP),
            ("tcp over ipv6", ether(rng) / ipv6(rng) / tcp(rng) / body(), TCP),
            ("udp over ipv6", ether(rng) / ipv6(rng) / udp(rng) / body(), UDP),
            ("icmpv4", ether(rng) / ipv4(rng) / icmp4(rng, rng.randrange(0, 30)), ICMP),
            ("icmpv6", ether(rng) / ipv6(rng) / icmp6(rng, rng.randrange(0, 30)), ICMPv6EchoRequest)):
        ip4 = [good] if pkt.haslayer(IP) else []
        cases.pair(label, pkt, cls, good, bad, ip4)

    # ipv4 header checks, the first two of a walk
    pkt = ether(rng) / ipv4(rng, option_words=rng.choice([0, 1, 10])) / tcp(rng) / body()
    data = bytes(pkt)
    cases.add("ipv4 header spoiled", spoil(data, 24), good, [bad])
    inner = ether(rng) / ipv4(rng) / ipv4(rng, option_words=2) / tcp(rng) / body()
    data = cases.pair("ipv4 in ipv4", inner, TCP, good, bad, [good, good])
    cases.add("ipv4 in ipv4, outer header spoiled", spoil(data, 24), good, [bad, good])
    cases.add("ipv4 in ipv4, inner header spoiled", spoil(data, 44), good, [good, bad])
    cases.pair("ipv6 in ipv4", ether(rng) / ipv4(rng) / ipv6(rng) / udp(rng) / body(), UDP, good, bad, [good])

    # ipv6 extension headers
    hbh = IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * 2)])
    cases.pair("ipv6 hop-by-hop", ether(rng) / ipv6(rng) / hbh / tcp(rng) / body(), TCP, good, bad)
    for segments_left, result in ((0, good), (1, unverified)):
        route = IPv6ExtHdrRouting(addresses=[ipv6_addr(rng), ipv6_addr(rng)], segleft=segments_left)
        cases.pair(f"ipv6 routing, segments left {segments_left}", ether(rng) / ipv6(rng) / route / udp(rng) / body(),
                   UDP, result, unverified if result == unverified else bad)
    fragment = IPv6ExtHdrFragment(offset=0, m=1, id=rng.randrange(1 << 32))
    cases.pair("ipv6 fragment", ether(rng) / ipv6(rng) / fragment / tcp(rng) / body(), TCP, unverified, unverified)
    fragment = IPv6ExtHdrFragment(offset=0, m=0, id=rng.randrange(1 << 32))
    cases.add("ipv6 atomic fragment, zero udp checksum",
              ether(rng) / ipv6(rng) / fragment / UDP(sport=7, dport=9, chksum=0) / body(), unverified)
    cases.pair("ipv6 fragment, icmpv6", ether(rng) / ipv6(rng) / IPv6ExtHdrFragment(offset=5, m=0) / icmp6(rng),
               ICMPv6EchoRequest, unverified, unverified)

    # ipv4 fragments
    cases.pair("ipv4 more fragments", ether(rng) / ipv4(rng, flags="MF") / udp(rng) / body(), UDP, unverified,
               unverified, [good])
    cases.pair("ipv4 fragment offset", ether(rng) / ipv4(rng, frag=185) / tcp(rng) / body(), TCP, unverified,
               unverified, [good])
    cases.pair("ipv4 don't fragment", ether(rng) / ipv4(rng, flags="DF") / tcp(rng) / body(), TCP, good, bad, [good])

    # vxlan, the outer udp and the inner tcp
    tunnel = (ether(rng) / ipv4(rng) / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv4(rng)
              / tcp(rng) / body())
    # the outer udp covers the inner checksum field, so both go bad
    data = cases.pair("vxlan, inner tcp spoiled", tunnel, TCP, l4_code(good, good), l4_code(bad, bad), [good, good])
    at = layer_offset(tunnel, UDP) + 6
    cases.add("vxlan, outer udp spoiled", spoil(data, at), l4_code(bad, good), [good, good])
    cases.add("vxlan, outer udp zero", set_word(data, at, 0), l4_code(none, good), [good, good])
    tunnel6 = (ether(rng) / ipv6(rng) / UDP(sport=rng.randrange(1024, 65536), dport=4789, chksum=0)
               / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv6(rng) / udp(rng) / body())
    cases.pair("vxlan over ipv6, zero outer udp", tunnel6, UDP, l4_code(none, good), l4_code(none, bad), nth=2)
    triple = (ether(rng) / ipv4(rng) / udp(rng, 4789) / VXLAN() / ether(rng) / ipv4(rng) / udp(rng, 4789) / VXLAN()
              / ether(rng) / ipv4(rng) / tcp(rng) / body())
    cases.pair("two vxlan, third l4 node unchecked", triple, TCP, l4_code(good, good), l4_code(bad, bad),
               [good, good])

    # zero udp checksums
    for label, net in (("ipv4", ipv4(rng)), ("ipv6", ipv6(rng))):
        cases.add(f"zero udp checksum over {label}", ether(rng) / net / UDP(sport=5, dport=6, chksum=0) / body(), none,
                  [good] if label == "ipv4" else [])

    # udp length against the ip payload
    for net, label in ((ipv4(rng), "ipv4"), (ipv6(rng), "ipv6")):
        ip4 = [good] if label == "ipv4" else []
        data = bytes(ether(rng) / net / udp(rng) / body(12)) + bytes(rng.randrange(256) for _ in range(8))
        if label == "ipv4":
            data = fix_ipv4(set_word(data, 16, len(data) - 14), 14)
        else:
            data = set_word(data, 18, len(data) - 54)
        at = len(data) - 28
        cases.add(f"udp shorter than the {label} payload", data, good, ip4)
        cases.add(f"udp shorter than the {label} payload, checksum spoiled", spoil(data, at + 6), bad, ip4)
        data = bytes(ether(rng) / net.copy() / udp(rng) / body(12))
        at = len(data) - 20
        cases.add(f"udp length above the {label} payload", set_word(data, at + 4, 21), unverified, ip4)
        cases.add(f"udp length 7 over {label}", set_word(set_word(data, at + 4, 7), at + 6, 0), unverified, ip4)

    # ip end against the l4 node and the frame
    data = bytes(ether(rng) / ipv4(rng) / tcp(rng, []) / body(10))
    cases.add("ip end below the tcp minimum", fix_ipv4(set_word(data, 16, 20 + 19), 14), unverified, [good])
    cases.add("ipv4 total length above the frame", fix_ipv4(set_word(data, 16, len(data) - 14 + 6), 14), unverified,
              [good])
    data = bytes(ether(rng) / ipv6(rng) / tcp(rng) / body(20))
    cases.add("ipv6 payload length above the frame", set_word(data, 18, len(data) - 54 + 1), unverified)

    # ethernet padding and trailers
    for size in (60, 64):
        cases.pair(f"tcp syn padded to {size}", ether(rng) / ipv4(rng) / tcp(rng, []), TCP, good, bad, [good], size=size)
        cases.pair(f"udp padded to {size}", ether(rng) / ipv4(rng) / udp(rng) / body(2), UDP, good, bad, [good],
                   size=size)
    pkt = ether(rng) / ipv6(rng) / tcp(rng) / body(30)
    cases.pair("trailer to byte 256", pkt, TCP, good, bad, size=256)
    cases.pair("trailer to byte 257", pkt, TCP, unverified, unverified, size=257)
    cases.pair("trailer past the window", ether(rng) / ipv4(rng) / udp(rng) / body(40), UDP, unverified, unverified,
               [good], size=700)

    # an l4 header at an odd offset, behind a 5-byte shim
    for label, pkt, cls in (("tcp", ipv4(rng) / tcp(rng) / body(), TCP),
                            ("udp over ipv6", ipv6(rng) / udp(rng) / body(), UDP),
                            ("icmpv4", ipv4(rng) / icmp4(rng), ICMP),
                            ("icmpv6", ipv6(rng) / icmp6(rng, 5), ICMPv6EchoRequest)):
        ethertype = 0x800 if pkt.haslayer(IP) else 0x86DD
        prefix = bytes(ether(rng, 0x88B5)) + shim_bytes(ethertype)
        cases.pair(f"odd offset {label}", pkt, cls, good, bad, [good] if pkt.haslayer(IP) else [], prefix=prefix)
    prefix = bytes(ether(rng, 0x88B5)) + shim_bytes(0x800)
    pkt = ipv4(rng) / tcp(rng) / body(300)
    cases.pair("odd offset tcp past the window", pkt, TCP, good, bad, [good], prefix=prefix)

    # l4 nodes without an ip layer
    cases.pair("tcp without an ip layer", ether(rng, 0x88B7) / tcp(rng), TCP, unverified, unverified)
    cases.pair("icmpv4 without an ip layer", ether(rng, 0x88B6) / icmp4(rng, 20), ICMP, good, bad)
    cases.pair("icmpv4 without an ip layer, to a far end", ether(rng, 0x88B6) / icmp4(rng, 1000), ICMP, good, bad)

    # a tlv stop at hop-by-hop cuts the nodes after it
    for label, inner, ip4 in (("tcp", tcp(rng), []), ("ipv4 and tcp", ipv4(rng) / tcp(rng), [])):
        nh = 6 if inner.haslayer(TCP) and not inner.haslayer(IP) else 4
        pkt = ether(rng) / ipv6(rng) / IPv6ExtHdrHopByHop(nh=nh, options=[PadN(optdata=b"\x00" * 4)]) / inner
        data = bytes(pkt)
        clean = [good] if inner.haslayer(IP) else []
        cases.add(f"hop-by-hop then {label}", data, good, clean)
        cases.add(f"tlv stop at hop-by-hop cuts {label}", data[:56] + bytes.fromhex("0505") + data[58:], none, ip4)
    return cases.items


def csum_check(graph, cases):
    """Stops the generator where the model disagrees with the results a frame was built to carry."""
    # the frames are built for the csum graph, and csum_bare stops before most of their checks
    if graph.name != "csum":
        return
    for label, data, l4, ip4 in cases:
        result = rpe_model.run_packet(graph, data)
        seen = [check.result for check in result.ip4]
        if (result.l4_code, seen) != (l4, ip4):
            raise AssertionError(f"{label}: the model gives l4 {result.l4_code:x} and ipv4 {seen}, "
                                 f"built for {l4:x} and {ip4}")


FULL_KINDS = ("tcp4", "udp4", "tcp6", "udp6", "icmp4", "icmp6", "bare_icmp", "vxlan")


def full_head(rng, kind):
    """Headers of a frame whose l4 ranges end at the frame's end, the l4 layer classes and the ipv4 header count."""
    if kind == "tcp4":
        return ether(rng) / ipv4(rng) / tcp(rng), [TCP], 1
    if kind == "udp4":
        return ether(rng) / ipv4(rng) / udp(rng), [UDP], 1
    if kind == "tcp6":
        return ether(rng) / ipv6(rng) / tcp(rng), [TCP], 0
    if kind == "udp6":
        return ether(rng) / ipv6(rng) / udp(rng), [UDP], 0
    if kind == "icmp4":
        return ether(rng) / ipv4(rng) / ICMP(id=rng.randrange(65536)), [ICMP], 1
    if kind == "icmp6":
        return ether(rng) / ipv6(rng) / ICMPv6EchoRequest(id=rng.randrange(65536)), [ICMPv6EchoRequest], 0
    if kind == "bare_icmp":
        return ether(rng, 0x88B6) / ICMP(id=rng.randrange(65536)), [ICMP], 0
    return (ether(rng) / ipv4(rng) / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv6(rng)
            / tcp(rng), [UDP, TCP], 1)


def full_frame(rng, kind, size, fault=None):
    """Frame of about size bytes over csum.json with every l4 range ending at its end, and its intended results.

    fault is None, "field" (the first l4 checksum field), "header" (the first ipv4 header checksum) or an offset
    from the frame's end of a payload byte to flip.
    """
    head, layers, headers = full_head(rng, kind)
    body = max(size - len(bytes(head)), 0)
    pkt = head / payload(rng, body)
    data = bytes(pkt)
    l4 = [CS_GOOD] * len(layers)
    ip4 = [CS_GOOD] * headers
    if fault == "field":
        data = spoil(data, layer_offset(pkt, layers[0]) + L4_FIELD[layers[0]])
        l4[0] = CS_BAD
    elif fault == "header" and headers:
        data = spoil(data, 24)
        ip4[0] = CS_BAD
    elif isinstance(fault, int) and body > fault:
        data = bytearray(data)
        data[len(data) - 1 - fault] ^= 1 << rng.randrange(8)
        data = bytes(data)
        l4 = [CS_BAD] * len(layers)
    return data, l4_code(*l4), ip4


def full_case(rng, kind, size, fault=None):
    data, l4, ip4 = full_frame(rng, kind, size, fault)
    return (f"{kind} {len(data)} bytes, fault {fault}", data, l4, ip4)


def test_csum_layers(folder):
    stim = Stim("csum_layers", 126)
    loader = Loader()
    graph = fitting_case("csum")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    cases = csum_layer_cases(rng)
    csum_check(graph, cases)
    for round_index in range(2):
        stim.knobs(idle_pct=40, bp_pct=25, bp_mode=round_index)
        for label, data, _, _ in cases:
            stim.comment(label)
            stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=rng.choice(["a", "a", *SEGMENT_LIST]))
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def test_csum_jumbo(folder):
    stim = Stim("csum_jumbo", 127)
    loader = Loader()
    graph = fitting_case("csum")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    sizes = [257, 258, 300, 383, 384, 385, 511, 512, 513, 1000, 1500, 1519, 4000, 9215, 9216]
    cases = []
    for kind in FULL_KINDS:
        for size in sizes:
            fault = rng.choice(["field", "header", 0, rng.randrange(size - 256) if size > 300 else 1])
            cases.append(full_case(rng, kind, size))
            cases.append(full_case(rng, kind, size, fault))
    csum_check(graph, cases)

    # a trailer past the window, from the udp length and from the ip end
    for size in (300, 1500, 9216):
        data, _, _ = full_frame(rng, "udp6", size - 8)
        data = set_word(data, 18, len(data) - 54 + 8) + bytes(8)
        cases.append((f"udp6 {size} bytes, udp shorter than the payload", data, CS_UNVERIFIED, []))
        data, _, _ = full_frame(rng, "tcp4", size - 1)
        cases.append((f"tcp4 {size} bytes, one byte past the ip end", data + b"\x00", CS_UNVERIFIED, [CS_GOOD]))
    csum_check(graph, cases)

    for round_index, (bp_pct, bp_mode) in enumerate(((30, 0), (40, 1))):
        stim.knobs(rate_gbps=150 * SEGMENTS, bp_pct=bp_pct, bp_mode=bp_mode)
        for label, data, _, _ in cases[round_index::2]:
            stim.comment(label)
            stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def test_csum_placement(folder):
    stim = Stim("csum_placement", 128)
    loader = Loader()
    # the small configuration's two stages and four entries per stage reach an l4 node only without ip
    small = rpe_config.STAGES < 3
    graph = cpl.case("csum_bare" if small else "csum")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    expect = [(graph, epoch)]
    kinds = ["bare_icmp"] if small else FULL_KINDS

    def frame(size):
        kind = rng.choice([k for k in kinds if len(bytes(full_head(rng, k)[0])) <= size] or ["bare_icmp"])
        fault = rng.choice([None, None, "field", 0])
        data, _, _ = full_frame(rng, kind, size, fault)
        if len(data) < size:
            data = pad_to(rng, data, size)
        return data

    def send(size, seg="a"):
        stim.packet(frame(size), expect, port=rng.randrange(16), seg=seg)

    for idle_pct, bp_pct, rate in ((0, 0, 0), (0, 30, 300), (40, 20, 0)):
        stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct, rate_gbps=rate)
        for _ in range(4):
            stim.comment("two packets ending in one beat")
            send(rng.choice([60, 64, 100, 128]), 0)
            send(rng.choice([64, 99, 127, 128]))
            stim.comment("a packet starting and ending in segment 1 after another ends in segment 0")
            send(rng.choice([257, 300, 383, 384, 640, 1100]), 0)
            send(rng.choice([60, 64, 127, 128]))
            send(rng.choice([300, 1500]), 1)
            send(rng.choice([64, 128]))
            stim.comment("an end and the start of a long packet in one beat")
            send(rng.choice([129, 200, 256]), 1)
            send(rng.choice([257, 500, 1500, 9216]))
            send(rng.choice([385, 1000]))
            stim.comment("packets starting in segment 1")
            for _ in range(3):
                send(rng.choice([64, 128, 129, 255, 256, 257, 600]), 1)
            if SEGMENTS > 2:
                stim.comment("four ends in one beat")
                send(rng.choice([60, 64, 100, 128]), 0)
                for _ in range(3):
                    send(rng.choice([64, 99, 127, 128]))
                stim.comment("a long packet ending in segment 0 and three short ones behind it")
                send(rng.choice([513, 600, 640, 1100, 1600, 8804]), 0)
                for _ in range(3):
                    send(rng.choice([60, 64, 128]))
                stim.comment("ends in segment 3 from starts in segments 1, 2 and 3")
                send(rng.choice([257, 300, 384]), 1)
                send(rng.choice([129, 200, 256]), 2)
                send(rng.choice([513, 600, 640]), 3)
                stim.comment("a packet across the pairs of one beat, ending in segment 2")
                send(rng.choice([60, 128]), 0)
                send(rng.choice([129, 200, 256]), 1)
                send(rng.choice([64, 128]))
        stim.comment("back to back at random sizes")
        for _ in range(150):
            send(rng.choice([60, 64, 64, 100, 128, 129, 200, 255, 256, 257, 300, 383, 384, 385, 500, 640, 1000,
                             1519, 3000]), rng.choice(["a", "a", "a", *SEGMENT_LIST]))
        stim.drain()
    if SEGMENTS > 2:
        assert beats_with_ends(stim.lines, 4) >= 24, beats_with_ends(stim.lines, 4)
    stim.check_stats()
    return stim.save(folder)


def test_csum_errors(folder):
    stim = Stim("csum_errors", 129)
    loader = Loader()
    graph = fitting_case("csum")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    expect = [(graph, epoch)]

    def send(data, **kw):
        stim.packet(data, expect, port=rng.randrange(16), **kw)

    zero_udp = bytes(ether(rng) / ipv4(rng) / UDP(sport=9, dport=10, chksum=0) / payload(rng, 400))
    fragment = bytes(ether(rng) / ipv6(rng) / IPv6ExtHdrFragment(m=1) / tcp(rng) / payload(rng, 200))

    stim.knobs(idle_pct=30, bp_pct=30)
    stim.comment("MAC errors")
    for size in (60, 64, 200, 256, 257, 1000, 9216):
        for kind in ("tcp4", "udp6", "icmp6", "bare_icmp", "vxlan"):
            data, _, _ = full_frame(rng, kind, size, rng.choice([None, "field", "header"]))
            send(pad_to(rng, data, size), err=1, seg=rng.choice(["a", *SEGMENT_LIST]))
    send(zero_udp, err=1)
    send(fragment, err=1)
    send(bytes(ether(rng) / ipv4(rng) / tcp(rng))[:13], err=1)
    send(bytes(ether(rng) / ipv4(rng) / tcp(rng))[:1], err=1)
    stim.drain()

    # no idle beats here, because one more idle cycle would move a gap across the hold wait
    stim.knobs(bp_pct=30)
    stim.comment("head gap packets")
    for size in (129, 200, 256, 600, 3000):
        for fault in (None, "header"):
            data, _, _ = full_frame(rng, rng.choice(["tcp4", "udp4", "vxlan"]), size, fault)
            send(data, seg=LAST_SEGMENT, hold=30)
            send(full_frame(rng, "udp6", 64)[0], seg=0)
    send(zero_udp, seg=LAST_SEGMENT, hold=30)
    send(full_frame(rng, "tcp4", 64)[0], seg=0)

    stim.comment("gaps short of the hold wait, at it, and after a later beat")
    last = LAST_SEGMENT
    for seg, hold, beat, size in ((last, 10, 1, 300), (last, 15, 1, 600), (0, 15, 1, 600), (0, 16, 1, 600),
                                  (0, 16, 2, 1100), (last, 16, 2, 1100), (0, 15, 2, 1100), (last, 30, 3, 2000)):
        data, _, _ = full_frame(rng, rng.choice(["tcp6", "icmp4", "vxlan"]), size)
        send(data, seg=seg, hold=hold, hold_beat=beat)
        send(full_frame(rng, "udp4", 100)[0])
    stim.drain()

    stim.knobs(bp_pct=20)
    stim.comment("packets closed by the next start")
    for size, seg in ((128, 0), (256, 1), (384, 0), (640, "a")):
        data, _, _ = full_frame(rng, rng.choice(["tcp4", "icmp6"]), 2000)
        stim.packet(data[:size], expect, port=rng.randrange(16), seg=seg, open_end=True)
        send(full_frame(rng, "tcp4", rng.choice([64, 300]))[0])
    stim.packet(zero_udp[:256], expect, seg=0, open_end=True)
    send(full_frame(rng, "udp4", 64)[0])
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def test_csum_overflow(folder):
    stim = Stim("csum_overflow", 130)
    stim.knobs()
    loader = Loader()
    graph = fitting_case("csum")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    for index in range(24):
        size = rng.choice([64, 200, 300, 700, 1500, 3000]) if index >= 8 else 300 + 150 * index
        data, _, _ = full_frame(rng, FULL_KINDS[index % len(FULL_KINDS)], size, rng.choice([None, None, "field", 0]))
        stim.packet(data, [(graph, epoch)], port=rng.randrange(16))
    stim.drain()
    return stim.save(folder)


# steering hash

RSS_KEY = bytes.fromhex("6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa")

# Microsoft, "Verifying the RSS Hash Calculation", tables of the IPv4 and IPv6 examples: destination and
# its port, source and its port, the hash of the addresses alone and the hash with the TCP ports
RSS_IPV4 = [
    ("161.142.100.80", 1766, "66.9.149.187", 2794, 0x323E8FC2, 0x51CCC178),
    ("65.69.140.83", 4739, "199.92.111.2", 14230, 0xD718262A, 0xC626B0EA),
    ("12.22.207.184", 38024, "24.19.198.95", 12898, 0xD2D0A5DE, 0x5C2B394A),
    ("209.142.163.6", 2217, "38.27.205.30", 48228, 0x82989176, 0xAFC7327F),
    ("202.188.127.2", 1303, "153.39.163.191", 44251, 0x5D1809C5, 0x10E828A2),
]
RSS_IPV6 = [
    ("3ffe:2501:200:3::1", 1766, "3ffe:2501:200:1fff::7", 2794, 0x2CC18CD5, 0x40207D3D),
    ("ff02::1", 4739, "3ffe:501:8::260:97ff:fe40:efab", 14230, 0x0F0C461C, 0xDDE51BBF),
    ("fe80::200:f8ff:fe21:67cf", 38024, "3ffe:1900:4545:3:200:f8ff:fe21:67cf", 44251, 0x4B61E985, 0x02D1FEEF),
]

# profile indices of hash_rss.json
RSS_PROFILE = {"ipv4": 0, "ipv6": 1, "tcp4": 2, "tcp6": 3, "icmp": 4}


def expect_hash(graph, data, port, epoch, want, faults=None, **kw):
    """Checks the model's (valid, profile, hash) for a packet before it is queued."""
    result = rpe_model.run_packet(graph, data, port, epoch=epoch, faults=faults, **kw)
    got = status_hash(result)
    assert got == want, f"{graph.name}: hash {got}, expected {want}"
    return result


def test_hash_rss(folder):
    stim = Stim("hash_rss", 140)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    graph = cpl.case("hash_rss")
    epoch = setup(stim, loader, graph)
    stim.read(REG_VERSION, VERSION_VALUE)
    stim.read(REG_PARAMS, PARAMS_VALUE)
    for index in sorted(RSS_PROFILE.values()):
        stim.ops(loader.readback(TBL_HASH, 0, index))
    assert rss_hash(RSS_KEY, bytes([66, 9, 149, 187, 161, 142, 100, 80])) == 0x323E8FC2

    rng = stim.rng
    for family, vectors in (("ipv4", RSS_IPV4), ("ipv6", RSS_IPV6)):
        for dst, dport, src, sport, addr_hash, port_hash in vectors:
            stim.comment(f"{src} port {sport} to {dst} port {dport}")
            if family == "ipv4":
                net = [IP(src=src, dst=dst, ttl=64), IP(src=src, dst=dst, ttl=9, options=[b"\x01" * 7 + b"\x00"])]
            else:
                net = [IPv6(src=src, dst=dst, hlim=64), IPv6(src=src, dst=dst, hlim=9, fl=rng.randrange(1 << 20))]
            ports = RSS_PROFILE["tcp4" if family == "ipv4" else "tcp6"]
            cases = [(net[0] / TCP(sport=sport, dport=dport, flags="S"), (1, ports, port_hash), 64, "a"),
                     (net[1] / TCP(sport=sport, dport=dport, flags="PA", options=TCP_OPTION_SETS[3]),
                      (1, ports, port_hash), 300, 1),
                     (net[0] / UDP(sport=sport, dport=dport), (1, RSS_PROFILE[family], addr_hash), 64, 0),
                     (net[1] / UDP(sport=dport, dport=sport), (1, RSS_PROFILE[family], addr_hash), 200, "a")]
            for layers, want, size, seg in cases:
                data = pad_to(rng, ether(rng) / layers, size)
                port = rng.randrange(16)
                expect_hash(graph, data, port, epoch, want)
                stim.packet(data, [(graph, epoch)], port=port, seg=seg)

    stim.comment("a profile without fields, a walk without a profile, an address profile at a miss")
    for _ in range(3):
        data = pad_to(rng, ether(rng) / ipv4(rng) / ICMP(), 64)
        expect_hash(graph, data, 0, epoch, (1, RSS_PROFILE["icmp"], 0))
        stim.packet(data, [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
        data = pad_to(rng, ether(rng) / ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng)), 64)
        expect_hash(graph, data, 0, epoch, (0, 0, 0))
        stim.packet(data, [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
        data = pad_to(rng, ether(rng) / ipv6(rng) / ICMPv6EchoRequest(), 96)
        assert status_hash(rpe_model.run_packet(graph, data, epoch=epoch))[:2] == (1, RSS_PROFILE["ipv6"])
        stim.packet(data, [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()

    stim.comment("the same graph committed again, its profiles members of both epochs")
    epoch = setup(stim, loader, graph)
    for family, vectors in (("ipv4", RSS_IPV4), ("ipv6", RSS_IPV6)):
        for dst, dport, src, sport, addr_hash, port_hash in vectors:
            net = IP(src=src, dst=dst) if family == "ipv4" else IPv6(src=src, dst=dst)
            data = pad_to(rng, ether(rng) / net / TCP(sport=sport, dport=dport), 64)
            expect_hash(graph, data, 0, epoch, (1, RSS_PROFILE["tcp4" if family == "ipv4" else "tcp6"], port_hash))
            stim.packet(data, [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
            data = pad_to(rng, ether(rng) / net / UDP(sport=sport, dport=dport), 64)
            expect_hash(graph, data, 0, epoch, (1, RSS_PROFILE[family], addr_hash))
            stim.packet(data, [(graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))
    data = pad_to(rng, ether(rng) / ipv4(rng) / ICMP(), 64)
    expect_hash(graph, data, 0, epoch, (1, RSS_PROFILE["icmp"], 0))
    stim.packet(data, [(graph, epoch)])
    stim.drain()
    return stim.save(folder)


def hash_spec(key, fields, index=None):
    spec = {"key": key.hex(), "fields": [{"area": area, "offset": offset, "length": length}
                                         for area, offset, length in fields]}
    if index is not None:
        spec["index"] = index
    return spec


def with_hashes(case, name, specs, rules=None, adjust=None):
    """A copy of a case graph with hash profiles and extra metadata rules on the named nodes."""
    source = copy.deepcopy(cpl.case(case).source)
    if adjust is not None:
        adjust(source)
    for node in source["parse-nodes"]:
        if node["name"] in specs:
            node["hash"] = specs[node["name"]]
        for rule in (rules or {}).get(node["name"], []):
            node.setdefault("metadata", {}).setdefault("ents", []).append(rule)
    return cpl.load_graph(source, name)


def random_key(rng):
    return bytes(rng.randrange(256) for _ in range(40))


def hash_area_graphs(rng):
    """vxlan, geneve and qinq with profiles over every area, indices apart wherever two graphs share the tables."""
    keys = [random_key(rng) for _ in range(8)]
    vxlan = with_hashes("vxlan", "vxlan_hash", {
        "ipv4": hash_spec(keys[0], [("current", 0, 8), ("base", 2, 2)], 0),
        "tcp": hash_spec(keys[1], [("current", 0, 8), ("current", 8, 4), ("current", 14, 1)], 1),
        "udp": hash_spec(keys[2], [("current", 0, 8), ("current", 8, 4), ("base", 4, 3)], 2),
        "vxlan": hash_spec(keys[3], [("base", 4, 3), ("frame0", 0, 12), ("frame1", 16, 2)], 3),
        "ether": hash_spec(keys[4], [("frame2", 0, 16), ("frame1", 0, 12), ("frame0", 16, 2), ("current", 16, 3)], 4),
    })
    address = hash_spec(keys[5], [("current", 0, 8)], 5)
    ports = hash_spec(keys[6], [("current", 0, 8), ("current", 8, 4), ("base", 2, 2)], 6)
    geneve_graph = with_hashes("geneve", "geneve_hash", {
        "ipv4": address, "ipv6": address, "tcp": ports, "udp": ports,
        "geneve": hash_spec(keys[7], [("base", 0, 10), ("frame0", 0, 8), ("frame1", 0, 8)], 7),
    })
    keys = [random_key(rng) for _ in range(5)]

    # a chain of at most three tags, so that the tables hold few stages
    def bounded_tags(source):
        nodes = source["parse-nodes"]
        ctag = next(node for node in nodes if node["name"] == "ctag")
        third = copy.deepcopy(ctag)
        third["name"] = "third_tag"
        third["next-proto"]["table"] = "ip_version_table"
        nodes.insert(nodes.index(ctag) + 1, third)
        for node in nodes:
            if node["name"] in ("stag", "ctag"):
                node["next-proto"]["table"] = f"{node['name']}_table"
        ip_version = [{"key": "0x800", "node": "ipv4"}, {"key": "0x86dd", "node": "ipv6"}]
        source["proto-tables"] += [
            {"name": "stag_table", "ents": [{"key": "0x8100", "node": "ctag"}] + ip_version},
            {"name": "ctag_table", "ents": [{"key": "0x8100", "node": "third_tag"}] + ip_version},
            {"name": "ip_version_table", "ents": ip_version},
        ]

    qinq = with_hashes("qinq", "qinq_hash", {
        "stag": hash_spec(keys[0], [("current", 16, 2), ("base", 0, 2)], 0),
        "ctag": hash_spec(keys[1], [("current", 18, 2), ("base", 2, 2), ("current", 16, 2)], 1),
        "ipv4": hash_spec(keys[2], [("current", 0, 8), ("base", 6, 2)], 2),
        "ipv6": hash_spec(keys[3], [("base", 8, 8), ("current", 0, 16)], 3),
        "l4": hash_spec(keys[4], [("current", 0, 8), ("current", 20, 4), ("base", 16, 4)], 4),
    }, {
        "stag": [{"name": "tci_frame", "hdr-src-off": 0, "length": 2, "md-off": 16, "isframe": True}],
        "ctag": [{"name": "tci_frame", "hdr-src-off": 0, "length": 2, "md-off": 18, "isframe": True}],
        "ipv4": [{"name": "addrs_frame", "hdr-src-off": 12, "length": 8, "md-off": 0, "isframe": True}],
        "ipv6": [{"name": "src_frame", "hdr-src-off": 8, "length": 16, "md-off": 0, "isframe": True}],
        "l4": [{"name": "ports_frame", "hdr-src-off": 0, "length": 4, "md-off": 20, "isframe": True}],
    }, bounded_tags)
    return vxlan, geneve_graph, qinq


def vxlan_layers(rng, inner, vni_flags=0x08):
    return (ipv4(rng) / udp(rng, 4789) / VXLAN(flags=vni_flags, vni=rng.randrange(1 << 24)) / ether(rng) / inner)


def geneve_layers(rng, proto, inner, options=None):
    return ipv4(rng) / udp(rng, 6081) / geneve(rng, proto, options) / inner


def area_traffic(stim, graph, epoch, packets):
    rng = stim.rng
    for title, pkt, size in packets:
        stim.comment(title)
        for _ in range(3):
            data = pad_to(rng, pkt(), size)
            stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=rng.choice(["a", "a", *SEGMENT_LIST]))


def test_hash_areas(folder):
    stim = Stim("hash_areas", 141)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    rng = stim.rng
    vxlan, geneve_graph, qinq = hash_area_graphs(rng)

    def inner_l4():
        return ipv4(rng) / (tcp(rng, []) if rng.randrange(2) else udp(rng))

    epoch = setup(stim, loader, vxlan)
    area_traffic(stim, vxlan, epoch, [
        ("outer tcp and udp, depth 0", lambda: ether(rng) / inner_l4(), 64),
        ("vxlan, inner l4 at depth 1", lambda: ether(rng) / vxlan_layers(rng, inner_l4()), 128),
        ("vxlan in vxlan, inner l4 at depth 2",
         lambda: ether(rng) / vxlan_layers(rng, ipv4(rng) / udp(rng, 4789) / VXLAN(vni=5) / ether(rng) / inner_l4()),
         200),
        ("third vxlan over the limit", lambda: ether(rng) / vxlan_layers(rng, vxlan_layers(rng, vxlan_layers(
            rng, inner_l4()))), 300),
        ("inner frame without ip, ether at depth 1",
         lambda: ether(rng) / vxlan_layers(rng, ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng))), 128),
        ("innermost frame without ip, ether at depth 2",
         lambda: ether(rng) / vxlan_layers(rng, vxlan_layers(rng, ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng)))),
         200),
        ("vxlan flags fail the condition, outer udp chooses", lambda: ether(rng) / vxlan_layers(rng, inner_l4(), 0),
         128),
        ("inner icmp, inner ipv4 chooses", lambda: ether(rng) / vxlan_layers(rng, ipv4(rng) / ICMP()), 128),
        ("window end inside the innermost tcp, inner ipv4 at depth 2 chooses",
         lambda: ether(rng) / ipv4(rng, option_words=10) / udp(rng, 4789) / VXLAN(vni=3) / ether(rng)
         / vxlan_layers(rng, ipv4(rng, option_words=10) / tcp(rng, TCP_OPTION_SETS[7])), 400),
    ])

    epoch = setup(stim, loader, geneve_graph)
    area_traffic(stim, geneve_graph, epoch, [
        ("geneve, inner ether", lambda: ether(rng) / geneve_layers(rng, 0x6558, ether(rng) / inner_l4()), 160),
        ("geneve, inner ipv4 and ipv6",
         lambda: ether(rng) / geneve_layers(rng, 0x800, inner_l4()), 160),
        ("geneve, inner ipv6", lambda: ether(rng) / geneve_layers(rng, 0x86DD, ipv6(rng) / tcp(rng, [])), 160),
        ("geneve in geneve, depth 2",
         lambda: ether(rng) / geneve_layers(rng, 0x800, geneve_layers(rng, 0x800, inner_l4(), []), []), 200),
        ("geneve with an unknown protocol chooses itself",
         lambda: ether(rng) / geneve_layers(rng, 0x1234, payload(rng, 20)), 128),
        ("outer only", lambda: ether(rng) / ipv6(rng) / udp(rng), 64),
    ])
    stim.comment("a malformed geneve option ends the walk at geneve after the inner nodes named profiles")
    for _ in range(3):
        # one two-word option whose length claims five data words
        region = rng.randrange(65536).to_bytes(2, "big") + bytes([0x01, 5]) + payload(rng, 4).load
        data = pad_to(rng, ether(rng) / ipv4(rng) / udp(rng, 6081) / geneve_raw(rng, 0x800, region) / inner_l4(), 128)
        result = rpe_model.run_packet(geneve_graph, data, 0, epoch=epoch)
        assert result.exception == rpe_model.TLV_LENGTH and len(result.trace) == 4, result.exception
        assert status_hash(result)[1] == 7, status_hash(result)
        stim.packet(data, [(geneve_graph, epoch)], seg=rng.choice(["a", *SEGMENT_LIST]))

    epoch = setup(stim, loader, qinq)
    area_traffic(stim, qinq, epoch, [
        ("s-tag and c-tag, ipv4", lambda: ether(rng, 0x88A8) / Dot1AD(vlan=rng.randrange(4096), type=0x8100)
         / Dot1Q(vlan=rng.randrange(4096)) / inner_l4(), 64),
        ("c-tag, ipv6", lambda: ether(rng, 0x8100) / Dot1Q(vlan=rng.randrange(4096)) / ipv6(rng) / udp(rng), 96),
        ("s-tag without ip", lambda: ether(rng, 0x88A8) / Dot1AD(vlan=rng.randrange(4096), type=0x88CC)
         / payload(rng, 30), 64),
        ("three tags over the counter limit", lambda: ether(rng, 0x88A8) / Dot1AD(vlan=1, type=0x8100)
         / Dot1Q(vlan=2, type=0x8100) / Dot1Q(vlan=3) / inner_l4(), 64),
        ("untagged", lambda: ether(rng) / inner_l4(), 64),
    ])
    stim.drain()
    return stim.save(folder)


def test_hash_tunnel(folder):
    stim = Stim("hash_tunnel", 142)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = cpl.case("hash_tunnel")
    epoch = setup(stim, loader, graph)
    rng = stim.rng

    def arp():
        return ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng))

    def inner_l4():
        return ipv4(rng) / (tcp(rng, []) if rng.randrange(2) else udp(rng))

    def outer(ports_first=False):
        return ether(rng) / ipv4(rng, option_words=10 if ports_first else 0)

    flags = (1, 1, 1)
    stops = [
        ("vxlan with an inner frame that is not ip", 0, "a", 0,
         lambda: outer() / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / arp(), 128),
        ("gre carrying erspan", 0, "a", 0,
         lambda: outer() / gre(rng, 0, 1, 0, 0x88BE) / payload(rng, 40), 128),
        ("geneve with an unknown protocol", 0, "a", 0,
         lambda: outer() / udp(rng, 6081) / geneve(rng, 0x1234, []) / payload(rng, 40), 128),
        ("vxlan cut by the head gap in the inner ipv4", 0, LAST_SEGMENT, 16,
         lambda: outer(True) / udp(rng, 4789) / VXLAN(vni=7) / ether(rng) / ipv4(rng, option_words=10) / tcp(rng),
         600),
        ("gre cut by the head gap in the inner ipv4", 0, LAST_SEGMENT, 16,
         lambda: outer(True) / gre(rng, *flags, proto=0x800) / ipv4(rng, option_words=10) / udp(rng), 600),
        ("geneve cut by the head gap in the inner ipv4", 0, LAST_SEGMENT, 16,
         lambda: outer(True) / udp(rng, 6081) / geneve(rng, 0x6558, geneve_options(rng, 1)) / ether(rng)
         / ipv4(rng, option_words=10) / tcp(rng), 600),
        ("vxlan without an end, closed by the next start inside the inner ipv4", 0, "a", "open",
         lambda: outer(True) / udp(rng, 4789) / VXLAN(vni=5) / ether(rng) / ipv4(rng, option_words=10) / tcp(rng),
         128),
        ("header limit at the inner ether", 8, "a", 0,
         lambda: outer() / udp(rng, 4789) / VXLAN(vni=9) / ether(rng) / inner_l4(), 128),
        ("header limit at vxlan", 9, "a", 0,
         lambda: ether(rng, 0x8100) / Dot1Q(vlan=3) / ipv4(rng) / udp(rng, 4789) / VXLAN(vni=9) / ether(rng)
         / inner_l4(), 128),
        ("header limit at gre", 10, "a", 0,
         lambda: ether(rng, 0x8100) / Dot1Q(vlan=3, type=0x8100) / Dot1Q(vlan=4) / ipv4(rng)
         / gre(rng, 0, 0, 0, 0x800) / inner_l4(), 128),
        ("counter limit at the inner ether of vxlan", 12, "a", 0,
         lambda: outer() / udp(rng, 4789) / VXLAN(vni=11) / ether(rng) / inner_l4(), 128),
        ("counter limit at the inner ether of gre", 13, "a", 0,
         lambda: outer() / gre(rng, 0, 1, 1, 0x6558) / ether(rng) / inner_l4(), 128),
    ]
    for title, port, seg, hold, build, size in stops:
        stim.comment(f"{title}, the outer fields hashed")
        open_end = hold == "open"
        hold = 0 if open_end else hold
        for _ in range(3):
            data = pad_to(rng, build(), size)[:size]
            result = rpe_model.run_packet(graph, data, port, seg=model_segment(seg), hold=hold, epoch=epoch,
                                          open_end=open_end)
            choice = hash_choice(graph, result)
            final_depth = result.status >> 15 & 3
            assert choice is not None and choice[1] == 0 and final_depth >= 1, f"{title}: {choice}, {final_depth}"
            assert result.exception not in (rpe_model.NONE, rpe_model.NO_ROOT), title
            # the frame of the final depth would give another hash, so the test tells the two apart
            frame = result.md[32 * (final_depth + 1):32 * (final_depth + 2)]
            wrong = rss_hash(choice[0].key, b"".join(frame[item.offset:item.offset + item.length]
                                                     for item in choice[0].fields if item.area == HASH_AREA_CURRENT))
            assert wrong != status_hash(result)[2], f"{title}: hash does not depend on the frame read"
            stim.packet(data, [(graph, epoch)], port=port, seg=seg, hold=hold, open_end=open_end)
            stim.packet(pad_to(rng, outer() / udp(rng), 64), [(graph, epoch)], port=rng.randrange(8))

    stim.comment("whole tunnel walks, the inner nodes choose")
    for _ in range(4):
        for build in (lambda: outer() / udp(rng, 4789) / VXLAN(vni=1) / ether(rng) / inner_l4(),
                      lambda: outer() / gre(rng, 1, 0, 1, 0x86DD) / ipv6(rng) / tcp(rng, []),
                      lambda: outer() / udp(rng, 6081) / geneve(rng, 0x800, []) / inner_l4()):
            data = pad_to(rng, build(), 128)
            result = rpe_model.run_packet(graph, data, 0, epoch=epoch)
            assert hash_choice(graph, result)[1] == 1
            stim.packet(data, [(graph, epoch)], port=rng.randrange(8), seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    return stim.save(folder)


def commit_hash_graphs(rng):
    keys = [random_key(rng) for _ in range(4)]
    first = with_hashes("five_tuple", "five_tuple_hash_a", {
        "ports_node": hash_spec(keys[0], [("base", 4, 8), ("base", 12, 4)], 0)})
    second = with_hashes("five_tuple", "five_tuple_hash_b", {
        "ports_node": hash_spec(keys[1], [("base", 12, 4), ("base", 4, 8), ("base", 2, 2)], 1),
        "ipv4_node": hash_spec(keys[2], [("base", 4, 8)], 2)})
    third = with_hashes("five_tuple", "five_tuple_hash_c", {
        "ipv4_node": hash_spec(keys[3], [("base", 8, 4), ("base", 4, 4)], 0)})
    return first, second, third


def test_hash_commit(folder):
    stim = Stim("hash_commit", 143)
    stim.knobs()
    loader = Loader()
    rng = stim.rng
    first, second, third = commit_hash_graphs(rng)

    def traffic(count):
        for _ in range(count):
            if rng.randrange(5) == 0:
                yield pad_to(rng, ether(rng) / ipv4(rng) / ICMP(), 64)
            else:
                yield five_tuple_packet(rng, rng.choice([64, 64, 100, 200]))

    epoch = setup(stim, loader, first)
    stim.ops(loader.readback(TBL_HASH, 0, 0))
    stim.comment("first graph only")
    for data in traffic(20):
        stim.packet(data, [(first, epoch)])
    stim.comment("second graph, other key and fields, loaded into the idle epoch under traffic")
    for data in traffic(30):
        stim.packet(data, [(first, epoch)])
    stim.ops(loader.load(second))
    stim.drain()
    stim.ops(loader.readback(TBL_HASH, 0, 1))
    stim.ops(loader.readback(TBL_HASH, 0, 2))

    graphs = {epoch: first, 1 - epoch: second}
    for round_index in range(8):
        if round_index == 3:
            stim.comment("third graph rewrites profile 0 in the idle epoch")
            stim.ops(loader.load(third))
            stim.drain()
            stim.ops(loader.readback(TBL_HASH, 0, 0))
            graphs[loader.idle] = third
        stim.comment(f"commit round {round_index}")
        stim.knobs(idle_pct=[0, 10, 0, 30][round_index % 4], bp_pct=[0, 0, 10, 5][round_index % 4])
        for data in traffic(40):
            stim.packet(data, [(graphs[0], 0), (graphs[1], 1)], port=rng.randrange(16))
        stim.ops(loader.commit())
        stim.drain()
        stim.wait(10)
        stim.read(REG_EPOCH, loader.active, 3)
    stim.knobs()
    stim.comment("after the last commit")
    for data in traffic(20):
        stim.packet(data, [(graphs[loader.active], loader.active)])
    stim.drain()
    return stim.save(folder)


def rss_candidates(rng):
    return [
        ether(rng) / ipv4(rng) / tcp(rng, []),
        ether(rng) / ipv4(rng) / udp(rng),
        ether(rng) / ipv4(rng) / ICMP(),
        ether(rng) / ipv6(rng) / tcp(rng, []),
        ether(rng) / ipv6(rng) / udp(rng),
        ether(rng) / ARP(psrc=ipv4_addr(rng), pdst=ipv4_addr(rng)),
    ]


def rss_packets(stim, graph, epoch, faults, meets, count, seg="a"):
    """Queues count packets over hash_rss whose walk reports (or not) a parity error, as the model says."""
    rng = stim.rng
    sent = 0
    for _ in range(100):
        for pkt in rss_candidates(rng):
            data = pad_to(rng, pkt, 64)
            port = rng.randrange(16)
            result = rpe_model.run_packet(graph, data, port, epoch=epoch, faults=faults)
            if (result.par is not None) != meets:
                continue
            stim.packet(data, [(graph, epoch)], port=port, seg=seg if sent == 0 else "a", faults=faults)
            sent += 1
            if sent == count:
                return
    raise AssertionError(f"{graph.name}: no packet {'meets' if meets else 'misses'} a bad entry")


def rss_parity_graph(first):
    """hash_rss without the icmp profile, its four profiles at first to first + 3."""
    source = copy.deepcopy(cpl.case("hash_rss").source)
    for node in source["parse-nodes"]:
        if node["name"] == "icmp":
            del node["hash"]
        elif "hash" in node:
            node["hash"]["index"] += first
    return cpl.load_graph(source, f"hash_rss_from_{first}")


def test_hash_parity(folder):
    stim = Stim("hash_parity", 144)
    stim.knobs(idle_pct=5)
    loader = Loader()
    # profile indices are fixed by the graph, so the two epochs take turns with two copies of it
    graphs = [rss_parity_graph(0), rss_parity_graph(4)]
    par_reset(stim)
    par_write(stim, counters.REG_IRQ_ENABLE, 1)
    setup(stim, loader, graphs[0])
    cases = [
        ("ipv4 hash profile alone", ["ipv4"]),
        ("ipv4 hash profile and the ipv4 to tcp action at stage 1", ["ipv4", ("match", 1, "ipv4", 0)]),
        # every member entry of stage 0 takes part in the lookup of every walk
        ("ipv4 hash profile and the ether to ipv4 action at stage 0", ["ipv4", ("match", 0, "ether", 0)]),
        ("tcp6 hash profile at stage 2", ["tcp6"]),
    ]
    for number, (title, roles) in enumerate(cases):
        graph = graphs[(number + 1) % 2]
        roles = [("profile", graph.nodes[role].hash) if isinstance(role, str) else role for role in roles]
        stim.comment(f"bad parity in the {title}")
        stim.ops(loader.load(graph))
        for role in roles:
            key = loader.locate(role)
            stim.ops(loader.write_bad(*key))
            stim.ops(loader.readback(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        epoch = loader.active
        faults = counters.parity_faults(loader, epoch)
        every = bool(faults.stage_failed(0))
        par_reset(stim)
        par_check(stim)
        if not every:
            stim.comment("walks that meet no bad entry")
            rss_packets(stim, graph, epoch, faults, False, 4)
            par_check(stim)
        stim.comment("one report per walk")
        rss_packets(stim, graph, epoch, faults, True, 1)
        if not every:
            rss_packets(stim, graph, epoch, faults, False, 2)
        par_check(stim)
        rss_packets(stim, graph, epoch, faults, True, 3)
        par_check(stim)
        stim.comment("two lanes report in one cycle")
        stim.knobs(idle_pct=0)
        rss_packets(stim, graph, epoch, faults, True, 2, seg=0)
        stim.knobs(idle_pct=5)
        par_check(stim)

    stim.comment("clean tables, no further reports")
    setup(stim, loader, graphs[(len(cases) + 1) % 2])
    epoch = setup(stim, loader, graph)
    faults = counters.parity_faults(loader, epoch)
    assert not (faults.root or faults.matches or faults.profiles)
    par_reset(stim)
    rss_packets(stim, graph, epoch, faults, False, 12)
    par_check(stim)
    return stim.save(folder)


HASH_AREA_CODES = {"base": 0, "frame0": 1, "frame1": 2, "frame2": 3, "current": 4}


def hash_image_of(key, fields):
    """Hash profile image from the interface tables: key byte b in bits 371-8b to 364-8b, field f at 13f."""
    image = 0
    for index, byte in enumerate(key):
        image |= byte << (364 - 8 * index)
    for index, (enable, area, offset, length) in enumerate(fields):
        image |= (enable << 12 | area << 9 | offset << 4 | (length - 1)) << (13 * index)
    return image


def breaks_hash_limit(fields):
    enabled = [item for item in fields if item[0]]
    return (sum(length for _, _, _, length in enabled) > 36
            or any(area > 4 or offset + length > 32 for _, area, offset, length in enabled))


def hash_write(stim, loader, index, key, fields, command=CMD_WRITE):
    """A table write of a hash profile image, refused with SLVERR when it breaks a limit or the entry is active."""
    image = hash_image_of(key, fields)
    assert breaks_hash_limit(fields) == hash_limit_broken(image), f"model limit check of {fields}"
    entry = loader.entries[(TBL_HASH, 0, index)]
    refused = breaks_hash_limit(fields) or bool(entry.member[loader.active])
    loader.ops = []
    loader.stage_image(image)
    loader.write_reg(REG_TBL_CMD, table_command(command, TBL_HASH, 0, index), 2 if refused else 0)
    stim.ops(loader.ops)
    if not refused:
        entry.image = image
        entry.bad = command == CMD_WRITE_BAD
    stim.ops(loader.readback(TBL_HASH, 0, index))


def test_hash_config(folder):
    stim = Stim("hash_config", 145)
    stim.knobs(idle_pct=10)
    loader = Loader()
    rng = stim.rng
    source = copy.deepcopy(cpl.case("hash_rss").source)
    for node in source["parse-nodes"]:
        if node["name"] in ("ipv6", "tcp4"):
            node["hash"]["unloaded"] = True
    graph = cpl.load_graph(source, "hash_rss_unloaded")
    epoch = setup(stim, loader, graph)

    stim.comment("profiles of ipv6 and tcp4 are not members: CONFIG at their nodes")
    for _ in range(6):
        for pkt in rss_candidates(rng):
            data = pad_to(rng, pkt, rng.choice([64, 64, 200]))
            stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=rng.choice(["a", *SEGMENT_LIST]))
    assert stim.counts.get(rpe_model.CONFIG, 0) >= 12
    stim.drain()

    stim.comment("table writes of profile 6, which no epoch holds, against the limits")
    key = random_key(rng)
    base, frame0, frame1, frame2, current = range(5)
    writes = [
        ("36 bytes, fields ending at 32", [(1, base, 0, 16), (1, frame0, 16, 16), (1, current, 28, 4)]),
        ("37 bytes", [(1, base, 0, 16), (1, frame0, 0, 16), (1, frame1, 0, 5)]),
        ("37 bytes, bad parity", [(1, base, 0, 16), (1, frame0, 0, 16), (1, frame1, 0, 5)], CMD_WRITE_BAD),
        ("area 5", [(1, 5, 0, 4)]),
        ("area 6 after a good field", [(1, base, 0, 4), (1, 6, 0, 4)]),
        ("area 7", [(1, base, 0, 4), (1, frame2, 0, 4), (1, 7, 8, 2)]),
        ("area 7, bad parity", [(1, frame0, 0, 4), (1, 7, 0, 4)], CMD_WRITE_BAD),
        ("offset 17 and 16 bytes", [(1, base, 17, 16)]),
        ("offset 31 and 2 bytes", [(1, frame1, 0, 4), (1, frame2, 31, 2)]),
        ("offset 31 and 1 byte", [(1, frame2, 31, 1), (1, current, 0, 16)]),
        ("fields not enabled are not checked",
         [(1, base, 0, 16), (0, 7, 31, 16), (1, frame1, 0, 16), (1, current, 0, 4)]),
        ("no field", []),
        ("offset 20 and 13 bytes, bad parity", [(1, current, 20, 13)], CMD_WRITE_BAD),
        ("16 bytes at each of three areas", [(1, base, 0, 16), (1, frame0, 0, 16), (1, frame1, 0, 16)]),
    ]
    for title, fields, *command in writes:
        stim.comment(title)
        hash_write(stim, loader, 6, key, fields, *command)
        key = random_key(rng)

    stim.comment("profile 0 is held by the active epoch")
    hash_write(stim, loader, 0, key, [(1, base, 0, 8)])
    hash_write(stim, loader, 0, key, [(1, 5, 0, 8)])

    stim.comment("traffic is unchanged")
    for _ in range(2):
        for pkt in rss_candidates(rng):
            stim.packet(pad_to(rng, pkt, 64), [(graph, epoch)], port=rng.randrange(16))
    stim.drain()

    stim.comment("the ipv6 profile, still no member, written with bad parity: PARITY instead of CONFIG")
    par_reset(stim)
    prof = graph.nodes["ipv6"].hash
    index = graph.hash_profiles()[prof]
    fields = [(1, item.area, item.offset, item.length) for item in prof.fields]
    hash_write(stim, loader, index, prof.key, fields, CMD_WRITE_BAD)
    # the loader lists bad entries of the epoch only, and a walk checks every profile it names
    faults = counters.parity_faults(loader, epoch)
    faults.profiles.add(prof)
    faults.profile_index[prof] = index
    for _ in range(2):
        for pkt in rss_candidates(rng):
            stim.packet(pad_to(rng, pkt, 64), [(graph, epoch)], port=rng.randrange(16), faults=faults)
    par_check(stim)

    stim.comment("ipv4 names profile 6, whose disabled fields hold area codes 5 and 7")
    source = copy.deepcopy(cpl.case("hash_rss").source)
    ipv4 = next(node for node in source["parse-nodes"] if node["name"] == "ipv4")
    ipv4["hash"] = hash_spec(key, [("base", 0, 8), ("current", 0, 5)], 6)
    graph = cpl.load_graph(source, "hash_rss_disabled_areas")
    stim.ops(loader.load(graph))
    hash_write(stim, loader, 6, key, [(0, 5, 0, 16), (1, base, 0, 8), (0, 7, 16, 16), (1, current, 0, 5)])
    stim.ops(loader.commit())
    stim.wait(8)
    epoch = loader.active
    chosen = 0
    for _ in range(4):
        for pkt in rss_candidates(rng):
            data = pad_to(rng, pkt, rng.choice([64, 200]))
            choice = hash_choice(graph, rpe_model.run_packet(graph, data, 0, epoch=epoch))
            chosen += choice is not None and choice[0] is graph.nodes["ipv4"].hash
            stim.packet(data, [(graph, epoch)], port=rng.randrange(16), seg=rng.choice(["a", *SEGMENT_LIST]))
    assert chosen >= 4, chosen
    stim.drain()
    return stim.save(folder)


# second pass

# L2 as the specification builds it from the head, wait, shift, lane and egress terms
PASS_HEAD = rpe_config.LAT_HEAD + rpe_config.STAGES * rpe_config.LAT_STAGE
PASS_LANE = (rpe_config.STAGES * rpe_config.LAT_STAGE + rpe_config.LAT_TLV + rpe_config.LAT_ASSEMBLE
             + rpe_config.LAT_HASH)
PASS_WAIT = max(0, 2 * rpe_model.HOLD_WAIT + 1 - PASS_HEAD)
LATENCY2 = PASS_HEAD + PASS_WAIT + 2 + PASS_LANE + rpe_config.LAT_EGRESS
PASS_EMPTY = 1 | LATENCY2 << 8


def pass_on(stim):
    stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)
    stim.pass_mode(True)
    stim.read(REG_PASS_CTRL, 1, 1)
    stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)


def resumed(result):
    return bool(getattr(result, "resumed", False))


def resume_point(result):
    return getattr(result, "resume_stage", 0), getattr(result, "resume_cursor", 0)


def dissectable_options(rng, size):
    """IPv6 options filling size bytes that scapy and tshark dissect without a malformed option."""
    out = bytearray()
    while len(out) < size:
        room = size - len(out)
        kind = rng.randrange(5)
        if room == 1 or kind == 0:
            out.append(0)
        elif kind == 1 or room < 4:
            data = bytes(min(rng.randrange(0, 6), room - 2))
            out += bytes([1, len(data)]) + data
        elif kind == 2:
            out += bytes([5, 2]) + rng.randrange(65536).to_bytes(2, "big")
        else:
            data = bytes(rng.randrange(256) for _ in range(min(rng.choice([0, 2, 6, 10, 30]), room - 2)))
            out += bytes([rng.choice([0x1E, 0x3F, 0x33]), len(data)]) + data
    return bytes(out)


def ext_raw(rng, size, nh, kind="hbh"):
    """IPv6 hop-by-hop or destination options header of size bytes with random well-formed options."""
    assert size % 8 == 0 and 8 <= size <= 2048
    region = dissectable_options(rng, size - 2)
    return hbh_raw(region, nh) if kind == "hbh" else dst_raw(region, nh)


def routing(rng, nh, left=None):
    addresses = [ipv6_addr(rng) for _ in range(rng.randrange(1, 4))]
    return IPv6ExtHdrRouting(nh=nh, addresses=addresses, segleft=len(addresses) if left is None else left)


def dissect_pass(title, graph, items, folder):
    """Header offsets of scapy and tshark against the model's passing nodes, and tshark's checksum verdicts.

    Only whole packets of real protocols are given. The rules of dissect_check decide which verdicts tshark judges.
    """
    import dissect_check
    packets = [data for data, _ in items]
    with tempfile.TemporaryDirectory(dir=folder) as work:
        dissected = dissect_check.tshark_packets(packets, work)
        verdicts = dissect_check.tshark_checksums(packets, work)
    offsets = compared = 0
    for number, ((data, result), tshark_layers, tshark) in enumerate(zip(items, dissected, verdicts)):
        model = [(dissect_check.node_kind(step.node), step.cursor) for step in result.trace if step.passed]
        scapy = [(kind, offset) for kind, offset, _ in dissect_check.scapy_layers(data)]
        found_tshark = [(kind, offset) for kind, offset, _ in tshark_layers]
        for source, layers in (("scapy", scapy), ("tshark", found_tshark)):
            for index, (kind, offset) in enumerate(model):
                if index >= len(layers) or not dissect_check.same_kind(kind, layers[index][0]) \
                        or layers[index][1] != offset:
                    found = layers[index] if index < len(layers) else None
                    raise AssertionError(f"{title} packet {number}: {source} header {index} is {found}, "
                                         f"model {kind} at {offset}")
                offsets += 1
        checks = [("ipv4", check.result) for check in result.ip4]
        checks += [(check.kind, check.result) for check in result.l4]
        seen = {}
        for kind, verdict in checks:
            index = seen.get(kind, 0)
            seen[kind] = index + 1
            if index >= len(tshark[kind]):
                continue
            other = dissect_check.TSHARK_VERDICTS.get(tshark[kind][index])
            if verdict == rpe_model.CSUM_UNVERIFIED and other != verdict:
                continue
            if other != verdict:
                raise AssertionError(f"{title} packet {number}: {kind} check {index} is {verdict} in the model, "
                                     f"tshark status {tshark[kind][index]}")
            compared += 1
    print(f"{title}: {offsets} header offsets and {compared} checksum verdicts agree with scapy and tshark")
    return offsets, compared


class PassRun:
    """Packets of one test in the second pass mode, with their results for the dissection check."""

    def __init__(self, stim, graph, epoch):
        self.stim = stim
        self.graph = graph
        self.epoch = epoch
        self.items = []
        self.results = []

    def send(self, data, dissect=True, port=0, seg="a", **kw):
        data = bytes(data)
        mode = {"second_pass": True} if self.stim.mode else {}
        model_kw = {key: kw[key] for key in ("err", "hold", "faults", "open_end", "hold_beat") if key in kw}
        result = rpe_model.run_packet(self.graph, data, port, seg=model_segment(seg), epoch=self.epoch,
                                      **model_kw, **mode)
        self.stim.packet(data, [(self.graph, self.epoch)], port=port, seg=seg, **kw)
        self.results.append(result)
        if dissect and not result.trunc:
            self.items.append((data, result))
        return result

    def resumed_count(self):
        return sum(resumed(result) for result in self.results)


def test_pass_ipv6_ext(folder):
    stim = Stim("pass_ipv6_ext", 150)
    stim.knobs(idle_pct=10, bp_pct=5)
    loader = Loader()
    graph = cpl.case("random")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)
    chains = [["dst"], ["rt"], ["dst", "rt"], ["rt", "dst"], ["big_dst"], ["dst", "dst"], []]
    for index in range(280):
        chain = chains[index % len(chains)]
        l4 = tcp(rng) if rng.randrange(2) else udp(rng)
        headers = [("hbh", rng.randrange(13, 32) * 8)]
        for kind in chain:
            if kind == "big_dst":
                headers.append(("dst", rng.randrange(13, 32) * 8))
            elif kind == "dst":
                headers.append(("dst", rng.choice([8, 16, 24, 48, 64])))
            else:
                headers.append(("rt", 0))
        codes = {"hbh": 0, "dst": 60, "rt": 43}
        pkt = ether(rng) / ipv6(rng, nh=0)
        for position, (kind, size) in enumerate(headers):
            nh = codes[headers[position + 1][0]] if position + 1 < len(headers) else (6 if isinstance(l4, TCP) else 17)
            pkt = pkt / (routing(rng, nh) if kind == "rt" else ext_raw(rng, size, nh, kind))
        pkt = pkt / l4
        size = len(pkt) + rng.choice([0, 0, 20, 200, 1200])
        run.send(pad_to(rng, pkt, size), seg=rng.choice(["a", "a", *SEGMENT_LIST]), port=rng.randrange(12))
    stim.comment("pad1 and padn beside an empty option at the end of a region in the second window")
    for size in range(144, 264, 8):
        options = [Pad1(), PadN(optdata=b"\x00"), HBHOptUnknown(otype=5, optdata=b"")]
        dst = IPv6ExtHdrDestOpt(nh=17, options=options)
        pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, size, 60) / dst / udp(rng)
        run.send(pad_to(rng, pkt, len(pkt) + 16))
    stim.drain()
    stim.check_stats()
    assert run.resumed_count() >= len(run.results) // 2, run.resumed_count()
    assert any(resumed(r) and r.exception == rpe_model.NONE for r in run.results)
    dissect_pass("pass_ipv6_ext", graph, run.items, folder)
    return stim.save(folder)


def bound_chain(lead, body, tail_type):
    """Ethernet, a blob ending at lead and a blob of body bytes starting there, followed by tail_type."""
    chain = bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02", type=0x88B5))
    first = blob(1, lead - 14, 0x11) if lead > 14 else b""
    return chain + first + blob(tail_type, body, 0x22)


def test_pass_bounds(folder):
    stim = Stim("pass_bounds", 151)
    stim.knobs(idle_pct=5)
    loader = Loader()
    graph = cpl.case("bounds")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)

    def send(head, total, expect_cursor=None, seg=None):
        data = (head + bytes((i * 13 + 5) & 0xFF for i in range(max(total - len(head), 0))))[:total]
        for place in ((seg,) if seg is not None else ("a", 1)):
            result = run.send(data, dissect=False, seg=place, port=rng.randrange(16))
            if expect_cursor is not None:
                assert resumed(result) and resume_point(result)[1] == expect_cursor, \
                    f"cursor {expect_cursor}, total {total}: resume {resume_point(result)}"
        return data

    for c in range(200, 257):
        stim.comment(f"a blob crossing byte 256 from cursor {c}")
        for body in sorted({max(4, 257 - c), max(4, 300 - c), 120, 255}):
            for tail in (4, 3, 2):
                send(bound_chain(c, body, tail) + far(20), 1000, expect_cursor=c, seg=rng.choice(["a", *SEGMENT_LIST]))
        stim.comment(f"headers ending at c + 256 and c + 257 of cursor {c}")
        for body in (256, 257):
            send(bound_chain(c, body, 4) + b"\x99", 1000, expect_cursor=c, seg=rng.choice(["a", *SEGMENT_LIST]))
            for total in (c + body - 1, c + body, c + body + 1, c + 256, c + 257):
                send(bound_chain(c, body, 4) + b"\x99", total, seg=rng.choice(["a", *SEGMENT_LIST]))

    stim.comment("a blob ending at 256 followed by one the second pass parses, and one ending at 257")
    for total in (300, 400, 1000):
        send(bound_chain(14, 242, 3) + bytes(8), total, expect_cursor=256)
        send(bound_chain(14, 242, 4) + b"\x99", total, expect_cursor=256)
        send(bound_chain(14, 243, 4) + b"\x99", total, expect_cursor=14)
        send(bound_chain(100, 156, 1) + blob(4, 200, 0x33) + b"\x99", total, expect_cursor=256)
    stim.comment("a later node of the second pass ending at c + 256 and c + 257, the packet held whole or longer")
    for c in (200, 229, 243, 256):
        first = 257 - c + 20
        for end in (256, 257):
            head = bound_chain(c, first, 1) + blob(4, end - first, 0x44)
            for total in (c + 255, c + 256, c + 257, 1200):
                send(head + b"\x99", total, seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    stim.check_stats()
    exceptions = {r.exception for r in run.results if resumed(r)}
    for code in (rpe_model.NONE, rpe_model.LENGTH, rpe_model.TRUNCATED):
        assert code in exceptions, f"no resumed walk ends with {rpe_model.EXCEPTION_NAMES[code]}"
    return stim.save(folder)


def tunnel_hash_graph(rng):
    keys = [random_key(rng) for _ in range(3)]
    address = hash_spec(keys[0], [("current", 0, 8)], 0)
    ports = hash_spec(keys[1], [("current", 0, 8), ("current", 8, 4), ("base", 6, 2)], 1)
    return with_hashes("random", "random_tunnel_hash", {
        "ipv4": address, "ipv6": address, "tcp": ports, "udp": ports,
        "vxlan": hash_spec(keys[2], [("base", 12, 3), ("frame0", 0, 8)], 2),
    })


def test_pass_tunnels(folder):
    stim = Stim("pass_tunnels", 152)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    rng = stim.rng
    graph = tunnel_hash_graph(random.Random(1520))
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    run = PassRun(stim, graph, epoch)

    def inner():
        return (ipv4(rng) if rng.randrange(2) else ipv6(rng)) / (tcp(rng) if rng.randrange(2) else udp(rng))

    def big_hbh(nh=17):
        return ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(18, 32) * 8, nh)

    def gre_chain():
        words = [rng.choice([5, 8, 10, 15]) for _ in range(3)]
        flags = [[rng.randrange(2) for _ in range(3)] for _ in range(2)]
        l4 = tcp(rng, TCP_OPTION_SETS[rng.choice([0, 4, 6, 7])]) if rng.randrange(2) else udp(rng)
        return (ether(rng) / ipv4(rng, option_words=words[0]) / gre(rng, *flags[0], proto=0x800)
                / ipv4(rng, option_words=words[1]) / gre(rng, *flags[1], proto=0x800)
                / ipv4(rng, option_words=words[2]) / l4)

    builds = [
        ("gre, then ipv6 and a long hop-by-hop header",
         lambda: (ether(rng) / ipv4(rng, option_words=rng.choice([0, 5, 10])) / gre(rng, 1, 1, 1)
                  / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(14, 32) * 8, 6) / tcp(rng))),
        ("two gre levels with long ipv4 headers", gre_chain),
        ("vxlan behind a long hop-by-hop header",
         lambda: big_hbh() / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / inner()),
        ("geneve behind a long hop-by-hop header",
         lambda: big_hbh() / udp(rng, 6081) / geneve(rng, 0x6558, geneve_options(rng, 2)) / ether(rng) / inner()),
        ("geneve with long options crossing the window",
         lambda: (ether(rng) / ipv4(rng) / udp(rng, 6081)
                  / geneve_raw(rng, 0x6558, geneve_option_bytes(rng, rng.randrange(40, 64))) / ether(rng)
                  / inner())),
        ("vxlan in vxlan behind a hop-by-hop header",
         lambda: (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(6, 20) * 8, 17) / udp(rng, 4789)
                  / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv4(rng, option_words=rng.choice([0, 10]))
                  / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / inner())),
    ]
    for round_index in range(40):
        for title, build in builds:
            if round_index == 0:
                stim.comment(title)
            pkt = build()
            size = len(bytes(pkt)) + rng.choice([0, 0, 30, 400])
            run.send(pad_to(rng, pkt, size), seg=rng.choice(["a", "a", *SEGMENT_LIST]), port=rng.randrange(12))
    stim.drain()
    stim.check_stats()
    assert run.resumed_count() >= len(run.results) * 3 // 4, run.resumed_count()
    deep_choices = 0
    for result in run.results:
        for step in reversed(result.trace):
            if step.passed and graph.nodes[step.node].hash is not None:
                deep_choices += bool(getattr(step, "second", False)) and step.depth > 0
                break
    assert deep_choices >= 40, f"{deep_choices} hashes chosen by an inner node of the second pass"
    dissect_pass("pass_tunnels", graph, run.items, folder)
    return stim.save(folder)


def l4_checksum(data, ip_at, a, proto):
    """Frame with the TCP or UDP checksum at a computed over the pseudo-header of the IP header at ip_at.

    scapy leaves it zero when a raw extension header lies between the two.
    """
    data = bytearray(data)
    field = a + (16 if proto == 6 else 6)
    data[field:field + 2] = bytes(2)
    if data[ip_at] >> 4 == 6:
        pseudo = data[ip_at + 8:ip_at + 40] + (len(data) - a).to_bytes(4, "big") + bytes([0, 0, 0, proto])
    else:
        pseudo = data[ip_at + 12:ip_at + 20] + bytes([0, proto]) + (len(data) - a).to_bytes(2, "big")
    value = checksum(bytes(pseudo) + bytes(data[a:]))
    data[field:field + 2] = (value or (0xFFFF if proto == 17 else 0)).to_bytes(2, "big")
    return bytes(data)


def first_crossing(layers):
    """Start of the first header that ends past the window, from (start, length) pairs, or None."""
    for start, length in layers:
        if start + length > rpe_model.WINDOW_BYTES:
            return start
    return None


def pass_csum_case(rng, inner4, hbh_size, l4_kind, size, fault, trailer):
    """Frame of IPv6, a hop-by-hop header and TCP or UDP, the L4 over IPv4 in IPv6 when inner4 is set.

    Returns (label, data, l4 code, ipv4 results) with the results the frame is built to carry. fault is None,
    "field" or "deep" (a payload byte near the frame's end). trailer adds bytes past the ip end.
    """
    l4 = tcp(rng, TCP_OPTION_SETS[rng.choice([0, 2, 7])]) if l4_kind == "tcp" else udp(rng)
    hbh = ext_raw(rng, hbh_size, 4 if inner4 else (6 if l4_kind == "tcp" else 17))
    head = ether(rng) / ipv6(rng, nh=0) / hbh
    if inner4:
        head = head / ipv4(rng, option_words=rng.choice([0, 2, 10]))
    head = head / l4
    body = max(size - trailer - len(bytes(head)), 0)
    pkt = head / payload(rng, body)
    a = layer_offset(pkt, type(l4))
    data = l4_checksum(bytes(pkt), layer_offset(pkt, IP) if inner4 else 14, a, 6 if l4_kind == "tcp" else 17)
    layers = [(0, 14), (14, 40), (54, hbh_size)]
    ip4 = []
    if inner4:
        at = layer_offset(pkt, IP)
        layers.append((at, 4 * (data[at] & 0x0F)))
        ip4 = [CS_GOOD]
    layers.append((a, 4 * (data[a + 12] >> 4) if l4_kind == "tcp" else 8))
    c = first_crossing(layers)
    result = CS_GOOD
    if fault == "field":
        data = spoil(data, a + L4_FIELD[type(l4)])
        result = CS_BAD
    elif fault == "deep" and body > 2:
        data = bytearray(data)
        data[len(data) - 1 - rng.randrange(min(body, 40))] ^= 1 << rng.randrange(8)
        data = bytes(data)
        result = CS_BAD
    r = len(data)
    if trailer:
        data += bytes(rng.randrange(256) for _ in range(trailer))
    # rule 3 with the capacity of the window the l4 node is read from
    capacity = rpe_model.WINDOW_BYTES if c is None or a < c else c + rpe_model.WINDOW_BYTES
    n = len(data)
    if not (n == r or r <= n <= capacity):
        result = CS_UNVERIFIED

    # a header that passes the second window ends the walk, so it and the nodes after it check nothing
    if c is not None:
        stop = next((start for start, length in layers if start + length > c + rpe_model.WINDOW_BYTES), None)
        if stop is not None and stop <= a:
            result = CS_NONE
        if stop is not None and inner4 and stop <= layers[3][0]:
            ip4 = []
    label = (f"{'ipv4 in ' if inner4 else ''}ipv6, hop-by-hop {hbh_size}, {l4_kind} at {a}, {n} bytes, "
             f"fault {fault}, trailer {trailer}, handover at {c}")
    return label, data, result, ip4


def pass_icmp_case(rng, hbh_size, option_words, size, body):
    """Frame of IPv6, a hop-by-hop header, IPv4 in IPv4 and ICMPv4 to the frame's end, for an ICMPv4 node
    of the second pass. body sets the ICMPv4 bytes and the result they give.
    """
    head = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, hbh_size, 4)
    for index, words in enumerate(option_words):
        head = head / ipv4(rng, proto=1 if index == len(option_words) - 1 else 4, option_words=words)
    a = len(bytes(head))
    length = max(size - a, 8)
    if body == "zero":
        message, result = bytes(length), CS_BAD
    elif body == "last_byte":
        message, result = bytes(length - 1) + b"\x01", CS_BAD
    elif body == "field_ones":
        # the checksum of an all-zero message, so the words sum to 0xffff, not 0
        message, result = bytes(2) + b"\xff\xff" + bytes(length - 4), CS_GOOD
    elif body == "end_ones":
        message, result = bytes(length - 2) + b"\xff\xff", CS_GOOD
    else:
        message = bytes(ICMP(type=8, id=rng.randrange(65536), seq=rng.randrange(65536)) / payload(rng, length - 8))
        result = CS_GOOD
    data = bytes(head / Raw(message))
    ip4 = [CS_GOOD] * min(len(option_words), 2)
    label = f"ipv4 in ipv6, hop-by-hop {hbh_size}, icmpv4 at {a}, {len(data)} bytes, {body}"
    return label, data, result, ip4


def test_pass_csum(folder):
    stim = Stim("pass_csum", 153)
    loader = Loader()
    graph = cpl.case("csum")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    cases = []
    # the graph's hop-by-hop node leads to tcp and ipv4 only
    for inner4, l4_kind in ((False, "tcp"), (True, "tcp"), (True, "udp")):
        for hbh_size in (176, 184, 192, 200, 208, 216, 248, 256, 400, 1000):
            for size in (0, 300, 400, 530, 1500, 9216):
                fault = rng.choice([None, None, "field", "deep"])
                trailer = rng.choice([0, 0, 0, 6, 100, 300])
                cases.append(pass_csum_case(rng, inner4, hbh_size, l4_kind, size, fault, trailer))
    # ICMPv4 from past byte 256 to the end, where all-zero bytes sum to 0 and must not pass as 0xffff
    icmp_cases = []
    for hbh_size, option_words in ((208, [0]), (224, [0]), (200, [0]), (200, [10]), (200, [10, 10, 0]),
                                   (200, [10, 10, 10, 0]), (192, [5, 10, 10, 5])):
        for size in (400, 530, 700, 1500, 9216):
            for body in ("zero", "last_byte", "field_ones", "end_ones", "checksum"):
                icmp_cases.append(pass_icmp_case(rng, hbh_size, option_words, size, body))
    mode = {"second_pass": True}
    deep = 0
    for label, data, l4, ip4 in cases + icmp_cases:
        result = rpe_model.run_packet(graph, data, epoch=epoch, **mode)
        seen = [check.result for check in result.ip4]
        if (result.l4_code, seen) != (l4, ip4):
            raise AssertionError(f"{label}: the model gives l4 {result.l4_code:x} and ipv4 {seen}, "
                                 f"built for {l4:x} and {ip4}")
        deep += resumed(result)
    assert deep >= len(cases) // 2, deep
    run = PassRun(stim, graph, epoch)
    for round_index, (bp_pct, bp_mode) in enumerate(((20, 0), (30, 1))):
        stim.knobs(rate_gbps=300, bp_pct=bp_pct, bp_mode=bp_mode)
        for label, data, _, _ in cases[round_index::2]:
            stim.comment(label)
            run.send(data, port=rng.randrange(16), seg=rng.choice(["a", *SEGMENT_LIST]))
        # the dissection check has no ICMPv4 node kind, so these frames stay out of it
        for label, data, _, _ in icmp_cases[round_index::2]:
            stim.comment(label)
            run.send(data, dissect=False, port=rng.randrange(16), seg=rng.choice(["a", *SEGMENT_LIST]))
    stim.drain()
    stim.check_stats()
    dissect_pass("pass_csum", graph, run.items, folder)
    return stim.save(folder)


def test_pass_tlv(folder):
    stim = Stim("pass_tlv", 154)
    stim.knobs(idle_pct=10)
    loader = Loader()
    graph = cpl.case("random")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)

    def bad_region(size):
        """Region of size bytes that fails in its walk, with TLV_LIMIT only where 17 pads fit."""
        kinds = ["long", "short"] + (["pads"] if size >= 17 else [])
        kind = rng.choice(kinds)
        if kind == "long":
            return bytes([5, size]) + bytes(size - 2)
        if kind == "short":
            return bytes([5, 0]) + bytes(size - 2)
        return bytes(size)

    for index in range(60):
        if index == 0:
            stim.comment("first-pass region errors before the resuming node")
        region = bad_region(rng.choice([8, 16, 24, 32, 48, 64]) - 2)
        pkt = (ether(rng) / ipv6(rng, nh=0) / hbh_raw(region, 60) / ext_raw(rng, rng.randrange(26, 40) * 8, 6, "dst")
               / tcp(rng))
        result = run.send(pad_to(rng, pkt, len(pkt) + rng.choice([0, 100])), seg=rng.choice(["a", *SEGMENT_LIST]))
        assert not resumed(result) and result.exception in (rpe_model.TLV_LENGTH, rpe_model.TLV_LIMIT), \
            (result.exception, resume_point(result))

        if index == 0:
            stim.comment("regions over both passes, the third and later in slots")
        first = rng.choice([8, 16, 64])
        second = rng.randrange(146 - first, 194 - first) // 8 * 8
        pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, first, 60) / ext_raw(rng, second, 60, "dst")
               / ext_raw(rng, rng.choice([16, 24, 48, 64]), 6, "dst")
               / tcp(rng, TCP_OPTION_SETS[rng.choice([4, 6, 7])]))
        run.send(pad_to(rng, pkt, len(pkt) + rng.choice([0, 40])), seg=rng.choice(["a", *SEGMENT_LIST]))

        if index == 0:
            stim.comment("region errors in the second pass")
        region = bad_region(rng.choice([22, 30, 46]))
        pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(26, 31) * 8, 60) / dst_raw(region, 17)
               / udp(rng))
        run.send(pad_to(rng, pkt, len(pkt) + 20))

        if index == 0:
            stim.comment("tcp options past byte 256 and a geneve region in the second window")
        pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(20, 30) * 8, 17) / udp(rng, 6081)
               / geneve(rng, 0x6558, geneve_options(rng, rng.randrange(1, 4))) / ether(rng) / ipv4(rng)
               / tcp(rng, TCP_OPTION_SETS[rng.choice([1, 2, 4, 6])]))
        run.send(pad_to(rng, pkt, len(pkt) + 10))
    stim.drain()
    stim.check_stats()
    slots_past = sum(any(result.status >> (80 + 20 * k + 17) & 1 for k in range(12)) for result in run.results)
    assert slots_past >= 20, slots_past
    assert run.resumed_count() >= 100, run.resumed_count()
    dissect_pass("pass_tlv", graph, run.items, folder)
    return stim.save(folder)


def test_pass_limits(folder):
    stim = Stim("pass_limits", 155)
    stim.knobs(idle_pct=5)
    loader = Loader()
    graph = cpl.case("random")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)
    mixed_ports = list(range(12))
    tunnel_ports = [12, 13]

    def vlans(count, last=0x86DD):
        pkt = ether(rng, 0x8100 if count else last)
        for index in range(count):
            pkt = pkt / Dot1Q(vlan=rng.randrange(4096), type=0x8100 if index + 1 < count else last)
        return pkt

    # a hop-by-hop header of this size moves the handover to the udp, vxlan or inner ether node, so that the
    # second window reaches far enough for the limits
    def late():
        return rng.choice([160, 168, 176, 184])

    def vxlan_inner(tags=0):
        return udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / vlans(tags, 0x800) / ipv4(rng) / udp(rng)

    groups = [
        ("a resume at stage 11", mixed_ports, lambda: vlans(9) / ipv6(rng, nh=0)
         / ext_raw(rng, rng.choice([176, 200, 256, 344, 352, 2048]), 6) / tcp(rng), (11,)),
        ("a resume at stage 10", mixed_ports, lambda: vlans(8) / ipv6(rng, nh=0)
         / ext_raw(rng, rng.choice([184, 208, 248]), 6) / tcp(rng), (10,)),
        ("the header limit of 8 in the second pass", tunnel_ports, lambda: vlans(1) / ipv6(rng, nh=0)
         / ext_raw(rng, late(), 17) / vxlan_inner(), None),
        ("the vlan counter limit of 1 in the second pass", tunnel_ports, lambda: vlans(1) / ipv6(rng, nh=0)
         / ext_raw(rng, late(), 17) / vxlan_inner(1), None),
        ("counters carried into the second pass", mixed_ports, lambda: vlans(2) / ipv6(rng, nh=0)
         / ext_raw(rng, late(), 17) / vxlan_inner(2), None),
        ("the encapsulation limit of 1 in the second pass", tunnel_ports, lambda: ether(rng, 0x86DD)
         / ipv6(rng, nh=0) / ext_raw(rng, late(), 17) / udp(rng, 4789) / VXLAN(vni=1)
         / ether(rng) / ipv4(rng) / gre(rng, 0, 1, 0, 0x800) / ipv4(rng) / udp(rng), None),
        ("the encapsulation limit of 2 in the second pass", mixed_ports, lambda: ether(rng, 0x86DD)
         / ipv6(rng, nh=0) / ext_raw(rng, late(), 17) / udp(rng, 4789) / VXLAN(vni=1)
         / ether(rng) / ipv4(rng) / gre(rng, 0, 1, 0, 0x800) / ipv4(rng) / gre(rng, 0, 0, 0, 0x800)
         / ipv4(rng) / udp(rng), None),
    ]
    for title, ports, build, stages in groups:
        stim.comment(title)
        for _ in range(24):
            pkt = build()
            result = run.send(pad_to(rng, pkt, len(pkt) + rng.choice([0, 50])), port=rng.choice(ports),
                              seg=rng.choice(["a", *SEGMENT_LIST]))
            if stages is not None and resumed(result):
                assert resume_point(result)[0] in stages, (title, resume_point(result))
    stim.drain()
    stim.check_stats()
    codes = {r.exception for r in run.results if resumed(r)}
    for code in (rpe_model.HEADER_LIMIT, rpe_model.COUNTER_LIMIT, rpe_model.ENCAP_LIMIT):
        assert code in codes, f"no resumed walk ends with {rpe_model.EXCEPTION_NAMES[code]}"
    assert any(resume_point(r)[0] == 11 for r in run.results), "no resume at stage 11"
    dissect_pass("pass_limits", graph, run.items, folder)
    return stim.save(folder)


PAIR_TABLES = {
    "ether_table": ["0x800", "0x86dd"],
    "ip_table": ["0x11"],
    "ip6_table": ["0x6", "0x11", "0x0"],
    "ext_table": ["0x6", "0x11"],
    "udp_table": ["0x12b5", "0x17c1"],
    "geneve_table": ["0x6558"],
}


def pass_pair_graph(name, hashes=None):
    """The random graph cut down so that it fits both epochs at once, with two tlv profiles and a third of the
    transition entries. hashes names a hash profile spec per node."""
    source = copy.deepcopy(cpl.case("random").source)
    keep = ("ether", "ipv4", "ipv6", "ext", "udp", "tcp", "vxlan", "geneve")
    source["parse-nodes"] = [node for node in source["parse-nodes"] if node["name"] in keep]
    for node in source["parse-nodes"]:
        if node["name"] == "tcp":
            del node["tlvs"]
        if hashes and node["name"] in hashes:
            node["hash"] = hashes[node["name"]]
    tables = []
    for table in source["proto-tables"]:
        if table["name"] in PAIR_TABLES:
            table["ents"] = [ent for ent in table["ents"] if ent.get("key") in PAIR_TABLES[table["name"]]]
            tables.append(table)
        elif table["name"] == "vxlan_table":
            tables.append(table)
    source["proto-tables"] = tables
    return cpl.load_graph(source, name)


def pass_parity_traffic(stim, graph, epoch, faults, count=40):
    """Resuming and short walks, returning how many of them the model ends with PARITY."""
    rng = stim.rng
    met = 0
    for _ in range(count):
        pick = rng.randrange(4)
        if pick == 0:
            pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(26, 32) * 8, 6) / tcp(rng)
        elif pick == 1:
            pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(26, 32) * 8, 17) / udp(rng, 6081)
                   / geneve(rng, 0x6558, [GeneveOptions(classid=1, type=1, length=1, data=b"\x01\x02\x03\x04")])
                   / ether(rng) / ipv4(rng) / udp(rng))
        elif pick == 2:
            pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(26, 32) * 8, 17) / udp(rng, 4789)
                   / VXLAN(vni=3) / ether(rng) / ipv6(rng) / tcp(rng))
        else:
            pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, 16, 6) / tcp(rng)
        data = pad_to(rng, pkt, len(pkt) + rng.choice([0, 64]))
        port = rng.randrange(12)
        result = rpe_model.run_packet(graph, data, port, epoch=epoch, faults=faults, second_pass=True)
        met += result.exception == rpe_model.PARITY and resumed(result)
        stim.packet(data, [(graph, epoch)], port=port, seg=rng.choice(["a", *SEGMENT_LIST]), faults=faults)
    return met


def test_pass_parity(folder):
    stim = Stim("pass_parity", 156)
    stim.knobs(idle_pct=5)
    loader = Loader(keep_idle=True)
    graph = pass_pair_graph("pass_pair")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    par_reset(stim)
    pass_parity_traffic(stim, graph, epoch, loader.faults(epoch))
    par_check(stim)

    cases = [
        ("the ext transitions at stage 2", ("match", 2, "ext", 0)),
        ("the udp transitions at stage 3", ("match", 3, "udp", 1)),
        ("the inner ether transitions at stage 5", ("match", 5, "ether", 0)),
        ("the geneve tlv profile", ("profile", graph.nodes["geneve"].tlvs)),
    ]
    for title, role in cases:
        stim.comment(f"bad parity in {title}")
        stim.ops(loader.load(graph))
        key = loader.locate(role)
        stim.ops(loader.write_bad(*key))
        stim.ops(loader.commit())
        stim.wait(8)
        epoch = loader.active
        faults = counters.parity_faults(loader, epoch)
        par_reset(stim)
        met = pass_parity_traffic(stim, graph, epoch, faults)
        par_check(stim)
        assert met >= 5, f"{title}: {met} resumed walks meet the bad entry"
        stim.comment(f"clean {graph.name}")
        epoch = setup(stim, loader, graph)
        epoch = setup(stim, loader, graph)
        assert not loader.entries[key].bad
    stim.check_stats()

    stim.comment("a commit while packets are in the second pass, and a load of the old epoch after the drain")
    loader.keep_idle = False
    rng = stim.rng
    keys = random.Random(1560)
    ports = hash_spec(random_key(keys), [("current", 0, 8), ("current", 8, 4)])
    other = pass_pair_graph("pass_pair_hash", {"tcp": ports, "udp": ports})
    stim.ops(loader.load(other))
    stim.drain()
    stim.wait(10)
    graphs = {loader.active: graph, loader.idle: other}
    for round_index in range(4):
        for _ in range(60):
            pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(26, 32) * 8, 17) / udp(rng, 4789)
                   / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv4(rng) / tcp(rng))
            stim.packet(pad_to(rng, pkt, len(pkt) + rng.choice([0, 100])), [(graphs[0], 0), (graphs[1], 1)],
                        port=rng.randrange(12))
        stim.lines.append(f"J {60 + 7 * round_index}")
        stim.ops(loader.commit())
        stim.read(REG_EPOCH, 2 | loader.active, 3)
        stim.lines.append(f"U {REG_EPOCH:03x} 0 2 5000")
        # the old epoch is loaded again at once, so a walk still in its second pass would see the change
        replacement = cpl.case("five_tuple") if round_index % 2 == 0 else graphs[loader.idle]
        stim.ops(loader.load(replacement))
        stim.drain()
        stim.wait(10)
        if replacement is not graphs[loader.idle]:
            stim.ops(loader.load(graphs[loader.idle]))
    stim.drain()
    return stim.save(folder)


def mode_traffic(stim, graph, epoch, count):
    rng = stim.rng
    for _ in range(count):
        pick = rng.randrange(4)
        if pick == 0:
            pkt = ether(rng) / ipv4(rng) / udp(rng)
            data = pad_to(rng, pkt, rng.choice([64, 128, 300]))
        elif pick == 1:
            pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(20, 32) * 8, 6) / tcp(rng)
            data = pad_to(rng, pkt, len(pkt) + rng.choice([0, 100, 700]))
        else:
            pkt = (ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, rng.randrange(16, 24) * 8, 17) / udp(rng, 4789)
                   / VXLAN(vni=rng.randrange(1 << 24)) / ether(rng) / ipv4(rng) / udp(rng))
            data = pad_to(rng, pkt, len(pkt) + rng.choice([0, 300]))
        stim.packet(data, [(graph, epoch)], port=rng.randrange(12), seg=rng.choice(["a", "a", *SEGMENT_LIST]))


def test_pass_mode(folder):
    stim = Stim("pass_mode", 157)
    stim.knobs(idle_pct=10, bp_pct=10)
    loader = Loader()
    graph = pass_pair_graph("pass_pair")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    stim.read(REG_PASS_CTRL, 0, 1)
    stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)

    def busy_write(value):
        stim.lines.append("J 40")
        stim.read(REG_PASS_STATUS, 0, 1)
        stim.pass_mode(value, resp=2)
        stim.read(REG_PASS_CTRL, int(stim.mode), 1)

    def switch(value):
        stim.drain()
        stim.wait(4)
        stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)
        stim.pass_mode(value)
        stim.read(REG_PASS_CTRL, int(value), 1)
        stim.pass_mode(value)
        stim.ops(loader.load(graph))
        stim.ops(loader.commit())
        stim.wait(8)
        return loader.active

    for phase, value in enumerate((None, True, False, True)):
        if value is not None:
            stim.comment(f"second pass {'on' if value else 'off'}")
            epoch = switch(value)
        mode_traffic(stim, graph, epoch, 120)
        busy_write(not stim.mode)
        stim.check_stats()

    stim.comment("a packet cut by the hold wait, its remainder still to come")
    for seg in (0, 1):
        pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, 200, 6) / tcp(rng)
        stim.packet(pad_to(rng, pkt, 700), [(graph, epoch)], seg=seg, hold=600)
        stim.lines.append("J 300")
        stim.read(REG_PASS_STATUS, 0, 1)
        stim.pass_mode(not stim.mode, resp=2)
        stim.drain()
        stim.wait(4)
        stim.read(REG_PASS_STATUS, PASS_EMPTY, 0xFF01)
    mode_traffic(stim, graph, epoch, 40)
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def test_pass_switch(folder):
    stim = Stim("pass_switch", 172)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("five_tuple")
    epoch = setup(stim, loader, graph)
    rng = stim.rng
    stim.read(REG_PASS_CTRL, 0, 1)

    # a packet in every segment of every beat, so that one is admitted in every cycle
    def burst(beats):
        for _ in range(beats * SEGMENTS):
            stim.packet(five_tuple_packet(rng, rng.randrange(60, 121)), [(graph, epoch)])

    burst(60)
    for value in (True, False):
        stim.comment(f"second pass {'on' if value else 'off'} in the first empty cycle")
        stim.pass_mode_when_empty(value)
        burst(60)
        stim.read(REG_PASS_CTRL, int(value), 1)
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


def gap_chain(rng, lead, second, total):
    """Ethernet, a blob to lead, a blob of second bytes and an end byte, padded to total bytes.

    The addresses are random, because the overflow rounds tell packets apart by their first segment.
    """
    data = bytes(rng.randrange(256) for _ in range(12)) + bound_chain(lead, second, 4)[12:] + b"\x77"
    return pad_to(rng, data, total)[:total]


def deep_chain(rng, total):
    """A gap chain whose second blob mostly reaches past the head window, at either size."""
    if rpe_config.STAGES < 3:
        return gap_chain(rng, 14, rng.choice([243, 250, 255, 256, 257, 300]), total)
    return gap_chain(rng, rng.choice([14, 100, 200, 229, 250]), rng.choice([60, 120, 134, 160, 180, 200, 250]),
                     total)


def resuming_chain(rng, total, inside=False):
    """A gap chain whose second blob crosses byte 256, so the walk resumes when total is above 256.

    inside keeps the blob and the end byte inside the packet and the second window.
    """
    if rpe_config.STAGES < 3:
        if inside:
            return gap_chain(rng, 14, rng.randrange(243, min(total - 14, 256)), total)
        return gap_chain(rng, 14, rng.choice([243, 250, 255, 257, 300]), total)
    lead = rng.choice([14, 100, 200, 229, 250])
    if inside:
        return gap_chain(rng, lead, rng.randrange(257 - lead, min(total - lead, 256)), total)
    return gap_chain(rng, lead, rng.randrange(257 - lead, 420 - lead), total)


def test_pass_gaps(folder):
    stim = Stim("pass_gaps", 158)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("bounds")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)
    small = rpe_config.STAGES < 3

    def deep(total):
        return deep_chain(rng, total)

    stim.comment("start beat released by the hold wait, a head gap packet never resumes")
    for hold in (15, 16, 20, 30):
        for _ in range(3):
            run.send(deep(rng.choice([300, 600])), dissect=False, seg=LAST_SEGMENT, hold=hold)
    stim.comment("a later beat held past the hold wait, the deep bytes missing")
    # a start beat of four segments already holds deep bytes of a packet starting in segment 0 or 1
    for hold_beat in (2, 3) if SEGMENTS == 2 else (1, 2, 3):
        for hold in (15, 16, 25):
            for seg in (0, 1):
                # past a cut at 384 and short of it, and a random chain
                chains = [deep(rng.choice([500, 700, 1000]))]
                if small:
                    chains += [deep(700), deep(700)]
                else:
                    chains += [gap_chain(rng, 229, 160, 700), gap_chain(rng, 250, 120, 700)]
                for data in chains:
                    run.send(data, dissect=False, seg=seg, hold=hold, hold_beat=hold_beat)
                    # the next start takes a beat of its own, so that the gap stays behind this packet
                    run.send(deep(64), dissect=False, seg=0)
    stim.comment("every beat at the longest allowed gap")
    for seg in ("a", 0, 1):
        for _ in range(6):
            run.send(deep(rng.choice([300, 500, 900])), dissect=False, seg=seg, hold=rpe_model.HOLD_WAIT - 1,
                     every_beat=True)
    stim.comment("back to back, the pool of the overflow rounds")
    for _ in range(40):
        run.send(deep(rng.choice([200, 384, 400, 512, 600, 800])), dissect=False, port=rng.randrange(16),
                 cuts=True)
    stim.drain()
    assert run.resumed_count() >= 40, run.resumed_count()
    cut_deep = [r for r in run.results if r.trunc and r.out_len > rpe_model.WINDOW_BYTES and resumed(r)]
    if not small:
        assert any(r.exception == rpe_model.TRUNCATED for r in cut_deep), "no resumed walk meets a cut"
    return stim.save(folder)


def test_pass_throughput(folder):
    stim = Stim("pass_throughput", 159)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("csum")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng

    stim.comment("64-byte frames back to back")
    templates = []
    for _ in range(512):
        kind = rng.choice(["tcp4", "udp4", "udp4", "udp6", "icmp4", "bare_icmp"])
        fault = rng.choice([None] * 12 + ["field", "header", 0])
        data, _, _ = full_frame(rng, kind, rng.choice([54, 60, 64]) if kind == "tcp4" else 64, fault)
        templates.append(pad_to(rng, data, 64))
    for index in range(20000):
        stim.packet(templates[index % len(templates)], [(graph, epoch)], port=index & 15)
    stim.lines.append("Y 64-byte")

    stim.comment("64- to 9,216-byte mix at line rate")
    stim.knobs(rate_gbps=400)
    for _ in range(600):
        pick = rng.randrange(100)
        size = 64 if pick < 40 else rng.randrange(65, 1519) if pick < 80 else rng.randrange(1519, 9217)
        if rng.randrange(3) == 0 and size >= 400:
            label, data, _, _ = pass_csum_case(rng, rng.randrange(2), rng.randrange(20, 32) * 8,
                                               rng.choice(["tcp", "udp"]), size, rng.choice([None, "field"]), 0)
        else:
            kind = rng.choice([k for k in FULL_KINDS if len(bytes(full_head(rng, k)[0])) <= size] or ["bare_icmp"])
            data, _, _ = full_frame(rng, kind, size, rng.choice([None, None, "field", 0]))
        stim.packet(data, [(graph, epoch)], port=rng.randrange(16))
    stim.lines.append("Y line-rate")

    stim.comment("257- to 600-byte frames back to back, every one resumed")
    stim.knobs()
    mode = {"second_pass": True}
    sent = 0
    while sent < 2000:
        size = rng.randrange(257, 601)
        hbh = rng.randrange(26, 32) * 8
        l4 = tcp(rng, []) if rng.randrange(2) else udp(rng)
        pkt = ether(rng) / ipv6(rng, nh=0) / ext_raw(rng, hbh, 6 if isinstance(l4, TCP) else 17) / l4
        if len(pkt) > size:
            continue
        data = pad_to(rng, pkt, size)
        assert resumed(rpe_model.run_packet(graph, data, epoch=epoch, **mode)), (hbh, size)
        stim.packet(data, [(graph, epoch)], port=rng.randrange(16))
        sent += 1
    stim.lines.append("Y resuming")
    stim.drain()
    return stim.save(folder)


def test_x4_pass_pairs(folder):
    stim = Stim("x4_pass_pairs", 163)
    stim.knobs()
    loader = Loader()
    graph = cpl.case("bounds")
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)
    rounds = ((0, 0, 0), (20, 20, 0), (0, 30, 1))

    stim.comment("deep headers in packets starting in segments 0 and 3 of one beat")
    for idle_pct, bp_pct, bp_mode in rounds:
        stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct, bp_mode=bp_mode)
        for index in range(40):
            inside = index % 4 != 3
            first = run.send(resuming_chain(rng, rng.randrange(258, 385), inside), dissect=False,
                             port=rng.randrange(16), seg=0)
            second = run.send(resuming_chain(rng, rng.randrange(300, 601), inside), dissect=False,
                              port=rng.randrange(16), seg=3)
            assert resumed(first) and resumed(second)
            for result in (first, second) if inside else ():
                assert result.exception not in (rpe_model.LENGTH, rpe_model.TRUNCATED), result.exception
        stim.drain()

    # with backpressure the input is paced below the output rate, because one beat per cycle into
    # a port that takes 70% of the cycles overflows the skid FIFO, which the model does not predict
    stim.comment("back to back 300- to 600-byte frames starting in every segment")
    for idle_pct, bp_pct, bp_mode in ((0, 0, 0), (40, 20, 0), (60, 30, 1)):
        stim.knobs(idle_pct=idle_pct, bp_pct=bp_pct, bp_mode=bp_mode)
        for _ in range(600):
            data = resuming_chain(rng, rng.randrange(300, 601))
            assert resumed(run.send(data, dissect=False, port=rng.randrange(16)))
        stim.drain()

    stim.comment("resuming and short packets mixed")
    stim.knobs(idle_pct=10, bp_pct=10)
    for _ in range(400):
        total = rng.choice([64, 100, 128, 200, 257, 300, 384, 385, 512, 600, 1000])
        run.send(resuming_chain(rng, total), dissect=False, port=rng.randrange(16),
                 seg=rng.choice(["a", "a", *SEGMENT_LIST]))
    stim.drain()

    # pairs of full-window heads in one beat, one in each pair of segments
    pairs = 0
    for run, places in packet_runs(stim.lines):
        heads = {}
        for (length, _), where in zip(run, places):
            if length > rpe_model.WINDOW_BYTES:
                heads.setdefault(where.beat, []).append(where.pass_lane)
        pairs += sum(1 for lanes in heads.values() if lanes == [0, 1])
    assert pairs >= 120, pairs
    stim.check_stats()
    return stim.save(folder)


def ip6_chain(rng, upper):
    """IPv6 with up to two extension headers, some long enough to reach past the window, before upper."""
    kinds = [rng.choice(["hbh", "dst", "rt"]) for _ in range(rng.choice([0, 1, 1, 2]))]
    codes = {"hbh": 0, "dst": 60, "rt": 43}
    net = ipv6(rng, nh=codes[kinds[0]] if kinds else upper)
    for position, kind in enumerate(kinds):
        nh = codes[kinds[position + 1]] if position + 1 < len(kinds) else upper
        if kind == "rt":
            net = net / routing(rng, nh, rng.choice([0, None]))
        else:
            net = net / ext_raw(rng, rng.choice([8, 16, 64, 120, 200, 248, 400]), nh, kind)
    return net


def deep_layers(rng, budget, depth):
    """Network layers like the random test's, with long extension headers and options that reach past the window."""
    choice = 0 if budget <= 0 else rng.randrange(10)
    upper = {8: 47, 9: 1}.get(choice, 17 if choice in (4, 5, 6, 7) else 6)
    if rng.randrange(2):
        net = ipv4(rng, option_words=rng.choice([0, 5, 10, 10]), proto=upper)
    else:
        net = ip6_chain(rng, upper)
    if choice < 4:
        return net / tcp(rng)
    if choice < 6:
        return net / udp(rng)
    if choice == 6:
        return net / udp(rng, 4789) / VXLAN(vni=rng.randrange(1 << 24)) / deep_packet(rng, budget - 1, depth + 1)
    if choice == 7:
        inner = deep_packet(rng, budget - 1, depth + 1)
        words = rng.choice([0, 2, 10, 40, 63])
        return net / udp(rng, 6081) / geneve_raw(rng, 0x6558, geneve_option_bytes(rng, words)) / inner
    if choice == 8:
        flags = [rng.randrange(2) for _ in range(3)]
        inner = deep_layers(rng, budget - 1, depth + 1)
        return net / gre(rng, *flags, proto=0x800 if isinstance(inner, IP) else 0x86DD) / inner
    return net / ICMP()


def deep_packet(rng, budget=3, depth=0):
    pkt = ether(rng)
    for _ in range(rng.choice([0, 0, 0, 1, 2])):
        pkt = pkt / (Dot1Q(vlan=rng.randrange(4096)) if rng.randrange(2) else Dot1AD(vlan=rng.randrange(4096)))
    return pkt / deep_layers(rng, budget, depth)


def test_random_pass(folder):
    stim = Stim("random_pass", 160)
    stim.knobs(idle_pct=30, bp_pct=10)
    loader = Loader()
    # two stages reach past the head window only through a long blob of the bounds graph
    case = "bounds" if SMALL else "random"
    graph = random_hash_graph(random.Random(test_seed("random_pass", 160) + 1), case)
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)
    for _ in range(2500):
        if SMALL:
            size = rng.choice([20, 64, 128, 200, 256, 257, 300, 384, 385, 512, 600, 1000, 1500])
            data = resuming_chain(rng, size) if rng.randrange(3) else pad_to(rng, random_packet(rng), size)[:size]
        else:
            data = bytes(deep_packet(rng))
            size = len(data) + rng.choice([0, 0, 8, 30, 100, 300, 1000])
            if rng.randrange(8) == 0:
                size = rng.randrange(14, max(len(data), 15))
            data = pad_to(rng, data[:size], size)
        seg = rng.choice(["a", "a", *SEGMENT_LIST])
        hold = rng.choice([0] * 30 + [15, 16])
        # a gap after the start beat also reaches a packet that starts later in that beat, so a held
        # packet reaches the last segment of its start beat
        if hold:
            places = [place for place in SEGMENT_LIST if len(data) > (LAST_SEGMENT - place) * rpe_model.SEG_BYTES]
            seg = places[0] if len(places) == 1 else rng.choice(places)
        run.send(data, dissect=False, port=rng.randrange(16), err=int(rng.randrange(50) == 0), seg=seg, hold=hold)
    stim.drain()
    stim.check_stats()
    assert run.resumed_count() >= 300, run.resumed_count()
    return stim.save(folder)


def deep_root_graph():
    """bounds with a second parser on ports 8 to 15 whose root is the length-field blob."""
    source = copy.deepcopy(cpl.case("bounds").source)
    source["parsers"][0]["ports"] = list(range(8))
    source["parsers"].append({"name": "blob_parser", "root-node": "blob", "ports": list(range(8, 16))})
    return cpl.load_graph(source, "pass_edges")


def test_pass_edges(folder):
    stim = Stim("pass_edges", 161)
    stim.knobs(idle_pct=5, bp_pct=15)
    loader = Loader()
    graph = deep_root_graph()
    epoch = setup(stim, loader, graph)
    pass_on(stim)
    rng = stim.rng
    run = PassRun(stim, graph, epoch)

    def send(data, port, expect):
        result = run.send(data, dissect=False, port=port, seg=rng.choice(["a", *SEGMENT_LIST]))
        assert resumed(result) and resume_point(result) == expect, f"resume {resume_point(result)}, not {expect}"

    stim.comment("a root header longer than the window, handed over at stage 0 and cursor 0")
    for length in (257, 258, 300, 511, 512, 513, 1000):
        data = blob(rng.choice([2, 3, 4]), length, 0x5A) + far(20) + bytes(1200)
        for total in sorted({257, length - 1, length, length + 1, 1200} - {256}):
            send(data[:total], rng.randrange(8, 16), (0, 0))

    stim.comment("a node at byte 255 or 256 with one to four packet bytes past the window")
    for cursor in (255, 256):
        for body in (4, 8, 16):
            data = bound_chain(cursor, body, 4) + b"\x99" + bytes(64)
            for total in (257, 258, 259, 260):
                send(data[:total], rng.randrange(8), (2, cursor))
    stim.drain()
    stim.check_stats()
    return stim.save(folder)


# the validator tests take their helpers and the run seed from this module, also when it runs as a script
sys.modules.setdefault("gen_tests", sys.modules[__name__])
import validator_tests  # noqa: E402

TESTS = {
    "five_tuple": test_five_tuple,
    "gre_ipv6_tcp": test_gre_ipv6_tcp,
    "gre_flags": test_gre_flags,
    "qinq": test_qinq,
    "vxlan": test_vxlan,
    "geneve": test_geneve,
    "ipv6_ext": test_ipv6_ext,
    "tcp_options": test_tcp_options,
    "bounds": test_bounds,
    "runt": test_runt,
    "exceptions": test_exceptions,
    "commit": test_commit,
    "random": test_random,
    "overflow": test_overflow,
    "throughput": test_throughput,
    "linerate": test_linerate,
    "hold": test_hold,
    "reset": test_reset,
    "latency_port": test_latency_port,
    "reset_short": test_reset_short,
    "parity": test_parity,
    "stats": test_stats,
    "digest": test_digest,
    "parity_capture": test_parity_capture,
    "tlv_options": test_tlv_options,
    "tlv_errors": test_tlv_errors,
    "tlv_bounds": test_tlv_bounds,
    "parity_tlv_stop": test_parity_tlv_stop,
    "par_clear": test_par_clear,
    "epochs": test_epochs,
    "exception_lanes": test_exception_lanes,
    "features": test_features,
    "rx_framing": test_rx_framing,
    "tbl_timing": test_tbl_timing,
    "csum_layers": test_csum_layers,
    "csum_jumbo": test_csum_jumbo,
    "csum_placement": test_csum_placement,
    "csum_errors": test_csum_errors,
    "csum_overflow": test_csum_overflow,
    "hash_rss": test_hash_rss,
    "hash_areas": test_hash_areas,
    "hash_tunnel": test_hash_tunnel,
    "hash_commit": test_hash_commit,
    "hash_parity": test_hash_parity,
    "hash_config": test_hash_config,
    "pass_ipv6_ext": test_pass_ipv6_ext,
    "pass_bounds": test_pass_bounds,
    "pass_tunnels": test_pass_tunnels,
    "pass_csum": test_pass_csum,
    "pass_tlv": test_pass_tlv,
    "pass_limits": test_pass_limits,
    "pass_parity": test_pass_parity,
    "pass_mode": test_pass_mode,
    "pass_switch": test_pass_switch,
    "pass_gaps": test_pass_gaps,
    "pass_throughput": test_pass_throughput,
    "random_pass": test_random_pass,
    "pass_edges": test_pass_edges,
    **validator_tests.TESTS,
}

# tests of the four-segment build only
if SEGMENTS == 4:
    TESTS.update({
        "x4_hold": test_x4_hold,
        "x4_pass_pairs": test_x4_pass_pairs,
    })


def main():
    global run_seed
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--test", action="append", choices=sorted(TESTS))
    parser.add_argument("--summary", action="store_true")
    parser.add_argument("--seed", type=int, default=run_seed)
    args = parser.parse_args()
    run_seed = args.seed
    Path(args.out).mkdir(parents=True, exist_ok=True)
    refused = []
    for name in args.test or TESTS:
        try:
            path = TESTS[name](args.out)
        except skid_load.LoadError as error:
            print(f"refused {error}")
            refused.append(name)
            continue
        if args.summary:
            print(path)
    if refused:
        print(f"stimulus refused for {len(refused)} tests: {' '.join(refused)}")
    return 1 if refused else 0


if __name__ == "__main__":
    sys.exit(main())

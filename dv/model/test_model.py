import copy
import ipaddress
import logging
import random
import sys
from contextlib import contextmanager

sys.dont_write_bytecode = True
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
logging.getLogger("scapy").setLevel(logging.ERROR)

from scapy.all import (Ether, GRE, HBHOptUnknown, ICMP, ICMPv6EchoRequest, IP, IPv6,  # noqa: E402
                       IPv6ExtHdrDestOpt, IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Raw,
                       TCP, UDP)
from scapy.contrib.geneve import GENEVE  # noqa: E402
from scapy.layers.vxlan import VXLAN  # noqa: E402

import counters
import cpl
import cpl_regs
import digest
import rpe_config
import rpe_model
from cpl_regs import Loader
from cpl import LengthFunction, TlvProfile, TlvType


def window_of(data):
    return bytes(data) + bytes(rpe_model.WINDOW_BYTES - len(data))


def five_tuple():
    graph = cpl.case("five_tuple")
    frame = bytearray(64)
    frame[0:12] = bytes.fromhex("020000000001020000000002")
    frame[12:14] = b"\x08\x00"
    frame[14:34] = bytes.fromhex("45000032000000004006" "0000" "c0a80001" "0a000002")
    frame[34:38] = bytes.fromhex("1f900050")
    result = rpe_model.run_packet(graph, bytes(frame), port=0, epoch=1)
    md = result.md
    assert int.from_bytes(md[0:2], "little") == 14, md[0:2]
    assert int.from_bytes(md[2:4], "little") == 34, md[2:4]
    assert md[4:12] == bytes([192, 168, 0, 1, 10, 0, 0, 2])
    assert md[12:16] == bytes([0x1F, 0x90, 0x00, 0x50])
    assert md[16:] == bytes(112)
    status = result.status
    assert status & 0x1F == rpe_model.NONE
    assert status >> 5 & 0x3F == 3
    assert status >> 11 & 0xF == 3
    assert status >> 17 & 1 == 1
    assert status >> 28 & 0x1FF == 34
    assert status >> 37 & 0x1FF == 64
    assert status >> 64 & ((1 << 256) - 1) == 0
    # the header's checksum field is zero, so header check 0 is bad
    assert status >> 320 & 0xF == rpe_model.CSUM_BAD
    assert status >> 324 & ((1 << 24) - 1) == 0
    # the ports node chooses profile 7, the four-tuple of the metadata
    assert status >> 348 & 0xF == 1 | 7 << 1
    assert status >> 352 == serial_toeplitz(RSS_KEY, md[4:16])

    frame[23] = 1
    result = rpe_model.run_packet(graph, bytes(frame), port=0, epoch=1)
    assert result.exception == rpe_model.NO_TRANSITION
    assert result.md[0:4] == bytes([14, 0, 0, 0])

    runt = bytes(frame[:13])
    result = rpe_model.run_packet(graph, runt, err=1)
    assert result.exception == rpe_model.LENGTH
    assert result.status >> 23 & 1 == 1


def length_functions():
    ipv4 = LengthFunction(0, 1, 0x0F, False, 4, 0)
    tcp = LengthFunction(12, 1, 0xF0, False, 4, 0)
    ext = LengthFunction(1, 1, 0xFF, False, 8, 8)
    geneve = LengthFunction(0, 1, 0x3F, False, 4, 8)
    swap16 = LengthFunction(2, 2, 0xFFFF, True, 1, 0)
    assert rpe_model.length_function(window_of(b"\x46"), 0, ipv4) == 24
    assert rpe_model.length_function(window_of(bytes(10) + b"\x45"), 10, ipv4) == 20
    assert rpe_model.length_function(window_of(bytes(12) + b"\xa0"), 0, tcp) == 40
    assert rpe_model.length_function(window_of(b"\x06\x02"), 0, ext) == 24
    assert rpe_model.length_function(window_of(b"\x06\x00"), 0, ext) == 8
    assert rpe_model.length_function(window_of(b"\x03"), 0, geneve) == 20
    assert rpe_model.length_function(window_of(b"\xc3"), 0, geneve) == 20
    assert rpe_model.length_function(window_of(b"\x00\x00\x01\x02"), 0, swap16) == 0x0102
    assert rpe_model.length_function(window_of(bytes(250) + b"\x45"), 250, tcp) == 0


def windows():
    long_packet = bytes(range(256)) * 4
    head = rpe_model.capture(long_packet)
    assert (head.win_len, head.whole, head.full, head.trunc) == (256, False, True, False)
    head = rpe_model.capture(long_packet[:256])
    assert (head.win_len, head.whole, head.full) == (256, True, False)
    head = rpe_model.capture(long_packet[:200], seg=1, hold=40)
    assert (head.win_len, head.gap, head.trunc, head.out_len, head.whole) == (128, True, True, 128, False)
    assert head.window[128:] == bytes(128)


def tcp_frame():
    frame = bytearray(64)
    frame[12:14] = b"\x08\x00"
    frame[14] = 0x45
    frame[23] = 6
    return bytes(frame)


def walk_reports():
    graph = cpl.case("five_tuple")
    result = rpe_model.run_packet(graph, tcp_frame())
    assert result.nodes == [1, 2, 3] and result.par is None

    faults = rpe_model.Faults(root=True, root_index=3)
    result = rpe_model.run_packet(graph, tcp_frame(), faults=faults)
    assert (result.exception, result.nodes, result.par) == (rpe_model.PARITY, [], (1, 0, 3))

    faults = rpe_model.Faults(matches={(1, "ipv4_node", 1)}, match_index={1: 5})
    result = rpe_model.run_packet(graph, tcp_frame(), faults=faults)
    assert (result.exception, result.nodes, result.par) == (rpe_model.PARITY, [1, 2], (0, 1, 5))

    result = rpe_model.run_packet(graph, tcp_frame()[:13], err=1)
    assert (result.exception, result.nodes) == (rpe_model.LENGTH, [1])
    result = rpe_model.run_packet(graph, tcp_frame(), port=0, epoch=0)
    assert result.nodes == [1, 2, 3]
    result = rpe_model.run_empty(tcp_frame())
    assert (result.exception, result.nodes, result.par) == (rpe_model.NO_ROOT, [], None)

    cut = counters.cut_result(graph, tcp_frame() + bytes(300), 0, 128, 1)
    assert cut.out_len == 128 and cut.trunc and cut.status >> 22 & 1 == 1 and cut.nodes == [1, 2, 3]


def statistics():
    graph = cpl.case("five_tuple")
    stats = counters.Stats()
    stats.add(rpe_model.run_packet(graph, tcp_frame()))
    stats.add(rpe_model.run_packet(graph, tcp_frame()[:13], err=1))
    stats.add(rpe_model.run_empty(tcp_frame()))
    assert (stats.pkt_in, stats.pkt_out) == (3, 3)
    assert stats.exc[rpe_model.NONE] == 1 and stats.exc[rpe_model.LENGTH] == 1 and stats.exc[rpe_model.NO_ROOT] == 1
    assert stats.node[1:4] == [2, 1, 1] and sum(stats.node) == 4
    reads = stats.reads()
    assert len(reads) == 2 * (7 + 16 + 64)
    assert reads[0] == "R 480 3 ffffffff 0" and reads[1] == "R 484 0 ffffffff 0"
    assert reads[10] == "R 4a8 0 ffffffff 0" and reads[11] == "R 4ac 0 ffffffff 0"
    assert reads[12] == "R 4b0 0 ffffffff 0" and reads[13] == "R 4b4 0 ffffffff 0"
    assert reads[14 + 2 * rpe_model.LENGTH] == "R 520 1 ffffffff 0"
    assert reads[14 + 2 * rpe_model.VALIDATION] == "R 568 0 ffffffff 0"
    assert reads[-2] == "R 7f8 0 ffffffff 0" and reads[-1] == "R 7fc 0 ffffffff 0"
    stats.node[5] = (1 << 48) - 1
    stats.add(rpe_model.run_packet(graph, tcp_frame()))
    stats.node[5] = (stats.node[5] + 1) & counters.COUNTER_MASK
    assert stats.node[5] == 0
    stats.node[7] = 0x123456789ABC
    assert "R 638 56789abc ffffffff 0" in stats.reads() and "R 63c 1234 ffffffff 0" in stats.reads()
    stats.clear()
    assert all(line.split()[2] == "0" for line in stats.reads())


def parity_capture():
    capture = counters.ParityCapture()
    assert capture.status == 0 and capture.count == 0 and capture.irq == 0
    capture.report(None)
    capture.report((0, 3, 17))
    assert capture.status == 0x110301 and capture.count == 1 and capture.irq == 0
    capture.enable = 1
    assert capture.irq == 1
    capture.report((1, 0, 2))
    assert capture.status == 0x110303 and capture.count == 2

    # bits 0 and 1 are cleared one by one, the count only by its own write
    capture.write_status(0)
    assert capture.status == 0x110303 and capture.count == 2
    capture.write_status(1)
    assert capture.status == 0x2 and capture.count == 2 and capture.irq == 1
    capture.write_status(2)
    assert capture.status == 0 and capture.count == 2 and capture.irq == 0
    capture.write_count()
    assert capture.count == 0
    capture.report((3, 2, 1))
    assert capture.status == 0x10231 and capture.count == 1

    # a report between the read and the write back of what was read stays visible
    seen = capture.status
    capture.report((0, 5, 4))
    capture.write_status(seen)
    assert capture.status == 0x2 and capture.irq == 1 and capture.count == 2

    # a clear and a report in one cycle, clear first
    capture.write_status(3)
    capture.report((2, 1, 6))
    assert capture.status == 0x60121 and capture.irq == 1
    capture.report((0, 4, 4))
    capture.write_status(1)
    capture.report((0, 7, 9))
    assert capture.status == 0x90703 and capture.count == 5

    # a count write and two reports in one cycle
    capture.write_count()
    capture.report((0, 1, 1))
    capture.report((0, 1, 2))
    assert capture.count == 2 and capture.status == 0x90703
    capture.count = counters.PAR_COUNT_MAX
    capture.report((0, 1, 1))
    assert capture.count == counters.PAR_COUNT_MAX
    capture.enable = 0
    assert capture.irq == 0


def digests():
    # FIPS 180-4 example "abc"
    words = digest.digest_words(b"abc")
    assert words[0] == 0xBA7816BF and words[7] == 0xF20015AD
    assert digest.digest_words(b"")[0] == 0xE3B0C442

    loader = Loader()
    assert digest.image(loader.entries, loader.idle) == b""
    root = loader.entries[(1, 0, 2)]
    root.image = 0x0102 | 1 << 369
    root.member[1] = 1
    match = loader.entries[(0, 11, 31)]
    match.image = 1 << 391
    match.member[1] = 1
    tlv = loader.entries[(3, 0, 3)]
    tlv.image = 0xAB
    tlv.member[0] = 1
    message = digest.image(loader.entries, 1)
    assert message[:4] == bytes([0, 11, 31, 0]) and message[4 + 48] == 0x80 and len(message) == 4 + 52 + 4 + 48
    assert message[56:62] == bytes([1, 0, 2, 0, 2, 1]) and message[56 + 4 + 46] == 0x02
    assert digest.image(loader.entries, 0) == bytes([3, 0, 3, 0, 0xAB]) + bytes(63)
    assert digest.idle_digest(loader) == digest.digest_words(message)

    loader = Loader()
    graph = cpl.case("gre_ipv6_tcp")
    loader.load(graph)
    first = digest.idle_digest(loader)
    key = loader.locate(("root", "gre_parser"))
    loader.write_bad(*key)
    assert digest.idle_digest(loader) == first
    loader.entries[key].image ^= 1
    assert digest.idle_digest(loader) != first
TCP_OPTIONS = TlvProfile(pad1=1, end=0, type_off=0, type_mask=0xFF, len_off=1, len_mask=0xFF, len_mult=1,
                         len_add=0, min_tlv=2, count_limit=16,
                         types=(TlvType(2, False, 20, 2, 2), TlvType(8, False, 24, 8, 2)))
IPV6_OPTIONS = TlvProfile(pad1=0, end=None, type_off=0, type_mask=0xFF, len_off=1, len_mask=0xFF, len_mult=1,
                          len_add=2, min_tlv=2, count_limit=16, types=(TlvType(5, False, 28, 2, 2),))
GENEVE_OPTIONS = TlvProfile(pad1=None, end=None, type_off=2, type_mask=0x7F, len_off=3, len_mask=0x1F, len_mult=4,
                            len_add=4, min_tlv=4, count_limit=16,
                            types=(TlvType(1, True, 24, 4, 4), TlvType(1, False, 0, 1, 0)))


def tlv_serial():
    walk = rpe_model.tlv_walk

    # mss, nop, window scale, sack permitted, timestamps, eol and the bytes after it
    region = bytes.fromhex("020405b4" "01" "030307" "0402" "080a0000000100000002" "00" "ffff")
    assert walk(TCP_OPTIONS, region) == (rpe_model.NONE, [0, 4, 5, 8, 10, 20],
                                         [(0, TCP_OPTIONS.types[0]), (10, TCP_OPTIONS.types[1])])
    assert walk(TCP_OPTIONS, region[:20]) == (rpe_model.NONE, [0, 4, 5, 8, 10], walk(TCP_OPTIONS, region)[2])

    # the length byte is the total length, so 0 and 1 never move the pointer past the header
    assert walk(TCP_OPTIONS, bytes.fromhex("01020005b4"))[:2] == (rpe_model.TLV_LENGTH, [0, 1])
    assert walk(TCP_OPTIONS, bytes.fromhex("0101")) == (rpe_model.NONE, [0, 1], [])
    assert walk(TCP_OPTIONS, bytes.fromhex("01050000"))[:2] == (rpe_model.TLV_LENGTH, [0, 1])
    assert walk(TCP_OPTIONS, bytes.fromhex("0501"))[:2] == (rpe_model.TLV_LENGTH, [0])
    assert walk(TCP_OPTIONS, bytes.fromhex("01010102"))[:2] == (rpe_model.TLV_LENGTH, [0, 1, 2, 3])
    assert walk(TCP_OPTIONS, bytes.fromhex("0206000000"))[:2] == (rpe_model.TLV_LENGTH, [0])
    assert walk(TCP_OPTIONS, bytes.fromhex("020400000101"))[0] == rpe_model.NONE

    # pads and the end-of-list byte count toward the limit
    assert walk(TCP_OPTIONS, bytes([1] * 16)) == (rpe_model.NONE, list(range(16)), [])
    assert walk(TCP_OPTIONS, bytes([1] * 16 + [0])) == (rpe_model.TLV_LIMIT, list(range(17)), [])
    assert walk(TCP_OPTIONS, bytes([1] * 15 + [0, 5])) == (rpe_model.NONE, list(range(16)), [])
    assert walk(TCP_OPTIONS, bytes([1] * 17))[0] == rpe_model.TLV_LIMIT

    # count limit 0 and above 16 mean 16, minimum 0 means 1
    for limit in (0, 16, 17, 31):
        prof = TlvProfile(**{**TCP_OPTIONS.__dict__, "count_limit": limit})
        assert walk(prof, bytes([1] * 16))[0] == rpe_model.NONE
        assert walk(prof, bytes([1] * 17))[0] == rpe_model.TLV_LIMIT
    prof = TlvProfile(**{**TCP_OPTIONS.__dict__, "count_limit": 3})
    assert walk(prof, bytes.fromhex("01010102")) == (rpe_model.TLV_LIMIT, [0, 1, 2, 3], [])
    prof = TlvProfile(**{**TCP_OPTIONS.__dict__, "min_tlv": 0, "pad1": None})
    assert walk(prof, bytes.fromhex("0301" "03ff")) == (rpe_model.NONE, [0, 1], [])
    assert walk(prof, bytes.fromhex("0201" "03ff")) == (rpe_model.TLV_LENGTH, [0], [])
    assert walk(prof, bytes.fromhex("0900"))[0] == rpe_model.TLV_LENGTH

    # the pad test comes first when the pad and end types are equal
    prof = TlvProfile(**{**TCP_OPTIONS.__dict__, "end": 1})
    assert walk(prof, bytes.fromhex("01010204aabb")) == (rpe_model.NONE, [0, 1, 2], [(2, prof.types[0])])

    # a record source ending at, one below and one past the end of its tlv
    assert walk(TCP_OPTIONS, bytes.fromhex("0204abcd")) == (rpe_model.NONE, [0], [(0, TCP_OPTIONS.types[0])])
    assert walk(TCP_OPTIONS, bytes.fromhex("0205abcdef")) == (rpe_model.NONE, [0], [(0, TCP_OPTIONS.types[0])])
    assert walk(TCP_OPTIONS, bytes.fromhex("0203ab")) == (rpe_model.TLV_LENGTH, [0], [])
    assert walk(TCP_OPTIONS, bytes.fromhex("0204abcd" "0203ab")) == (
        rpe_model.TLV_LENGTH, [0, 4], [(0, TCP_OPTIONS.types[0])])
    assert walk(TCP_OPTIONS, bytes.fromhex("0809" + "00" * 7))[0] == rpe_model.TLV_LENGTH
    assert walk(TCP_OPTIONS, bytes.fromhex("080a" + "00" * 8))[0] == rpe_model.NONE

    # types without an entry, pads and the end byte are not bounded
    assert walk(TCP_OPTIONS, bytes.fromhex("0302" "01" "00" "0203")) == (rpe_model.NONE, [0, 2, 3], [])

    # the first failing tlv decides between the source bound and the count limit
    prof = TlvProfile(**{**TCP_OPTIONS.__dict__, "count_limit": 3})
    assert walk(prof, bytes.fromhex("0101" "0203ab" "0101")) == (rpe_model.TLV_LENGTH, [0, 1, 2], [])
    assert walk(prof, bytes.fromhex("010101" "0203ab")) == (rpe_model.TLV_LIMIT, [0, 1, 2, 3], [])

    # pad1, padn and an option reaching the region end
    region = bytes.fromhex("00" "0100" "05021234")
    assert walk(IPV6_OPTIONS, region) == (rpe_model.NONE, [0, 1, 3], [(3, IPV6_OPTIONS.types[0])])
    assert walk(IPV6_OPTIONS, region[:6])[:2] == (rpe_model.TLV_LENGTH, [0, 1, 3])
    assert walk(IPV6_OPTIONS, region + b"\x05")[:2] == (rpe_model.TLV_LENGTH, [0, 1, 3, 7])
    assert walk(IPV6_OPTIONS, bytes(15) + bytes.fromhex("01050000000000")) == (
        rpe_model.NONE, list(range(16)), [])
    assert walk(IPV6_OPTIONS, bytes(16) + bytes.fromhex("010400000000"))[:2] == (
        rpe_model.TLV_LIMIT, list(range(17)))

    # geneve, critical bit masked off the type, zero-length option at the end
    region = bytes.fromhex("01020101" "deadbeef" "01038101" "cafef00d" "0104ff02" "0000000000000000" "01058200")
    assert walk(GENEVE_OPTIONS, region) == (rpe_model.NONE, [0, 8, 16, 28],
                                            [(0, GENEVE_OPTIONS.types[0]), (8, GENEVE_OPTIONS.types[0])])
    assert walk(GENEVE_OPTIONS, region[:31])[:2] == (rpe_model.TLV_LENGTH, [0, 8, 16, 28])
    assert walk(GENEVE_OPTIONS, region[:30])[:2] == (rpe_model.TLV_LENGTH, [0, 8, 16, 28])

    # a zero-length option of a type whose first entry reads 4 bytes past the header
    assert walk(GENEVE_OPTIONS, bytes.fromhex("01038100")) == (rpe_model.TLV_LENGTH, [0], [])
    assert walk(GENEVE_OPTIONS, bytes.fromhex("01020101" "deadbeef" "01038100")) == (
        rpe_model.TLV_LENGTH, [0, 8], [(0, GENEVE_OPTIONS.types[0])])


def ipv6_ext_packet(hbh_words, hbh_options, dst_options=None):
    frame = bytearray(bytes.fromhex("020000000001020000000002" "86dd"))
    ipv6 = bytearray(40)
    ipv6[0] = 0x60
    ipv6[6] = 0
    ipv6[8:40] = bytes(range(1, 33))
    hbh = bytearray(8 * (hbh_words + 1))
    hbh[0] = 0x3C if dst_options is not None else 0x11
    hbh[1] = hbh_words
    hbh[2:2 + len(hbh_options)] = hbh_options
    frame += ipv6 + hbh
    if dst_options is not None:
        dst = bytearray(8)
        dst[0] = 0x11
        dst[2:2 + len(dst_options)] = dst_options
        frame += dst
    frame += bytes.fromhex("30393039000c0000")
    return bytes(frame)


def tlv_walks():
    graph = cpl.case("ipv6_ext")
    hbh_id = graph.nodes["hbh"].node_id
    l4_id = graph.nodes["l4"].node_id

    # records of the regions follow their node's records
    data = ipv6_ext_packet(0, bytes.fromhex("0502abcd00" "00"), bytes.fromhex("05025678" "0100"))
    result = rpe_model.run_packet(graph, data)
    assert result.exception == rpe_model.NONE
    assert result.md[28:30] == bytes.fromhex("5678")
    assert result.md[10:16] == bytes.fromhex("4600" "30393039")
    assert [engine.starts for engine in result.tlv] == [[0, 4, 5], [0, 4]]
    assert result.status >> 64 == 0

    # a length error in the first region ends the walk at hbh, after its own records
    data = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0503"), bytes.fromhex("05025678" "0100"))
    result = rpe_model.run_packet(graph, data)
    status = result.status
    assert result.exception == rpe_model.TLV_LENGTH
    assert status & 0x1F == rpe_model.TLV_LENGTH
    assert status >> 5 & 0x3F == hbh_id
    assert status >> 11 & 0xF == 3
    assert status >> 28 & 0x1FF == 54
    assert status >> 26 & 1 == 0
    assert result.md[28:30] == bytes.fromhex("abcd")
    assert result.md[2:4] == bytes([54, 0]) and result.md[16:20] == bytes([1, 0, 8, 0])
    assert result.md[6:8] == bytes(2) and result.md[10:16] == bytes(6)
    assert result.nodes == [1, 2, hbh_id]
    assert result.tlv[0].starts == [0, 4] and result.tlv[1].exception == rpe_model.NONE

    # an error in the second region keeps the first region whole
    data = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0100"), bytes.fromhex("05025678" "0109"))
    result = rpe_model.run_packet(graph, data)
    assert result.exception == rpe_model.TLV_LENGTH
    assert result.md[28:30] == bytes.fromhex("5678")
    assert result.nodes[-1] == graph.nodes["dst"].node_id and result.status >> 11 & 0xF == 4

    # a region over 64 bytes takes an engine and is reported, the next one is parsed
    data = ipv6_ext_packet(8, bytes.fromhex("0502abcd") + bytes(66), bytes.fromhex("05025678" "0100"))
    result = rpe_model.run_packet(graph, data)
    assert result.exception == rpe_model.NONE
    assert result.md[28:30] == bytes.fromhex("5678")
    assert result.status >> 64 & 0xFFF == 1 << 2
    assert result.status >> 27 & 1 == 1
    assert result.status >> (80 + 40) & 0xFFFFF == 56 | 70 << 8
    assert [engine.stage for engine in result.tlv] == [3]

    # a broken region left to the status word raises nothing
    data = ipv6_ext_packet(8, bytes.fromhex("0599") + bytes(68), bytes.fromhex("05025678" "0100"))
    result = rpe_model.run_packet(graph, data)
    assert result.exception == rpe_model.NONE and result.nodes[-1] == l4_id


def parity_flag():
    graph = cpl.case("ipv6_ext")
    hbh_id = graph.nodes["hbh"].node_id
    bad = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0503"), bytes.fromhex("05025678" "0100"))
    good = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0100"), bytes.fromhex("05025678" "0100"))

    # a report at the region's own lookup or later keeps the tlv code and sets the flag
    for stage in (2, 3):
        faults = rpe_model.Faults(matches={(stage, "entry", 0)}, match_index={stage: 6})
        result = rpe_model.run_packet(graph, bad, faults=faults)
        assert (result.exception, result.par, result.nodes) == (rpe_model.TLV_LENGTH, (0, stage, 6), [1, 2, hbh_id])
        assert result.status >> 26 & 1 == 1 and result.status >> 5 & 0x3F == hbh_id
        assert result.status >> 11 & 0xF == 3
        result = rpe_model.run_packet(graph, good, faults=faults)
        assert result.exception == rpe_model.PARITY and result.status >> 26 & 1 == 1

    # no report, no flag, and a report before the region ends the walk itself
    assert rpe_model.run_packet(graph, bad).status >> 26 & 1 == 0
    faults = rpe_model.Faults(matches={(1, "entry", 0)}, match_index={1: 6})
    result = rpe_model.run_packet(graph, bad, faults=faults)
    assert (result.exception, result.par, result.nodes) == (rpe_model.PARITY, (0, 1, 6), [1, 2])
    assert result.status >> 26 & 1 == 1


def tlv_window_end():
    graph = cpl.case("tlv_bounds")
    tcp_id = graph.nodes["tcp"].node_id
    head = bytes(12) + b"\x88\xb5" + bytes([158, 0, 0x08, 0x00]) + bytes(158)
    head += bytes([0x45, 0, 0, 0, 0, 0, 0, 0, 64, 6]) + bytes(10)
    head += bytes(12) + b"\xf0" + bytes(7)

    # an 8-byte tlv at window bytes 248 to 255 whose entry reads 8 bytes from its offset 4
    region = bytes.fromhex("0204abcd" "421c") + bytes(26) + bytes.fromhex("1e08") + bytes(range(1, 7))
    data = head + region
    assert len(data) == 256
    for packet in (data, data + bytes(100)):
        result = rpe_model.run_packet(graph, packet)
        assert result.exception == rpe_model.TLV_LENGTH and result.status >> 5 & 0x3F == tcp_id
        assert result.status >> 11 & 0xF == 4 and result.status >> 28 & 0x1FF == 196
        assert result.tlv[0].starts == [0, 4, 32] and result.tlv[0].offset == 216
        assert result.md[36:38] == bytes.fromhex("abcd") and result.md[48:56] == bytes(8)

    # a 12-byte tlv ending at byte 256 makes its record from bytes 248 to 255
    region = bytes.fromhex("0204abcd" "4218") + bytes(22) + bytes.fromhex("1e0c") + bytes(range(1, 11))
    result = rpe_model.run_packet(graph, head + region)
    assert result.exception == rpe_model.NONE
    assert result.md[48:56] == bytes(range(3, 11))


GOOD = rpe_model.CSUM_GOOD
BAD = rpe_model.CSUM_BAD
UNVERIFIED = rpe_model.CSUM_UNVERIFIED
NONE_SUM = rpe_model.CSUM_NONE

# the two worked examples of the specification, as its hex dumps
EXAMPLE_TCP4 = bytes.fromhex(
    "02 00 00 00 00 02 02 00 00 00 00 01 08 00 45 00"
    "00 28 00 01 00 00 40 06 8e 98 c0 00 02 01 c6 33"
    "64 02 04 d2 00 50 00 00 00 01 00 00 00 00 50 02"
    "20 00 9e 88 00 00 00 00 00 00 00 00")
EXAMPLE_UDP6 = bytes.fromhex(
    "02 00 00 00 00 02 02 00 00 00 00 01 86 dd 60 00"
    "00 00 00 0c 11 40 20 01 0d b8 00 00 00 00 00 00"
    "00 00 00 00 00 01 20 01 0d b8 00 00 00 00 00 00"
    "00 00 00 00 00 02 13 88 00 35 00 0c 8c 9e 01 02"
    "03 04")


def checksum_examples():
    graph = cpl.case("csum")
    assert len(EXAMPLE_TCP4) == 60 and len(EXAMPLE_UDP6) == 66

    result = rpe_model.run_packet(graph, EXAMPLE_TCP4)
    (header,) = result.ip4
    assert (header.start, header.length, header.total, header.result) == (14, 20, 0xFFFF, GOOD)
    (check,) = result.l4
    assert (check.start, check.stop, check.pseudo, check.words, check.total) == (34, 54, 0xEC51, 0x13AE, 0xFFFF)
    assert check.result == GOOD and result.l4_code == GOOD
    assert result.status >> 320 == GOOD

    result = rpe_model.run_packet(graph, EXAMPLE_UDP6)
    (check,) = result.l4
    assert (check.start, check.stop, check.pseudo, check.words, check.total) == (54, 66, 0x5B92, 0xA46D, 0xFFFF)
    assert check.result == GOOD and result.ip4 == [] and result.status >> 320 == 0

    # a zero udp checksum is none, and any other change of a word is bad
    zero = bytearray(EXAMPLE_UDP6)
    zero[60:62] = bytes(2)
    assert rpe_model.run_packet(graph, bytes(zero)).l4_code == NONE_SUM
    wrong = bytearray(EXAMPLE_TCP4)
    wrong[50] ^= 0x01
    assert rpe_model.run_packet(graph, bytes(wrong)).l4_code == BAD
    wrong = bytearray(EXAMPLE_TCP4)
    wrong[24] ^= 0x10
    result = rpe_model.run_packet(graph, bytes(wrong))
    assert result.status >> 320 == BAD and result.ip4_bad and result.l4_code == GOOD

    # sums in packet alignment
    assert rpe_model.ones_sum(bytes(10), 0, 10) == 0
    assert rpe_model.ones_sum(b"\xff\xff\x00\x01", 0, 4) == 0x0001
    assert rpe_model.ones_sum(b"\x00\x12\x34", 1, 3) == 0x3412
    assert rpe_model.ones_sum(b"\x12\x34\x56", 1, 3) == 0x5634


def l4_of(graph, pkt, **kw):
    return rpe_model.run_packet(graph, bytes(pkt), **kw).l4_code


def tcp4(payload=b"", **ip):
    return Ether() / IP(src="10.1.2.3", dst="10.4.5.6", **ip) / TCP(sport=1234, dport=80) / Raw(payload)


def checksum_rules():
    graph = cpl.case("csum")
    good = bytes(tcp4(b"abc"))
    assert l4_of(graph, good) == GOOD

    # rule 1 before rule 2: a fragment or a short udp length with a zero checksum
    fragment = Ether() / IP(src="1.2.3.4", dst="5.6.7.8", flags="MF") / UDP(sport=1, dport=2, chksum=0)
    assert l4_of(graph, fragment) == UNVERIFIED
    offset = Ether() / IP(src="1.2.3.4", dst="5.6.7.8", frag=3) / TCP()
    assert l4_of(graph, offset) == UNVERIFIED
    short = bytearray(bytes(Ether() / IP() / UDP(chksum=0) / Raw(b"12345678")))
    short[38:40] = b"\x00\x07"
    assert l4_of(graph, short) == UNVERIFIED
    long_udp = bytearray(bytes(Ether() / IP() / UDP() / Raw(b"12345678")))
    long_udp[38:40] = b"\x00\x11"
    assert l4_of(graph, long_udp) == UNVERIFIED

    # rule 2 before rule 3: a zero checksum stays none with a MAC error or a truncation
    zero = Ether() / IPv6() / UDP(sport=1, dport=2, chksum=0) / Raw(b"x" * 20)
    assert l4_of(graph, zero) == NONE_SUM and l4_of(graph, zero, err=1) == NONE_SUM
    assert l4_of(graph, zero / Raw(bytes(300)), seg=1, hold=40) == NONE_SUM

    # rule 3
    assert l4_of(graph, good, err=1) == UNVERIFIED
    assert l4_of(graph, good + bytes(300), seg=1, hold=40) == UNVERIFIED
    assert l4_of(graph, good + bytes(180)) == GOOD
    assert l4_of(graph, good + bytes(256 - len(good))) == GOOD
    assert l4_of(graph, good + bytes(257 - len(good))) == UNVERIFIED
    jumbo = bytes(tcp4(bytes(range(256)) * 30))
    assert len(jumbo) > 256 and l4_of(graph, jumbo) == GOOD and l4_of(graph, jumbo + b"\x00") == UNVERIFIED
    broken = bytearray(jumbo)
    broken[-1] ^= 0x40
    assert l4_of(graph, broken) == BAD
    cut = bytearray(good)
    cut[16:18] = (len(good) - 14 + 1).to_bytes(2, "big")
    assert l4_of(graph, cut) == UNVERIFIED

    # l4 minimum against the ip end
    tiny = bytearray(good)
    tiny[16:18] = (20 + 19).to_bytes(2, "big")
    assert l4_of(graph, tiny) == UNVERIFIED

    # ipv6 routing and fragment headers
    routed = Ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / IPv6ExtHdrRouting(addresses=["2001:db8::9"], segleft=0) / TCP()
    assert l4_of(graph, routed) == GOOD
    routed = Ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / IPv6ExtHdrRouting(addresses=["2001:db8::9"], segleft=1) / TCP()
    assert l4_of(graph, routed) == UNVERIFIED
    fragment6 = Ether() / IPv6() / IPv6ExtHdrFragment(m=0, offset=0) / ICMPv6EchoRequest()
    assert l4_of(graph, fragment6) == UNVERIFIED

    # layers: no ip layer, icmp, the first two checks of a tunnel, the most recent ip layer
    assert l4_of(graph, bytes(Ether(type=0x88B7) / TCP())) == UNVERIFIED
    bare = bytearray(bytes(Ether(type=0x88B6) / ICMP() / Raw(b"ping")))
    assert l4_of(graph, bare) == GOOD
    assert l4_of(graph, bare + b"\x00\x01") == BAD
    assert l4_of(graph, Ether() / IP() / ICMP() / Raw(b"abc")) == GOOD
    assert l4_of(graph, Ether() / IPv6() / ICMPv6EchoRequest(data=b"abc")) == GOOD
    tunnel = (Ether() / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=4000, dport=4789) / VXLAN(vni=5)
              / Ether() / IP(src="10.9.0.1", dst="10.9.0.2") / TCP() / Raw(b"inner"))
    result = rpe_model.run_packet(graph, bytes(tunnel))
    assert result.l4_code == GOOD | GOOD << 2 and [c.result for c in result.ip4] == [GOOD, GOOD]
    nested = Ether() / IP(src="1.1.1.1", dst="2.2.2.2") / IPv6(src="::1", dst="::2") / TCP()
    result = rpe_model.run_packet(graph, bytes(nested))
    inner_layer = rpe_model.IpLayer(True, 34, 0)
    assert result.l4_code == GOOD and [c.result for c in result.ip4] == [GOOD]
    assert result.l4[0].pseudo == rpe_model.pseudo_header(rpe_model.capture(bytes(nested)).window, inner_layer, "tcp", 20)

    # an odd cursor swaps the pseudo-header
    odd = bytes(Ether(type=0x88B5)) + b"\x00\x00\x00\x08\x00" + bytes(IP(src="9.8.7.6", dst="5.4.3.2") / TCP() / Raw(b"odd"))
    result = rpe_model.run_packet(graph, odd)
    assert result.l4[0].start == 39 and result.l4_code == GOOD and result.status >> 320 == GOOD

    # a tlv stop at hbh cuts the l4 node and the inner ipv4 after it
    options = bytes.fromhex("0505abcd")
    hbh = IPv6ExtHdrHopByHop(nh=4, options=[])
    inner = IP(src="3.3.3.3", dst="4.4.4.4") / TCP()
    clean = bytearray(bytes(Ether() / IPv6(nh=0) / hbh / inner))
    clean[56:62] = bytes.fromhex("0104") + bytes(4)
    result = rpe_model.run_packet(graph, bytes(clean))
    assert result.exception == rpe_model.NONE and result.l4_code == GOOD and result.ip4[0].result == GOOD
    clean[56:60] = options
    result = rpe_model.run_packet(graph, bytes(clean))
    assert result.exception == rpe_model.TLV_LENGTH and result.l4 == [] and result.ip4 == []
    assert result.status >> 320 == 0 and result.l4_code == NONE_SUM


# Microsoft, "Verifying the RSS Hash Calculation" (Windows driver documentation, receive side
# scaling): its secret key and the hashes of its IPv4 and IPv6 tables, typed in from that page
RSS_KEY = bytes.fromhex("6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa")
RSS_IPV4 = (
    # destination, port, source, port, addresses only, with ports
    ("161.142.100.80", 1766, "66.9.149.187", 2794, 0x323E8FC2, 0x51CCC178),
    ("65.69.140.83", 4739, "199.92.111.2", 14230, 0xD718262A, 0xC626B0EA),
    ("12.22.207.184", 38024, "24.19.198.95", 12898, 0xD2D0A5DE, 0x5C2B394A),
    ("209.142.163.6", 2217, "38.27.205.30", 48228, 0x82989176, 0xAFC7327F),
    ("202.188.127.2", 1303, "153.39.163.191", 44251, 0x5D1809C5, 0x10E828A2),
)
RSS_IPV6 = (
    ("3ffe:2501:200:3::1", 1766, "3ffe:2501:200:1fff::7", 2794, 0x2CC18CD5, 0x40207D3D),
    ("ff02::1", 4739, "3ffe:501:8::260:97ff:fe40:efab", 14230, 0x0F0C461C, 0xDDE51BBF),
    ("fe80::200:f8ff:fe21:67cf", 38024, "3ffe:1900:4545:3:200:f8ff:fe21:67cf", 44251, 0x4B61E985, 0x02D1FEEF),
)
KEY_HEX = RSS_KEY.hex()
OTHER_KEY_HEX = bytes(range(1, 41)).hex()


def serial_toeplitz(key, data):
    # a 32-bit window over the key bits, shifted left once per input bit
    key_bits = [key[i // 8] >> (7 - i % 8) & 1 for i in range(8 * len(key))]
    window = 0
    for bit in key_bits[:32]:
        window = window << 1 | bit
    result = 0
    following = 32
    for byte in data:
        for position in range(7, -1, -1):
            if byte >> position & 1:
                result ^= window
            window = (window << 1 | key_bits[following]) & 0xFFFFFFFF
            following += 1
    return result


def rss_input(source, destination, source_port=None, destination_port=None):
    data = ipaddress.ip_address(source).packed + ipaddress.ip_address(destination).packed
    if source_port is not None:
        data += source_port.to_bytes(2, "big") + destination_port.to_bytes(2, "big")
    return data


def field(area, offset, length):
    return {"area": area, "offset": offset, "length": length}


def profile(*fields, key=KEY_HEX, **extra):
    return {"key": key, "fields": list(fields), **extra}


IPV4_LENGTH = {"field-off": 0, "field-len": 1, "mask": "0x0f", "multiplier": 4}


def hash_graph(profiles):
    """Ethernet, IPv4 or IPv6, GRE (encapsulation) and TCP or UDP, with the hash objects given by node."""
    nodes = [
        {"name": "ether", "min-hdr-length": 14, "next-proto": {"field-off": 12, "field-len": 2, "table": "ether"}},
        {"name": "ipv4", "min-hdr-length": 20, "hdr-length": IPV4_LENGTH,
         "next-proto": {"field-off": 9, "field-len": 1, "table": "ip"},
         "metadata": {"ents": [{"hdr-src-off": 12, "length": 8, "md-off": 0, "isframe": True}]}},
        {"name": "ipv6", "min-hdr-length": 40, "next-proto": {"field-off": 6, "field-len": 1, "table": "ip"},
         "metadata": {"ents": [{"hdr-src-off": 8, "length": 16, "md-off": 0},
                               {"hdr-src-off": 24, "length": 16, "md-off": 16}]}},
        {"name": "gre", "min-hdr-length": 4, "encap": True,
         "next-proto": {"field-off": 2, "field-len": 2, "table": "ether"},
         "metadata": {"ents": [{"hdr-src-off": 2, "length": 2, "md-off": 30}]}},
        {"name": "l4", "min-hdr-length": 8,
         "metadata": {"ents": [{"hdr-src-off": 0, "length": 4, "md-off": 8, "isframe": True}]}},
    ]
    for node in nodes:
        if node["name"] in profiles:
            node["hash"] = profiles[node["name"]]
    tables = [
        {"name": "ether", "ents": [{"key": "0x0800", "node": "ipv4"}, {"key": "0x86dd", "node": "ipv6"}]},
        {"name": "ip", "ents": [{"key": 47, "node": "gre"}, {"key": 6, "node": "l4"}, {"key": 17, "node": "l4"}]},
    ]
    return cpl.load_graph({"parsers": [{"name": "hash_parser", "root-node": "ether"}], "parse-nodes": nodes,
                           "proto-tables": tables}, name="hash")


def hash_word(result):
    """Valid bit, profile index and hash of the status word."""
    status = result.status
    return status >> 348 & 1, status >> 349 & 7, status >> 352 & 0xFFFFFFFF


def rss_vectors():
    for destination, destination_port, source, source_port, two, four in RSS_IPV4 + RSS_IPV6:
        addresses = rss_input(source, destination)
        ports = rss_input(source, destination, source_port, destination_port)
        assert serial_toeplitz(RSS_KEY, addresses) == two and serial_toeplitz(RSS_KEY, ports) == four
        assert rpe_model.toeplitz(RSS_KEY, addresses) == two and rpe_model.toeplitz(RSS_KEY, ports) == four

    # through the walk, the addresses from a frame record and the ports after them
    with_ports = hash_graph({"l4": profile(field("frame0", 0, 12))})
    addresses_only = hash_graph({"ipv4": profile(field("current", 0, 8))})
    for destination, destination_port, source, source_port, two, four in RSS_IPV4:
        packet = bytes(Ether() / IP(src=source, dst=destination) / TCP(sport=source_port, dport=destination_port))
        result = rpe_model.run_packet(with_ports, packet)
        assert result.exception == rpe_model.NONE and hash_word(result) == (1, 0, four)
        assert result.hash.data == rss_input(source, destination, source_port, destination_port)
        assert hash_word(rpe_model.run_packet(addresses_only, packet)) == (1, 0, two)

    # the IPv6 addresses fill the base area and the ports go to frame 0, 36 input bytes
    with_ports = hash_graph({"l4": profile(field("base", 0, 16), field("base", 16, 16), field("frame0", 8, 4))})
    addresses_only = hash_graph({"ipv6": profile(field("base", 0, 16), field("base", 16, 16))})
    for destination, destination_port, source, source_port, two, four in RSS_IPV6:
        packet = bytes(Ether() / IPv6(src=source, dst=destination) / UDP(sport=source_port, dport=destination_port))
        result = rpe_model.run_packet(with_ports, packet)
        assert len(result.hash.data) == 36 and hash_word(result) == (1, 0, four)
        assert hash_word(rpe_model.run_packet(addresses_only, packet)) == (1, 0, two)

    # bit order: input bit i selects key bits i to i + 31
    assert rpe_model.toeplitz(RSS_KEY, b"\x80") == 0x6D5A56DA
    assert rpe_model.toeplitz(RSS_KEY, b"\x01") == serial_toeplitz(RSS_KEY, b"\x01") == 0xAD2B6D12
    assert rpe_model.toeplitz(RSS_KEY, b"\x00\x80") == 0x5A56DA25
    assert rpe_model.toeplitz(RSS_KEY, b"") == 0
    last = bytes(35) + b"\x01"
    tail = int.from_bytes(RSS_KEY[35:40], "big") >> 1 & 0xFFFFFFFF
    assert rpe_model.toeplitz(RSS_KEY, last) == serial_toeplitz(RSS_KEY, last) == tail


def tunnel(inner=True, inner_proto=6, gre_proto=0x0800, depth=1):
    packet = Ether() / IP(src="10.0.0.1", dst="10.0.0.2")
    for level in range(depth):
        packet = packet / GRE(proto=gre_proto)
        if inner:
            proto = 47 if level + 1 < depth else inner_proto
            packet = packet / IP(src=f"10.{level + 1}.0.1", dst=f"10.{level + 1}.0.2", proto=proto)
    if inner_proto == 6:
        packet = packet / TCP(sport=1000, dport=2000)
    return bytes(packet)


def hash_areas():
    current = profile(field("current", 0, 8), field("current", 8, 4))
    outer = profile(field("current", 0, 8), key=OTHER_KEY_HEX)
    graph = hash_graph({"ipv4": outer, "l4": current})
    index = graph.hash_profiles()
    outer_index, l4_index = index[graph.nodes["ipv4"].hash], index[graph.nodes["l4"].hash]
    assert (outer_index, l4_index) == (0, 1)

    # the choosing node's depth selects the current frame
    result = rpe_model.run_packet(graph, tunnel())
    assert result.exception == rpe_model.NONE and (result.hash.node, result.hash.depth) == ("l4", 1)
    assert result.hash.data == rss_input("10.1.0.1", "10.1.0.2", 1000, 2000)
    assert hash_word(result) == (1, l4_index, serial_toeplitz(RSS_KEY, result.hash.data))
    result = rpe_model.run_packet(graph, tunnel(depth=2))
    assert result.hash.depth == 2 and result.hash.data == rss_input("10.2.0.1", "10.2.0.2", 1000, 2000)
    assert result.md[96:104] == result.hash.data[:8]

    # a walk that stops after the encapsulation node hashes the outer fields its chooser named
    for packet, exception in ((tunnel(inner=False, gre_proto=0x88BE), rpe_model.NO_TRANSITION),
                              (tunnel(inner=False, inner_proto=0), rpe_model.LENGTH)):
        result = rpe_model.run_packet(graph, packet)
        assert result.exception == exception and result.status >> 15 & 3 == 1
        assert (result.hash.node, result.hash.depth) == ("ipv4", 0)
        assert hash_word(result) == (1, outer_index, serial_toeplitz(bytes.fromhex(OTHER_KEY_HEX),
                                                                       rss_input("10.0.0.1", "10.0.0.2")))

    # the inner node at depth 1 without ports chooses its own frame
    result = rpe_model.run_packet(graph, tunnel(inner_proto=50))
    assert result.exception == rpe_model.NO_TRANSITION and (result.hash.node, result.hash.depth) == ("ipv4", 1)
    assert result.hash.data == rss_input("10.1.0.1", "10.1.0.2")

    # fixed frames and the base area, whatever the depth
    fixed = profile(field("frame0", 0, 8), field("frame1", 0, 8), field("frame2", 0, 8), field("base", 30, 2))
    graph = hash_graph({"l4": fixed})
    result = rpe_model.run_packet(graph, tunnel(depth=2))
    assert result.hash.data == (rss_input("10.0.0.1", "10.0.0.2") + rss_input("10.1.0.1", "10.1.0.2")
                                + rss_input("10.2.0.1", "10.2.0.2") + b"\x08\x00")
    result = rpe_model.run_packet(graph, bytes(Ether() / IP(src="1.2.3.4", dst="5.6.7.8") / TCP()))
    assert result.hash.data == rss_input("1.2.3.4", "5.6.7.8") + bytes(18)

    # an encapsulation node chooses with its depth after its own raise, over the final block
    graph = hash_graph({"gre": profile(field("current", 0, 8))})
    result = rpe_model.run_packet(graph, tunnel(inner=False, gre_proto=0x88BE))
    assert (result.hash.node, result.hash.depth, result.hash.data) == ("gre", 1, bytes(8))
    assert hash_word(result) == (1, 0, 0)
    result = rpe_model.run_packet(graph, tunnel())
    assert result.hash.node == "gre" and result.hash.data == rss_input("10.1.0.1", "10.1.0.2")

    # an encapsulation node over the limit neither passes nor chooses
    graph = hash_graph({"ipv4": outer, "gre": profile(field("current", 0, 8))})
    result = rpe_model.run_packet(graph, tunnel(depth=3))
    assert result.exception == rpe_model.ENCAP_LIMIT and (result.hash.node, result.hash.depth) == ("ipv4", 2)

    # no profile, no hash, and a profile without fields hashes to zero with the valid bit
    result = rpe_model.run_packet(hash_graph({}), tunnel())
    assert result.hash is None and result.status >> 348 == 0
    assert rpe_model.run_empty(tunnel()).status >> 348 == 0
    result = rpe_model.run_packet(hash_graph({"ipv4": profile(index=5)}), tunnel())
    assert hash_word(result) == (1, 5, 0) and result.hash.data == b""
    result = rpe_model.run_packet(hash_graph({"ipv4": profile()}), bytes(Ether(type=0x0801) / IP()))
    assert result.exception == rpe_model.NO_TRANSITION and result.hash is None


def hash_tlv_stop():
    source = copy.deepcopy(cpl.case("ipv6_ext").source)
    named = {"ipv6": profile(field("base", 20, 8)), "hbh": profile(field("base", 16, 4), key=OTHER_KEY_HEX),
             "l4": profile(field("base", 12, 4), field("base", 20, 8))}
    for node in source["parse-nodes"]:
        if node["name"] in named:
            node["hash"] = named[node["name"]]
    graph = cpl.load_graph(source)
    index = graph.hash_profiles()
    good = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0100"), bytes.fromhex("05025678" "0100"))
    first_bad = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0503"), bytes.fromhex("05025678" "0100"))
    second_bad = ipv6_ext_packet(0, bytes.fromhex("0502abcd" "0100"), bytes.fromhex("05025678" "0109"))

    result = rpe_model.run_packet(graph, good)
    assert result.exception == rpe_model.NONE and result.hash.node == "l4"
    assert hash_word(result)[1] == index[graph.nodes["l4"].hash]

    # a failing region ends the walk at its node, which passed and so still chooses
    result = rpe_model.run_packet(graph, first_bad)
    assert result.exception == rpe_model.TLV_LENGTH and result.hash.node == "hbh"
    assert result.hash.data == result.md[16:20] and hash_word(result)[1] == index[graph.nodes["hbh"].hash]
    result = rpe_model.run_packet(graph, second_bad)
    assert result.exception == rpe_model.TLV_LENGTH and result.hash.node == "hbh"

    # without a profile at hbh the last chooser before the stop point is ipv6
    del source["parse-nodes"][2]["hash"]
    graph = cpl.load_graph(source)
    result = rpe_model.run_packet(graph, first_bad)
    assert result.hash.node == "ipv6" and result.hash.data == result.md[20:28] and hash_word(result)[1] == 0


def parity_graph(flags_unloaded=False, hash_unloaded=False, root_hash=False):
    multi = {"name": "multi", "min-hdr-length": 8,
             "flag-fields": {"word-off": 0, "flags": [{"name": "a", "mask": "0x8000", "size": 4}],
                             "unloaded": flags_unloaded},
             "tlvs": {"offset": 8, "types": [{"type": 2, "md-off": 0, "length": 2}]},
             "hash": profile(field("base", 0, 2), index=6, unloaded=hash_unloaded),
             "metadata": {"ents": [{"hdr-src-off": 2, "length": 2, "md-off": 0}]}}
    ether = {"name": "ether", "min-hdr-length": 14, "next-proto": {"field-off": 12, "field-len": 2, "table": "ether"}}
    if root_hash:
        ether["hash"] = profile(field("base", 4, 4), key=OTHER_KEY_HEX)
    return cpl.load_graph({"parsers": [{"name": "parity_parser", "root-node": "ether"}], "parse-nodes": [ether, multi],
                           "proto-tables": [{"name": "ether", "ents": [{"key": "0x88b5", "node": "multi"}]}]},
                          name="parity")


def hash_checks():
    packet = bytes(Ether(type=0x88B5)) + bytes.fromhex("0000abcd") + bytes(40)
    graph = parity_graph(root_hash=True)
    multi = graph.nodes["multi"]
    result = rpe_model.run_packet(graph, packet)
    assert result.exception == rpe_model.NONE and result.hash.node == "multi" and hash_word(result)[:2] == (1, 6)
    assert result.hash.data == bytes.fromhex("abcd")

    # parity in flag-field, tlv, hash order, reported at the node's stage with the profile index
    cases = (({multi.hash}, (4, 1, 6)), ({multi.flags, multi.hash}, (2, 1, 3)), ({multi.tlvs, multi.hash}, (3, 1, 1)),
             ({multi.flags, multi.tlvs, multi.hash}, (2, 1, 3)))
    for bad, where in cases:
        faults = rpe_model.Faults(profiles=bad, profile_index={multi.flags: 3, multi.tlvs: 1})
        result = rpe_model.run_packet(graph, packet, faults=faults)
        assert (result.exception, result.par, result.nodes) == (rpe_model.PARITY, where, [1, 2])
        assert result.status >> 26 & 1 == 1 and result.hash.node == "ether" and hash_word(result)[1] == 0

    # a bad action before the node is the walk's only report
    faults = rpe_model.Faults(matches={(0, "ether", 0)}, match_index={0: 4}, profiles={multi.hash})
    result = rpe_model.run_packet(graph, packet, faults=faults)
    assert (result.exception, result.par, result.nodes) == (rpe_model.PARITY, (0, 0, 4), [1])
    assert result.hash.node == "ether"

    # parity before configuration, then a non-member hash profile
    graph = parity_graph(flags_unloaded=True)
    faults = rpe_model.Faults(profiles={graph.nodes["multi"].hash})
    result = rpe_model.run_packet(graph, packet, faults=faults)
    assert (result.exception, result.par) == (rpe_model.PARITY, (4, 1, 6))
    assert rpe_model.run_packet(graph, packet).exception == rpe_model.CONFIG
    graph = parity_graph(hash_unloaded=True, root_hash=True)
    result = rpe_model.run_packet(graph, packet)
    assert (result.exception, result.par, result.hash.node) == (rpe_model.CONFIG, None, "ether")
    assert result.status >> 5 & 0x3F == 2 and result.status >> 11 & 0xF == 1

    # the same through the loader: the non-member is never written, the bad entry is found by its role
    loader = Loader()
    ops = loader.load(graph)
    for command in (cpl_regs.CMD_WRITE, cpl_regs.CMD_SET_IDLE):
        assert f"W 020 {cpl_regs.table_command(command, 4, 0, 6):x} 0" not in ops
    assert f"W 020 {cpl_regs.table_command(cpl_regs.CMD_SET_IDLE, 4, 0, 0):x} 0" in ops
    assert not loader.entries[(4, 0, 6)].member[loader.idle]
    graph = parity_graph(root_hash=True)
    loader = Loader()
    loader.load(graph)
    key = loader.locate(("profile", graph.nodes["multi"].hash))
    assert key == (4, 0, 6)
    loader.write_bad(*key)
    result = rpe_model.run_packet(graph, packet, faults=counters.parity_faults(loader, loader.idle))
    assert (result.exception, result.par) == (rpe_model.PARITY, (4, 1, 6))
    key = loader.locate(("profile", graph.nodes["ether"].hash))
    loader.write_bad(*key)
    result = rpe_model.run_packet(graph, packet, faults=counters.parity_faults(loader, loader.idle))
    assert (result.exception, result.par, result.hash) == (rpe_model.PARITY, (4, 0, key[2]), None)


def bits(value, msb, lsb):
    return value >> lsb & ((1 << (msb - lsb + 1)) - 1)


def hash_images():
    graph = hash_graph({"ipv4": profile(field("current", 3, 5), field("frame2", 31, 1), index=3),
                        "l4": profile(field("base", 0, 16), field("base", 16, 16), field("frame0", 8, 4))})
    index = graph.hash_profiles()
    ipv4, l4 = graph.nodes["ipv4"], graph.nodes["l4"]
    assert (index[ipv4.hash], index[l4.hash]) == (3, 0)

    # descriptor, match and root fields
    action = cpl_regs.descriptor(ipv4, {}, {}, index)
    assert bits(action, 315, 315) == 1 and bits(action, 314, 312) == 3 and bits(action, 307, 302) == ipv4.node_id
    assert action >> 316 == 0 and cpl_regs.descriptor(graph.nodes["ether"], {}, {}, index) >> 312 == 0
    entry = graph.entries(graph.nodes["ether"])[0]
    match = cpl_regs.match_image(1, entry, action)
    assert (bits(match, 394, 389), bits(match, 388, 383), bits(match, 382, 351), bits(match, 350, 319)) == (
        1, 0x3F, 0x800, 0xFFFFFFFF)
    assert bits(match, 318, 0) == action and match >> 395 == 0
    parser = cpl.Parser("p", "ether", 0x8001, 5, 1, [1, 2, 3, 4])
    root = cpl_regs.root_image(parser, action)
    assert (bits(root, 372, 357), bits(root, 356, 353), bits(root, 352, 351)) == (0x8001, 5, 1)
    assert [bits(root, 8 * j + 326, 8 * j + 319) for j in range(4)] == [1, 2, 3, 4] and bits(root, 318, 0) == action
    assert root >> 373 == 0 and digest.IMAGE_WORDS[0] == 13 and digest.IMAGE_WORDS[1] == 12

    # hash profile, key byte 0 on top, field f at 13f + 12 : 13f
    image = cpl_regs.hash_image(ipv4.hash)
    assert image >> 372 == 0 and bits(image, 371, 364) == 0x6D and bits(image, 59, 52) == 0xFA
    assert bits(image, 371, 52) == int.from_bytes(RSS_KEY, "big")
    assert bits(image, 12, 0) == 1 << 12 | 4 << 9 | 3 << 4 | 4
    assert bits(image, 25, 13) == 1 << 12 | 3 << 9 | 31 << 4 | 0 and bits(image, 51, 26) == 0
    image = cpl_regs.hash_image(l4.hash)
    assert [bits(image, 13 * f + 12, 13 * f) for f in range(3)] == [0x100F, 0x110F, 0x1283]

    # the loader writes each profile at its index, twelve staging words, and reuses an identical active entry
    loader = Loader()
    ops = loader.load(graph)
    for slot in (0, 3):
        assert f"W 020 {cpl_regs.table_command(2, 4, 0, slot):x} 0" in ops
        assert f"W 020 {cpl_regs.table_command(4, 4, 0, slot):x} 0" in ops
    loader.commit()
    ops = loader.load(graph)
    assert f"W 020 {cpl_regs.table_command(2, 4, 0, 3):x} 0" not in ops
    assert f"W 020 {cpl_regs.table_command(4, 4, 0, 3):x} 0" in ops
    other = hash_graph({"ipv4": profile(field("base", 0, 4))})
    loader.commit()
    try:
        loader.load(other)
        raise AssertionError("a changed profile at an active index was loaded")
    except ValueError:
        pass
    loader.load(hash_graph({"ipv4": profile(field("base", 0, 4), index=7)}))

    # digest: hash profiles after the tlv profiles, table code 4, twelve words
    loader = Loader()
    loader.load(graph)
    message = digest.image(loader.entries, loader.idle)
    tail = message[-2 * 52:]
    assert tail[:4] == bytes([4, 0, 0, 0]) and tail[52:56] == bytes([4, 0, 3, 0])
    assert int.from_bytes(tail[56:104], "little") == cpl_regs.hash_image(ipv4.hash)
    assert digest.IMAGE_WORDS[4] == 12 and digest.TABLE_ORDER[-1] == 4
    assert list(digest.entry_keys())[-8:] == [(4, 0, index) for index in range(8)]


def hash_limits():
    good = (field("base", 0, 16), field("base", 16, 16), field("frame0", 28, 4))
    assert cpl.hash_profile(profile(*good)).breaks_limit() is None
    refused = (
        profile(field("base", 0, 16), field("base", 16, 16), field("frame0", 0, 5)),
        profile(field("base", 31, 2)),
        profile(field("current", 17, 16)),
        profile({"area": 5, "offset": 0, "length": 1}),
        profile({"area": 7, "offset": 0, "length": 1}),
    )
    for spec in refused:
        try:
            cpl.hash_profile(spec)
            raise AssertionError(f"{spec['fields']} was accepted")
        except ValueError:
            pass
    for spec in (profile(*good, field("base", 0, 1), field("base", 0, 1)), profile(key=KEY_HEX[:-2]),
                 profile(field("base", 0, 17)), profile(field("base", 0, 0)), profile(index=8)):
        try:
            cpl.hash_profile(spec)
            raise AssertionError(f"{spec} was accepted")
        except ValueError:
            pass

    # raw writes: the command answers SLVERR for a broken enabled field, OKAY otherwise
    loader = Loader()
    for spec in refused:
        for command in (cpl_regs.CMD_WRITE, cpl_regs.CMD_WRITE_BAD):
            ops = loader.write_hash_raw(2, spec, command)
            assert ops[-1] == f"W 020 {cpl_regs.table_command(command, 4, 0, 2):x} 2", ops[-1]
            assert loader.entries[(4, 0, 2)].image == 0
    disabled = field("frame0", 0, 5) | {"enable": False}
    accepted = (profile(*good), profile(field("base", 16, 16)), profile(field("current", 0, 16), field("frame2", 16, 16)),
                profile(field("base", 0, 16), field("base", 16, 16), disabled, field("frame0", 0, 4)),
                profile({"area": 6, "offset": 31, "length": 16, "enable": False}))
    for spec in accepted:
        ops = loader.write_hash_raw(2, spec)
        assert ops[-1] == f"W 020 {cpl_regs.table_command(2, 4, 0, 2):x} 0", ops[-1]
        assert loader.entries[(4, 0, 2)].image == cpl_regs.hash_image(cpl.hash_profile(spec, strict=False))
    image = cpl_regs.hash_image(cpl.hash_profile(profile({"area": 5, "offset": 0, "length": 1}), strict=False))
    assert cpl_regs.hash_limit_broken(image) and bits(image, 11, 9) == 5

    # and an entry of the active epoch refuses the write whatever the image
    loader.entries[(4, 0, 2)].member[loader.active] = 1
    assert loader.write_hash_raw(2, profile(*good))[-1].endswith(" 2")


def latency():
    assert rpe_config.LAT_HASH == 1
    assert rpe_config.LATENCY == (22 if rpe_config.SMALL else 52)
    assert rpe_config.LAT_HEAD + 2 * rpe_config.LAT_STAGE + rpe_config.LAT_TLV + rpe_config.LAT_ASSEMBLE + 1 + 2 == 22


# second pass

PAD_ID, TAIL_ID = 2, 3
PAD_LENGTH = {"field-off": 1, "field-len": 1, "mask": "0xff", "multiplier": 1, "add-length": 2}


def pad_graph(headers=0, counters_limit=None):
    """Ethernet, then pads whose length is byte 1 plus 2, ending in an 8-byte tail."""
    limits = {"headers": headers}
    if counters_limit is not None:
        limits["counters"] = [counters_limit]
    nodes = [
        {"name": "ether", "min-hdr-length": 14, "next-proto": {"field-off": 12, "field-len": 2, "table": "ether"}},
        {"name": "pad", "min-hdr-length": 2, "hdr-length": PAD_LENGTH,
         "next-proto": {"field-off": 0, "field-len": 1, "table": "pad"}, "counter": {"index": 0, "op": "increment"},
         "metadata": {"ents": [{"type": "offset", "md-off": 0}, {"type": "length", "md-off": 2},
                               {"hdr-src-off": 2, "length": 2, "md-off": 4}]}},
        {"name": "tail", "min-hdr-length": 8,
         "metadata": {"ents": [{"type": "offset", "md-off": 8}, {"type": "counter", "counter": 0, "md-off": 10},
                               {"hdr-src-off": 0, "length": 8, "md-off": 16}]}},
        {"name": "gre", "min-hdr-length": 4, "next-proto": {"field-off": 2, "field-len": 2, "table": "gre"},
         "flag-fields": {"word-off": 0, "flags": [{"name": "csum", "mask": "0x8000", "size": 4},
                                                  {"name": "key", "mask": "0x2000", "size": 4},
                                                  {"name": "seq", "mask": "0x1000", "size": 4}]},
         "metadata": {"ents": [{"type": "flag-field", "flag": "key", "md-off": 12, "length": 4},
                               {"type": "flag-field", "flag": "seq", "md-off": 24, "length": 4}]}},
    ]
    tables = [{"name": "ether", "ents": [{"key": "0x88b5", "node": "pad"}]},
              {"name": "pad", "ents": [{"key": 1, "node": "pad"}, {"key": 3, "node": "tail"},
                                       {"key": 4, "node": "gre"}]},
              {"name": "gre", "ents": [{"key": "0x88b6", "node": "tail"}]}]
    return cpl.load_graph({"parsers": [{"name": "pad_parser", "root-node": "ether", "limits": limits}],
                           "parse-nodes": nodes, "proto-tables": tables}, name="pad")


def pad_packet(lengths, total):
    """Pads of the given lengths at 14 on, a tail after them, filler up to total bytes."""
    data = bytearray(bytes.fromhex("020000000001020000000002" "88b5"))
    for index, length in enumerate(lengths):
        follow = 1 if index + 1 < len(lengths) else 3
        data += bytes([follow, length - 2, 0xA0 + index, len(data) & 0xFF]) + bytes([0x5A]) * (length - 4)
    data += bytes(range(0xC0, 0xC8))
    data += bytes((0x30 + i) & 0xFF for i in range(total - len(data)))
    return bytes(data[:total])


def le16(value):
    return value.to_bytes(2, "little")


def walk_fields(result):
    """Status word fields of the walk and of the second pass."""
    word = result.status
    return {"exception": word & 0x1F, "stop_node": word >> 5 & 0x3F, "headers": word >> 11 & 0xF,
            "stop_cursor": (word >> 28 & 0x1FF) | (word >> 60 & 1) << 9, "window": word >> 37 & 0x1FF,
            "resume": (word >> 46 & 1, word >> 47 & 0xF, word >> 51 & 0x1FF), "flags": word >> 22 & 0xF,
            "reserved": word >> 61 & 7}


FULL = 0b1000
GAP = 0b0100
TRUNC = 0b0001


def expect_walk(result, exception, stop_node, stop_cursor, headers, resume=(0, 0, 0), flags=FULL, window=256):
    got = walk_fields(result)
    want = {"exception": exception, "stop_node": stop_node, "headers": headers, "stop_cursor": stop_cursor,
            "window": window, "resume": resume, "flags": flags, "reserved": 0}
    assert got == want, (got, want)
    assert result.resumed == bool(resume[0]) and (result.resume_stage, result.resume_cursor) == resume[1:]


def both(graph, data, **kw):
    """Results with the second pass on and off."""
    return (rpe_model.run_packet(graph, data, second_pass=True, **kw),
            rpe_model.run_packet(graph, data, second_pass=False, **kw))


def same_result(one, other):
    return (one.md, one.status, one.l4_code, one.nodes, one.out_len, one.trunc) == (
        other.md, other.status, other.l4_code, other.nodes, other.out_len, other.trunc)


def pass_crossing():
    graph = pad_graph()

    # a pad crossing byte 256 at c = 200, 255 and 256, the last after a pad ending at 256
    for first, second, cursor in ((186, 100, 200), (241, 10, 255), (242, 20, 256)):
        data = pad_packet([first, second], 400)
        tail = cursor + second
        on, off = both(graph, data)
        expect_walk(on, rpe_model.NONE, TAIL_ID, tail, 4, (1, 2, cursor))
        assert on.nodes == [1, PAD_ID, PAD_ID, TAIL_ID]
        assert on.md[0:6] == le16(cursor) + le16(second) + bytes([0xA1, cursor & 0xFF])
        assert on.md[8:12] == le16(tail) + le16(2) and on.md[16:24] == bytes(range(0xC0, 0xC8))
        assert on.md[6:8] == bytes(2) and on.md[12:16] == bytes(4) and on.md[24:] == bytes(104)
        assert [step.second for step in on.trace] == [False, False, True, True]

        # without the second pass the walk stops at the crossing pad, after the first pad's records
        expect_walk(off, rpe_model.TRUNCATED, PAD_ID, cursor, 2)
        assert off.nodes == [1, PAD_ID, PAD_ID] and not off.resumed
        assert off.md[0:6] == le16(14) + le16(first) + bytes([0xA0, 14]) and off.md[6:] == bytes(122)

    # a pad ending at 257 hands over at stage 1
    on, off = both(graph, pad_packet([243], 400))
    expect_walk(on, rpe_model.NONE, TAIL_ID, 257, 3, (1, 1, 14))
    assert on.md[0:12] == le16(14) + le16(243) + bytes([0xA0, 14]) + bytes(2) + le16(257) + le16(1)
    expect_walk(off, rpe_model.TRUNCATED, PAD_ID, 14, 1)
    assert off.md == bytes(128) and off.nodes == [1, PAD_ID]

    # a tail crossing at stage 11, with the counter run on from the first pass
    lengths = [24] * 9 + [22]
    assert 14 + sum(lengths) == 252
    on, off = both(graph, pad_packet(lengths, 300))
    expect_walk(on, rpe_model.NONE, TAIL_ID, 252, 12, (1, 11, 252))
    assert on.nodes == [1] + [PAD_ID] * 10 + [TAIL_ID] and on.md[8:12] == le16(252) + le16(10)
    expect_walk(off, rpe_model.TRUNCATED, TAIL_ID, 252, 11)


def pass_flags():
    graph = pad_graph()
    key, seq = bytes.fromhex("4b455931"), bytes.fromhex("53455131")

    # gre at 248 passes its minimum, and its three flags carry it past byte 256
    data = bytearray(pad_packet([234], 400))
    data[14] = 4
    data[248:264] = bytes.fromhex("b000" "88b6" "00000000") + key + seq
    data[264:272] = bytes(range(0xC0, 0xC8))
    on, off = both(graph, bytes(data))
    expect_walk(on, rpe_model.NONE, TAIL_ID, 264, 4, (1, 2, 248))
    assert on.nodes == [1, PAD_ID, 4, TAIL_ID] and on.md[12:16] == key and on.md[24:28] == seq
    assert on.md[8:10] == le16(264) and on.md[16:24] == bytes(range(0xC0, 0xC8))
    expect_walk(off, rpe_model.TRUNCATED, 4, 248, 2)
    assert off.md[12:16] == bytes(4)

    # with the key alone gre ends at 256 in the head window and the tail hands over
    data[248:260] = bytes.fromhex("2000" "88b6") + key + bytes(range(0xC0, 0xC4))
    on, off = both(graph, bytes(data))
    expect_walk(on, rpe_model.NONE, TAIL_ID, 256, 4, (1, 3, 256))
    assert on.md[12:16] == key and on.md[24:28] == bytes(4) and on.md[16:20] == bytes(range(0xC0, 0xC4))
    expect_walk(off, rpe_model.TRUNCATED, TAIL_ID, 256, 3)
    assert off.md[12:16] == key


def pass_window_end():
    graph = pad_graph()

    # a pad ending at c + 256, the tail after it passes the second window
    data = pad_packet([186, 256], 600)
    on = rpe_model.run_packet(graph, data, second_pass=True)
    expect_walk(on, rpe_model.TRUNCATED, TAIL_ID, 456, 3, (1, 2, 200))
    assert on.nodes == [1, PAD_ID, PAD_ID, TAIL_ID] and on.md[0:4] == le16(200) + le16(256)
    on = rpe_model.run_packet(graph, data[:456], second_pass=True)
    expect_walk(on, rpe_model.LENGTH, TAIL_ID, 456, 3, (1, 2, 200))
    on = rpe_model.run_packet(graph, data[:460], second_pass=True)
    expect_walk(on, rpe_model.TRUNCATED, TAIL_ID, 456, 3, (1, 2, 200))

    # a pad ending at c + 257 fails again in the second pass
    for size, code in ((600, rpe_model.TRUNCATED), (457, rpe_model.TRUNCATED), (456, rpe_model.LENGTH),
                       (300, rpe_model.LENGTH)):
        on = rpe_model.run_packet(graph, pad_packet([186, 257], size), second_pass=True)
        expect_walk(on, code, PAD_ID, 200, 2, (1, 2, 200))
        assert on.nodes == [1, PAD_ID, PAD_ID] and on.md[0:2] == le16(14)

    # a stop at packet offset 512 sets bit 60 and clears bits 36:28
    on = rpe_model.run_packet(graph, pad_packet([242, 256], 700), second_pass=True)
    expect_walk(on, rpe_model.TRUNCATED, TAIL_ID, 512, 3, (1, 2, 256))
    assert on.status >> 28 & 0x1FF == 0 and on.status >> 60 & 1 == 1 and on.md[0:2] == le16(256)

    # the packet ends inside the second window
    data = pad_packet([186, 100], 400)
    expect_walk(rpe_model.run_packet(graph, data[:305], second_pass=True), rpe_model.LENGTH, TAIL_ID, 300, 3,
                (1, 2, 200))
    on = rpe_model.run_packet(graph, data[:308], second_pass=True)
    expect_walk(on, rpe_model.NONE, TAIL_ID, 300, 4, (1, 2, 200))
    assert on.md[16:24] == bytes(range(0xC0, 0xC8))
    on = rpe_model.run_packet(graph, data[:308], err=1, second_pass=True)
    expect_walk(on, rpe_model.NONE, TAIL_ID, 300, 4, (1, 2, 200))

    # held whole in the head window, or ended inside it, never resumes
    for size in (256, 200):
        on, off = both(graph, data[:size])
        assert same_result(on, off) and not on.resumed
        assert walk_fields(on)["exception"] == rpe_model.LENGTH


def pass_cut():
    graph = pad_graph()
    short = pad_packet([186, 100], 600)
    long = pad_packet([186, 180], 600)

    # HOLD_WAIT after the second beat of a segment 1 packet cuts it at 384
    on = rpe_model.run_packet(graph, short, seg=1, hold=20, hold_beat=2, second_pass=True)
    assert (on.out_len, on.trunc) == (384, True)
    expect_walk(on, rpe_model.NONE, TAIL_ID, 300, 4, (1, 2, 200))
    on = rpe_model.run_packet(graph, long, seg=1, hold=20, hold_beat=2, second_pass=True)
    expect_walk(on, rpe_model.TRUNCATED, TAIL_ID, 380, 3, (1, 2, 200))
    on = rpe_model.run_packet(graph, long[:384], seg=1, second_pass=True)
    expect_walk(on, rpe_model.LENGTH, TAIL_ID, 380, 3, (1, 2, 200))
    on = rpe_model.run_packet(graph, long, seg=1, hold=15, hold_beat=2, second_pass=True)
    expect_walk(on, rpe_model.NONE, TAIL_ID, 380, 4, (1, 2, 200))

    # an overflow cut at 384 likewise, and one at 256 ends the packet in the head window
    cut = counters.cut_result(graph, long, 0, 384, 1, second_pass=True)
    assert (cut.out_len, cut.trunc) == (384, True)
    expect_walk(cut, rpe_model.TRUNCATED, TAIL_ID, 380, 3, (1, 2, 200))
    cut = counters.cut_result(graph, short, 0, 384, 1, second_pass=True)
    expect_walk(cut, rpe_model.NONE, TAIL_ID, 300, 4, (1, 2, 200))
    cut = counters.cut_result(graph, long, 0, 256, 1, second_pass=True)
    expect_walk(cut, rpe_model.TRUNCATED, PAD_ID, 200, 2, flags=TRUNC)
    assert same_result(cut, counters.cut_result(graph, long, 0, 256, 1))

    # a rule 2 truncation past the head window
    on = rpe_model.run_packet(graph, short[:384], open_end=True, second_pass=True)
    expect_walk(on, rpe_model.NONE, TAIL_ID, 300, 4, (1, 2, 200))
    on = rpe_model.run_packet(graph, long[:384], open_end=True, second_pass=True)
    expect_walk(on, rpe_model.TRUNCATED, TAIL_ID, 380, 3, (1, 2, 200))

    # a head gap packet, or one cut at its start beat, does not resume
    on, off = both(graph, short, seg=1, hold=40)
    expect_walk(on, rpe_model.TRUNCATED, PAD_ID, 14, 1, flags=GAP | TRUNC, window=128)
    assert same_result(on, off)
    on, off = both(graph, short, hold=40)
    expect_walk(on, rpe_model.TRUNCATED, PAD_ID, 200, 2, flags=TRUNC)
    assert same_result(on, off)


def pass_limits():
    data = pad_packet([186, 100], 400)

    # the header limit and the counter limits run on across passes
    on = rpe_model.run_packet(pad_graph(headers=3), data, second_pass=True)
    expect_walk(on, rpe_model.HEADER_LIMIT, PAD_ID, 200, 3, (1, 2, 200))
    assert on.md[0:4] == le16(200) + le16(100)
    on = rpe_model.run_packet(pad_graph(headers=2), data, second_pass=True)
    expect_walk(on, rpe_model.HEADER_LIMIT, PAD_ID, 14, 2)
    on = rpe_model.run_packet(pad_graph(counters_limit=1), data, second_pass=True)
    expect_walk(on, rpe_model.COUNTER_LIMIT, PAD_ID, 200, 2, (1, 2, 200))
    assert on.md[0:2] == le16(14)

    # a bad entry of the stage read in the second pass
    faults = rpe_model.Faults(matches={(2, "pad", 0)}, match_index={2: 9})
    on = rpe_model.run_packet(pad_graph(), data, faults=faults, second_pass=True)
    expect_walk(on, rpe_model.PARITY, PAD_ID, 200, 3, (1, 2, 200))
    assert on.par == (0, 2, 9) and on.status >> 26 & 1 == 1

    # the handover node is one visit, and RESUMED counts the flag
    stats = counters.Stats()
    for result in (rpe_model.run_packet(pad_graph(), data, second_pass=True),
                   rpe_model.run_packet(pad_graph(), data),
                   rpe_model.run_packet(pad_graph(), data[:200], second_pass=True)):
        stats.add(result)
    assert stats.resumed == 1 and stats.node[1:4] == [3, 6, 1]
    assert stats.exc[rpe_model.NONE] == 1 and stats.exc[rpe_model.TRUNCATED] == 1 and stats.exc[rpe_model.LENGTH] == 1
    assert (counters.REG_RESUMED, 1) in stats.counters()
    assert "R 4a8 1 ffffffff 0" in stats.reads() and "R 4ac 0 ffffffff 0" in stats.reads()


IPV6_OPTIONS_SPEC = {"offset": 2, "pad1": 0, "len-add": 2, "min-tlv": 2,
                     "types": [{"type": 5, "src-off": 2, "length": 2, "md-off": 28}]}
EXT_LENGTH = {"field-off": 1, "field-len": 1, "mask": "0xff", "multiplier": 8, "add-length": 8}
TCP_LENGTH = {"field-off": 12, "field-len": 1, "mask": "0xf0", "multiplier": 4}


def ext_graph():
    """IPv6 with hop-by-hop, routing and destination options, then TCP with its options."""
    ext = {"field-off": 0, "field-len": 1, "table": "ext"}
    nodes = [
        {"name": "ether", "min-hdr-length": 14, "next-proto": {"field-off": 12, "field-len": 2, "table": "ether"}},
        {"name": "ipv6", "min-hdr-length": 40, "csum": "ipv6", "next-proto": {"field-off": 6, "field-len": 1,
                                                                             "table": "ext"},
         "metadata": {"ents": [{"type": "offset", "md-off": 0}]},
         "hash": profile(field("base", 0, 2), key=OTHER_KEY_HEX)},
        {"name": "hbh", "min-hdr-length": 8, "hdr-length": EXT_LENGTH, "next-proto": ext, "tlvs": IPV6_OPTIONS_SPEC,
         "metadata": {"ents": [{"type": "offset", "md-off": 2}]}},
        {"name": "rt", "min-hdr-length": 8, "hdr-length": EXT_LENGTH, "next-proto": ext, "csum": "ipv6-routing",
         "metadata": {"ents": [{"type": "offset", "md-off": 4}, {"hdr-src-off": 3, "length": 1, "md-off": 22}]}},
        {"name": "dst", "min-hdr-length": 8, "hdr-length": EXT_LENGTH, "next-proto": ext, "tlvs": IPV6_OPTIONS_SPEC,
         "metadata": {"ents": [{"type": "offset", "md-off": 6}, {"type": "length", "md-off": 18}]}},
        {"name": "tcp", "min-hdr-length": 20, "hdr-length": TCP_LENGTH, "csum": "tcp",
         "tlvs": {"offset": 20, "pad1": 1, "end": 0, "len-add": 0, "min-tlv": 2,
                  "types": [{"type": 2, "src-off": 2, "length": 2, "md-off": 24}]},
         "metadata": {"ents": [{"type": "offset", "md-off": 10}, {"hdr-src-off": 0, "length": 4, "md-off": 12}]},
         "hash": profile(field("base", 12, 4), field("base", 28, 2))},
    ]
    tables = [{"name": "ether", "ents": [{"key": "0x86dd", "node": "ipv6"}]},
              {"name": "ext", "ents": [{"key": 0, "node": "hbh"}, {"key": 43, "node": "rt"},
                                       {"key": 60, "node": "dst"}, {"key": 6, "node": "tcp"}]}]
    return cpl.load_graph({"parsers": [{"name": "ext_parser", "root-node": "ether"}], "parse-nodes": nodes,
                           "proto-tables": tables}, name="ext")


def ext_packet():
    hbh = IPv6ExtHdrHopByHop(nh=43, autopad=0, options=[HBHOptUnknown(otype=5, optdata=b"\xab\xcd"),
                                                        PadN(optdata=bytes(8))])
    rt = IPv6ExtHdrRouting(nh=60, addresses=[f"2001:db8::{i:x}" for i in range(1, 12)], segleft=0)
    dst = IPv6ExtHdrDestOpt(nh=6, autopad=0, options=[HBHOptUnknown(otype=5, optdata=b"\x56\x78"),
                                                      PadN(optdata=bytes(32))])
    tcp = TCP(sport=1234, dport=80, options=[("MSS", 1460), ("NOP", None), ("WScale", 7), ("SAckOK", b""),
                                            ("NOP", None), ("NOP", None), ("EOL", None)])
    return bytes(Ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / hbh / rt / dst / tcp / Raw(bytes(range(100))))


def layer_offsets(data, layers):
    """Packet offset of each layer in scapy's dissection."""
    packet = Ether(data)
    return [len(data) - len(bytes(packet[layer])) for layer in layers]


def pass_ipv6_chain():
    graph = ext_graph()
    index = graph.hash_profiles()
    data = ext_packet()
    ipv6, hbh, rt, dst, tcp, payload = layer_offsets(data, (IPv6, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting,
                                                            IPv6ExtHdrDestOpt, TCP, Raw))
    assert (ipv6, hbh, rt, dst, tcp, payload, len(data)) == (14, 54, 70, 254, 294, 330, 430)
    assert TCP(data[tcp:]).dataofs * 4 == payload - tcp

    # dst crosses byte 256, its options are parsed from the second window and tcp's region is the third
    on, off = both(graph, data)
    expect_walk(on, rpe_model.NONE, 6, tcp, 6, (1, 4, dst))
    assert on.nodes == [1, 2, 3, 4, 5, 6]
    md = bytearray(128)
    md[0:8] = le16(ipv6) + le16(hbh) + le16(rt) + le16(dst)
    md[10:16] = le16(tcp) + data[tcp:tcp + 4]
    md[18:20] = le16(tcp - dst)
    md[28:30] = b"\x56\x78"
    assert on.md == bytes(md), on.md.hex()
    assert [(engine.stage, engine.offset, engine.length) for engine in on.tlv] == [(2, hbh + 2, 14), (4, dst + 2, 38)]
    region = tcp + 20
    assert on.status >> 64 & 0xFFF == 1 << 5 and on.status >> 27 & 1 == 1
    assert on.status >> (80 + 20 * 5) & 0xFFFFF == (region & 0xFF) | (payload - region) << 8 | 1 << 17

    # tcp pairs with the ipv6 layer of the first pass, scapy's checksum is good
    (check,) = on.l4
    assert (check.start, check.stop, check.result) == (tcp, len(data), GOOD) and on.l4_code == GOOD
    assert on.hash.node == "tcp" and on.hash.data == data[tcp:tcp + 4] + b"\x56\x78"
    assert hash_word(on) == (1, index[graph.nodes["tcp"].hash], serial_toeplitz(RSS_KEY, on.hash.data))

    # without the second pass the walk stops at dst with one region parsed
    expect_walk(off, rpe_model.TRUNCATED, 5, dst, 4)
    assert off.md[0:6] == md[0:6] and off.md[6:8] == bytes(2) and off.md[28:30] == b"\xab\xcd"
    assert off.l4_code == NONE_SUM and off.status >> 64 & 0xFFF == 0 and len(off.tlv) == 1
    assert off.hash.node == "ipv6" and off.hash.data == le16(ipv6)

    # bad checksums, in the payload and in the checksum field
    for position in (len(data) - 1, tcp + 16):
        wrong = bytearray(data)
        wrong[position] ^= 0x01
        assert rpe_model.run_packet(graph, bytes(wrong), second_pass=True).l4_code == BAD

    # the routing header marks the layer unverifiable from the first pass
    routed = bytearray(data)
    routed[rt + 3] = 1
    assert rpe_model.run_packet(graph, bytes(routed), second_pass=True).l4_code == UNVERIFIED

    # a tlv error before the resume point discards the second pass
    broken = bytearray(data)
    broken[hbh + 3] = 0x0D
    on = rpe_model.run_packet(graph, bytes(broken), second_pass=True)
    expect_walk(on, rpe_model.TLV_LENGTH, 3, hbh, 3)
    assert on.nodes == [1, 2, 3] and on.md == bytes(md[0:4]) + bytes(124) and on.l4 == []
    assert on.hash.node == "ipv6" and hash_word(on)[1] == index[graph.nodes["ipv6"].hash]
    assert same_result(on, rpe_model.run_packet(graph, bytes(broken)))

    # a parity error met in the discarded second pass is neither reported nor flagged
    faults = rpe_model.Faults(matches={(4, "dst", 0)}, match_index={4: 3})
    on = rpe_model.run_packet(graph, bytes(broken), faults=faults, second_pass=True)
    expect_walk(on, rpe_model.TLV_LENGTH, 3, hbh, 3)
    assert on.par is None and on.status >> 26 & 1 == 0 and on.nodes == [1, 2, 3]
    on = rpe_model.run_packet(graph, data, faults=faults, second_pass=True)
    expect_walk(on, rpe_model.PARITY, 5, dst, 5, (1, 4, dst))
    assert on.par == (0, 4, 3) and on.status >> 26 & 1 == 1

    # one met in the first pass after the failing region stays
    faults = rpe_model.Faults(matches={(3, "rt", 0)}, match_index={3: 3})
    on = rpe_model.run_packet(graph, bytes(broken), faults=faults, second_pass=True)
    expect_walk(on, rpe_model.TLV_LENGTH, 3, hbh, 3)
    assert on.par == (0, 3, 3) and on.status >> 26 & 1 == 1

    # a tlv error in the second pass keeps the resume and the first region's records
    broken = bytearray(data)
    broken[dst + 3] = 0x30
    on = rpe_model.run_packet(graph, bytes(broken), second_pass=True)
    expect_walk(on, rpe_model.TLV_LENGTH, 5, dst, 5, (1, 4, dst))
    assert on.nodes == [1, 2, 3, 4, 5] and on.md[28:30] == b"\xab\xcd" and on.md[6:8] == le16(dst)
    assert on.md[10:16] == bytes(6) and on.l4 == [] and on.status >> 64 & 0xFFF == 0

    # a head gap packet stops in its 128-byte window
    on, off = both(graph, data, seg=1, hold=40)
    expect_walk(on, rpe_model.TRUNCATED, 4, rt, 3, flags=GAP | TRUNC, window=128)
    assert same_result(on, off)


def pass_checksums():
    graph = cpl.case("csum")
    ids = {name: node.node_id for name, node in graph.nodes.items()}

    # ipv4 crossing 256 behind a 192-byte hop-by-hop header, tcp after it
    hbh = IPv6ExtHdrHopByHop(nh=4, autopad=0, options=[PadN(optdata=bytes(188))])
    inner = IP(src="192.0.2.7", dst="198.51.100.9") / TCP(sport=7, dport=9) / Raw(bytes(range(114)))
    data = bytes(Ether() / IPv6(src="2001:db8::a", dst="2001:db8::b", nh=0) / hbh / inner)
    ip4, tcp = layer_offsets(data, (IP, TCP))
    assert (ip4, tcp, len(data)) == (246, 266, 400)
    on, off = both(graph, data)
    expect_walk(on, rpe_model.NONE, ids["tcp"], tcp, 5, (1, 3, ip4))
    (header,) = on.ip4
    assert (header.start, header.length, header.result) == (ip4, 20, GOOD) and on.status >> 320 & 3 == GOOD
    assert (on.l4[0].start, on.l4[0].stop, on.l4_code) == (tcp, 400, GOOD)
    expect_walk(off, rpe_model.TRUNCATED, ids["ipv4"], ip4, 3)
    assert off.ip4 == [] and off.l4_code == NONE_SUM
    assert on.status >> 64 & 0xFFF == 1 << 2 and on.status >> 120 & 0xFFFFF == 56 | 190 << 8

    # rule 3 with the capacity c + 256
    assert l4_of(graph, data + bytes(102), second_pass=True) == GOOD
    assert l4_of(graph, data + bytes(103), second_pass=True) == UNVERIFIED
    assert l4_of(graph, data + bytes(103), err=1, second_pass=True) == UNVERIFIED

    # a bad header sum in the second window
    wrong = bytearray(data)
    wrong[ip4 + 10] ^= 0x80
    on = rpe_model.run_packet(graph, bytes(wrong), second_pass=True)
    assert on.status >> 320 & 3 == BAD and on.ip4_bad and on.l4_code == GOOD
    wrong = bytearray(data)
    wrong[ip4 + 12] ^= 0x01
    on = rpe_model.run_packet(graph, bytes(wrong), second_pass=True)
    assert on.status >> 320 & 3 == BAD and on.l4_code == BAD

    # tcp crossing at an odd offset, paired with the ipv6 layer of the first pass
    hbh = IPv6ExtHdrHopByHop(nh=6, autopad=0, options=[PadN(optdata=bytes(188))])
    shim = bytes.fromhex("0000" "0086dd")
    body = bytes(IPv6(src="2001:db8::c", dst="2001:db8::d", nh=0) / hbh / TCP(sport=5, dport=6) / Raw(b"odd" * 30))
    data = bytes(Ether(type=0x88B5)) + shim + body
    tcp = 14 + 5 + 40 + 192
    assert tcp == 251 and TCP(data[tcp:]).dport == 6
    on = rpe_model.run_packet(graph, data, second_pass=True)
    expect_walk(on, rpe_model.NONE, ids["tcp"], tcp, 5, (1, 4, tcp))
    assert on.l4_code == GOOD and on.l4[0].stop == len(data)
    wrong = bytearray(data)
    wrong[-2] ^= 0x10
    assert rpe_model.run_packet(graph, bytes(wrong), second_pass=True).l4_code == BAD

    # a first-pass check keeps the head window's capacity
    inner = Ether() / IPv6(src="2001:db8::e", dst="2001:db8::f", nh=0) / IPv6ExtHdrHopByHop(
        nh=6, autopad=0, options=[PadN(optdata=bytes(140))]) / TCP(sport=11, dport=12) / Raw(bytes(60))
    outer = Ether() / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=999, dport=4789) / VXLAN(vni=7) / inner
    data = bytes(outer)
    udp, tcp = layer_offsets(data, (UDP, TCP))
    assert (udp, tcp) == (34, 248)
    on = rpe_model.run_packet(graph, data + bytes(4), second_pass=True)
    expect_walk(on, rpe_model.NONE, ids["tcp"], tcp, 8, (1, 7, tcp))
    assert on.status >> 15 & 3 == 1
    assert [check.result for check in on.l4] == [UNVERIFIED, GOOD] and on.l4[0].rule == 3
    assert [check.result for check in rpe_model.run_packet(graph, data, second_pass=True).l4] == [GOOD, GOOD]
    assert rpe_model.run_packet(graph, data + bytes(4)).l4_code == UNVERIFIED


def pass_latency():
    assert rpe_config.HOLD_WAIT == rpe_model.HOLD_WAIT == 16
    assert rpe_config.LATENCY2 == (55 if rpe_config.SMALL else 90)
    assert rpe_config.PASS_STATUS_EMPTY == rpe_config.LATENCY2 << 8 | 1
    assert (cpl_regs.REG_PASS_CTRL, cpl_regs.REG_PASS_STATUS, counters.REG_RESUMED) == (0x018, 0x01C, 0x4A8)


IHL = {"field-off": 0, "field-len": 1, "mask": "0x0f", "multiplier": 4}
DATA_OFFSET = {"field-off": 12, "field-len": 1, "mask": "0xf0", "multiplier": 4}
V = rpe_model


def stack_graph(bare=False):
    """Ethernet, IP, fragment, TCP, UDP and tunnel nodes, every validator on.

    With bare, Ethernet type 0x88b5 leads to an IPv4 validator without a checksum kind, which the block refuses.
    """
    offset = {"ents": [{"type": "offset", "md-off": 0}]}
    nodes = [
        {"name": "ether", "min-hdr-length": 14, "next-proto": {"field-off": 12, "field-len": 2, "table": "ether"}},
        {"name": "ipv4", "min-hdr-length": 20, "hdr-length": IHL, "csum": "ipv4", "validator": "ipv4",
         "next-proto": {"field-off": 9, "field-len": 1, "table": "ip"}, "metadata": offset},
        {"name": "ipv6", "min-hdr-length": 40, "csum": "ipv6", "validator": "ipv6",
         "next-proto": {"field-off": 6, "field-len": 1, "table": "ip"}, "metadata": offset},
        {"name": "fragment", "min-hdr-length": 8, "csum": "ipv6-fragment",
         "next-proto": {"field-off": 0, "field-len": 1, "table": "ip"}},
        {"name": "tcp", "min-hdr-length": 20, "hdr-length": DATA_OFFSET, "csum": "tcp", "validator": "tcp",
         "metadata": {"ents": [{"hdr-src-off": 0, "length": 4, "md-off": 4}]}},
        {"name": "udp", "min-hdr-length": 8, "csum": "udp", "validator": "udp",
         "next-proto": {"field-off": 2, "field-len": 2, "table": "udp"},
         "metadata": {"ents": [{"hdr-src-off": 0, "length": 4, "md-off": 4}]}},
        {"name": "gre", "min-hdr-length": 4, "validator": "gre",
         "next-proto": {"field-off": 2, "field-len": 2, "table": "ether"}},
        {"name": "vxlan", "min-hdr-length": 8, "validator": "vxlan", "encap": True,
         "metadata": {"ents": [{"hdr-src-off": 4, "length": 3, "md-off": 8}]}},
        {"name": "geneve", "min-hdr-length": 8, "validator": "geneve"},
        {"name": "data", "min-hdr-length": 0},
    ]
    tables = [{"name": "ether", "ents": [{"key": "0x0800", "node": "ipv4"}, {"key": "0x86dd", "node": "ipv6"}]},
              {"name": "ip", "ents": [{"key": 6, "node": "tcp"}, {"key": 17, "node": "udp"},
                                      {"key": 47, "node": "gre"}, {"key": 4, "node": "ipv4"},
                                      {"key": 41, "node": "ipv6"}, {"key": 44, "node": "fragment"}]},
              {"name": "udp", "ents": [{"key": 4789, "node": "vxlan"}, {"key": 6081, "node": "geneve"},
                                       {"default": True, "node": "data"}]}]
    if bare:
        nodes.append({"name": "bare", "min-hdr-length": 20, "validator": "ipv4",
                      "next-proto": {"field-off": 9, "field-len": 1, "table": "ip"}})
        tables[0]["ents"].append({"key": "0x88b5", "node": "bare"})
    return cpl.load_graph({"parsers": [{"name": "stack", "root-node": "ether"}], "parse-nodes": nodes,
                           "proto-tables": tables}, name="stack", strict=not bare)


def probe_graph(validator, min_len=None, conditions=()):
    """Ethernet type 0x88b5, then one leaf with the validator and no length function."""
    least = cpl.VALIDATOR_MIN_LEN[validator]
    probe = {"name": "probe", "min-hdr-length": least if min_len is None else min_len, "validator": validator,
             "csum": cpl.VALIDATOR_CSUM.get(validator, "none"), "conditions": list(conditions), "metadata": {"ents": [{"type": "node", "md-off": 0}]}}
    nodes = [{"name": "ether", "min-hdr-length": 14, "next-proto": {"field-off": 12, "field-len": 2, "table": "t"}},
             probe]
    return cpl.load_graph({"parsers": [{"name": "p", "root-node": "ether"}], "parse-nodes": nodes,
                           "proto-tables": [{"name": "t", "ents": [{"key": "0x88b5", "node": "probe"}]}]},
                          name=f"probe_{validator}")


def probe(validator, header, total=None, **kw):
    """Walk of header behind an Ethernet header, padded to total bytes."""
    data = bytes(Ether(type=0x88B5)) + bytes(header)
    data += bytes(max((total or 0) - len(data), 0))
    return rpe_model.run_packet(probe_graph(validator, **kw), data)


def verdict(result):
    return result.exception, result.validator, result.validation_rule


def failed(validator, rule):
    return V.VALIDATION, cpl.VALIDATORS.index(validator), rule


PASSED = (V.NONE, 0, 0)


def validator_layouts():
    assert (V.VALIDATION, V.VALID_IPV4, V.VALID_GENEVE, V.IPLEN_UNVERIFIED) == (13, 1, 7, 3)
    assert [cpl.VALIDATOR_MIN_LEN[name] for name in cpl.VALIDATORS] == [0, 4, 40, 13, 6, 2, 8, 1]
    assert V.EXCEPTION_NAMES[13] == "VALIDATION"

    # descriptor top field, then the images
    graph = stack_graph()
    for name, code in (("ether", 0), ("ipv4", 1), ("ipv6", 2), ("tcp", 3), ("udp", 4), ("gre", 5), ("vxlan", 6),
                       ("geneve", 7)):
        desc = cpl_regs.descriptor(graph.nodes[name], {}, {}, {})
        assert desc >> 316 == code and bits(desc, 307, 302) == graph.nodes[name].node_id
        assert not cpl_regs.descriptor_refused(desc)
        match = cpl_regs.match_image(2, cpl.TableEntry(6, 0xFF, name, False), desc)
        assert (bits(match, 394, 389), bits(match, 382, 351), bits(match, 318, 316)) == (2, 6, code)
        assert bits(cpl_regs.root_image(cpl.Parser("p", name, 1, 0, 2, [0] * 4), desc), 318, 316) == code

    # a validator that reads past min_len is refused, at the minimum it is not
    for name in cpl.VALIDATORS[1:]:
        least = cpl.VALIDATOR_MIN_LEN[name]
        try:
            probe_graph(name, min_len=least - 1)
            raise AssertionError(f"{name} below its minimum loaded")
        except ValueError:
            pass
        spec = {"parsers": [{"name": "p", "root-node": "probe"}],
                "parse-nodes": [{"name": "probe", "min-hdr-length": least - 1, "validator": name,
                                 "csum": cpl.VALIDATOR_CSUM.get(name, "none")}]}
        short = cpl.load_graph(spec, strict=False)
        desc = cpl_regs.descriptor(short.nodes["probe"], {}, {}, {})
        assert cpl_regs.descriptor_refused(desc)
        assert not cpl_regs.descriptor_refused(desc + (1 << 291))
        root = cpl_regs.root_image(short.parsers[0], desc)
        assert cpl_regs.entry_refused(cpl_regs.TBL_ROOT, root)
        assert cpl_regs.entry_refused(cpl_regs.TBL_MATCH, cpl_regs.match_image(1, cpl.TableEntry(0, 0, "probe", True),
                                                                               desc))
        try:
            Loader().load(short)
            raise AssertionError(f"{name} below its minimum was written")
        except ValueError:
            pass
    try:
        cpl.load_graph({"parsers": [{"name": "p", "root-node": "n"}],
                        "parse-nodes": [{"name": "n", "min-hdr-length": 40, "validator": "ip"}]})
        raise AssertionError("unknown validator loaded")
    except ValueError:
        pass

    # raw writes: refused with SLVERR and no change, accepted otherwise
    loader = Loader()
    good = cpl_regs.root_image(graph.parsers[0], cpl_regs.descriptor(graph.nodes["ipv6"], {}, {}, {}))
    bad = good - (1 << 291)
    ops = loader.write_entry_raw(cpl_regs.TBL_ROOT, 0, 2, bad)
    assert ops[-1] == f"W 020 {cpl_regs.table_command(2, 1, 0, 2):x} 2" and loader.entries[(1, 0, 2)].image == 0
    ops = loader.write_entry_raw(cpl_regs.TBL_ROOT, 0, 2, good)
    assert ops[-1] == f"W 020 {cpl_regs.table_command(2, 1, 0, 2):x} 0" and loader.entries[(1, 0, 2)].image == good
    assert len(ops) == 2 and ops[0].startswith("W 064 ")

    # status word: validator at 326:324 and rule at 330:327, only with the validation code
    result = probe("gre", bytes.fromhex("0001"), 64)
    assert verdict(result) == failed("gre", V.RULE_GRE_VERSION)
    assert result.status >> 324 & 0x7F == 5 | 1 << 3 and result.status >> 331 & 0x1FFFF == 0
    result = probe("gre", bytes.fromhex("4000"), 64)
    assert result.status >> 324 & 0x7F == 5 | 2 << 3
    result = probe("gre", bytes.fromhex("b000"), 64)
    assert verdict(result) == PASSED and result.status >> 324 & 0x7F == 0

    # counters
    stats = counters.Stats()
    stats.add(result)
    stats.add(probe("geneve", b"\x40", 64))
    long_bad = stack_packet(IP(src="10.0.0.1", dst="10.0.0.2", len=1400) / UDP(sport=1, dport=2), 1000)
    stats.add(rpe_model.run_packet(graph, long_bad))
    assert stats.exc[V.VALIDATION] == 1 and stats.ip_length_bad == 1
    assert ("R 568 1 ffffffff 0" in stats.reads() and "R 4b0 1 ffffffff 0" in stats.reads())


def validator_kinds():
    # every checksum kind code beside each validator: an ip validator takes its own kind only
    graph = stack_graph()
    own = {"ipv4": cpl.CSUM_KINDS.index("ipv4"), "ipv6": cpl.CSUM_KINDS.index("ipv6")}
    assert own == {"ipv4": 1, "ipv6": 2}
    for name in cpl.VALIDATORS:
        least = cpl.VALIDATOR_MIN_LEN[name]
        node = cpl.Node("probe", 9, least, None, 0, 0, None, True, False, False, None, 0, None, [], "none",
                        0, [], validator=name)
        base = cpl_regs.descriptor(node, {}, {}, {})
        assert bits(base, 311, 308) == 0
        for kind in range(16):
            desc = base | kind << 308
            refused = name in own and kind != own[name]
            assert cpl_regs.descriptor_refused(desc) == refused, (name, kind)
            root = cpl_regs.root_image(graph.parsers[0], desc)
            match = cpl_regs.match_image(3, cpl.TableEntry(4, 0xFF, "probe", False), desc)
            assert cpl_regs.entry_refused(cpl_regs.TBL_ROOT, root) == refused
            assert cpl_regs.entry_refused(cpl_regs.TBL_MATCH, match) == refused
            loader = Loader()
            ops = loader.write_entry_raw(cpl_regs.TBL_MATCH, 5, 9, match, command=cpl_regs.CMD_WRITE_BAD)
            assert ops[-1] == f"W 020 {cpl_regs.table_command(3, 0, 5, 9):x} {2 if refused else 0}"
            assert loader.entries[(0, 5, 9)].image == (0 if refused else match)
        # one byte below the minimum is refused with the right kind too
        if least:
            assert cpl_regs.descriptor_refused(base - (1 << 291) + (own.get(name, 0) << 308))

    # the graph check, with every named kind
    for name in ("ipv4", "ipv6"):
        for kind in cpl.CSUM_KINDS:
            spec = {"parsers": [{"name": "p", "root-node": "n"}],
                    "parse-nodes": [{"name": "n", "min-hdr-length": 40, "validator": name, "csum": kind}]}
            if kind == name:
                cpl.load_graph(spec)
                continue
            try:
                cpl.load_graph(spec)
                raise AssertionError(f"{name} validator with kind {kind} loaded")
            except ValueError as error:
                assert "checksum kind" in str(error)
            kept = cpl.load_graph(spec, strict=False)
            assert cpl_regs.descriptor_refused(cpl_regs.descriptor(kept.nodes["n"], {}, {}, {}))
            try:
                Loader().load(kept)
                raise AssertionError(f"{name} validator with kind {kind} was written")
            except ValueError:
                pass
    # an ip kind without a validator, or beside another validator, stays legal
    for kind in ("ipv4", "ipv6"):
        for name in ("none", "tcp", "udp", "gre", "vxlan", "geneve"):
            spec = {"parsers": [{"name": "p", "root-node": "n"}],
                    "parse-nodes": [{"name": "n", "min-hdr-length": 40, "validator": name, "csum": kind}]}
            graph_ok = cpl.load_graph(spec)
            assert not cpl_regs.descriptor_refused(cpl_regs.descriptor(graph_ok.nodes["n"], {}, {}, {}))

    # ipv4 in ipv4 in a 200-byte frame: with both kinds the inner end is bounded by the outer one, 14 + 100
    src, dst = "10.0.0.1", "10.0.0.2"
    pkt = IP(src=src, dst=dst, len=100) / IP(src=dst, dst=src, len=120) / UDP(sport=1, dport=2)
    data = stack_packet(pkt, 200)
    result = rpe_model.run_packet(stack_graph(), data)
    assert verdict(result) == failed("ipv4", 4)
    assert bits(result.status, 36, 28) == 34 and bits(result.status, 14, 11) == 2
    assert result.ip_length_code == V.IPLEN_NONE
    # without the kinds no layer opens, the inner node is taken as outermost and passes
    spec = copy.deepcopy(stack_graph().source)
    for node in spec["parse-nodes"]:
        if node["name"] == "ipv4":
            node["csum"] = "none"
    trap = cpl.load_graph(spec, name="trap", strict=False)
    assert verdict(rpe_model.run_packet(trap, data)) == PASSED


def stack_packet(layers, total=None, ether_type=None):
    ether = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
    if ether_type is not None:
        ether.type = ether_type
    data = bytes(ether / layers)
    if total is not None:
        data = data[:total] + bytes(max(total - len(data), 0))
    return data


def validator_rules():
    # ipv4, from the first byte; total length 20 reaches the packet end exactly
    header = bytes(IP(src="10.0.0.1", dst="10.0.0.2", proto=253))
    for first, total, want in ((0x45, 20, PASSED), (0x55, 20, failed("ipv4", 1)), (0x35, 4, failed("ipv4", 1)),
                               (0x44, 20, failed("ipv4", 2)), (0x40, 20, failed("ipv4", 2)),
                               (0x45, 19, failed("ipv4", 3)), (0x46, 23, failed("ipv4", 3)),
                               (0x46, 24, PASSED), (0x45, 24, PASSED), (0x45, 25, failed("ipv4", 4)),
                               (0x4F, 60, failed("ipv4", 4)), (0x45, 0, failed("ipv4", 3))):
        data = bytes([first]) + header[1:2] + total.to_bytes(2, "big") + header[4:]
        result = probe("ipv4", data, 38, min_len=20)
        assert verdict(result) == want, (first, total, verdict(result))
        assert result.ip_length_code == V.IPLEN_NONE

    # ipv6 version, source and destination
    def ipv6(**fields):
        layer = IPv6(**{"src": "2001:db8::1", "dst": "2001:db8::2", "nh": 59, "plen": 0, **fields})
        return bytes(layer)

    cases = [({}, PASSED), ({"version": 4}, failed("ipv6", 1)), ({"src": "ff02::1"}, failed("ipv6", 2)),
             ({"src": "::1"}, failed("ipv6", 2)), ({"src": "::"}, PASSED), ({"src": "::2"}, PASSED),
             ({"src": "fe80::1"}, PASSED), ({"dst": "::1"}, failed("ipv6", 3)),
             ({"dst": "ff01::1"}, failed("ipv6", 3)), ({"dst": "ff00::1"}, failed("ipv6", 3)),
             ({"dst": "ff11::1"}, failed("ipv6", 3)), ({"dst": "ff02::1"}, PASSED), ({"dst": "ff0e::1"}, PASSED),
             ({"dst": "ff12::1"}, PASSED), ({"dst": "fe01::1"}, PASSED),
             ({"src": "::1", "dst": "::1"}, failed("ipv6", 2)), ({"version": 0, "dst": "::1"}, failed("ipv6", 1)),
             ({"plen": 1}, failed("ipv6", 4)), ({"dst": "::1", "plen": 1}, failed("ipv6", 3))]
    for fields, want in cases:
        assert verdict(probe("ipv6", ipv6(**fields))) == want, (fields, want)
    # the ip end against the packet end: equal passes, one past fails, a trailer passes
    assert verdict(probe("ipv6", ipv6(plen=10), 64)) == PASSED
    assert verdict(probe("ipv6", ipv6(plen=9), 64)) == PASSED
    assert verdict(probe("ipv6", ipv6(plen=11), 64)) == failed("ipv6", 4)
    assert verdict(probe("ipv6", ipv6(plen=0xFFFF), 64)) == failed("ipv6", 4)

    # tcp data offset, without a length function
    for offset, want in ((5, PASSED), (4, failed("tcp", 1)), (0, failed("tcp", 1)), (15, PASSED)):
        assert verdict(probe("tcp", bytes(TCP(dataofs=offset)), 64)) == want

    # udp length alone, with no ip layer
    for length, want in ((8, PASSED), (7, failed("udp", 1)), (0, failed("udp", 1)), (0xFFFF, PASSED)):
        assert verdict(probe("udp", bytes(UDP(len=length)), 64)) == want

    # gre version and routing
    for word, want in ((0x0000, PASSED), (0xB000, PASSED), (0x3000, PASSED), (0x0001, failed("gre", 1)),
                       (0x0007, failed("gre", 1)), (0x0080, PASSED), (0x0008, PASSED), (0x4000, failed("gre", 2)),
                       (0x4001, failed("gre", 1))):
        assert verdict(probe("gre", word.to_bytes(2, "big") + b"\x08\x00", 64)) == want, hex(word)
    assert verdict(probe("gre", bytes(GRE(routing_present=1)), 64)) == failed("gre", 2)
    assert verdict(probe("gre", bytes(GRE(version=1)), 64)) == failed("gre", 1)

    # vxlan flags and reserved bytes; the vni bytes are free
    assert verdict(probe("vxlan", bytes(VXLAN(flags=0x08, vni=0xFFFFFF)), 64)) == PASSED
    assert verdict(probe("vxlan", bytes(VXLAN(flags=0x0C, vni=1)), 64)) == failed("vxlan", 2)
    assert verdict(probe("vxlan", bytes(VXLAN(flags=0x00, vni=1)), 64)) == failed("vxlan", 1)
    for index, value in ((0, 0x88), (0, 0x09), (1, 0x01), (2, 0x80), (3, 0x01), (7, 0x01)):
        header = bytearray(bytes(VXLAN(flags=0x08, vni=1)))
        header[index] |= value
        assert verdict(probe("vxlan", bytes(header), 64)) == failed("vxlan", 2), (index, value)
    for index in (4, 5, 6):
        header = bytearray(bytes(VXLAN(flags=0x08)))
        header[index] = 0xFF
        assert verdict(probe("vxlan", bytes(header), 64)) == PASSED
    assert verdict(probe("vxlan", bytes(8), 64)) == failed("vxlan", 1)

    # geneve version
    assert verdict(probe("geneve", bytes(GENEVE(version=0, oam=1, critical=1)), 64)) == PASSED
    for version in (1, 2, 3):
        assert verdict(probe("geneve", bytes(GENEVE(version=version)), 64)) == failed("geneve", 1)

    # no validator never fails
    assert verdict(probe("none", b"\xff" * 40, 64)) == PASSED


def layer_verdict(layers, total=None, **kw):
    result = rpe_model.run_packet(stack_graph(), stack_packet(layers, total), **kw)
    return verdict(result)


def validator_ip_ends():
    graph = stack_graph()
    src, dst = "10.0.0.1", "10.0.0.2"

    # tcp and udp ends against the ip end
    for extra, want in ((0, PASSED), (-1, failed("tcp", 2))):
        pkt = IP(src=src, dst=dst, len=40 + extra) / TCP()
        assert layer_verdict(pkt, 64) == want
        pkt = IP(src=src, dst=dst, len=52 + extra) / TCP(dataofs=8, options=[("NOP", None)] * 12)
        assert layer_verdict(pkt, 80) == want
    for extra, want in ((0, PASSED), (1, failed("udp", 2)), (-1, PASSED)):
        pkt = IP(src=src, dst=dst, len=38) / UDP(len=18 + extra)
        assert layer_verdict(pkt, 64) == want
    assert layer_verdict(IP(src=src, dst=dst) / UDP(len=0), 64) == failed("udp", 1)
    assert layer_verdict(IP(src=src, dst=dst) / UDP(len=7), 64) == failed("udp", 1)
    assert layer_verdict(IP(src=src, dst=dst) / TCP(dataofs=4), 64) == (V.LENGTH, 0, 0)

    # ipv6: a zero udp length stands for the payload length, a jumbogram has no end
    six = {"src": "2001:db8::1", "dst": "2001:db8::2"}
    assert layer_verdict(IPv6(**six) / UDP(len=0), 80) == PASSED
    assert layer_verdict(IPv6(**six, plen=8) / UDP(len=9), 80) == failed("udp", 2)
    assert layer_verdict(IPv6(**six, plen=8) / UDP(len=8), 80) == PASSED
    assert layer_verdict(IPv6(**six, plen=0) / UDP(len=4000), 80) == PASSED
    assert layer_verdict(IPv6(**six, plen=0) / UDP(len=4), 80) == failed("udp", 1)
    assert layer_verdict(IPv6(**six, plen=0) / TCP(dataofs=15), 200) == PASSED
    assert layer_verdict(IPv6(**six, plen=20) / TCP(dataofs=6), 200) == failed("tcp", 2)
    jumbo = rpe_model.run_packet(graph, stack_packet(IPv6(**six, plen=0) / UDP(len=4000), 1000))
    assert verdict(jumbo) == PASSED and jumbo.ip_length_code == V.IPLEN_NONE and jumbo.outer_end is None
    walk = rpe_model.Walk(graph, rpe_model.capture(stack_packet(IPv6(**six, plen=0) / UDP(), 80)), 0)
    walk.run()
    layer = walk.next_layer(None, walk.trace[1])
    assert layer.end_unknown and not layer.end_usable and layer.ipv6

    # fragments: rules on the ip end do not apply, the others do
    first = IP(src=src, dst=dst, flags="MF", len=1500) / UDP(sport=1, dport=2, len=3980)
    assert layer_verdict(first, 1514) == PASSED
    assert layer_verdict(IP(src=src, dst=dst, len=1500) / UDP(sport=1, dport=2, len=3980), 1514) == failed("udp", 2)
    later = IP(src=src, dst=dst, frag=185, proto=17, len=1500) / Raw(bytes(UDP(sport=1, dport=2, len=3980)))
    assert layer_verdict(later, 1514) == PASSED
    later = IP(src=src, dst=dst, frag=185, proto=17, len=1500) / Raw(bytes(4) + bytes.fromhex("0005"))
    assert layer_verdict(later, 1514) == failed("udp", 1)
    assert layer_verdict(IP(src=src, dst=dst, flags="MF", len=40) / TCP(dataofs=10), 120) == PASSED
    assert layer_verdict(IP(src=src, dst=dst, len=40) / TCP(dataofs=10), 120) == failed("tcp", 2)
    frag6 = IPv6(**six, plen=16) / IPv6ExtHdrFragment(m=1) / UDP(len=3980)
    assert layer_verdict(frag6, 1514) == PASSED
    frag6 = IPv6(**six, plen=16) / IPv6ExtHdrFragment(m=1) / UDP(len=7)
    assert layer_verdict(frag6, 100) == failed("udp", 1)
    assert layer_verdict(IPv6(**six, plen=16) / IPv6ExtHdrFragment() / TCP(), 100) == PASSED

    # an inner ip layer against the layer that encloses it
    for inner, want in ((40, PASSED), (41, failed("ipv4", 4)), (30, PASSED)):
        pkt = IP(src=src, dst=dst, len=60) / IP(src=dst, dst=src, len=inner) / UDP()
        assert layer_verdict(pkt, 200) == want
        assert layer_verdict(pkt, 2000) == want
    inner6 = IPv6(**six, plen=20) / IPv6(**six, plen=0) / UDP(len=4000)
    assert layer_verdict(inner6, 200) == PASSED
    for plen, want in ((20, PASSED), (21, failed("ipv6", 4))):
        pkt = IP(src=src, dst=dst, len=80) / IPv6(**six, plen=plen) / UDP()
        assert layer_verdict(pkt, 2000) == want
    # a fragmented outer layer leaves the inner end unchecked, a zero-length one is checked
    pkt = IP(src=src, dst=dst, flags="MF", len=60) / IP(src=dst, dst=src, len=1000) / UDP()
    assert layer_verdict(pkt, 200) == PASSED
    pkt = IP(src=src, dst=dst, len=20) / IP(src=dst, dst=src, len=1000) / UDP()
    assert layer_verdict(pkt, 200) == failed("ipv4", 4)
    pkt = IP(src=src, dst=dst, len=200) / GRE(proto=0x86DD) / IPv6(**six, plen=137) / UDP()
    assert layer_verdict(pkt, 214) == failed("ipv6", 4)
    pkt = IP(src=src, dst=dst, len=200) / GRE(proto=0x86DD) / IPv6(**six, plen=136) / UDP()
    assert layer_verdict(pkt, 214) == PASSED


def ip_length(layers, total, **kw):
    result = rpe_model.run_packet(stack_graph(), stack_packet(layers, total), **kw)
    return result.exception, result.ip_length_code, result.outer_end


def outer_ip_length():
    src, dst = "10.0.0.1", "10.0.0.2"
    six = {"src": "2001:db8::1", "dst": "2001:db8::2"}
    bad, good, unverified = V.IPLEN_BAD, V.IPLEN_GOOD, V.IPLEN_UNVERIFIED

    # a frame held whole checks its outer layer at the node
    for total, size, want in ((186, 200, PASSED), (187, 200, failed("ipv4", 4)), (100, 200, PASSED),
                              (986, 200, failed("ipv4", 4)), (242, 256, PASSED), (243, 256, failed("ipv4", 4))):
        result = rpe_model.run_packet(stack_graph(), stack_packet(IP(src=src, dst=dst, len=total) / UDP(), size))
        assert verdict(result) == want and result.ip_length_code == V.IPLEN_NONE
    for plen, want in ((146, PASSED), (147, failed("ipv6", 4))):
        assert layer_verdict(IPv6(**six, plen=plen) / UDP(), 200) == want

    # past the window the outer end goes to the packet end: above, equal and below
    pkt = IP(src=src, dst=dst, len=1400) / UDP(sport=1, dport=2, len=1380)
    assert ip_length(pkt, 1000) == (V.NONE, bad, 1414)
    assert ip_length(pkt, 1414) == (V.NONE, good, 1414)
    assert ip_length(pkt, 1413) == (V.NONE, bad, 1414)
    assert ip_length(pkt, 1500) == (V.NONE, good, 1414)
    assert ip_length(pkt, 257) == (V.NONE, bad, 1414)
    pkt6 = IPv6(**six, plen=1000) / UDP(sport=1, dport=2, len=1000)
    assert ip_length(pkt6, 1054) == (V.NONE, good, 1054)
    assert ip_length(pkt6, 1053) == (V.NONE, bad, 1054)
    assert ip_length(pkt6, 600) == (V.NONE, bad, 1054)
    assert ip_length(IPv6(**six, plen=0) / UDP(len=0), 600) == (V.NONE, V.IPLEN_NONE, None)
    # a mac error leaves it, a cut by the block makes it unverified
    assert ip_length(pkt, 1000, err=1) == (V.NONE, bad, 1414)
    assert ip_length(pkt, 1414, err=1) == (V.NONE, good, 1414)
    assert ip_length(pkt, 1414, hold=rpe_model.HOLD_WAIT) == (V.NONE, unverified, 1414)
    assert ip_length(pkt, 1414, seg=1, hold=rpe_model.HOLD_WAIT) == (V.NONE, unverified, 1414)
    assert ip_length(pkt, 1414, hold=rpe_model.HOLD_WAIT - 1) == (V.NONE, good, 1414)
    assert ip_length(pkt, 512, open_end=True)[1] == unverified
    for mode in (False, True):
        cut = counters.cut_result(stack_graph(), stack_packet(pkt, 1414), 0, 384, 1, second_pass=mode)
        assert cut.ip_length_code == unverified and cut.trunc
        cut = counters.cut_result(stack_graph(), stack_packet(pkt, 1414), 0, 128, 1, second_pass=mode)
        assert cut.ip_length_code == unverified
    # a header held whole inside a 128-byte gap window is still not a packet held whole
    short = IP(src=src, dst=dst, len=2000) / UDP(sport=1, dport=2)
    assert ip_length(short, 200, seg=1, hold=rpe_model.HOLD_WAIT) == (V.NONE, unverified, 2014)

    # the outer check stands beside a walk that fails later, and inner layers add none
    inner = IP(src=src, dst=dst, len=1400) / IP(src=dst, dst=src, len=1381) / UDP(sport=1, dport=2)
    assert ip_length(inner, 1414) == (V.VALIDATION, good, 1414)
    assert ip_length(inner, 1000) == (V.VALIDATION, bad, 1414)
    inner = IP(src=src, dst=dst, len=1400) / IP(src=dst, dst=src, len=1380) / UDP(sport=1, dport=2)
    assert ip_length(inner, 1000) == (V.NONE, bad, 1414)
    assert ip_length(IP(src=src, dst=dst, version=5, len=100) / UDP(), 1000) == (V.VALIDATION, V.IPLEN_NONE, None)

    # the first counting node with no ip layer before it sets the check, a later one leaves it. Only a node
    # that the table commands refuse opens no layer, so the walk is modelled on a graph that is never loaded.
    bare = IP(src=src, dst=dst, len=1400) / IP(src=dst, dst=src, len=2000) / UDP(sport=1, dport=2)
    result = rpe_model.run_packet(stack_graph(bare=True), stack_packet(bare, 1428, 0x88B5))
    assert result.exception == V.NONE and result.ip_length_code == good and result.outer_end == 1414
    assert [step.node for step in result.trace] == ["ether", "bare", "ipv4", "udp", "data"]
    assert [step.outer for step in result.trace] == [None, 1414, 2034, None, None]
    result = rpe_model.run_packet(stack_graph(bare=True), stack_packet(bare, 1413, 0x88B5))
    assert result.exception == V.NONE and result.ip_length_code == bad and result.outer_end == 1414


def tlv_stop_graph():
    """A TLV region at stage 1 whose key leads to the ipv4 node."""
    graph = stack_graph()
    spec = copy.deepcopy(graph.source)
    spec["parse-nodes"].append({"name": "opts", "min-hdr-length": 8, "tlvs": {"offset": 0},
                                "next-proto": {"field-off": 6, "field-len": 2, "table": "ether"}})
    spec["proto-tables"][0]["ents"].append({"key": "0x88b6", "node": "opts"})
    return cpl.load_graph(spec, name="tlv_stop")


def validator_ranking():
    src, dst = "10.0.0.1", "10.0.0.2"

    # bound failures rank first, the length function too
    header = bytes(IP(src=src, dst=dst, version=5))
    assert verdict(probe("ipv4", header[:16], min_len=20)) == (V.LENGTH, 0, 0)
    assert verdict(probe("ipv4", header[:16] + bytes(4), min_len=20)) == failed("ipv4", 1)
    assert layer_verdict(IP(src=src, dst=dst, ihl=4, version=5), 64) == (V.LENGTH, 0, 0)

    # conditions rank after the validator
    cond = {"field-off": 0, "mask": "0xf000", "value": "0x4000", "code": 9}
    header = bytes(IP(src=src, dst=dst, proto=253))
    for first, want in ((0x45, PASSED), (0x55, failed("ipv4", 1)), (0x44, failed("ipv4", 2))):
        result = probe("ipv4", bytes([first]) + header[1:], 64, min_len=20, conditions=[cond])
        assert verdict(result) == want and result.status >> 18 & 0xF == 0
    result = probe("ipv4", bytes([0x45]) + header[1:], 64, min_len=20, conditions=[dict(cond, negate=True)])
    assert verdict(result) == (V.CONDITION, 0, 0) and result.status >> 18 & 0xF == 9
    result = probe("ipv4", bytes([0x44]) + header[1:], 64, min_len=20, conditions=[dict(cond, negate=True)])
    assert verdict(result) == failed("ipv4", 2) and result.status >> 18 & 0xF == 0
    # a node that fails after its validator passed sets no outer check
    long = bytes([0x45, 0, 0x10, 0]) + header[4:]
    result = probe("ipv4", long, 300, min_len=20, conditions=[dict(cond, negate=True)])
    assert verdict(result) == (V.CONDITION, 0, 0) and result.ip_length_code == V.IPLEN_NONE
    result = probe("ipv4", long, 300, min_len=20, conditions=[cond])
    assert verdict(result) == PASSED and (result.ip_length_code, result.outer_end) == (V.IPLEN_BAD, 14 + 0x1000)

    # the failing node writes nothing: no record, check, depth or header count
    graph = stack_graph()
    vx = stack_packet(IP(src=src, dst=dst) / UDP(sport=1, dport=4789) / VXLAN(flags=0x0C, vni=0xABCDEF), 100)
    result = rpe_model.run_packet(graph, vx)
    assert verdict(result) == failed("vxlan", 2)
    assert result.md[0:8] == le16(14) + bytes(2) + bytes.fromhex("000112b5") and result.md[8:] == bytes(120)
    assert result.status >> 5 & 0x3F == graph.nodes["vxlan"].node_id and result.status >> 28 & 0x1FF == 42
    assert result.status >> 11 & 0xF == 3 and result.status >> 15 & 3 == 0 and result.nodes[-1] == 8
    good = rpe_model.run_packet(graph, stack_packet(IP(src=src, dst=dst) / UDP(sport=1, dport=4789)
                                                    / VXLAN(flags=0x08, vni=0xABCDEF), 100))
    assert verdict(good) == PASSED and good.md[8:11] == bytes.fromhex("abcdef") and good.status >> 15 & 3 == 1
    wrong = rpe_model.run_packet(graph, stack_packet(IP(src=src, dst=dst, version=6) / UDP(), 64))
    assert verdict(wrong) == failed("ipv4", 1) and wrong.ip4 == [] and wrong.md == bytes(128)
    assert wrong.status >> 320 & 0xF == 0 and wrong.l4 == []

    # a TLV exception stands instead of the validation, and clears its fields
    stop = tlv_stop_graph()
    pkt = bytes.fromhex("0108" "00000000" "0800") + bytes(IP(src=src, dst=dst, version=5) / UDP())
    result = rpe_model.run_packet(stop, stack_packet(Raw(pkt), 100, 0x88B6))
    assert verdict(result) == failed("ipv4", 1)
    pkt = bytes.fromhex("0109" "00000000" "0800") + pkt[8:]
    result = rpe_model.run_packet(stop, stack_packet(Raw(pkt), 100, 0x88B6))
    assert verdict(result) == (V.TLV_LENGTH, 0, 0) and result.status >> 324 & 0x7F == 0
    # and an outer check above the failing TLV stage does not count
    pkt = bytes.fromhex("0108" "00000000" "0800") + bytes(IP(src=src, dst=dst, len=1400) / UDP())
    assert rpe_model.run_packet(stop, bytes(Ether(type=0x88B6)) + pkt + bytes(300)).ip_length_code == V.IPLEN_BAD
    pkt = bytes.fromhex("0109") + pkt[2:]
    result = rpe_model.run_packet(stop, bytes(Ether(type=0x88B6)) + pkt + bytes(300))
    assert result.exception == V.TLV_LENGTH and result.ip_length_code == V.IPLEN_NONE


def validator_second_pass():
    """An IPv4 node crossing byte 256 is handed over, and its validator runs on the second window."""
    spec = copy.deepcopy(stack_graph().source)
    spec["parse-nodes"].append({"name": "pad", "min-hdr-length": 2, "hdr-length": PAD_LENGTH,
                                "next-proto": {"field-off": 0, "field-len": 1, "table": "pad"}})
    spec["proto-tables"][0]["ents"].append({"key": "0x88b7", "node": "pad"})
    spec["proto-tables"].append({"name": "pad", "ents": [{"key": 1, "node": "pad"}, {"key": 5, "node": "ipv4"}]})
    graph = cpl.load_graph(spec, name="pad_stack")
    src, dst = "10.0.0.1", "10.0.0.2"

    def packet(total_length, size, start=250, version=4):
        data = bytes(Ether(type=0x88B7)) + bytes([5, start - 14 - 2]) + bytes(start - 16)
        data += bytes(IP(src=src, dst=dst, version=version, len=total_length) / UDP(sport=1, dport=2))
        return data + bytes(size - len(data))

    # held whole in the second window: the end of the packet is the end of that window
    for total, want in ((150, PASSED), (151, failed("ipv4", 4)), (100, PASSED)):
        on, off = both(graph, packet(total, 400))
        assert verdict(on) == want and on.resumed and on.resume_cursor == 250 and on.ip_length_code == 0
        assert verdict(off) == (V.TRUNCATED, 0, 0) and off.ip_length_code == 0
    on, off = both(graph, packet(150, 400, version=6))
    assert verdict(off) == (V.TRUNCATED, 0, 0)
    assert verdict(on) == failed("ipv4", 1) and on.resumed and on.status >> 324 & 0x7F == 1 | 1 << 3
    assert on.trace[-1].second and on.status >> 28 & 0x1FF == 250
    on = rpe_model.run_packet(graph, packet(256, 506), second_pass=True)
    assert verdict(on) == PASSED and on.ip_length_code == 0
    on = rpe_model.run_packet(graph, packet(257, 506), second_pass=True)
    assert verdict(on) == failed("ipv4", 4)

    # longer than the second window: the check goes to the packet end
    for total, size, code in ((350, 600, V.IPLEN_GOOD), (351, 600, V.IPLEN_BAD), (300, 600, V.IPLEN_GOOD),
                              (257, 507, V.IPLEN_GOOD), (258, 507, V.IPLEN_BAD)):
        on = rpe_model.run_packet(graph, packet(total, size), second_pass=True)
        assert verdict(on) == PASSED and (on.ip_length_code, on.outer_end) == (code, 250 + total)
    cut = counters.cut_result(graph, packet(350, 600), 0, 384, 1, second_pass=True)
    assert verdict(cut) == PASSED and cut.ip_length_code == V.IPLEN_UNVERIFIED

    # a first-pass outer check runs on through the second pass
    pkt = IP(src=src, dst=dst, len=600) / GRE(proto=0x88B7) / Raw(bytes([1, 200]) + bytes(200) + bytes([5, 10])
                                                                 + bytes(10)) / IP(src=src, dst=dst, len=100) / UDP()
    data = stack_packet(pkt, 614)
    on = rpe_model.run_packet(graph, data, second_pass=True)
    assert on.resumed and verdict(on) == PASSED and (on.ip_length_code, on.outer_end) == (V.IPLEN_GOOD, 614)
    assert [step.second for step in on.trace][-2:] == [True, True]
    on = rpe_model.run_packet(graph, data[:613], second_pass=True)
    assert verdict(on) == PASSED and on.ip_length_code == V.IPLEN_BAD
    inner = bytearray(data)
    inner[14 + 20 + 4 + 202 + 12 + 2:14 + 20 + 4 + 202 + 12 + 4] = (600 - 20 - 4 - 214 + 1).to_bytes(2, "big")
    on = rpe_model.run_packet(graph, bytes(inner), second_pass=True)
    assert verdict(on) == failed("ipv4", 4) and on.ip_length_code == V.IPLEN_GOOD


@contextmanager
def segments(count):
    """The model and counters built for count segments per beat."""
    saved = (rpe_config.SEGMENTS, rpe_config.LANES, rpe_config.PASS_LANES, rpe_model.SEGMENTS,
             rpe_model.BEAT_BYTES)
    rpe_config.SEGMENTS, rpe_config.LANES, rpe_config.PASS_LANES = count, count, count // 2
    rpe_model.SEGMENTS, rpe_model.BEAT_BYTES = count, count * rpe_model.SEG_BYTES
    try:
        yield
    finally:
        (rpe_config.SEGMENTS, rpe_config.LANES, rpe_config.PASS_LANES, rpe_model.SEGMENTS,
         rpe_model.BEAT_BYTES) = saved


def spans(places):
    return [(where.beat, where.seg, where.end_beat, where.end_seg) for where in places]


def beat_packing():
    with segments(4):
        # 64-byte frames four to a beat, a forced segment taken in the same beat while it is free
        assert spans(rpe_model.place([(64, "a")] * 5)) == [(0, 0, 0, 0), (0, 1, 0, 1), (0, 2, 0, 2),
                                                            (0, 3, 0, 3), (1, 0, 1, 0)]
        assert spans(rpe_model.place([(384, 0), (600, 3), (64, 0)])) == [(0, 0, 0, 2), (0, 3, 1, 3), (2, 0, 2, 0)]
        assert spans(rpe_model.place([(200, 1), (64, 2), (129, 2), (1, "a")])) == [
            (0, 1, 0, 2), (1, 2, 1, 2), (2, 2, 2, 3), (3, 0, 3, 0)]
        assert spans(rpe_model.place([(128, 3), (129, "a"), (9216, "a")])) == [
            (0, 3, 0, 3), (1, 0, 1, 1), (1, 2, 19, 1)]
        assert rpe_model.start_beat_bytes(0) == 512 and rpe_model.start_beat_bytes(3) == 128
    assert spans(rpe_model.place([(64, "a")] * 3 + [(300, 1)])) == [(0, 0, 0, 0), (0, 1, 0, 1), (1, 0, 1, 0),
                                                                    (1, 1, 2, 1)]
    try:
        rpe_model.start_beat_bytes(2)
    except AssertionError:
        pass
    else:
        raise AssertionError("segment 2 accepted in a build of two segments")


def segment3_hold():
    graph = pad_graph()
    short = pad_packet([186, 100], 600)
    long = pad_packet([186, 100], 2000)
    with segments(4):
        # segment 3 waits for segment 0 of the next beat up to HOLD_WAIT - 1 idle cycles
        for hold in range(rpe_model.HOLD_WAIT):
            assert same_result(rpe_model.run_packet(graph, short, seg=3, hold=hold), rpe_model.run_packet(graph, short))
        on, off = both(graph, short, seg=3, hold=rpe_model.HOLD_WAIT)
        expect_walk(on, rpe_model.TRUNCATED, PAD_ID, 14, 1, flags=GAP | TRUNC, window=128)
        assert same_result(on, off) and (on.out_len, on.trunc) == (128, True)
        head = rpe_model.capture(short, seg=3, hold=rpe_model.HOLD_WAIT)
        assert head.window[128:] == bytes(128) and head.data == short[:128]
        head = rpe_model.capture(short[:128], seg=3, hold=40)
        assert (head.out_len, head.cut, head.whole, head.gap) == (128, False, True, False)

        # a start beat released by the wait in the other segments
        on, off = both(graph, short, seg=2, hold=rpe_model.HOLD_WAIT)
        expect_walk(on, rpe_model.TRUNCATED, PAD_ID, 200, 2, flags=TRUNC)
        assert same_result(on, off) and on.out_len == 256
        for seg, cut in ((1, 384), (0, 512)):
            on, off = both(graph, short, seg=seg, hold=rpe_model.HOLD_WAIT)
            expect_walk(on, rpe_model.NONE, TAIL_ID, 300, 4, (1, 2, 200))
            expect_walk(off, rpe_model.TRUNCATED, PAD_ID, 200, 2)
            assert (on.out_len, on.trunc, off.out_len) == (cut, True, cut)
        on = rpe_model.run_packet(graph, pad_packet([186, 200], 600), seg=1, hold=rpe_model.HOLD_WAIT,
                                  second_pass=True)
        expect_walk(on, rpe_model.TRUNCATED, PAD_ID, 200, 2, (1, 2, 200))

        # a later beat at the wait
        for seg, beat, cut in ((3, 2, 640), (3, 3, 1152), (0, 2, 1024), (2, 2, 768)):
            result = rpe_model.run_packet(graph, long, seg=seg, hold=rpe_model.HOLD_WAIT, hold_beat=beat)
            assert (result.out_len, result.trunc) == (cut, True)
            assert result.status == rpe_model.run_packet(graph, long).status
            result = rpe_model.run_packet(graph, long, seg=seg, hold=rpe_model.HOLD_WAIT - 1, hold_beat=beat)
            assert (result.out_len, result.trunc) == (2000, False)


def four_ends():
    graph = cpl.case("csum")
    spoiled = bytearray(EXAMPLE_TCP4)
    spoiled[50] ^= 0x01
    zero = bytearray(EXAMPLE_UDP6)
    zero[60:62] = bytes(2)
    fragment = Ether() / IP(src="1.2.3.4", dst="5.6.7.8", flags="MF") / UDP(sport=1, dport=2, chksum=0)
    frames = [EXAMPLE_TCP4, bytes(spoiled), bytes(zero), bytes(fragment)]
    results = [rpe_model.run_packet(graph, frame) for frame in frames]
    assert [result.l4_code for result in results] == [GOOD, BAD, NONE_SUM, UNVERIFIED]
    with segments(4):
        # four ends in one beat, each result on its own end segment
        places = rpe_model.place([(len(frame), "a") for frame in frames])
        assert rpe_model.end_sidebands(places, results) == {0: (0x3021, 0)}

        # a long packet ending in segment 0 with three short ones behind it
        long_frame = bytes(tcp4(bytes(range(256)) * 2 + b"x" * 100))
        long_result = rpe_model.run_packet(graph, long_frame)
        assert long_result.l4_code == GOOD and len(long_frame) == 666
        places = rpe_model.place([(len(long_frame), 0)] + [(len(frame), "a") for frame in frames[1:]])
        assert spans(places)[0] == (0, 0, 1, 1)
        places = rpe_model.place([(600, 0)] + [(len(frame), "a") for frame in frames[1:]])
        assert rpe_model.end_sidebands(places, [long_result] + results[1:]) == {1: (0x3021, 0)}
    assert rpe_model.end_sidebands(rpe_model.place([(64, "a")] * 4), results) == {0: (0x21, 0), 1: (0x30, 0)}


def pass_pairs():
    graph = pad_graph()
    deep = pad_packet([186, 100], 384)
    with segments(4):
        # resuming packets in segments 0 and 3 of one beat take the two second-pass lanes
        places = rpe_model.place([(384, 0), (600, 3)])
        assert [(where.beat, where.pass_lane) for where in places] == [(0, 0), (0, 1)]
        places = rpe_model.place([(64, "a")] * 4)
        assert [where.pass_lane for where in places] == [0, 0, 1, 1]
        for seg in (0, 3):
            expect_walk(rpe_model.run_packet(graph, deep, seg=seg, second_pass=True), rpe_model.NONE, TAIL_ID, 300,
                        4, (1, 2, 200))

    # a full-window head fills three segments, so no beat starts two in a pair, or two at all with two segments
    rng = random.Random(19)
    for count in (2, 4):
        with segments(count):
            for _ in range(300):
                packets = [(rng.choice([60, 64, 128, 200, 256, 257, 300, 384, 385, 600, 1500]),
                            rng.choice(["a", "a", *range(count)])) for _ in range(30)]
                starts = {}
                for (length, _), where in zip(packets, rpe_model.place(packets)):
                    if length > rpe_model.WINDOW_BYTES:
                        starts.setdefault(where.beat, []).append(where.pass_lane)
                for lanes in starts.values():
                    assert len(lanes) == len(set(lanes)) and len(lanes) <= count // 2, lanes


def statistics_per_cycle():
    graph = cpl.case("five_tuple")
    frames = [tcp_frame(), tcp_frame()[:13], tcp_frame(), bytes(Ether() / IP(proto=17) / UDP())]
    results = [rpe_model.run_packet(graph, frame) for frame in frames]
    with segments(4):
        # four reports in one cycle count in full
        stats = counters.Stats()
        stats.add_cycle(results)
        assert (stats.pkt_in, stats.pkt_out) == (4, 4)
        assert stats.exc[rpe_model.NONE] == 3 and stats.exc[rpe_model.LENGTH] == 1
        assert stats.node[1:4] == [4, 3, 3]
        try:
            stats.add_cycle(results + results[:1])
        except AssertionError:
            pass
        else:
            raise AssertionError("five reports taken in one cycle")

        # lane 0 is the oldest, and the others of the cycle set the overflow bit
        capture = counters.ParityCapture()
        capture.report_cycle([(0, 3, 17), (1, 0, 2), None, (4, 5, 6)])
        assert capture.status == 0x110303 and capture.count == 3
        capture.write_status(3)
        capture.report_cycle([None, None, (2, 1, 6), (3, 7, 1)])
        assert capture.status == 0x60123 and capture.count == 5
        capture.write_status(3)
        capture.report_cycle([None, None, None, (3, 7, 1)])
        assert capture.status == 0x10731 and capture.count == 6
    try:
        counters.Stats().add_cycle(results[:3])
    except AssertionError:
        pass
    else:
        raise AssertionError("three reports taken in one cycle of two lanes")


def main():
    try:
        # the cases below are written for two segments, whatever RPE_SEGMENTS says
        with segments(2):
            five_tuple()
            length_functions()
            windows()
            walk_reports()
            statistics()
            parity_capture()
            digests()
            tlv_serial()
            tlv_walks()
            parity_flag()
            tlv_window_end()
            checksum_examples()
            checksum_rules()
            rss_vectors()
            hash_areas()
            hash_tlv_stop()
            hash_checks()
            hash_images()
            hash_limits()
            latency()
            pass_crossing()
            pass_flags()
            pass_window_end()
            pass_cut()
            pass_limits()
            pass_ipv6_chain()
            pass_checksums()
            pass_latency()
            validator_layouts()
            validator_kinds()
            validator_rules()
            validator_ip_ends()
            outer_ip_length()
            validator_ranking()
            validator_second_pass()
            beat_packing()
            segment3_hold()
            four_ends()
            pass_pairs()
            statistics_per_cycle()
    except AssertionError as error:
        print(f"TEST model_selftest FAIL {error!r}")
        return 1
    print("TEST model_selftest PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

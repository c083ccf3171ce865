import logging
import sys

sys.dont_write_bytecode = True
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
logging.getLogger("scapy").setLevel(logging.ERROR)

from scapy.all import (Ether, ICMP, ICMPv6EchoRequest, IP, IPv6, IPv6ExtHdrFragment,  # noqa: E402
                       IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, Raw, TCP, UDP)
from scapy.layers.vxlan import VXLAN  # noqa: E402

import counters
import cpl
import digest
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
    assert status >> 320 == rpe_model.CSUM_BAD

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
    assert len(reads) == 2 * (5 + 16 + 64)
    assert reads[0] == "R 480 3 ffffffff 0" and reads[1] == "R 484 0 ffffffff 0"
    assert reads[10 + 2 * rpe_model.LENGTH] == "R 520 1 ffffffff 0"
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
    root.image = 0x0102 | 1 << 365
    root.member[1] = 1
    match = loader.entries[(0, 11, 31)]
    match.image = 1 << 387
    match.member[1] = 1
    tlv = loader.entries[(3, 0, 3)]
    tlv.image = 0xAB
    tlv.member[0] = 1
    message = digest.image(loader.entries, 1)
    assert message[:4] == bytes([0, 11, 31, 0]) and message[4 + 48] == 0x08 and len(message) == 4 + 52 + 4 + 48
    assert message[56:62] == bytes([1, 0, 2, 0, 2, 1]) and message[56 + 4 + 45] == 0x20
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


def main():
    try:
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
    except AssertionError as error:
        print(f"TEST model_selftest FAIL {error!r}")
        return 1
    print("TEST model_selftest PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

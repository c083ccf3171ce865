import sys

sys.dont_write_bytecode = True
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import counters
import cpl
import digest
import rpe_model
from cpl import LengthFunction
from cpl_regs import Loader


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
    assert status >> 64 == 0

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
    assert len(reads) == 2 * (2 + 16 + 64)
    assert reads[0] == "R 480 3 ffffffff 0" and reads[1] == "R 484 0 ffffffff 0"
    assert reads[4 + 2 * rpe_model.LENGTH] == "R 520 1 ffffffff 0"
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
    capture.write_status(0)
    assert capture.count == 2
    capture.write_status(1)
    assert capture.status == 0 and capture.count == 0 and capture.irq == 0
    capture.report((3, 2, 1))
    assert capture.status == 0x10231


def digests():
    # FIPS 180-4 example "abc"
    words = digest.digest_words(b"abc")
    assert words[0] == 0xBA7816BF and words[7] == 0xF20015AD
    assert digest.digest_words(b"")[0] == 0xE3B0C442

    loader = Loader()
    assert digest.image(loader.entries, loader.idle) == b""
    root = loader.entries[(1, 0, 2)]
    root.image = 0x0102 | 1 << 361
    root.member[1] = 1
    match = loader.entries[(0, 11, 31)]
    match.image = 1 << 383
    match.member[1] = 1
    tlv = loader.entries[(3, 0, 3)]
    tlv.image = 0xAB
    tlv.member[0] = 1
    message = digest.image(loader.entries, 1)
    assert message[:4] == bytes([0, 11, 31, 0]) and message[4 + 47] == 0x80 and len(message) == 2 * (4 + 48)
    assert message[52:58] == bytes([1, 0, 2, 0, 2, 1]) and message[52 + 4 + 45] == 0x02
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


def main():
    try:
        five_tuple()
        length_functions()
        windows()
        walk_reports()
        statistics()
        parity_capture()
        digests()
    except AssertionError as error:
        print(f"TEST model_selftest FAIL {error!r}")
        return 1
    print("TEST model_selftest PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

import sys

sys.dont_write_bytecode = True
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cpl
import rpe_model
from cpl import LengthFunction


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


def main():
    try:
        five_tuple()
        length_functions()
        windows()
    except AssertionError as error:
        print(f"TEST model_selftest FAIL {error!r}")
        return 1
    print("TEST model_selftest PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import json
import logging
import random
import socket
import subprocess
import sys

sys.dont_write_bytecode = True
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
logging.getLogger("scapy").setLevel(logging.ERROR)

from scapy.all import (Dot1AD, Dot1Q, Ether, GRE, IP, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop,  # noqa: E402
                       IPv6ExtHdrRouting, TCP, UDP, wrpcap)
from scapy.contrib.geneve import GENEVE  # noqa: E402
from scapy.layers.vxlan import VXLAN  # noqa: E402

import cpl  # noqa: E402
import gen_tests as gen  # noqa: E402
import rpe_model  # noqa: E402

SAMPLES = 40

# Checksum verdicts. tshark's checksum status is 0 bad, 1 good, 2 unverified, 3 not present (a zero UDP
# checksum over IPv4) and 4 illegal (a zero UDP checksum over IPv6). The specification reports both zero
# cases as none, because the kernel accepts a zero UDP checksum over IPv6 at this layer and leaves it to
# the socket, so 3 and 4 map to none.
TSHARK_VERDICTS = {0: rpe_model.CSUM_BAD, 1: rpe_model.CSUM_GOOD, 2: rpe_model.CSUM_UNVERIFIED,
                   3: rpe_model.CSUM_NONE, 4: rpe_model.CSUM_NONE}
VERDICT_NAMES = {rpe_model.CSUM_NONE: "none", rpe_model.CSUM_GOOD: "good", rpe_model.CSUM_BAD: "bad",
                 rpe_model.CSUM_UNVERIFIED: "unverified"}
CHECKSUM_FIELDS = {"ipv4": "ip.checksum.status", "tcp": "tcp.checksum.status", "udp": "udp.checksum.status",
                   "icmpv4": "icmp.checksum.status", "icmpv6": "icmpv6.checksum.status"}
CHECKSUM_OPTIONS = ["-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE"]

NODE_KINDS = [("ether", "eth"), ("ipv4", "ip"), ("ipv6", "ipv6"), ("gre", "gre"), ("udp", "udp"), ("tcp", "tcp"),
              ("vxlan", "vxlan"), ("geneve", "geneve"), ("hbh", "hbh"), ("rt", "rt"), ("dst", "dst"),
              ("stag", "vlan"), ("ctag", "vlan"), ("vlan", "vlan"), ("ports", "l4"), ("l4", "l4"), ("ext", "ext")]

SCAPY_KINDS = {Ether: "eth", Dot1Q: "vlan", Dot1AD: "vlan", IP: "ip", IPv6: "ipv6", GRE: "gre", UDP: "udp",
               TCP: "tcp", VXLAN: "vxlan", GENEVE: "geneve", IPv6ExtHdrHopByHop: "hbh",
               IPv6ExtHdrRouting: "rt", IPv6ExtHdrDestOpt: "dst"}

TSHARK_KINDS = {"eth": "eth", "vlan": "vlan", "ieee8021ad": "vlan", "ip": "ip", "ipv6": "ipv6", "gre": "gre",
                "udp": "udp", "tcp": "tcp", "vxlan": "vxlan", "geneve": "geneve", "ipv6.hopopts": "hbh",
                "ipv6.routing": "rt", "ipv6.dstopts": "dst"}

# rule name to tshark fields whose bytes, in order, make the value
TSHARK_FIELDS = {
    "addrs": ["ip.src", "ip.dst"],
    "ethertype": ["eth.type"],
    "src6": ["ipv6.src"],
    "dst6": ["ipv6.dst"],
    "gre_key": ["gre.key"],
    "gre_seq": ["gre.sequence_number"],
    "gre_csum": ["gre.checksum"],
    "vni": ["vxlan.vni", "geneve.vni"],
    "geneve_proto": ["geneve.proto_type"],
    "proto": ["ip.proto", "ipv6.nxt"],
}


def node_kind(name):
    for prefix, kind in NODE_KINDS:
        if name.startswith(prefix):
            return kind
    return None


def same_kind(model, other):
    if model == "l4":
        return other in ("tcp", "udp")
    if model == "ext":
        return other in ("hbh", "rt", "dst")
    return model == other


def scapy_layers(data):
    layers = []
    layer = Ether(data)
    while layer is not None and layer.__class__.__name__ not in ("NoPayload",):
        kind = SCAPY_KINDS.get(type(layer))
        if kind is not None:
            layers.append((kind, len(data) - len(bytes(layer)), layer))
        layer = layer.payload if layer.payload else None
    return layers


def tshark_packets(packets, folder):
    pcap = Path(folder) / "dissect.pcap"
    wrpcap(str(pcap), [Ether(p) for p in packets])
    command = ["tshark", "-r", str(pcap), "-T", "json", "-x", "--no-duplicate-keys",
               "-d", "udp.port==4789,vxlan", "-d", "udp.port==6081,geneve"]
    output = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    result = []
    for frame in json.loads(output):
        layers = []
        collect(frame["_source"]["layers"], layers)
        layers.sort(key=lambda item: item[1])
        result.append(layers)
    return result


def collect(tree, layers):
    for key, value in tree.items():
        if key.endswith("_raw") or not isinstance(value, (dict, list)):
            continue
        values = value if isinstance(value, list) else [value]
        raws = tree.get(key + "_raw")
        if raws is not None and not isinstance(raws[0], list):
            raws = [raws]
        for index, item in enumerate(values):
            if not isinstance(item, dict):
                continue
            if key in TSHARK_KINDS and raws is not None and index < len(raws):
                layers.append((TSHARK_KINDS[key], int(raws[index][1]), item))
            collect(item, layers)


def tshark_field(fields, name):
    raw = fields.get(name + "_raw")
    if raw is None:
        return None
    if isinstance(raw[0], list):
        raw = raw[0]
    return int(raw[1]), int(raw[2])


def tci(layer):
    return (layer.prio << 13 | layer.id << 12 | layer.vlan).to_bytes(2, "big")


def scapy_value(name, layer, offset):
    if name.endswith("_offset"):
        return offset.to_bytes(2, "little")
    if name == "addrs":
        return socket.inet_aton(layer.src) + socket.inet_aton(layer.dst)
    if name == "ports":
        return layer.sport.to_bytes(2, "big") + layer.dport.to_bytes(2, "big")
    if name == "proto":
        return bytes([layer.nh if isinstance(layer, IPv6) else layer.proto])
    if name == "ethertype":
        return layer.type.to_bytes(2, "big")
    if name in ("src6", "dst6", "src6_hi", "src6_lo", "dst6_lo"):
        address = socket.inet_pton(socket.AF_INET6, layer.src if name.startswith("src") else layer.dst)
        return {"src6": address, "dst6": address, "src6_hi": address[:8]}.get(name, address[8:])
    if name == "gre_key":
        return layer.key.to_bytes(4, "big") if layer.key_present else None
    if name == "gre_seq":
        return layer.sequence_number.to_bytes(4, "big") if layer.seqnum_present else None
    if name == "gre_csum":
        return layer.chksum.to_bytes(2, "big") if layer.chksum_present else None
    if name == "vni":
        return layer.vni.to_bytes(3, "big")
    if name == "geneve_proto":
        return layer.proto.to_bytes(2, "big")
    if name in ("tci", "stag_tci", "ctag_tci"):
        return tci(layer)
    if name == "tcp_length":
        return (layer.dataofs * 4).to_bytes(2, "little")
    if name == "ext_length":
        return ((layer.len + 1) * 8).to_bytes(2, "little")
    if name == "geneve_length":
        return (layer.optionlen * 4 + 8).to_bytes(2, "little")
    if name == "rt_type_left":
        return bytes([layer.type, layer.segleft])
    return None


def tshark_value(name, fields, offset, frame):
    if name.endswith("_offset"):
        return offset.to_bytes(2, "little")
    if name == "ports":
        for proto in ("tcp", "udp"):
            source = tshark_field(fields, proto + ".srcport")
            dest = tshark_field(fields, proto + ".dstport")
            if source and dest:
                return frame[source[0]:source[0] + 2] + frame[dest[0]:dest[0] + 2]
        return None
    out = b""
    for field_name in TSHARK_FIELDS.get(name, []):
        place = tshark_field(fields, field_name)
        if place is not None:
            out += frame[place[0]:place[0] + place[1]]
    return out or None


def final_records(result, graph):
    """Records whose bytes no later record overwrites, with the step that made them."""
    records = []
    for step in result.trace:
        if not step.passed:
            continue
        for rule in graph.nodes[step.node].rules:
            base = 32 * (step.depth + 1) if rule.frame else 0
            start = base + rule.md_off
            end = min(base + rule.md_off + rule.length, base + 32)
            records.append((start, end, rule, step))
    final = []
    for index, (start, end, rule, step) in enumerate(records):
        later = records[index + 1:]
        if all(other_end <= start or other_start >= end for other_start, other_end, _, _ in later):
            final.append((start, end, rule, step))
    return final


def samples(name, rng):
    builders = {
        "five_tuple": lambda: gen.ether(rng) / gen.ipv4(rng) / (gen.tcp(rng, []) if rng.randrange(2) else gen.udp(rng)),
        "gre_ipv6_tcp": lambda: (gen.ether(rng) / gen.ipv4(rng) / gen.gre(rng, *[rng.randrange(2) for _ in range(3)])
                                 / gen.ipv6(rng) / gen.tcp(rng)),
        "qinq": lambda: (gen.ether(rng) / Dot1AD(vlan=rng.randrange(4096), prio=rng.randrange(8))
                         / Dot1Q(vlan=rng.randrange(4096)) / gen.ipv4(rng) / gen.udp(rng)),
        "vxlan": lambda: (gen.ether(rng) / gen.ipv4(rng) / UDP(sport=50000, dport=4789) / VXLAN(vni=rng.randrange(1 << 24))
                          / gen.ether(rng) / gen.ipv4(rng) / gen.tcp(rng)),
        "geneve": lambda: (gen.ether(rng) / gen.ipv4(rng) / UDP(sport=50001, dport=6081)
                           / gen.geneve(rng, 0x6558, geneve_options(rng)) / gen.ether(rng) / gen.ipv4(rng) / gen.tcp(rng)),
        "ipv6_ext": lambda: ext_chain(rng),
        "tcp_options": lambda: gen.ether(rng) / gen.ipv4(rng) / gen.tcp(rng),
    }
    return [builders[name]() for _ in range(SAMPLES)]


# the graph's type 1 entry reads the option's first data word, so a type 1 option without data fails the region
def geneve_options(rng):
    return [option for option in gen.geneve_options(rng) if option.type & 0x7F != 1 or option.length]


def ext_chain(rng):
    pkt = gen.ether(rng) / gen.ipv6(rng)
    for kind in rng.sample(["hbh", "rt", "dst"], rng.randrange(1, 4)):
        pkt = pkt / gen.ext_header(rng, kind)
    return pkt / gen.tcp(rng, [])


def check_graph(name, folder):
    graph = cpl.case(name)
    rng = random.Random(sum(map(ord, name)))
    packets = [bytes(pkt) for pkt in samples(name, rng)]
    dissected = tshark_packets(packets, folder)
    checked = 0
    for number, (data, tshark_layers) in enumerate(zip(packets, dissected)):
        result = rpe_model.run_packet(graph, data, port=0)
        if result.exception not in (rpe_model.NONE, rpe_model.NO_TRANSITION):
            return f"{name} packet {number}: model exception {rpe_model.EXCEPTION_NAMES[result.exception]}"
        model = [(node_kind(step.node), step.cursor) for step in result.trace if step.passed]
        scapy = scapy_layers(data)
        for source, layers in (("scapy", [(k, o) for k, o, _ in scapy]), ("tshark", [(k, o) for k, o, _ in tshark_layers])):
            for index, (kind, offset) in enumerate(model):
                if index >= len(layers) or not same_kind(kind, layers[index][0]) or layers[index][1] != offset:
                    found = layers[index] if index < len(layers) else None
                    return f"{name} packet {number}: {source} header {index} is {found}, model {kind} at {offset}"
        for start, end, rule, step in final_records(result, graph):
            got = result.md[start:end]
            index = [i for i, s in enumerate(result.trace) if s is step][0]
            layer = scapy[index][2]
            for source, value in (("scapy", scapy_value(rule.name, layer, step.cursor)),
                                  ("tshark", tshark_value(rule.name, tshark_layers[index][2], step.cursor, data))):
                if value is None:
                    continue
                value = (value + bytes(16))[:end - start]
                if got != value:
                    return (f"{name} packet {number}: {rule.name} at md {start} is {got.hex()}, "
                            f"{source} gives {value.hex()}")
                checked += 1
    return checked


def tshark_checksums(packets, folder):
    """tshark's checksum status of every IPv4, TCP, UDP, ICMP and ICMPv6 layer, in frame order per protocol."""
    pcap = Path(folder) / "checksums.pcap"
    wrpcap(str(pcap), [Ether(p) for p in packets])
    command = ["tshark", "-r", str(pcap), *CHECKSUM_OPTIONS, "-d", "udp.port==4789,vxlan", "-T", "fields",
               "-E", "occurrence=a", "-E", "aggregator=,"]
    for name in CHECKSUM_FIELDS.values():
        command += ["-e", name]
    output = subprocess.run(command, check=True, capture_output=True, text=True).stdout.splitlines()
    if len(output) != len(packets):
        raise RuntimeError(f"tshark gave {len(output)} lines for {len(packets)} frames")
    result = []
    for line in output:
        columns = line.split("\t")
        result.append({kind: [int(v) for v in column.split(",") if v]
                       for kind, column in zip(CHECKSUM_FIELDS, columns)})
    return result


def checksum_frames(rng):
    """Frames with good and spoiled checksums of every kind, as (graph name, label, bytes)."""
    frames = [("csum", label, data) for label, data, _, _ in gen.csum_layer_cases(rng)]
    for kind in gen.FULL_KINDS:
        for size in (64, 200, 300, 1500, 9216):
            for fault in (None, "field", "header", 0):
                if len(bytes(gen.full_head(rng, kind)[0])) <= size:
                    label, data, _, _ = gen.full_case(rng, kind, size, fault)
                    frames.append(("csum", label, data))
    for name in ("gre_ipv6_tcp", "vxlan", "geneve", "ipv6_ext", "tcp_options", "qinq"):
        frames += [(name, f"{name} sample", bytes(pkt)) for pkt in samples(name, rng)]
    return frames


# The model's verdict is compared wherever tshark gives one. The k-th check of a kind in walk order meets the
# k-th layer of that protocol that tshark dissects. tshark does not apply the rules that make a check
# unverified: it validates the layers behind a routing header with segments left (it knows the final
# destination), the TCP of an IP end below the TCP minimum and a range that a trailer past the window
# follows or that runs past the frame. It does not dissect the layers after an IPv4 or IPv6 fragment, a
# UDP length below 8 or this project's shim and bare ICMP ethertypes, and it sees neither a MAC error nor a
# truncation. An unverified model check is therefore compared only when tshark says unverified as well, and
# is otherwise counted as not judged.
def check_checksums(folder):
    rng = random.Random(1100)
    frames = checksum_frames(rng)
    statuses = tshark_checksums([data for _, _, data in frames], folder)
    graphs = {}
    compared = {}
    unjudged = 0
    for (name, label, data), tshark in zip(frames, statuses):
        graph = graphs.setdefault(name, cpl.case(name))
        result = rpe_model.run_packet(graph, data)
        checks = [("ipv4", check.result) for check in result.ip4]
        checks += [(check.kind, check.result) for check in result.l4]
        seen = {}
        for kind, verdict in checks:
            index = seen.get(kind, 0)
            seen[kind] = index + 1
            found = tshark[kind]
            if index >= len(found):
                unjudged += 1
                continue
            other = TSHARK_VERDICTS.get(found[index])
            if verdict == rpe_model.CSUM_UNVERIFIED and other != verdict:
                unjudged += 1
                continue
            if other != verdict:
                return (f"{label}: {kind} check {index} is {VERDICT_NAMES[verdict]} in the model, "
                        f"tshark status {found[index]}")
            compared[(kind, verdict)] = compared.get((kind, verdict), 0) + 1
    needed = [(kind, verdict) for kind in CHECKSUM_FIELDS for verdict in (rpe_model.CSUM_GOOD, rpe_model.CSUM_BAD)]
    needed += [("udp", rpe_model.CSUM_NONE), ("udp", rpe_model.CSUM_UNVERIFIED)]
    missing = [item for item in needed if not compared.get(item)]
    if missing:
        return "no frame compared for " + ", ".join(f"{kind} {VERDICT_NAMES[verdict]}" for kind, verdict in missing)
    total = sum(compared.values())
    print(f"checksums: {total} verdicts compared, {unjudged} not judged by tshark, "
          + ", ".join(f"{kind} {VERDICT_NAMES[verdict]} {count}" for (kind, verdict), count in sorted(compared.items())))
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/model")
    args = parser.parse_args()
    Path(args.out).mkdir(parents=True, exist_ok=True)
    total = 0
    with tempfile.TemporaryDirectory(dir=args.out) as folder:
        for name in ("five_tuple", "gre_ipv6_tcp", "qinq", "vxlan", "geneve", "ipv6_ext", "tcp_options"):
            outcome = check_graph(name, folder)
            if isinstance(outcome, str):
                print(f"TEST dissect_check FAIL {outcome}")
                return 1
            print(f"{name}: {outcome} field comparisons")
            total += outcome
        outcome = check_checksums(folder)
        if isinstance(outcome, str):
            print(f"TEST dissect_check FAIL {outcome}")
            return 1
        total += outcome
    if total == 0:
        print("TEST dissect_check FAIL nothing compared")
        return 1
    print("TEST dissect_check PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

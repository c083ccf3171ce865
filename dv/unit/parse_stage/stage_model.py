#!/usr/bin/env python3
"""Reference model of one parse stage and writer of the stage test vectors.

The node semantics follow the "Parse semantics" section of doc/interface.rst,
the checksum layer and checks its "Checksum validation" section, the hash
profile choice its "Steering hash" and "Parity" sections, the handover and
the stages of the second window its "Second pass" section, and the validators
and the outer IP length check its "Per-layer validators" section.
Structure layouts follow the packed types of rtl/rpe_pkg.sv, most significant
field first.
"""

import argparse
import copy
import os
import random

WINDOW_BYTES = 256
STAGES = 12
RULES = 4
FLAGS = 8
FLAG_PROFILES = 8
TLV_PROFILES = 4
HASH_PROFILES = 8
TB_ENTRIES = 4
STAGE_A = 4
STAGE_B = 11
STAGE_C = 0
# second-pass stages, built with PASS = 1 at the stage numbers of A and B
STAGE_D = STAGE_A
STAGE_E = STAGE_B

# exception codes
NONE, NO_ROOT, PARITY, CONFIG, LENGTH, TRUNCATED, CONDITION = range(7)
COUNTER_LIMIT, ENCAP_LIMIT, NO_TRANSITION, HEADER_LIMIT = range(7, 11)
VALIDATION = 13

# validators, and the bytes from the cursor that each one reads
VALID_NONE, VALID_IPV4, VALID_IPV6, VALID_TCP = range(4)
VALID_UDP, VALID_GRE, VALID_VXLAN, VALID_GENEVE = range(4, 8)
VALIDATOR_MIN_LEN = [0, 4, 40, 13, 6, 2, 8, 1]
# the ip end rule is the fourth of both ip validators
RULE_IP_END = 4

# counter operations and rule sources
COUNT_NONE, COUNT_INCREMENT, COUNT_CLEAR, COUNT_DECREMENT = range(4)
SRC_HEADER, SRC_FLAG, SRC_OFFSET, SRC_LENGTH, SRC_NODE, SRC_COUNTER, SRC_CONST, SRC_NONE = range(8)

# checksum kinds
CSUM_NONE, CSUM_IPV4, CSUM_IPV6, CSUM_IPV6_FRAG, CSUM_IPV6_ROUTING = range(5)
CSUM_TCP, CSUM_UDP, CSUM_ICMPV4, CSUM_ICMPV6 = range(5, 9)
L4_KINDS = (CSUM_TCP, CSUM_UDP, CSUM_ICMPV4, CSUM_ICMPV6)
IP4_CHECKS = 2
L4_CHECKS = 2

COND = [("enable", 1), ("negate", 1), ("offset", 6), ("mask", 16), ("value", 16), ("code", 4)]
RULE = [("enable", 1), ("frame", 1), ("md_off", 5), ("len_m1", 4), ("source", 3), ("arg", 16)]
DESC = [
    ("validator", 3),
    ("hash_enable", 1), ("hash_prof", 3), ("csum_kind", 4), ("node_id", 6), ("leaf", 1), ("overlay", 1), ("encap", 1), ("min_len", 8),
    ("len_enable", 1), ("len_off", 6), ("len_bytes", 3), ("len_mask", 32), ("len_swap", 1),
    ("len_mult", 4), ("len_add", 8), ("flag_enable", 1), ("flag_prof", 3), ("next_off", 6),
    ("next_bytes", 3), ("cond", ("arr", 2, COND)), ("count_op", 2), ("count_idx", 2),
    ("tlv_enable", 1), ("tlv_prof", 2), ("tlv_off", 8), ("rule", ("arr", RULES, RULE)),
]
FLAG = [("enable", 1), ("mask", 16), ("value", 16), ("size", 5)]
FLAG_PROF = [("word_off", 6), ("flag", ("arr", FLAGS, FLAG))]
TLV_TYPE = [("enable", 1), ("tlv_type", 8), ("frame", 1), ("md_off", 5), ("len_m1", 4),
            ("src_off", 8)]
TLV_PROF = [
    ("pad1_enable", 1), ("pad1_type", 8), ("end_enable", 1), ("end_type", 8), ("type_off", 2),
    ("type_mask", 8), ("len_off", 2), ("len_mask", 8), ("len_mult", 4), ("len_add", 8),
    ("min_tlv", 3), ("count_limit", 5), ("types", ("arr", 16, TLV_TYPE)),
]
TAG = [("member", 2), ("member_check", 2), ("parity", 1)]
FLAG_STORE = [("tag", TAG), ("entry", FLAG_PROF)]
TLV_STORE = [("tag", TAG), ("entry", TLV_PROF)]
RECORD = [("valid", 1), ("frame", 1), ("depth", 2), ("md_off", 5), ("len_m1", 4),
          ("immediate", 1), ("source", 16)]
REGION = [("valid", 1), ("prof", 2), ("offset", 8), ("length", 9), ("node_id", 6), ("cursor", 9),
          ("depth", 2)]
PAR = [("valid", 1), ("table_id", 4), ("stage", 4), ("index", 5)]
IP_LAYER = [("valid", 1), ("ipv6", 1), ("fragmented", 1), ("unverifiable", 1), ("end_unknown", 1),
            ("cursor", 9), ("ip_end", 17), ("before_base", 1), ("addr_sum", 16)]
IP4_CHECK = [("valid", 1), ("stage", 4), ("start", 9), ("stop", 9)]
HASH_CHOICE = [("valid", 1), ("prof", 3), ("depth", 2)]
L4_CHECK = [("valid", 1), ("stage", 4), ("kind", 4), ("unverified", 1), ("no_sum", 1),
            ("to_end", 1), ("start", 9), ("range_end", 17), ("ip_valid", 1), ("ipv6", 1),
            ("ip_cursor", 9), ("ip_before_base", 1), ("ip_addr_sum", 16)]
OUTER = [("valid", 1), ("stage", 4), ("ip_end", 17)]
CSUM = [("ip", IP_LAYER), ("ip4", ("arr", IP4_CHECKS, IP4_CHECK)),
        ("l4", ("arr", L4_CHECKS, L4_CHECK)), ("outer", OUTER)]
SLOT = [
    ("valid", 1), ("window", 8 * WINDOW_BYTES), ("win_len", 9), ("whole", 1), ("full", 1),
    ("trunc", 1), ("gap", 1), ("mac_err", 1), ("port", 4), ("epoch", 1), ("lane", 1),
    ("deep_index", 5), ("resumed", 1), ("resume_stage", 4), ("base", 9), ("running", 1),
    ("exc", 5), ("cond_code", 4), ("validator", 3), ("validation_rule", 4), ("parity_err", 1),
    ("stop_node", 6), ("stop_cursor", 9),
    ("desc", DESC), ("cursor", 9), ("depth", 2), ("hdr_count", 4), ("count", ("arr", 4, 8)),
    ("header_limit", 4), ("encap_limit", 2), ("count_limit", ("arr", 4, 8)),
    ("records", ("arr", STAGES, ("arr", RULES, RECORD))), ("regions", ("arr", STAGES, REGION)),
    ("node_valid", STAGES), ("node_trail", ("arr", STAGES, 6)), ("par", PAR), ("csum", CSUM),
    ("hash_trail", ("arr", STAGES, HASH_CHOICE)),
]
TB_ENTRY = [("member", 2), ("action_bad", 1), ("node_value", 6), ("node_mask", 6),
            ("key_value", 32), ("key_mask", 32), ("action", DESC)]
TB_TABLE = [("lookup_bad", 1), ("entry", ("arr", TB_ENTRIES, TB_ENTRY))]
# what a stage sees of a hash profile: its membership and the central check's good bit
TB_HASH = [("member", 2), ("good", 1)]
TB_HASHES = ("arr", HASH_PROFILES, TB_HASH)


def width(spec):
    if isinstance(spec, int):
        return spec
    if isinstance(spec, tuple):
        return spec[1] * width(spec[2])
    return sum(width(sub) for _, sub in spec)


def pack(spec, value):
    if isinstance(spec, int):
        return value & ((1 << spec) - 1)
    if isinstance(spec, tuple):
        element = width(spec[2])
        acc = 0
        for i in reversed(range(spec[1])):
            acc = (acc << element) | pack(spec[2], value[i])
        return acc
    acc = 0
    for name, sub in spec:
        acc = (acc << width(sub)) | pack(sub, value[name])
    return acc


def zero(spec):
    if isinstance(spec, int):
        return 0
    if isinstance(spec, tuple):
        return [zero(spec[2]) for _ in range(spec[1])]
    return {name: zero(sub) for name, sub in spec}


def randomized(spec, rng):
    if isinstance(spec, int):
        return rng.getrandbits(spec)
    if isinstance(spec, tuple):
        return [randomized(spec[2], rng) for _ in range(spec[1])]
    return {name: randomized(sub, rng) for name, sub in spec}


def parity(spec, value):
    return bin(pack(spec, value)).count("1") & 1


assert width(DESC) == 319
assert width(FLAG_PROF) == 310
assert width(TLV_PROF) == 490


# node semantics

def window_byte(slot, offset):
    if offset >= WINDOW_BYTES:
        return 0
    return (slot["window"] >> (8 * offset)) & 0xFF


def big_endian(slot, offset, count):
    value = 0
    for i in range(count):
        value = (value << 8) | window_byte(slot, offset + i)
    return value


def length_function(slot, desc):
    cursor = slot["cursor"]
    count = desc["len_bytes"]
    if count == 0:
        count = 1
    if count > 4:
        count = 4
    value = 0
    for i in range(count):
        value |= window_byte(slot, cursor + desc["len_off"] + i) << (8 * i)
    mask = desc["len_mask"]
    shift = 0
    if mask:
        while not (mask >> shift) & 1:
            shift += 1
    value = (value & mask) >> shift
    if desc["len_swap"]:
        value = int.from_bytes(value.to_bytes(count, "little"), "big")
    return value * desc["len_mult"] + desc["len_add"]


def flag_fields(slot, desc, profile):
    word = big_endian(slot, slot["cursor"] + profile["word_off"], 2)
    present = []
    for flag in profile["flag"]:
        present.append(bool(flag["enable"]) and (word & flag["mask"]) == flag["value"])
    offsets = []
    total = 0
    for i, flag in enumerate(profile["flag"]):
        offsets.append(total)
        if present[i]:
            total += flag["size"]
    return present, offsets, total


def lookup(table, epoch, node, key):
    for index, entry in enumerate(table["entry"]):
        if not (entry["member"] >> epoch) & 1:
            continue
        if (node ^ entry["node_value"]) & entry["node_mask"]:
            continue
        if (key ^ entry["key_value"]) & entry["key_mask"]:
            continue
        return index
    return None


def empty(slot):
    """A slot without a packet: its own and every record, region, node and parity valid bit clear."""
    out = copy.deepcopy(slot)
    out["running"] = 0
    for records in out["records"]:
        for record in records:
            record["valid"] = 0
    for region in out["regions"]:
        region["valid"] = 0
    out["node_valid"] = 0
    for choice in out["hash_trail"]:
        choice["valid"] = 0
    out["par"]["valid"] = 0
    out["csum"]["ip"]["valid"] = 0
    for check in out["csum"]["ip4"] + out["csum"]["l4"]:
        check["valid"] = 0
    out["csum"]["outer"]["valid"] = 0
    return out


def checksum(slot, out, desc, header_len, stage):
    """Checksum layer and checks of a node that passed."""
    kind = desc["csum_kind"]
    cursor = slot["cursor"]
    packet = slot["base"] + cursor
    state = out["csum"]
    ip = slot["csum"]["ip"]
    if kind == CSUM_IPV4:
        state["ip"] = {"valid": 1, "ipv6": 0,
                       "fragmented": int(big_endian(slot, cursor + 6, 2) & 0x3FFF != 0),
                       "unverifiable": 0, "end_unknown": 0, "cursor": cursor,
                       "ip_end": packet + big_endian(slot, cursor + 2, 2),
                       "before_base": 0, "addr_sum": 0}
        for check in state["ip4"]:
            if not check["valid"]:
                check.update({"valid": 1, "stage": stage, "start": cursor,
                              "stop": cursor + header_len})
                break
    elif kind == CSUM_IPV6:
        payload = big_endian(slot, cursor + 4, 2)
        state["ip"] = {"valid": 1, "ipv6": 1, "fragmented": 0, "unverifiable": 0,
                       "end_unknown": int(payload == 0), "cursor": cursor,
                       "ip_end": packet + 40 + payload, "before_base": 0, "addr_sum": 0}
    elif kind == CSUM_IPV6_FRAG:
        if ip["valid"]:
            state["ip"]["fragmented"] = 1
    elif kind == CSUM_IPV6_ROUTING:
        if ip["valid"] and window_byte(slot, cursor + 3) != 0:
            state["ip"]["unverifiable"] = 1
    elif kind in L4_KINDS:
        present = bool(ip["valid"])
        ip_end = ip["ip_end"] if present else 0
        length = big_endian(slot, cursor + 4, 2)
        unverified = (present and (ip["fragmented"] or ip["unverifiable"])) or \
            (not present and kind != CSUM_ICMPV4) or \
            (present and ip_end < packet + desc["min_len"]) or \
            (kind == CSUM_UDP and (length < 8 or packet + length > ip_end))
        check = {
            "valid": 1, "stage": stage, "kind": kind, "unverified": int(unverified),
            "no_sum": int(kind == CSUM_UDP and big_endian(slot, cursor + 6, 2) == 0),
            "to_end": int(kind == CSUM_ICMPV4 and not present), "start": cursor,
            "range_end": packet + length if kind == CSUM_UDP else ip_end,
            "ip_valid": int(present), "ipv6": ip["ipv6"] if present else 0,
            "ip_cursor": ip["cursor"] if present else 0,
            "ip_before_base": ip["before_base"] if present else 0,
            "ip_addr_sum": ip["addr_sum"] if present else 0}
        for index in range(L4_CHECKS):
            if not state["l4"][index]["valid"]:
                state["l4"][index] = check
                break


def validate(slot, desc):
    """Failing rule of the node's validator, 0 when it passes, and the IP end it offers as the
    outer check, or None."""
    kind = desc["validator"]
    cursor = slot["cursor"]
    packet = slot["base"] + cursor
    ip = slot["csum"]["ip"]
    usable = ip["valid"] and not ip["fragmented"] and not ip["end_unknown"]
    first = window_byte(slot, cursor)

    def ip_end_rule(end):
        if ip["valid"]:
            return (RULE_IP_END if usable and end > ip["ip_end"] else 0), None
        if slot["whole"]:
            return (RULE_IP_END if end > slot["base"] + slot["win_len"] else 0), None
        return 0, end

    if kind == VALID_IPV4:
        ihl = first & 0xF
        total = big_endian(slot, cursor + 2, 2)
        if first >> 4 != 4:
            return 1, None
        if ihl < 5:
            return 2, None
        if total < 4 * ihl:
            return 3, None
        return ip_end_rule(packet + total)
    if kind == VALID_IPV6:
        source = big_endian(slot, cursor + 8, 16)
        destination = big_endian(slot, cursor + 24, 16)
        payload = big_endian(slot, cursor + 4, 2)
        if first >> 4 != 6:
            return 1, None
        if source >> 120 == 0xFF or source == 1:
            return 2, None
        if destination == 1 or (destination >> 120 == 0xFF and (destination >> 112) & 0xF <= 1):
            return 3, None
        # a jumbogram has no end to check
        if payload == 0:
            return 0, None
        return ip_end_rule(packet + 40 + payload)
    if kind == VALID_TCP:
        offset = window_byte(slot, cursor + 12) >> 4
        if offset < 5:
            return 1, None
        if usable and packet + 4 * offset > ip["ip_end"]:
            return 2, None
        return 0, None
    if kind == VALID_UDP:
        length = big_endian(slot, cursor + 4, 2)
        if ip["valid"] and ip["ipv6"] and length == 0:
            return 0, None
        if length < 8:
            return 1, None
        if usable and packet + length > ip["ip_end"]:
            return 2, None
        return 0, None
    if kind == VALID_GRE:
        if window_byte(slot, cursor + 1) & 0x7:
            return 1, None
        if first & 0x40:
            return 2, None
        return 0, None
    if kind == VALID_VXLAN:
        if not first & 0x08:
            return 1, None
        if first & 0xF7 or big_endian(slot, cursor + 1, 3) or window_byte(slot, cursor + 7):
            return 2, None
        return 0, None
    if kind == VALID_GENEVE:
        return (1 if first >> 6 else 0), None
    return 0, None


def process(slot, flag_profiles, tlv_profiles, hash_profiles, table, stage, second=False,
            mode=0):
    if not slot["valid"]:
        return empty(slot)
    out = copy.deepcopy(slot)
    if not slot["running"]:
        return out
    if second and stage < slot["resume_stage"]:
        return out

    desc = slot["desc"]
    cursor = slot["cursor"]
    limit = slot["win_len"]
    bound_code = LENGTH if slot["whole"] else TRUNCATED
    out["records"][stage] = zero(("arr", RULES, RECORD))
    out["regions"][stage] = zero(REGION)
    out["hash_trail"][stage] = zero(HASH_CHOICE)
    out["node_valid"] |= 1 << stage
    out["node_trail"][stage] = desc["node_id"]

    def stop(code, cond_code=0, par=None, rule=0):
        # a truncation in a head lane walk in mode on hands the walk over instead, and the slot
        # leaves as it came
        if code == TRUNCATED and not second and mode and slot["full"] and not slot["gap"] \
                and not slot["resumed"]:
            handed = copy.deepcopy(slot)
            handed["running"] = 0
            handed["resumed"] = 1
            handed["resume_stage"] = stage
            return handed
        out["running"] = 0
        out["exc"] = code
        out["cond_code"] = cond_code
        out["validator"] = desc["validator"] if code == VALIDATION else 0
        out["validation_rule"] = rule
        out["stop_node"] = desc["node_id"]
        out["stop_cursor"] = cursor
        if code == PARITY:
            out["parity_err"] = 1
            table_id, index = par
            out["par"] = {"valid": 1, "table_id": table_id, "stage": stage, "index": index}
        return out

    # named profiles in the order flag-field, TLV, hash, each as (good, member, table, index)
    named = []
    for enable, profiles, spec, table_id, field in (
            ("flag_enable", flag_profiles, FLAG_PROF, 2, "flag_prof"),
            ("tlv_enable", tlv_profiles, TLV_PROF, 3, "tlv_prof")):
        if desc[enable]:
            tag = profiles[desc[field]]["tag"]
            good = parity(spec, profiles[desc[field]]["entry"]) == tag["parity"] and \
                tag["member"] == tag["member_check"]
            named.append((good, tag["member"], table_id, desc[field]))
    if desc["hash_enable"]:
        profile = hash_profiles[desc["hash_prof"]]
        named.append((bool(profile["good"]), profile["member"], 4, desc["hash_prof"]))

    # parity, then configuration
    for good, _, table_id, index in named:
        if not good:
            return stop(PARITY, par=(table_id, index))
    for _, member, _, _ in named:
        if not (member >> slot["epoch"]) & 1:
            return stop(CONFIG)

    # minimum bound
    if cursor + desc["min_len"] > limit:
        return stop(bound_code)

    # length function
    if desc["len_enable"]:
        base = length_function(slot, desc)
        if base < desc["min_len"]:
            return stop(LENGTH)
    else:
        base = desc["min_len"]

    # flag fields
    present, offsets, total = [False] * FLAGS, [0] * FLAGS, 0
    if desc["flag_enable"]:
        present, offsets, total = flag_fields(slot, desc, flag_profiles[desc["flag_prof"]]["entry"])
    header_len = base + total

    # header bound
    if cursor + header_len > limit:
        return stop(bound_code)

    # validator
    rule, outer_end = validate(slot, desc)
    if rule:
        return stop(VALIDATION, rule=rule)

    # conditions
    for cond in desc["cond"]:
        if not cond["enable"]:
            continue
        value = big_endian(slot, cursor + cond["offset"], 2)
        if ((value & cond["mask"]) == cond["value"]) == bool(cond["negate"]):
            return stop(CONDITION, cond["code"])

    # counters
    count = list(slot["count"])
    index = desc["count_idx"]
    if desc["count_op"] == COUNT_INCREMENT:
        count[index] = min(count[index] + 1, 255)
        if count[index] > slot["count_limit"][index]:
            return stop(COUNTER_LIMIT)
    elif desc["count_op"] == COUNT_DECREMENT:
        count[index] = max(count[index] - 1, 0)
    elif desc["count_op"] == COUNT_CLEAR:
        count[index] = 0

    # encapsulation
    depth = slot["depth"]
    if desc["encap"]:
        depth += 1
        allowed = 2 if slot["encap_limit"] == 3 else slot["encap_limit"]
        if depth > allowed or depth >= 3:
            return stop(ENCAP_LIMIT)

    # the node passed
    out["hdr_count"] = (slot["hdr_count"] + 1) & 0xF
    out["depth"] = depth
    out["count"] = count
    checksum(slot, out, desc, header_len, stage)
    if outer_end is not None and not out["csum"]["outer"]["valid"]:
        out["csum"]["outer"] = {"valid": 1, "stage": stage, "ip_end": outer_end}
    if desc["hash_enable"]:
        out["hash_trail"][stage] = {"valid": 1, "prof": desc["hash_prof"], "depth": depth}

    for r, rule in enumerate(desc["rule"]):
        source = rule["source"]
        if not rule["enable"] or source == SRC_NONE:
            continue
        if source == SRC_FLAG and not present[rule["arg"] & 7]:
            continue
        record = {"valid": 1, "frame": rule["frame"], "depth": depth, "md_off": rule["md_off"],
                  "len_m1": rule["len_m1"], "immediate": int(source not in (SRC_HEADER, SRC_FLAG))}
        if source == SRC_HEADER:
            record["source"] = cursor + (rule["arg"] & 0xFF)
        elif source == SRC_FLAG:
            record["source"] = cursor + base + offsets[rule["arg"] & 7]
        elif source == SRC_OFFSET:
            record["source"] = slot["base"] + cursor
        elif source == SRC_LENGTH:
            record["source"] = header_len
        elif source == SRC_NODE:
            record["source"] = desc["node_id"]
        elif source == SRC_COUNTER:
            record["source"] = count[rule["arg"] & 3]
        else:
            record["source"] = rule["arg"]
        out["records"][stage][r] = record

    if desc["tlv_enable"] and desc["tlv_off"] < header_len:
        out["regions"][stage] = {
            "valid": 1, "prof": desc["tlv_prof"], "offset": cursor + desc["tlv_off"],
            "length": header_len - desc["tlv_off"], "node_id": desc["node_id"], "cursor": cursor,
            "depth": depth}

    if desc["leaf"]:
        return stop(NONE)

    # transition
    key_bytes = min(desc["next_bytes"], 4)
    key = big_endian(slot, cursor + desc["next_off"], key_bytes)
    if table["lookup_bad"]:
        return stop(PARITY, par=(0, 0))
    hit = lookup(table, slot["epoch"], desc["node_id"], key)
    if hit is None:
        return stop(NO_TRANSITION)
    header_limit = slot["header_limit"]
    if header_limit == 0 or header_limit > STAGES:
        header_limit = STAGES
    if out["hdr_count"] >= header_limit or stage == STAGES - 1:
        return stop(HEADER_LIMIT)
    if table["entry"][hit]["action_bad"]:
        return stop(PARITY, par=(0, hit))
    out["desc"] = copy.deepcopy(table["entry"][hit]["action"])
    if not desc["overlay"]:
        out["cursor"] = cursor + header_len
    return out


# stimulus

class Builder:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.vectors = []

    def window(self, data, fill=True):
        rng = self.rng
        body = list(data)
        if fill:
            body += [rng.getrandbits(8) for _ in range(WINDOW_BYTES - len(body))]
        body = (body + [0] * WINDOW_BYTES)[:WINDOW_BYTES]
        return sum(b << (8 * i) for i, b in enumerate(body))

    def store(self, spec, entry, member=3, check=None, bad=False):
        tag = {"member": member, "member_check": member if check is None else check,
               "parity": parity(spec, entry) ^ int(bad)}
        return {"tag": tag, "entry": entry}

    def gre_profile(self):
        profile = zero(FLAG_PROF)
        for i, mask in enumerate((0x8000, 0x2000, 0x1000)):
            profile["flag"][i] = {"enable": 1, "mask": mask, "value": mask, "size": 4}
        return profile

    def profiles(self):
        rng = self.rng
        flags = [self.store(FLAG_PROF, self.gre_profile())]
        for _ in range(FLAG_PROFILES - 1):
            profile = randomized(FLAG_PROF, rng)
            profile["word_off"] = rng.randrange(0, 8)
            flags.append(self.store(FLAG_PROF, profile))
        tlvs = [self.store(TLV_PROF, randomized(TLV_PROF, rng)) for _ in range(TLV_PROFILES)]
        return flags, tlvs

    def hashes(self, good=(), bad=(), member=None):
        """Hash profiles seen by the stage: all good members of both epochs unless listed."""
        profiles = [{"member": 3, "good": 1} for _ in range(HASH_PROFILES)]
        for index in bad:
            profiles[index]["good"] = 0
        for index, value in (member or {}).items():
            profiles[index]["member"] = value
        return profiles

    def desc(self, **fields):
        value = zero(DESC)
        value["len_bytes"] = 1
        value.update(fields)
        return value

    def rule(self, source, arg=0, md_off=0, len_m1=1, frame=0):
        return {"enable": 1, "frame": frame, "md_off": md_off, "len_m1": len_m1,
                "source": source, "arg": arg}

    def table(self, entries=(), lookup_bad=0):
        rng = self.rng
        table = zero(TB_TABLE)
        table["lookup_bad"] = lookup_bad
        for i in range(TB_ENTRIES):
            entry = randomized(TB_ENTRY, rng)
            entry["member"] = 0
            entry["action_bad"] = 0
            table["entry"][i] = entry
        for i, fields in enumerate(entries):
            entry = table["entry"][i]
            entry.update({"member": 3, "node_mask": 0x3F, "key_mask": 0xFFFFFFFF})
            entry.update(fields)
        return table

    def slot(self, data=b"", cursor=0, desc=None, **fields):
        rng = self.rng
        slot = randomized(SLOT, rng)
        slot.update({"valid": 1, "running": 1, "exc": NONE, "cond_code": 0, "validator": 0,
                     "validation_rule": 0, "parity_err": 0,
                     "win_len": 256, "whole": 0, "full": 1, "cursor": cursor, "depth": 0,
                     "hdr_count": rng.randrange(0, 3), "header_limit": 0, "encap_limit": 3,
                     "count_limit": [255] * 4, "epoch": rng.getrandbits(1),
                     "base": 0, "resume_stage": rng.randrange(0, STAGES)})
        slot.update(fields)
        slot["window"] = self.window(data)
        if slot["whole"]:
            mask = (1 << (8 * slot["win_len"])) - 1
            slot["window"] &= mask
        slot["desc"] = desc if desc is not None else self.desc()
        if "csum" not in fields:
            slot["csum"] = self.csum_state()
        return slot

    def csum_state(self, ip=None, ip4=None, l4=None):
        """Random checksum state of a walk: checks fill from index 0, and an absent layer is
        all zero, as the lane's entry slot makes it."""
        rng = self.rng
        state = randomized(CSUM, rng)
        if ip is None:
            ip = rng.random() < 0.6
        if ip is False:
            state["ip"] = zero(IP_LAYER)
        elif ip is not True:
            state["ip"] = dict(zero(IP_LAYER), **ip)
        else:
            state["ip"]["valid"] = 1
            state["ip"]["ip_end"] = rng.choice([rng.randrange(0, 300),
                                                rng.getrandbits(17)])
        used = {"ip4": ip4 if ip4 is not None else rng.randrange(3),
                "l4": l4 if l4 is not None else rng.randrange(3)}
        for name, count in used.items():
            for index, check in enumerate(state[name]):
                check["valid"] = int(index < count)
                check["stage"] = rng.randrange(4)
        return state

    def add(self, name, slot, table=None, flags=None, tlvs=None, hashes=None, mode=0):
        default_flags, default_tlvs = self.profiles()
        self.vectors.append({
            "name": name, "slot": slot, "mode": mode,
            "table": table if table is not None else self.table(),
            "flags": flags if flags is not None else default_flags,
            "tlvs": tlvs if tlvs is not None else default_tlvs,
            "hashes": hashes if hashes is not None else self.hashes()})


def header_at(cursor, header, prefix_fill=0x5A):
    return bytes([prefix_fill] * cursor) + bytes(header)


def length_sweep(b):
    rng = b.rng
    masks = {
        1: [0xFF, 0x0F, 0xF0, 0x3F, 0x80, 0x00],
        2: [0xFFFF, 0x0FF0, 0xFF00, 0x0380, 0x8000],
        3: [0xFFFFFF, 0x00FFF0, 0xF00000, 0x0F0F00],
        4: [0xFFFFFFFF, 0x0000FF00, 0xFF000000, 0x00FFFF00, 0x40000000],
    }
    for count, mask_list in masks.items():
        for mask in mask_list:
            for swap in (0, 1):
                for mult in range(16):
                    cursor = rng.randrange(0, 48)
                    field = [rng.getrandbits(8) for _ in range(4)]
                    if rng.random() < 0.5:
                        field = [rng.randrange(0, 4)] + [0] * 3
                    off = rng.randrange(0, 64)
                    data = bytearray(rng.getrandbits(8) for _ in range(cursor + 68))
                    data[cursor + off:cursor + off + 4] = bytes(field)
                    desc = b.desc(node_id=rng.randrange(64), leaf=1, len_enable=1, len_off=off,
                                  len_bytes=count, len_mask=mask, len_swap=swap, len_mult=mult,
                                  len_add=rng.choice([0, 1, 8, 100, 255]),
                                  min_len=rng.randrange(0, 9))
                    desc["rule"][0] = b.rule(SRC_LENGTH, md_off=4)
                    b.add(f"len b{count} m{mask:x} s{swap} x{mult}", b.slot(data, cursor, desc))
    for count in (0, 5, 6, 7):
        for _ in range(8):
            cursor = rng.randrange(0, 48)
            data = bytes(rng.getrandbits(8) for _ in range(cursor + 68))
            desc = b.desc(leaf=1, len_enable=1, len_off=rng.randrange(64), len_bytes=count,
                          len_mask=rng.getrandbits(32) & 0x0000003F, len_swap=rng.getrandbits(1),
                          len_mult=rng.randrange(16), len_add=rng.getrandbits(8))
            desc["rule"][0] = b.rule(SRC_LENGTH)
            b.add(f"len bytes {count}", b.slot(data, cursor, desc))


def protocols(b):
    rng = b.rng
    tcp = b.desc(node_id=6, leaf=1, min_len=20, len_enable=1, len_off=12, len_bytes=1,
                 len_mask=0xF0, len_mult=4)
    tcp["rule"][0] = b.rule(SRC_HEADER, arg=0, md_off=12, len_m1=3)
    tcp["rule"][1] = b.rule(SRC_LENGTH, md_off=16)
    for ihl in (5, 6, 15, 4):
        ipv4 = b.desc(node_id=4, min_len=20, len_enable=1, len_off=0, len_bytes=1, len_mask=0x0F,
                      len_mult=4, next_off=9, next_bytes=1)
        ipv4["rule"][0] = b.rule(SRC_OFFSET, md_off=0)
        ipv4["rule"][1] = b.rule(SRC_HEADER, arg=12, md_off=4, len_m1=7)
        ipv4["rule"][2] = b.rule(SRC_LENGTH, md_off=20)
        header = [0x40 | ihl, 0, 0, 60] + [0] * 5 + [6] + [0] * 50
        table = b.table([{"node_value": 4, "key_value": 6, "action": tcp}])
        b.add(f"ipv4 ihl {ihl}", b.slot(header_at(14, header), 14, ipv4), table)
    for doff in (5, 8, 15):
        header = [0] * 12 + [doff << 4] + [0] * 60
        b.add(f"tcp doff {doff}", b.slot(header_at(34, header), 34, copy.deepcopy(tcp)))
    for ext_len in (0, 1, 2, 30):
        ext = b.desc(node_id=43, min_len=8, len_enable=1, len_off=1, len_bytes=1, len_mask=0xFF,
                     len_mult=8, len_add=8, next_off=0, next_bytes=1, tlv_enable=1, tlv_prof=1,
                     tlv_off=2)
        header = [17, ext_len] + [1, 0] * 40
        table = b.table([{"node_value": 43, "key_value": 17, "action": tcp}])
        b.add(f"ipv6 ext len {ext_len}", b.slot(header_at(54, header), 54, ext), table)
    for opt_len in (0, 1, 5, 63):
        geneve = b.desc(node_id=20, min_len=8, len_enable=1, len_off=0, len_bytes=1,
                        len_mask=0x3F, len_mult=4, len_add=8, next_off=2, next_bytes=2,
                        tlv_enable=1, tlv_prof=2, tlv_off=8, encap=1)
        geneve["rule"][0] = b.rule(SRC_HEADER, arg=4, md_off=0, len_m1=2, frame=1)
        header = [opt_len] + [0, 0x65, 0x58] + [rng.getrandbits(8) for _ in range(300)]
        table = b.table([{"node_value": 20, "key_value": 0x6558, "action": b.desc(node_id=1)}])
        b.add(f"geneve opt {opt_len}", b.slot(header_at(42, header), 42, geneve), table)


def gre(b):
    for combo in range(8):
        c, k, s = (combo >> 2) & 1, (combo >> 1) & 1, combo & 1
        word = (c << 15) | (k << 13) | (s << 12)
        desc = b.desc(node_id=47, min_len=4, flag_enable=1, flag_prof=0, next_off=2,
                      next_bytes=2, encap=1)
        desc["rule"][0] = b.rule(SRC_FLAG, arg=1, md_off=8, len_m1=3, frame=1)
        desc["rule"][1] = b.rule(SRC_FLAG, arg=2, md_off=12, len_m1=3, frame=1)
        desc["rule"][2] = b.rule(SRC_FLAG, arg=0, md_off=16, len_m1=1)
        desc["rule"][3] = b.rule(SRC_LENGTH, md_off=18)
        header = [word >> 8, word & 0xFF, 0x08, 0x00] + list(range(1, 13))
        table = b.table([{"node_value": 47, "key_value": 0x0800, "action": b.desc(node_id=4)}])
        b.add(f"gre c{c} k{k} s{s}", b.slot(header_at(34, header), 34, desc, depth=0), table)


def eight_flags(b):
    # one bit per flag and a different size for each, so every prefix sum differs
    profile = zero(FLAG_PROF)
    for i in range(FLAGS):
        profile["flag"][i] = {"enable": 1, "mask": 1 << i, "value": 1 << i, "size": i + 1}
    default_flags, default_tlvs = b.profiles()
    flags = list(default_flags)
    flags[5] = b.store(FLAG_PROF, profile)
    for pattern in range(256):
        for half in (0, 4):
            desc = b.desc(node_id=50, min_len=2, flag_enable=1, flag_prof=5, leaf=1)
            for r in range(RULES):
                desc["rule"][r] = b.rule(SRC_FLAG, arg=half + r, md_off=4 * r, len_m1=1)
            header = [0, pattern] + [b.rng.getrandbits(8) for _ in range(60)]
            b.add(f"eight flags {pattern:02x} from {half}", b.slot(header_at(30, header), 30, desc),
                  flags=flags, tlvs=default_tlvs)


def bounds(b):
    rng = b.rng
    fixed = b.desc(node_id=9, leaf=1, min_len=20)
    fixed["rule"][0] = b.rule(SRC_OFFSET)
    b.add("end at 256", b.slot(b"", 236, copy.deepcopy(fixed)))
    b.add("end at 257 full window", b.slot(b"", 237, copy.deepcopy(fixed)))
    b.add("end at 257 head gap", b.slot(b"", 109, copy.deepcopy(fixed), win_len=128, gap=1))
    b.add("end past whole packet", b.slot(b"", 81, copy.deepcopy(fixed), win_len=100, whole=1,
                                          full=0))
    b.add("end at whole packet", b.slot(b"", 80, copy.deepcopy(fixed), win_len=100, whole=1,
                                        full=0))
    b.add("whole 256 past", b.slot(b"", 237, copy.deepcopy(fixed), win_len=256, whole=1, full=0))
    b.add("cursor at 256", b.slot(b"", 256, b.desc(node_id=9, leaf=1, min_len=0)))
    ipv4 = b.desc(node_id=4, leaf=1, min_len=20, len_enable=1, len_off=0, len_bytes=1,
                  len_mask=0x0F, len_mult=4)
    for start in range(245, 256):
        b.add(f"ipv4 at {start}", b.slot(bytes([0x45] * 256), start, copy.deepcopy(ipv4)))
    short = b.desc(node_id=4, leaf=1, min_len=8, len_enable=1, len_off=0, len_bytes=1,
                   len_mask=0x0F, len_mult=4)
    b.add("length field past window", b.slot(bytes([0x4F] * 256), 250, short))
    b.add("ipv4 ihl 15 at 200", b.slot(header_at(200, [0x4F]), 200, copy.deepcopy(ipv4)))
    b.add("ipv4 ihl 15 at 196", b.slot(header_at(196, [0x4F]), 196, copy.deepcopy(ipv4)))
    b.add("ipv4 below min whole", b.slot(header_at(14, [0x44]), 14, copy.deepcopy(ipv4),
                                         win_len=60, whole=1, full=0))
    b.add("ipv4 below min window", b.slot(header_at(14, [0x43]), 14, copy.deepcopy(ipv4)))
    for _ in range(20):
        cursor = rng.randrange(150, 257)
        win_len = rng.randrange(cursor // 2, 257)
        whole = int(win_len < 256 and rng.random() < 0.5)
        desc = b.desc(node_id=5, leaf=1, min_len=rng.randrange(0, 40), len_enable=1, len_off=0,
                      len_bytes=1, len_mask=0x0F, len_mult=4)
        b.add("random bound", b.slot(bytes(rng.getrandbits(8) for _ in range(256)), cursor,
                                     desc, win_len=win_len, whole=whole))


def conditions(b):
    cases = [
        ("condition pass", 0, 0x1234, 0xFFFF, 0x1234, 0, 0),
        ("condition fail", 0, 0x1234, 0xFFFF, 0x1235, 0, 0),
        ("condition negate pass", 0, 0x1234, 0xFF00, 0x1100, 1, 0),
        ("condition negate fail", 0, 0x1234, 0xFF00, 0x1200, 1, 0),
        ("condition 1 fail", 1, 0xABCD, 0x0F0F, 0x0B0C, 0, 0),
        ("condition 1 pass", 1, 0xABCD, 0x0F0F, 0x0B0D, 0, 0),
        ("condition both fail", 2, 0x0001, 0x0001, 0x0000, 0, 0),
    ]
    for name, which, field, mask, value, negate, _ in cases:
        desc = b.desc(node_id=11, leaf=1, min_len=16)
        desc["rule"][0] = b.rule(SRC_NODE)
        for k in range(2):
            if which == k or which == 2:
                desc["cond"][k] = {"enable": 1, "negate": negate, "offset": 6 + 2 * k,
                                   "mask": mask, "value": value, "code": 5 + 4 * k}
        data = [0] * 6 + [field >> 8, field & 0xFF] * 2 + [0] * 8
        b.add(name, b.slot(header_at(30, data), 30, desc))


def counters(b):
    cases = [
        ("count increment", COUNT_INCREMENT, 1, 7, 255),
        ("count increment at limit", COUNT_INCREMENT, 2, 3, 4),
        ("count increment past limit", COUNT_INCREMENT, 2, 4, 4),
        ("count increment saturates", COUNT_INCREMENT, 3, 255, 255),
        ("count decrement", COUNT_DECREMENT, 0, 9, 0),
        ("count decrement at zero", COUNT_DECREMENT, 1, 0, 0),
        ("count clear", COUNT_CLEAR, 3, 200, 0),
        ("count none", COUNT_NONE, 2, 200, 0),
    ]
    for name, op, index, start, limit in cases:
        desc = b.desc(node_id=12, leaf=1, min_len=4, count_op=op, count_idx=index)
        desc["rule"][0] = b.rule(SRC_COUNTER, arg=index, md_off=2)
        desc["rule"][1] = b.rule(SRC_COUNTER, arg=(index + 1) & 3, md_off=3, len_m1=0)
        counts = [b.rng.getrandbits(8) for _ in range(4)]
        counts[index] = start
        limits = [255] * 4
        limits[index] = limit
        b.add(name, b.slot(b"", 20, desc, count=counts, count_limit=limits))


def walk(b):
    rng = b.rng
    nxt = b.desc(node_id=33, min_len=12, leaf=1)
    for name, overlay, entries, lookup_bad, extra in [
        ("hit", 0, [{"node_value": 8, "key_value": 0x88A8}], 0, {}),
        ("hit second entry", 0, [{"node_value": 8, "key_value": 0x1111},
                                 {"node_value": 8, "key_value": 0x88A8}], 0, {}),
        ("hit masked key", 0, [{"node_value": 9, "node_mask": 0, "key_value": 0x8800,
                                "key_mask": 0xFF00}], 0, {}),
        ("hit other epoch only", 0, [{"node_value": 8, "key_value": 0x88A8, "member": 0}], 0, {}),
        ("overlay hit", 1, [{"node_value": 8, "key_value": 0x88A8}], 0, {}),
        ("miss", 0, [{"node_value": 8, "key_value": 0x0800}], 0, {}),
        ("lookup parity", 0, [{"node_value": 8, "key_value": 0x88A8}], 1, {}),
        ("action parity", 0, [{"node_value": 8, "key_value": 0x88A8, "action_bad": 1}], 0, {}),
        ("header limit 3", 0, [{"node_value": 8, "key_value": 0x88A8}], 0,
         {"header_limit": 3, "hdr_count": 2}),
        ("header limit 4 below", 0, [{"node_value": 8, "key_value": 0x88A8}], 0,
         {"header_limit": 4, "hdr_count": 2}),
        ("header limit 13 means 12", 0, [{"node_value": 8, "key_value": 0x88A8}], 0,
         {"header_limit": 13, "hdr_count": 10}),
        ("header limit 0 reached", 0, [{"node_value": 8, "key_value": 0x88A8}], 0,
         {"header_limit": 0, "hdr_count": 11}),
        ("header limit 1", 0, [{"node_value": 8, "key_value": 0x88A8}], 0,
         {"header_limit": 1, "hdr_count": 0}),
        ("miss at limit", 0, [{"node_value": 8, "key_value": 0x0800}], 0,
         {"header_limit": 1, "hdr_count": 0}),
    ]:
        desc = b.desc(node_id=8, min_len=4, overlay=overlay, next_off=2, next_bytes=2)
        desc["rule"][0] = b.rule(SRC_HEADER, arg=2, len_m1=1)
        desc["rule"][1] = b.rule(SRC_CONST, arg=0xBEEF, md_off=6)
        for entry in entries:
            entry.setdefault("action", copy.deepcopy(nxt))
            entry["action"]["node_id"] = rng.randrange(64)
        table = b.table(entries, lookup_bad)
        slot = b.slot(header_at(12, [0x81, 0x00, 0x88, 0xA8]), 12, desc, **extra)
        b.add(name, slot, table)
    leaf = b.desc(node_id=8, min_len=4, leaf=1, next_off=2, next_bytes=2)
    b.add("leaf", b.slot(header_at(12, [0x81, 0x00, 0x88, 0xA8]), 12, leaf),
          b.table([{"node_value": 8, "key_value": 0x88A8}], lookup_bad=1))
    for count in range(8):
        key_desc = b.desc(node_id=2, min_len=8, next_off=1, next_bytes=count)
        data = [0x00, 0x11, 0x22, 0x33, 0x44, 0x55]
        key = 0
        for i in range(min(count, 4)):
            key = (key << 8) | data[1 + i]
        table = b.table([{"node_value": 2, "key_value": key}])
        b.add(f"key bytes {count}", b.slot(header_at(40, data), 40, key_desc), table)


def encapsulation(b):
    for depth in range(3):
        for limit in range(4):
            desc = b.desc(node_id=47, min_len=4, encap=1, leaf=1)
            desc["rule"][0] = b.rule(SRC_NODE, frame=1, md_off=30)
            b.add(f"encap depth {depth} limit {limit}",
                  b.slot(b"", 50, desc, depth=depth, encap_limit=limit))
    plain = b.desc(node_id=4, min_len=20, leaf=1)
    plain["rule"][0] = b.rule(SRC_NODE, frame=1)
    b.add("plain node depth 2", b.slot(b"", 50, plain, depth=2, encap_limit=0))


def configuration(b):
    rng = b.rng
    for name, kind, membership, check, bad in [
        ("flag profile not member", "flag", "other", None, False),
        ("flag profile own epoch only", "flag", "own", None, False),
        ("flag profile parity", "flag", "both", None, True),
        ("flag profile member check", "flag", "both", 2, False),
        ("tlv profile not member", "tlv", "other", None, False),
        ("tlv profile parity", "tlv", "both", None, True),
        ("tlv profile member check", "tlv", "both", 1, False),
        ("unnamed bad profile", "none", "other", None, True),
    ]:
        flags, tlvs = b.profiles()
        epoch = rng.getrandbits(1)
        member = {"both": 3, "own": 1 << epoch, "other": 1 << (1 - epoch)}[membership]
        if kind in ("flag", "none"):
            flags[3] = b.store(FLAG_PROF, flags[3]["entry"], member, check, bad)
        else:
            tlvs[2] = b.store(TLV_PROF, tlvs[2]["entry"], member, check, bad)
        desc = b.desc(node_id=30, min_len=8, leaf=1, tlv_enable=int(kind == "tlv"), tlv_prof=2,
                      tlv_off=2, flag_enable=int(kind == "flag"), flag_prof=3)
        desc["rule"][0] = b.rule(SRC_OFFSET)
        b.add(name, b.slot(b"", 20, desc, epoch=epoch), flags=flags, tlvs=tlvs)
    # parity wins over a failing bound
    flags, tlvs = b.profiles()
    flags[1] = b.store(FLAG_PROF, flags[1]["entry"], bad=True)
    desc = b.desc(node_id=31, min_len=200, leaf=1, flag_enable=1, flag_prof=1)
    b.add("parity before bound", b.slot(b"", 200, desc), flags=flags, tlvs=tlvs)


def hash_profiles(b):
    rng = b.rng

    def leaf(**fields):
        desc = b.desc(node_id=40, min_len=8, leaf=1, hash_enable=1, hash_prof=5)
        desc["rule"][0] = b.rule(SRC_OFFSET, frame=1)
        desc.update(fields)
        return desc

    # parity and membership of the named profile
    for name, hashes, epoch in [
        ("hash profile good", b.hashes(), 0),
        ("hash profile parity", b.hashes(bad=[5]), 1),
        ("hash profile not member", b.hashes(member={5: 2}), 0),
        ("hash profile not member epoch 1", b.hashes(member={5: 1}), 1),
        ("hash profile own epoch only", b.hashes(member={5: 2}), 1),
        ("hash profile no epoch", b.hashes(member={5: 0}), 0),
        ("hash profile parity and not member", b.hashes(bad=[5], member={5: 0}), 0),
        ("hash other profiles bad", b.hashes(bad=[0, 1, 2, 3, 4, 6, 7],
                                             member={4: 0, 6: 0}), 0),
    ]:
        b.add(name, b.slot(b"", 20, leaf(), epoch=epoch), hashes=hashes)
    for index in range(HASH_PROFILES):
        b.add(f"hash profile {index} parity", b.slot(b"", 20, leaf(hash_prof=index)),
              hashes=b.hashes(bad=[index]))
        b.add(f"hash profile {index} chosen", b.slot(b"", 20, leaf(hash_prof=index), depth=1))
    b.add("hash unnamed bad profile", b.slot(b"", 20, leaf(hash_enable=0)),
          hashes=b.hashes(bad=[5], member={5: 0}))

    # order among the profiles and against the other checks
    flags, tlvs = b.profiles()
    bad_flags = list(flags)
    bad_flags[3] = b.store(FLAG_PROF, flags[3]["entry"], bad=True)
    stranger_flags = list(flags)
    stranger_flags[3] = b.store(FLAG_PROF, flags[3]["entry"], member=0)
    bad_tlvs = list(tlvs)
    bad_tlvs[2] = b.store(TLV_PROF, tlvs[2]["entry"], check=1)
    stranger_tlvs = list(tlvs)
    stranger_tlvs[2] = b.store(TLV_PROF, tlvs[2]["entry"], member=0)
    for name, flag_set, tlv_set, hashes in [
        ("hash and flag parity", bad_flags, tlvs, b.hashes(bad=[5])),
        ("hash and tlv parity", flags, bad_tlvs, b.hashes(bad=[5])),
        ("hash flag tlv parity", bad_flags, bad_tlvs, b.hashes(bad=[5])),
        ("hash parity flag config", stranger_flags, tlvs, b.hashes(bad=[5])),
        ("hash parity tlv config", flags, stranger_tlvs, b.hashes(bad=[5])),
        ("hash config flag parity", bad_flags, tlvs, b.hashes(member={5: 0})),
        ("hash config tlv parity", flags, bad_tlvs, b.hashes(member={5: 0})),
        ("hash and flag config", stranger_flags, tlvs, b.hashes(member={5: 0})),
        ("hash config only with flag tlv", flags, tlvs, b.hashes(member={5: 0})),
        ("hash parity only with flag tlv", flags, tlvs, b.hashes(bad=[5])),
        ("hash good with flag tlv", flags, tlvs, b.hashes()),
    ]:
        desc = leaf(flag_enable=1, flag_prof=3, tlv_enable=1, tlv_prof=2, tlv_off=2)
        b.add(name, b.slot(header_at(20, [0] * 16), 20, desc), flags=flag_set, tlvs=tlv_set,
              hashes=hashes)
    b.add("hash parity before bound", b.slot(b"", 250, leaf(min_len=20)),
          hashes=b.hashes(bad=[5]))
    b.add("hash config before bound", b.slot(b"", 250, leaf(min_len=20)),
          hashes=b.hashes(member={5: 0}))
    b.add("hash failing bound", b.slot(b"", 250, leaf(min_len=20)))
    cond = leaf()
    cond["cond"][0] = {"enable": 1, "negate": 1, "offset": 0, "mask": 0, "value": 0, "code": 7}
    b.add("hash failing condition", b.slot(b"", 20, cond))
    b.add("hash failing counter", b.slot(b"", 20, leaf(count_op=COUNT_INCREMENT, count_idx=2),
                                         count=[0, 0, 9, 0], count_limit=[255, 255, 9, 255]))

    # depth of the choice, after the raise of an encapsulation node
    for depth in range(3):
        for encap in (0, 1):
            for limit in (1, 3):
                b.add(f"hash depth {depth} encap {encap} limit {limit}",
                      b.slot(b"", 30, leaf(encap=encap, hash_prof=depth + 2), depth=depth,
                             encap_limit=limit))

    # nodes that pass and then end or go on, overlay nodes included
    nxt = b.desc(node_id=41, min_len=4, leaf=1, hash_enable=1, hash_prof=1)
    for name, overlay, encap, entries, lookup_bad, extra in [
        ("hash walk hit", 0, 0, [{"node_value": 8, "key_value": 0x0800}], 0, {}),
        ("hash overlay hit", 1, 0, [{"node_value": 8, "key_value": 0x0800}], 0, {}),
        ("hash overlay encap hit", 1, 1, [{"node_value": 8, "key_value": 0x0800}], 0,
         {"depth": 1}),
        ("hash encap hit", 0, 1, [{"node_value": 8, "key_value": 0x0800}], 0, {}),
        ("hash encap miss", 0, 1, [{"node_value": 8, "key_value": 0x86DD}], 0, {}),
        ("hash lookup parity", 0, 0, [{"node_value": 8, "key_value": 0x0800}], 1, {}),
        ("hash action parity", 0, 1, [{"node_value": 8, "key_value": 0x0800,
                                       "action_bad": 1}], 0, {}),
        ("hash header limit", 1, 0, [{"node_value": 8, "key_value": 0x0800}], 0,
         {"header_limit": 2, "hdr_count": 1}),
    ]:
        desc = b.desc(node_id=8, min_len=8, overlay=overlay, encap=encap, next_off=2,
                      next_bytes=2, hash_enable=1, hash_prof=rng.randrange(HASH_PROFILES))
        desc["rule"][0] = b.rule(SRC_HEADER, arg=2, len_m1=1, frame=1)
        for entry in entries:
            entry["action"] = copy.deepcopy(nxt)
        b.add(name, b.slot(header_at(30, [0, 0, 0x08, 0x00] + [0] * 12), 30, desc, **extra),
              b.table(entries, lookup_bad))

    # a stopped walk keeps its trail, and an empty slot clears it
    stale = leaf()
    for valid, running in ((1, 0), (0, 1), (0, 0)):
        slot = b.slot(b"", 20, copy.deepcopy(stale), valid=valid, running=running,
                      exc=NONE if running else CONDITION)
        for k in range(STAGES):
            slot["hash_trail"][k] = {"valid": 1, "prof": rng.randrange(8),
                                     "depth": rng.randrange(3)}
        b.add(f"hash trail valid {valid} running {running}", slot)


def pass_through(b):
    desc = b.desc(node_id=3, min_len=4, leaf=1)
    desc["rule"][0] = b.rule(SRC_OFFSET)
    b.add("invalid slot", b.slot(b"", 10, copy.deepcopy(desc), valid=0))
    b.add("stopped slot", b.slot(b"", 10, copy.deepcopy(desc), running=0, exc=NO_TRANSITION))
    b.add("invalid stopped slot", b.slot(b"", 10, copy.deepcopy(desc), running=0, valid=0))


def random_nodes(b, count, second=False):
    rng = b.rng
    for n in range(count):
        desc = randomized(DESC, rng)
        desc["min_len"] = rng.choice([0, 4, 8, 14, 20, rng.getrandbits(8)])
        # a table command never writes a validator that reads past min_len
        if rng.random() < 0.6:
            desc["validator"] = VALID_NONE
        desc["min_len"] = max(desc["min_len"], VALIDATOR_MIN_LEN[desc["validator"]])
        desc["csum_kind"] = rng.choice(list(range(9)) * 2 + [desc["csum_kind"]])
        desc["len_enable"] = rng.getrandbits(1)
        desc["len_mask"] = rng.choice([0xF, 0xF0, 0xFF, 0x3F, 0xFFFF, rng.getrandbits(32)])
        desc["len_mult"] = rng.choice([1, 4, 8, rng.getrandbits(4)])
        desc["leaf"] = int(rng.random() < 0.2)
        for cond in desc["cond"]:
            cond["enable"] = int(rng.random() < 0.3)
            cond["mask"] &= rng.choice([0, 0x000F, 0xFFFF])
        desc["count_op"] = rng.randrange(4)
        desc["encap"] = int(rng.random() < 0.3)
        desc["flag_enable"] = int(rng.random() < 0.4)
        desc["tlv_enable"] = int(rng.random() < 0.4)
        desc["tlv_off"] = rng.randrange(0, 40)
        for rule in desc["rule"]:
            if rule["source"] in (SRC_FLAG,) and rng.random() < 0.5:
                rule["arg"] = rng.randrange(0, 4)
        cursor = rng.randrange(0, 257)
        data = bytes(rng.choice([0, 1, 2, 4, 0x45, rng.getrandbits(8)]) for _ in range(256))
        slot = b.slot(data, cursor, desc, hdr_count=rng.randrange(0, 12),
                      header_limit=rng.getrandbits(4), encap_limit=rng.getrandbits(2),
                      depth=rng.randrange(3), count=[rng.getrandbits(8) for _ in range(4)],
                      count_limit=[rng.getrandbits(8) for _ in range(4)],
                      win_len=rng.choice([256, rng.randrange(0, 257)]))
        slot["whole"] = int(slot["win_len"] < 256 and rng.random() < 0.7)
        if slot["whole"]:
            slot["window"] &= (1 << (8 * slot["win_len"])) - 1
        mode = 0
        if second:
            mode = int(rng.random() < 0.8)
            slot["full"] = int(not slot["whole"] and rng.random() < 0.8)
            slot["gap"] = int(slot["full"] and rng.random() < 0.15)
            slot["resumed"] = int(rng.random() < 0.3)
            slot["base"] = rng.choice([0, 256, rng.randrange(0, 257)])
        entries = []
        for _ in range(rng.randrange(0, TB_ENTRIES + 1)):
            entries.append({"node_value": desc["node_id"], "node_mask": rng.choice([0, 0x3F]),
                            "key_value": rng.getrandbits(32),
                            "key_mask": rng.choice([0, 0xFF, 0xFFFFFFFF]),
                            "member": rng.randrange(4), "action_bad": int(rng.random() < 0.1)})
        table = b.table(entries, lookup_bad=int(rng.random() < 0.05))
        desc["hash_enable"] = int(rng.random() < 0.5)
        hashes = b.hashes()
        if rng.random() < 0.2:
            hashes = b.hashes(bad=[rng.randrange(HASH_PROFILES)],
                              member={rng.randrange(HASH_PROFILES): rng.randrange(4)})
        flags, tlvs = b.profiles()
        if rng.random() < 0.1:
            flags[desc["flag_prof"]] = b.store(FLAG_PROF, flags[desc["flag_prof"]]["entry"],
                                               member=rng.randrange(4))
        if rng.random() < 0.1:
            tlvs[desc["tlv_prof"]] = b.store(TLV_PROF, tlvs[desc["tlv_prof"]]["entry"],
                                             bad=True)
        b.add(f"random {'pass ' if second else ''}{n}", slot, table, flags, tlvs, hashes, mode)


def checksums(b):
    rng = b.rng

    def ipv4_desc(**fields):
        desc = b.desc(node_id=4, leaf=1, min_len=20, len_enable=1, len_off=0, len_bytes=1,
                      len_mask=0x0F, len_mult=4, csum_kind=CSUM_IPV4)
        desc.update(fields)
        return desc

    def ipv4_header(ihl=5, total=40, frag=0):
        header = [0x40 | ihl, 0, total >> 8, total & 0xFF, 0, 1, frag >> 8, frag & 0xFF, 64, 6,
                  0xAB, 0xCD, 192, 0, 2, 1, 198, 51, 100, 2]
        return header + [rng.getrandbits(8) for _ in range(4 * max(ihl - 5, 0))]

    def node(kind, min_len=8, **fields):
        desc = b.desc(node_id=kind + 16, leaf=1, min_len=min_len, csum_kind=kind)
        desc["rule"][0] = b.rule(SRC_OFFSET)
        desc.update(fields)
        return desc

    def layer(ipv6=0, cursor=14, ip_end=54, fragmented=0, unverifiable=0):
        return {"valid": 1, "ipv6": ipv6, "cursor": cursor, "ip_end": ip_end,
                "fragmented": fragmented, "unverifiable": unverifiable}

    # ipv4 layers and header checks
    for frag in (0x0000, 0x4000, 0x2000, 0x0001, 0x1FFF, 0x6000, 0x8000, 0xFFFF):
        state = b.csum_state(ip4=0)
        b.add(f"csum ipv4 frag {frag:04x}",
              b.slot(header_at(14, ipv4_header(frag=frag)), 14, ipv4_desc(), csum=state))
    for used in range(3):
        for prior in (False, True):
            state = b.csum_state(ip=prior, ip4=used)
            b.add(f"csum ipv4 with {used} checks",
                  b.slot(header_at(14, ipv4_header()), 14, ipv4_desc(), csum=state))
    for cursor in (14, 34, 200, 236):
        for total in (0, 20, 1500, 0xFFFF):
            b.add(f"csum ipv4 total {total} at {cursor}",
                  b.slot(header_at(cursor, ipv4_header(total=total)), cursor, ipv4_desc()))
    for ihl in (6, 15):
        b.add(f"csum ipv4 ihl {ihl}", b.slot(header_at(14, ipv4_header(ihl=ihl)), 14, ipv4_desc(),
                                            csum=b.csum_state(ip4=rng.randrange(2))))
    b.add("csum ipv4 ihl 4 fails", b.slot(header_at(14, ipv4_header(ihl=4)), 14, ipv4_desc(),
                                          csum=b.csum_state(ip4=0)))
    b.add("csum ipv4 past window fails", b.slot(header_at(240, ipv4_header()), 240, ipv4_desc(),
                                                csum=b.csum_state(ip4=1)))
    b.add("csum ipv4 past packet fails",
          b.slot(header_at(14, ipv4_header()), 14, ipv4_desc(), csum=b.csum_state(ip4=0),
                 win_len=30, whole=1, full=0))
    walk_on = ipv4_desc(leaf=0, next_off=9, next_bytes=1)
    for name, entries in (("hit", [{"node_value": 4, "key_value": 6}]),
                          ("miss", [{"node_value": 4, "key_value": 17}])):
        for entry in entries:
            entry["action"] = node(CSUM_TCP, min_len=20)
        b.add(f"csum ipv4 walk {name}", b.slot(header_at(14, ipv4_header()), 14,
                                               copy.deepcopy(walk_on), csum=b.csum_state(ip4=0)),
              b.table(entries))
    cond = ipv4_desc()
    cond["cond"][0] = {"enable": 1, "negate": 0, "offset": 9, "mask": 0xFF00, "value": 0x1100,
                       "code": 3}
    b.add("csum ipv4 condition fails", b.slot(header_at(14, ipv4_header()), 14, cond,
                                              csum=b.csum_state(ip4=0)))

    # ipv6 layers and their marks
    for cursor, payload in ((14, 0), (14, 12), (54, 0xFFFF), (100, 1400), (216, 8)):
        data = [0x60, 0, 0, 0, payload >> 8, payload & 0xFF, 17, 64] + [0x20] * 32
        b.add(f"csum ipv6 payload {payload} at {cursor}",
              b.slot(header_at(cursor, data), cursor, node(CSUM_IPV6, min_len=40),
                     csum=b.csum_state(ip=layer(fragmented=1, unverifiable=1))))
    for marked in (CSUM_IPV6_FRAG, CSUM_IPV6_ROUTING):
        for segments in (0, 1, 255):
            data = [6, 0, 4, segments, 0, 0, 0, 0]
            for prior in (False, layer(ipv6=1), layer(fragmented=1), layer(unverifiable=1)):
                b.add(f"csum mark {marked} segments {segments}",
                      b.slot(header_at(54, data), 54, node(marked), csum=b.csum_state(ip=prior)))
        data = [6, 0, 4, 1, 0, 0, 0, 0]
        b.add(f"csum mark {marked} fails", b.slot(header_at(54, data), 54, node(marked, min_len=16),
                                                  csum=b.csum_state(ip=layer()), win_len=60,
                                                  whole=1, full=0))

    # tcp and icmp ranges against the current layer
    for kind in (CSUM_TCP, CSUM_ICMPV4, CSUM_ICMPV6):
        for name, prior in (
                ("ipv4", layer()), ("ipv6", layer(ipv6=1, ip_end=94)),
                ("end at minimum", layer(ip_end=54)), ("end below minimum", layer(ip_end=53)),
                ("end before cursor", layer(ip_end=20)), ("far end", layer(ip_end=0x1FFFF)),
                ("fragmented", layer(fragmented=1)), ("unverifiable", layer(unverifiable=1)),
                ("no layer", False)):
            b.add(f"csum kind {kind} {name}",
                  b.slot(header_at(34, [rng.getrandbits(8) for _ in range(20)]), 34,
                         node(kind, min_len=20), csum=b.csum_state(ip=prior, l4=0)))

    # udp length and zero checksum
    for length in (8, 12, 13, 7, 0, 0xFFFF, 4):
        for sum_field in (0x0000, 0x8C9E):
            for prior in (layer(ipv6=1, ip_end=66), layer(ip_end=0x10006), False):
                data = [0x13, 0x88, 0, 53, length >> 8, length & 0xFF, sum_field >> 8,
                        sum_field & 0xFF, 1, 2, 3, 4]
                b.add(f"csum udp length {length} sum {sum_field:04x}",
                      b.slot(header_at(54, data), 54, node(CSUM_UDP),
                             csum=b.csum_state(ip=prior, l4=rng.randrange(2))))
    b.add("csum udp at window end", b.slot(header_at(248, [0, 1, 0, 2, 0, 8, 0, 0]), 248,
                                           node(CSUM_UDP), csum=b.csum_state(ip=layer(ip_end=256))))
    b.add("csum udp at 256", b.slot(b"", 256, node(CSUM_UDP, min_len=0),
                                    csum=b.csum_state(ip=layer(ip_end=300))))
    b.add("csum udp past packet fails", b.slot(header_at(54, [0] * 8), 54, node(CSUM_UDP),
                                               csum=b.csum_state(ip=layer()), win_len=58,
                                               whole=1, full=0))

    # first two l4 nodes only
    for used in range(3):
        for kind in L4_KINDS:
            b.add(f"csum l4 kind {kind} with {used} checks",
                  b.slot(header_at(34, [0, 1, 0, 2, 0, 20, 0x12, 0x34]), 34, node(kind),
                         csum=b.csum_state(l4=used)))
    l4_cond = node(CSUM_TCP, min_len=20)
    l4_cond["cond"][1] = {"enable": 1, "negate": 1, "offset": 0, "mask": 0, "value": 0,
                          "code": 9}
    b.add("csum tcp condition fails", b.slot(header_at(34, [0] * 20), 34, l4_cond,
                                             csum=b.csum_state(ip=layer(), l4=0)))
    b.add("csum tcp past window fails", b.slot(b"", 250, node(CSUM_TCP, min_len=20),
                                               csum=b.csum_state(ip=layer(), l4=0)))
    count_fail = node(CSUM_UDP, count_op=COUNT_INCREMENT, count_idx=1)
    b.add("csum udp counter fails", b.slot(header_at(54, [0, 0, 0, 0, 0, 8, 1, 1]), 54, count_fail,
                                           csum=b.csum_state(ip=layer(), l4=0),
                                           count=[0, 5, 0, 0], count_limit=[255, 5, 255, 255]))

    # unassigned kinds act as none
    for kind in range(9, 16):
        b.add(f"csum kind {kind}", b.slot(header_at(14, ipv4_header()), 14,
                                          ipv4_desc(csum_kind=kind)))

    # slots without a walk
    for valid, running in ((0, 1), (0, 0), (1, 0)):
        state = b.csum_state(ip=True, ip4=2, l4=2)
        b.add(f"csum slot valid {valid} running {running}",
              b.slot(header_at(14, ipv4_header()), 14, ipv4_desc(), csum=state, valid=valid,
                     running=running, exc=NO_TRANSITION if not running else NONE))


def handover(b):
    rng = b.rng
    fixed = b.desc(node_id=9, min_len=20, next_off=0, next_bytes=1)
    fixed["rule"][0] = b.rule(SRC_OFFSET)
    ipv4 = b.desc(node_id=4, min_len=20, len_enable=1, len_off=0, len_bytes=1, len_mask=0x0F,
                  len_mult=4, leaf=1)
    ipv4["rule"][0] = b.rule(SRC_HEADER, arg=12, len_m1=7)
    gre = b.desc(node_id=47, min_len=4, flag_enable=1, flag_prof=0, next_off=2, next_bytes=2,
                 encap=1, hash_enable=1, hash_prof=2, count_op=COUNT_INCREMENT, count_idx=1)
    gre["rule"][0] = b.rule(SRC_FLAG, arg=1, md_off=8, len_m1=3, frame=1)

    # each bound, failing by one byte or just inside, as (name, desc, header, length)
    bounds_failing = [
        ("minimum", fixed, [], 20),
        ("length function", ipv4, [0x4F], 60),
        ("flag fields", gre, [0xB0, 0x00, 0x08, 0x00], 16),
    ]
    windows = [
        ("full", {"win_len": 256, "whole": 0, "full": 1, "trunc": 0, "gap": 0}),
        ("whole", {"win_len": 200, "whole": 1, "full": 0, "trunc": 0, "gap": 0}),
        ("block truncated", {"win_len": 200, "whole": 0, "full": 0, "trunc": 1, "gap": 0}),
        ("head gap", {"win_len": 128, "whole": 0, "full": 1, "trunc": 0, "gap": 1}),
        ("resumed", {"win_len": 256, "whole": 0, "full": 1, "trunc": 0, "gap": 0,
                     "resumed": 1}),
    ]
    for name, desc, header, length in bounds_failing:
        for window_name, fields in windows:
            fields = dict({"resumed": 0}, **fields)
            for mode in (0, 1):
                for past in (1, 0):
                    cursor = fields["win_len"] - length + past
                    slot = b.slot(header_at(cursor, header), cursor, copy.deepcopy(desc),
                                  depth=rng.randrange(2), hdr_count=rng.randrange(8),
                                  count=[rng.randrange(200) for _ in range(4)],
                                  base=rng.choice([0, 37]), **fields)
                    slot["csum"] = b.csum_state()
                    table = b.table([{"node_value": desc["node_id"], "node_mask": 0,
                                      "key_mask": 0, "action": b.desc(node_id=60)}])
                    b.add(f"handover {name} {window_name} mode {mode} past {past}", slot, table,
                          mode=mode)

    # cursor at the window end with a nonzero minimum
    for mode in (0, 1):
        b.add(f"handover cursor at 256 mode {mode}",
              b.slot(b"", 256, b.desc(node_id=9, leaf=1, min_len=1)), mode=mode)

    # exceptions that rank before the bound still end the walk
    flags, tlvs = b.profiles()
    bad_flags = list(flags)
    bad_flags[0] = b.store(FLAG_PROF, flags[0]["entry"], bad=True)
    stranger_flags = list(flags)
    stranger_flags[0] = b.store(FLAG_PROF, flags[0]["entry"], member=0)
    cursor = 256 - 15
    for name, flag_set, hashes in (("flag parity", bad_flags, b.hashes()),
                                   ("flag config", stranger_flags, b.hashes()),
                                   ("hash parity", flags, b.hashes(bad=[2])),
                                   ("hash config", flags, b.hashes(member={2: 0}))):
        b.add(f"handover after {name}", b.slot(header_at(cursor, [0xB0, 0, 8, 0]), cursor,
                                               copy.deepcopy(gre)),
              flags=flag_set, tlvs=tlvs, hashes=hashes, mode=1)
    short = b.desc(node_id=4, min_len=20, len_enable=1, len_off=0, len_bytes=1, len_mask=0x0F,
                   len_mult=4, flag_enable=1, flag_prof=0, leaf=1)
    b.add("handover after length function", b.slot(header_at(231, [0xB4]), 231, short), mode=1)

    # later checks of a node inside the window are unchanged in mode on
    cond = copy.deepcopy(fixed)
    cond["cond"][0] = {"enable": 1, "negate": 1, "offset": 0, "mask": 0, "value": 0, "code": 6}
    b.add("mode on condition", b.slot(b"", 200, cond), mode=1)
    b.add("mode on counter", b.slot(header_at(100, [0x30, 0, 8, 0]), 100, copy.deepcopy(gre),
                                    count=[0, 9, 0, 0], count_limit=[255, 9, 255, 255]), mode=1)
    b.add("mode on miss", b.slot(b"", 100, copy.deepcopy(fixed)), b.table(), mode=1)


def second_pass(b):
    rng = b.rng
    offset = b.desc(node_id=21, min_len=8, leaf=1)
    offset["rule"][0] = b.rule(SRC_OFFSET, md_off=0)
    offset["rule"][1] = b.rule(SRC_HEADER, arg=2, md_off=2, len_m1=1)
    udp = b.desc(node_id=17, min_len=8, leaf=1, csum_kind=CSUM_UDP)
    udp["rule"][0] = b.rule(SRC_OFFSET)
    ipv4 = b.desc(node_id=4, min_len=20, len_enable=1, len_off=0, len_bytes=1, len_mask=0x0F,
                  len_mult=4, csum_kind=CSUM_IPV4, next_off=9, next_bytes=1)
    ipv4["rule"][0] = b.rule(SRC_OFFSET, md_off=4)
    tcp = b.desc(node_id=6, min_len=20, leaf=1, csum_kind=CSUM_TCP)
    for resume in (0, 3, 4, 5, 11):
        for base in (1, 200, 256):
            for running in (1, 0):
                b.add(f"second pass resume {resume} base {base} running {running}",
                      b.slot(header_at(30, [0, 1, 2, 3]), 30, copy.deepcopy(offset), resumed=1,
                             resume_stage=resume, base=base, running=running,
                             exc=NONE if running else NO_TRANSITION),
                      mode=rng.getrandbits(1))

    # udp range and the pseudo-header layer of the head window
    for before in (0, 1):
        for length in (8, 40, 300):
            layer = {"valid": 1, "ipv6": rng.getrandbits(1), "cursor": 240,
                     "ip_end": 200 + 60 + 40, "before_base": before,
                     "addr_sum": rng.getrandbits(16)}
            data = [0x13, 0x88, 0, 53, length >> 8, length & 0xFF, 0x12, 0x34]
            b.add(f"second pass udp length {length} before base {before}",
                  b.slot(header_at(4, data), 4, copy.deepcopy(udp), resumed=1, resume_stage=2,
                         base=200, csum=b.csum_state(ip=layer, l4=rng.randrange(2))))
    for total in (20, 60, 1500):
        header = [0x45, 0, total >> 8, total & 0xFF, 0, 0, 0, 0, 64, 6] + [0] * 10
        table = b.table([{"node_value": 4, "key_value": 6, "action": copy.deepcopy(tcp)}])
        b.add(f"second pass ipv4 total {total}",
              b.slot(header_at(10, header), 10, copy.deepcopy(ipv4), resumed=1, resume_stage=4,
                     base=180, csum=b.csum_state(ip=True, ip4=rng.randrange(3), l4=0)), table)
    b.add("second pass tcp after ipv4 of head window",
          b.slot(header_at(0, [0] * 20), 0, copy.deepcopy(tcp), resumed=1, resume_stage=3,
                 base=236, csum=b.csum_state(ip={"valid": 1, "ip_end": 236 + 40, "cursor": 216,
                                                  "before_base": 1, "addr_sum": 0xBEEF}, l4=1)))

    # bounds of the second window, with no second handover
    fixed = b.desc(node_id=9, min_len=20, leaf=1)
    for name, fields in (("full", {"win_len": 256, "whole": 0, "full": 1}),
                         ("whole", {"win_len": 100, "whole": 1, "full": 0}),
                         ("block truncated", {"win_len": 100, "whole": 0, "full": 0, "trunc": 1})):
        for resumed in (0, 1):
            cursor = fields["win_len"] - 19
            b.add(f"second pass bound {name} resumed {resumed}",
                  b.slot(b"", cursor, copy.deepcopy(fixed), resumed=resumed, resume_stage=0,
                         base=rng.randrange(1, 257), **fields), mode=1)


def validators(b):
    rng = b.rng

    def node(validator, min_len=None, **fields):
        desc = b.desc(node_id=validator + 56, leaf=1, validator=validator,
                      min_len=VALIDATOR_MIN_LEN[validator] if min_len is None else min_len)
        desc["rule"][0] = b.rule(SRC_OFFSET)
        desc.update(fields)
        return desc

    def layer(ipv6=0, ip_end=300, fragmented=0, end_unknown=0):
        return {"valid": 1, "ipv6": ipv6, "cursor": 14, "ip_end": ip_end, "fragmented": fragmented,
                "end_unknown": end_unknown, "unverifiable": rng.getrandbits(1)}

    def ipv4_header(first=0x45, total=40):
        return [first, 0, total >> 8, total & 0xFF, 0, 1, 0, 0, 64, 17, 0, 0, 10, 0, 0, 1, 10, 0,
                0, 2]

    def ipv6_header(first=0x60, payload=20, source=None, destination=None):
        prefix = [0x20, 0x01, 0x0D, 0xB8] + [0] * 11
        source = source if source is not None else prefix + [1]
        destination = destination if destination is not None else prefix + [2]
        return [first, 0, 0, 0, payload >> 8, payload & 0xFF, 6, 64] + source + destination

    def outer(valid=0):
        state = b.csum_state(ip=False)
        state["outer"] = {"valid": valid, "stage": rng.randrange(STAGES),
                          "ip_end": rng.getrandbits(17)}
        return state

    # ipv4 fields in rule order
    for name, first, total in (("version 6", 0x65, 40), ("version 4 ihl 4", 0x44, 40),
                               ("ihl 4 and version 5", 0x54, 40), ("total below ihl", 0x46, 23),
                               ("total at ihl", 0x46, 24), ("total 20", 0x45, 20),
                               ("ihl 15 total 59", 0x4F, 59), ("ihl 15 total 60", 0x4F, 60)):
        for prior in (False, layer()):
            b.add(f"validate ipv4 {name}",
                  b.slot(header_at(14, ipv4_header(first, total)), 14, node(VALID_IPV4),
                         csum=b.csum_state(ip=prior)))

    # ipv4 end against the enclosing layer, the whole packet, or the outer check
    for cursor, base in ((14, 0), (34, 0), (10, 180)):
        for end_delta in (-1, 0, 1):
            for name, prior in (("usable", {}), ("fragmented", {"fragmented": 1}),
                                ("end unknown", {"end_unknown": 1})):
                total = 60
                state = b.csum_state(ip=layer(ip_end=base + cursor + total - end_delta, **prior))
                b.add(f"validate ipv4 end {end_delta} past {name} layer at {cursor}",
                      b.slot(header_at(cursor, ipv4_header(total=total)), cursor, node(VALID_IPV4),
                             csum=state, base=base))
            total = 100
            win_len = cursor + total - end_delta
            b.add(f"validate ipv4 end {end_delta} past whole packet at {cursor}",
                  b.slot(header_at(cursor, ipv4_header(total=total)), cursor, node(VALID_IPV4),
                         csum=outer(), base=base, win_len=win_len, whole=1, full=0))
        for valid in (0, 1):
            for fields in ({"win_len": 256, "whole": 0, "full": 1},
                           {"win_len": 120, "whole": 0, "full": 0, "trunc": 1}):
                b.add(f"validate ipv4 outer check, earlier {valid}, at {cursor}",
                      b.slot(header_at(cursor, ipv4_header(total=1400)), cursor,
                             node(VALID_IPV4, csum_kind=CSUM_IPV4, min_len=20), csum=outer(valid),
                             base=base, **fields))

    # ipv6 addresses in rule order
    loopback = [0] * 15 + [1]
    addresses = [
        ("version 4", {"first": 0x45}),
        ("version 6 class", {"first": 0x6F}),
        ("source multicast", {"source": [0xFF, 0x02] + [0] * 14}),
        ("source loopback", {"source": loopback}),
        ("source almost loopback", {"source": [0] * 15 + [3]}),
        ("source unspecified", {"source": [0] * 16}),
        ("destination loopback", {"destination": loopback}),
        ("destination scope 0", {"destination": [0xFF, 0x00] + [0] * 13 + [1]}),
        ("destination scope 1", {"destination": [0xFF, 0x01] + [0] * 13 + [1]}),
        ("destination scope 1 flags", {"destination": [0xFF, 0x31] + [0] * 13 + [1]}),
        ("destination scope 2", {"destination": [0xFF, 0x02] + [0] * 13 + [1]}),
        ("destination scope 14", {"destination": [0xFF, 0x0E] + [0] * 13 + [1]}),
        ("source and destination", {"source": loopback, "destination": loopback}),
        ("version and source", {"first": 0x40, "source": loopback}),
    ]
    for name, fields in addresses:
        b.add(f"validate ipv6 {name}", b.slot(header_at(14, ipv6_header(**fields)), 14,
                                              node(VALID_IPV6), csum=b.csum_state()))

    # ipv6 end, and the jumbogram that sets no check
    for payload in (0, 19, 20, 21):
        cursor = 54
        end = cursor + 40 + 20
        for prior in (layer(ip_end=end), layer(ip_end=end, end_unknown=1)):
            b.add(f"validate ipv6 payload {payload} in layer",
                  b.slot(header_at(cursor, ipv6_header(payload=payload)), cursor,
                         node(VALID_IPV6, csum_kind=CSUM_IPV6), csum=b.csum_state(ip=prior)))
        b.add(f"validate ipv6 payload {payload} whole",
              b.slot(header_at(14, ipv6_header(payload=payload)), 14, node(VALID_IPV6),
                     csum=outer(), win_len=74, whole=1, full=0))
        for valid in (0, 1):
            b.add(f"validate ipv6 payload {payload} outer check, earlier {valid}",
                  b.slot(header_at(14, ipv6_header(payload=payload)), 14,
                         node(VALID_IPV6, csum_kind=CSUM_IPV6), csum=outer(valid)))

    # tcp data offset and end
    for offset in (0, 4, 5, 6, 15):
        cursor = 34
        for name, prior in (("none", False), ("short", layer(ip_end=cursor + 4 * offset - 1)),
                            ("exact", layer(ip_end=cursor + 4 * offset)),
                            ("fragmented", layer(ip_end=cursor + 1, fragmented=1)),
                            ("end unknown", layer(ipv6=1, ip_end=cursor, end_unknown=1))):
            header = [0] * 12 + [offset << 4 | 0x5, 0x18] + [0] * 6
            b.add(f"validate tcp offset {offset} layer {name}",
                  b.slot(header_at(cursor, header), cursor, node(VALID_TCP, min_len=20),
                         csum=b.csum_state(ip=prior)))

    # udp length and end, and the zero length over ipv6
    for length in (0, 7, 8, 9, 0x400):
        cursor = 34
        for name, prior in (("none", False), ("ipv4", layer(ip_end=cursor + 8)),
                            ("ipv6", layer(ipv6=1, ip_end=cursor + 8)),
                            ("ipv6 far", layer(ipv6=1, ip_end=cursor + 0x400)),
                            ("fragmented", layer(ip_end=cursor, fragmented=1))):
            header = [0x13, 0x88, 0x12, 0xB5, length >> 8, length & 0xFF, 0, 0]
            b.add(f"validate udp length {length} layer {name}",
                  b.slot(header_at(cursor, header), cursor, node(VALID_UDP, min_len=8),
                         csum=b.csum_state(ip=prior)))

    # gre, vxlan and geneve flags
    for word in (0x0000, 0x0001, 0x0007, 0x4000, 0x4001, 0xB000, 0x8000, 0x2000, 0x1000, 0x0800,
                 0x0078):
        b.add(f"validate gre {word:04x}", b.slot(header_at(34, [word >> 8, word & 0xFF, 8, 0]), 34,
                                                 node(VALID_GRE, min_len=4)))
    for header in ([0x08, 0, 0, 0, 0, 0, 1, 0], [0x08, 0, 0, 0, 0xFF, 0xFF, 0xFF, 0],
                   [0x00, 0, 0, 0, 0, 0, 1, 0], [0x0C, 0, 0, 0, 0, 0, 1, 0],
                   [0x88, 0, 0, 0, 0, 0, 1, 0], [0x08, 0, 0, 1, 0, 0, 1, 0],
                   [0x08, 0x80, 0, 0, 0, 0, 1, 0], [0x08, 0, 0, 0, 0, 0, 1, 1],
                   [0x00, 0, 0, 0, 0, 0, 1, 1]):
        b.add(f"validate vxlan {bytes(header).hex()}",
              b.slot(header_at(42, header), 42, node(VALID_VXLAN)))
    for first in (0x00, 0x3F, 0x40, 0x80, 0xC0):
        b.add(f"validate geneve {first:02x}", b.slot(header_at(42, [first, 0, 0x65, 0x58]), 42,
                                                     node(VALID_GENEVE, min_len=8)))

    # rank against the bounds, profiles and conditions
    bad = ipv4_header(first=0x35)
    b.add("validate ipv4 past window bound",
          b.slot(header_at(240, bad), 240, node(VALID_IPV4, min_len=20)))
    b.add("validate ipv4 past whole bound",
          b.slot(header_at(14, bad), 14, node(VALID_IPV4, min_len=20), win_len=30, whole=1,
                 full=0))
    short = node(VALID_IPV4, min_len=20, len_enable=1, len_off=0, len_bytes=1, len_mask=0x0F,
                 len_mult=4)
    b.add("validate ipv4 after short length function",
          b.slot(header_at(14, [0x33] + bad[1:]), 14, short))
    for mode in (0, 1):
        b.add(f"validate ipv4 at handover mode {mode}",
              b.slot(header_at(246, bad), 246, node(VALID_IPV4, min_len=20)), mode=mode)
    flags, tlvs = b.profiles()
    bad_flags = list(flags)
    bad_flags[2] = b.store(FLAG_PROF, flags[2]["entry"], bad=True)
    b.add("validate after flag parity",
          b.slot(header_at(14, bad), 14, node(VALID_IPV4, min_len=20, flag_enable=1, flag_prof=2)),
          flags=bad_flags, tlvs=tlvs)
    b.add("validate after hash config",
          b.slot(header_at(14, bad), 14, node(VALID_IPV4, min_len=20, hash_enable=1, hash_prof=6)),
          hashes=b.hashes(member={6: 0}))
    for first in (0x35, 0x45):
        cond = node(VALID_IPV4, min_len=20, count_op=COUNT_INCREMENT, count_idx=0)
        cond["cond"][0] = {"enable": 1, "negate": 1, "offset": 0, "mask": 0, "value": 0, "code": 4}
        b.add(f"validate before condition {first:02x}",
              b.slot(header_at(14, ipv4_header(first)), 14, cond, csum=b.csum_state(ip=layer())))
        count = node(VALID_IPV4, min_len=20, count_op=COUNT_INCREMENT, count_idx=3)
        b.add(f"validate before counter {first:02x}",
              b.slot(header_at(14, ipv4_header(first)), 14, count, csum=b.csum_state(ip=layer()),
                     count=[0, 0, 0, 7], count_limit=[255, 255, 255, 7]))
        encap = node(VALID_IPV4, min_len=20, encap=1)
        b.add(f"validate before encap limit {first:02x}",
              b.slot(header_at(14, ipv4_header(first)), 14, encap, csum=b.csum_state(ip=layer()),
                     depth=2))

    # a failing node writes nothing, and a passing one walks on
    for first in (0x44, 0x45):
        walker = node(VALID_IPV4, min_len=20, leaf=0, next_off=9, next_bytes=1, csum_kind=CSUM_IPV4,
                      hash_enable=1, hash_prof=3, tlv_enable=1, tlv_prof=1, tlv_off=4,
                      count_op=COUNT_CLEAR, count_idx=1, encap=1)
        walker["rule"][1] = b.rule(SRC_HEADER, arg=12, md_off=4, len_m1=7)
        table = b.table([{"node_value": walker["node_id"], "key_value": 17,
                          "action": node(VALID_UDP, min_len=8)}])
        b.add(f"validate walk {first:02x}",
              b.slot(header_at(14, ipv4_header(first, total=40)), 14, walker, csum=outer(),
                     count=[1, 2, 3, 4]), table)

    # second window, the packet offset from the base
    for base in (100, 256):
        for end_delta in (-1, 0, 1):
            b.add(f"validate second pass ipv4 end {end_delta} base {base}",
                  b.slot(header_at(20, ipv4_header(total=60)), 20, node(VALID_IPV4), resumed=1,
                         resume_stage=2, base=base,
                         csum=b.csum_state(ip=layer(ip_end=base + 20 + 60 - end_delta))), mode=1)
            b.add(f"validate second pass udp end {end_delta} base {base}",
                  b.slot(header_at(20, [0, 53, 0, 53, 0, 40, 0, 0]), 20, node(VALID_UDP), resumed=1,
                         resume_stage=1, base=base,
                         csum=b.csum_state(ip=layer(ip_end=base + 20 + 40 - end_delta))), mode=1)
        b.add(f"validate second pass ipv6 whole base {base}",
              b.slot(header_at(20, ipv6_header(payload=30)), 20, node(VALID_IPV6), resumed=1,
                     resume_stage=3, base=base, win_len=89, whole=1, full=0, csum=outer()), mode=1)
        b.add(f"validate second pass ipv6 outer check base {base}",
              b.slot(header_at(20, ipv6_header(payload=3000)), 20, node(VALID_IPV6), resumed=1,
                     resume_stage=0, base=base, csum=outer()), mode=1)


def hex_line(spec, value):
    digits = (width(spec) + 3) // 4
    return format(pack(spec, value), f"0{digits}x")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=1500)
    args = parser.parse_args()

    b = Builder(args.seed)
    length_sweep(b)
    protocols(b)
    gre(b)
    eight_flags(b)
    bounds(b)
    conditions(b)
    counters(b)
    walk(b)
    encapsulation(b)
    configuration(b)
    hash_profiles(b)
    pass_through(b)
    checksums(b)
    handover(b)
    second_pass(b)
    validators(b)
    random_nodes(b, args.random)
    random_nodes(b, args.random // 3, second=True)

    os.makedirs(args.out, exist_ok=True)
    files = {name: open(os.path.join(args.out, name + ".hex"), "w")
             for name in ("slot_in", "expect_a", "expect_b", "expect_c", "expect_d", "expect_e",
                          "mode", "flags", "tlvs", "hashes", "table")}
    flags_spec = ("arr", FLAG_PROFILES, FLAG_STORE)
    tlvs_spec = ("arr", TLV_PROFILES, TLV_STORE)
    tally = {}
    handovers = 0
    with open(os.path.join(args.out, "names.txt"), "w") as names:
        for index, vector in enumerate(b.vectors):
            slot = vector["slot"]
            files["slot_in"].write(hex_line(SLOT, slot) + "\n")
            for key, stage, second in (("expect_a", STAGE_A, False), ("expect_b", STAGE_B, False),
                                       ("expect_c", STAGE_C, False), ("expect_d", STAGE_D, True),
                                       ("expect_e", STAGE_E, True)):
                out = process(slot, vector["flags"], vector["tlvs"], vector["hashes"],
                              vector["table"], stage, second, vector["mode"])
                files[key].write(hex_line(SLOT, out) + "\n")
                if key == "expect_a" and slot["valid"] and slot["running"] and not out["running"] \
                        and out["resumed"] and not slot["resumed"]:
                    handovers += 1
                if key == "expect_a":
                    code = out["exc"] if not out["running"] else -1
                    tally[code] = tally.get(code, 0) + 1
            files["mode"].write(f"{vector['mode']}\n")
            files["flags"].write(hex_line(flags_spec, vector["flags"]) + "\n")
            files["tlvs"].write(hex_line(tlvs_spec, vector["tlvs"]) + "\n")
            files["hashes"].write(hex_line(TB_HASHES, vector["hashes"]) + "\n")
            files["table"].write(hex_line(TB_TABLE, vector["table"]) + "\n")
            names.write(f"{index} {vector['name']}\n")
    for handle in files.values():
        handle.close()
    with open(os.path.join(args.out, "count.txt"), "w") as handle:
        handle.write(f"{len(b.vectors)} {width(SLOT)} {width(TB_TABLE)} {width(TB_HASHES)}\n")
    print(f"{len(b.vectors)} vectors, outcomes {sorted(tally.items())}, "
          f"{handovers} handed over")


if __name__ == "__main__":
    main()

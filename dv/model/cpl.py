import json
from dataclasses import dataclass, field
from pathlib import Path

from rpe_config import RULES, STAGES

FLAGS = 8
CONDITIONS = 2
COUNTERS = 4
MAX_NODE_ID = 63

SOURCES = ("header", "flag", "offset", "length", "node", "counter", "constant")
COUNT_OPS = ("none", "increment", "clear", "decrement")
# checksum kinds in descriptor code order
CSUM_KINDS = ("none", "ipv4", "ipv6", "ipv6-fragment", "ipv6-routing", "tcp", "udp", "icmpv4", "icmpv6")
# validators in descriptor code order, and the header bytes each one reads
VALIDATORS = ("none", "ipv4", "ipv6", "tcp", "udp", "gre", "vxlan", "geneve")
VALIDATOR_MIN_LEN = {"none": 0, "ipv4": 4, "ipv6": 40, "tcp": 13, "udp": 6, "gre": 2, "vxlan": 8, "geneve": 1}
# the checksum kind that an ip validator must come with
VALIDATOR_CSUM = {"ipv4": "ipv4", "ipv6": "ipv6"}

# hash profile limits, areas in code order
HASH_PROFILES = 8
HASH_FIELDS = 4
HASH_KEY_BYTES = 40
HASH_INPUT_BYTES = 36
HASH_FIELD_BYTES = 16
HASH_AREA_BYTES = 32
HASH_AREAS = ("base", "frame0", "frame1", "frame2", "current")


def number(value, default=0):
    if value is None:
        return default
    if isinstance(value, bool):
        return int(value)
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def check_range(what, value, bits):
    if not 0 <= value < (1 << bits):
        raise ValueError(f"{what} = {value} does not fit in {bits} bits")
    return value


@dataclass(frozen=True)
class LengthFunction:
    field_off: int
    field_len: int
    mask: int
    swap: bool
    multiplier: int
    add: int


@dataclass(frozen=True)
class Flag:
    name: str
    mask: int
    value: int
    size: int


@dataclass(frozen=True)
class FlagProfile:
    word_off: int
    flags: tuple
    unloaded: bool = False

    def index_of(self, name):
        for index, flag in enumerate(self.flags):
            if flag.name == name:
                return index
        raise KeyError(name)


@dataclass(frozen=True)
class TlvType:
    tlv_type: int
    frame: bool
    md_off: int
    length: int
    src_off: int


@dataclass(frozen=True)
class TlvProfile:
    pad1: object
    end: object
    type_off: int
    type_mask: int
    len_off: int
    len_mask: int
    len_mult: int
    len_add: int
    min_tlv: int
    count_limit: int
    types: tuple
    unloaded: bool = False


@dataclass(frozen=True)
class HashField:
    area: int
    offset: int
    length: int
    enable: bool = True


@dataclass(frozen=True)
class HashProfile:
    key: bytes
    fields: tuple
    unloaded: bool = False
    index: object = None

    def breaks_limit(self):
        """Reason the table command refuses this profile, or None."""
        enabled = [item for item in self.fields if item.enable]
        for item in enabled:
            if item.area >= len(HASH_AREAS):
                return f"area code {item.area} above {len(HASH_AREAS) - 1}"
            if item.offset + item.length > HASH_AREA_BYTES:
                return f"field at {item.offset} of {item.length} bytes passes its area"
        total = sum(item.length for item in enabled)
        if total > HASH_INPUT_BYTES:
            return f"{total} input bytes, at most {HASH_INPUT_BYTES}"
        return None


@dataclass(frozen=True)
class Condition:
    field_off: int
    mask: int
    value: int
    negate: bool
    code: int


@dataclass(frozen=True)
class Rule:
    name: str
    source: str
    frame: bool
    md_off: int
    length: int
    arg: int


@dataclass
class Node:
    name: str
    node_id: int
    min_len: int
    length: object
    next_off: int
    next_bytes: int
    table: object
    leaf: bool
    overlay: bool
    encap: bool
    flags: object
    tlv_off: int
    tlvs: object
    conditions: list
    count_op: str
    count_idx: int
    rules: list
    csum: str = "none"
    hash: object = None
    validator: str = "none"

    def breaks_limit(self):
        """Reason a table command refuses this node's descriptor, or None."""
        least = VALIDATOR_MIN_LEN[self.validator]
        if self.min_len < least:
            return f"{self.validator} validator reads {least} bytes, min-hdr-length is {self.min_len}"
        kind = VALIDATOR_CSUM.get(self.validator, self.csum)
        if self.csum != kind:
            return f"{self.validator} validator needs checksum kind {kind}, csum is {self.csum}"
        return None


@dataclass(frozen=True)
class TableEntry:
    key: int
    mask: int
    node: str
    default: bool


@dataclass
class Parser:
    name: str
    root: str
    ports: int
    header_limit: int
    encap_limit: int
    count_limits: list


@dataclass
class Graph:
    name: str
    nodes: dict
    tables: dict
    parsers: list
    source: dict = field(repr=False, default=None)

    def node_by_id(self, node_id):
        for node in self.nodes.values():
            if node.node_id == node_id:
                return node
        raise KeyError(node_id)

    def entries(self, node):
        # listed order, default entries after the others
        if node.leaf or node.table is None:
            return []
        ents = self.tables[node.table]
        return [e for e in ents if not e.default] + [e for e in ents if e.default]

    def successors(self, node):
        return [self.nodes[e.node] for e in self.entries(node)]

    def flag_profiles(self):
        seen = []
        for node in self.nodes.values():
            if node.flags is not None and node.flags not in seen:
                seen.append(node.flags)
        return seen

    def tlv_profiles(self):
        seen = []
        for node in self.nodes.values():
            if node.tlvs is not None and node.tlvs not in seen:
                seen.append(node.tlvs)
        return seen

    def hash_profiles(self):
        """Distinct hash profiles with their table indices, explicit indices first, then node order."""
        seen = []
        for node in self.nodes.values():
            if node.hash is not None and node.hash not in seen:
                seen.append(node.hash)
        index = {}
        for prof in seen:
            if prof.index is not None:
                if prof.index in index.values():
                    raise ValueError(f"{self.name}: two hash profiles at index {prof.index}")
                index[prof] = prof.index
        free = [slot for slot in range(HASH_PROFILES) if slot not in index.values()]
        for prof in seen:
            if prof.index is None:
                if not free:
                    raise ValueError(f"{self.name}: more than {HASH_PROFILES} hash profiles")
                index[prof] = free.pop(0)
        return index

    def stage_sets(self):
        # nodes that can be processed at each stage, breadth first from every root
        reach = [set() for _ in range(STAGES)]
        for parser in self.parsers:
            reach[0].add(parser.root)
        for stage in range(1, STAGES):
            for name in reach[stage - 1]:
                for succ in self.successors(self.nodes[name]):
                    reach[stage].add(succ.name)
        order = list(self.nodes)
        return [[n for n in order if n in reach[stage]] for stage in range(STAGES)]


def assign_node_ids(names):
    ids = {}
    for index, name in enumerate(names):
        ids[name] = index + 1
    if len(ids) > MAX_NODE_ID:
        raise ValueError(f"{len(ids)} nodes, at most {MAX_NODE_ID} ids")
    return ids


def _length_function(spec):
    if spec is None:
        return None
    func = LengthFunction(
        field_off=number(spec.get("field-off")),
        field_len=number(spec.get("field-len"), 1),
        mask=number(spec.get("mask"), 0xFFFFFFFF),
        swap=bool(spec.get("endian-swap", False)),
        multiplier=number(spec.get("multiplier"), 1),
        add=number(spec.get("add-length")),
    )
    check_range("field-off", func.field_off, 6)
    if not 1 <= func.field_len <= 4:
        raise ValueError("hdr-length field-len must be 1 to 4")
    check_range("mask", func.mask, 32)
    check_range("multiplier", func.multiplier, 4)
    check_range("add-length", func.add, 8)
    return func


def _flag_profile(spec):
    if spec is None:
        return None
    flags = []
    for item in spec["flags"]:
        flag = Flag(
            name=item["name"],
            mask=number(item["mask"]),
            value=number(item.get("value", item["mask"])),
            size=number(item["size"]),
        )
        check_range("flag mask", flag.mask, 16)
        check_range("flag value", flag.value, 16)
        check_range("flag size", flag.size, 5)
        flags.append(flag)
    if len(flags) > FLAGS:
        raise ValueError(f"at most {FLAGS} flags")
    return FlagProfile(
        word_off=check_range("word-off", number(spec.get("word-off")), 6),
        flags=tuple(flags),
        unloaded=bool(spec.get("unloaded", False)),
    )


def _optional_type(value):
    return None if value is None else check_range("tlv type", number(value), 8)


def _tlv_profile(spec):
    if spec is None:
        return None
    types = []
    for item in spec.get("types", []):
        entry = TlvType(
            tlv_type=check_range("type", number(item["type"]), 8),
            frame=bool(item.get("isframe", False)),
            md_off=check_range("md-off", number(item["md-off"]), 5),
            length=number(item.get("length"), 1),
            src_off=check_range("src-off", number(item.get("src-off")), 8),
        )
        if not 1 <= entry.length <= 16:
            raise ValueError("tlv type length must be 1 to 16")
        types.append(entry)
    if len(types) > 16:
        raise ValueError("at most 16 tlv types")
    return TlvProfile(
        pad1=_optional_type(spec.get("pad1")),
        end=_optional_type(spec.get("end")),
        type_off=check_range("type-off", number(spec.get("type-off")), 2),
        type_mask=check_range("type-mask", number(spec.get("type-mask"), 0xFF), 8),
        len_off=check_range("len-off", number(spec.get("len-off"), 1), 2),
        len_mask=check_range("len-mask", number(spec.get("len-mask"), 0xFF), 8),
        len_mult=check_range("len-mult", number(spec.get("len-mult"), 1), 4),
        len_add=check_range("len-add", number(spec.get("len-add")), 8),
        min_tlv=check_range("min-tlv", number(spec.get("min-tlv"), 2), 3),
        count_limit=check_range("count-limit", number(spec.get("count-limit"), 16), 5),
        types=tuple(types),
        unloaded=bool(spec.get("unloaded", False)),
    )


def _hash_field(spec, strict):
    area = spec.get("area", "base")
    if isinstance(area, str):
        if area not in HASH_AREAS:
            raise ValueError(f"unknown hash area {area}")
        area = HASH_AREAS.index(area)
    elif strict:
        raise ValueError("hash area must be named")
    item = HashField(
        area=check_range("hash area", number(area), 3),
        offset=check_range("hash field offset", number(spec.get("offset")), 5),
        length=number(spec.get("length"), 1),
        enable=True if strict else bool(spec.get("enable", True)),
    )
    if not 1 <= item.length <= HASH_FIELD_BYTES:
        raise ValueError(f"hash field length must be 1 to {HASH_FIELD_BYTES}")
    return item


def hash_profile(spec, strict=True):
    """Hash profile of a node's hash object. Without strict, only the image widths are checked."""
    if spec is None:
        return None
    text = str(spec.get("key", "")).replace(" ", "")
    if len(text) != 2 * HASH_KEY_BYTES:
        raise ValueError(f"hash key must be {2 * HASH_KEY_BYTES} hex digits")
    fields = tuple(_hash_field(item, strict) for item in spec.get("fields", []))
    if len(fields) > HASH_FIELDS:
        raise ValueError(f"at most {HASH_FIELDS} hash fields")
    index = spec.get("index")
    if index is not None:
        index = number(index)
        if not 0 <= index < HASH_PROFILES:
            raise ValueError(f"hash profile index {index} outside 0 to {HASH_PROFILES - 1}")
    prof = HashProfile(key=bytes.fromhex(text), fields=fields, unloaded=bool(spec.get("unloaded", False)),
                       index=index)
    if strict:
        reason = prof.breaks_limit()
        if reason is not None:
            raise ValueError(f"hash profile breaks a limit: {reason}")
    return prof


def _rule(spec, flags):
    kind = spec.get("type", "hdr-src-off")
    if "encap-layer" in spec:
        raise ValueError("encap-layer is set by the walk, not by the rule")
    frame = bool(spec.get("isframe", False))
    md_off = check_range("md-off", number(spec["md-off"]), 5)
    name = spec.get("name", "")
    if kind == "hdr-src-off":
        source, arg, default_len = "header", number(spec["hdr-src-off"]), None
        check_range("hdr-src-off", arg, 8)
    elif kind == "flag-field":
        if flags is None:
            raise ValueError(f"rule {name} names a flag field on a node without flags")
        flag = spec["flag"]
        arg = flag if isinstance(flag, int) else flags.index_of(flag)
        source, default_len = "flag", flags.flags[arg].size
    elif kind in ("offset", "length", "node"):
        source, arg, default_len = kind, 0, 2
    elif kind == "counter":
        source, arg, default_len = "counter", check_range("counter", number(spec["counter"]), 2), 2
    elif kind == "constant":
        source, arg, default_len = "constant", check_range("value", number(spec["value"]), 16), 2
    else:
        raise ValueError(f"unknown metadata type {kind}")
    length = number(spec.get("length"), default_len)
    if length is None or not 1 <= length <= 16:
        raise ValueError(f"rule {name}: length must be 1 to 16")
    return Rule(name=name, source=source, frame=frame, md_off=md_off, length=length, arg=arg)


def _node(spec, node_id):
    name = spec["name"]
    next_proto = spec.get("next-proto")
    flags = _flag_profile(spec.get("flag-fields"))
    tlv_spec = spec.get("tlvs")
    conditions = []
    for item in spec.get("conditions", []):
        cond = Condition(
            field_off=check_range("condition field-off", number(item.get("field-off")), 6),
            mask=check_range("condition mask", number(item.get("mask"), 0xFFFF), 16),
            value=check_range("condition value", number(item.get("value")), 16),
            negate=bool(item.get("negate", False)),
            code=check_range("condition code", number(item.get("code")), 4),
        )
        conditions.append(cond)
    if len(conditions) > CONDITIONS:
        raise ValueError(f"{name}: at most {CONDITIONS} conditions")
    counter = spec.get("counter", {})
    count_op = counter.get("op", "none")
    if count_op not in COUNT_OPS:
        raise ValueError(f"{name}: unknown counter op {count_op}")
    rules = [_rule(item, flags) for item in spec.get("metadata", {}).get("ents", [])]
    if len(rules) > RULES:
        raise ValueError(f"{name}: at most {RULES} metadata rules")
    node = Node(
        name=name,
        node_id=node_id,
        min_len=check_range("min-hdr-length", number(spec.get("min-hdr-length")), 8),
        length=_length_function(spec.get("hdr-length")),
        next_off=check_range("next field-off", number((next_proto or {}).get("field-off")), 6),
        next_bytes=number((next_proto or {}).get("field-len")),
        table=(next_proto or {}).get("table"),
        leaf=bool(spec.get("leaf", next_proto is None)),
        overlay=bool(spec.get("overlay", False)),
        encap=bool(spec.get("encap", False)),
        flags=flags,
        tlv_off=check_range("tlv offset", number((tlv_spec or {}).get("offset")), 8),
        tlvs=_tlv_profile(tlv_spec),
        conditions=conditions,
        count_op=count_op,
        count_idx=check_range("counter index", number(counter.get("index")), 2),
        rules=rules,
        csum=spec.get("csum", "none"),
        hash=hash_profile(spec.get("hash")),
        validator=spec.get("validator", "none"),
    )
    if node.validator not in VALIDATORS:
        raise ValueError(f"{name}: unknown validator {node.validator}")
    if node.csum not in CSUM_KINDS:
        raise ValueError(f"{name}: unknown checksum kind {node.csum}")
    if not 0 <= node.next_bytes <= 4:
        raise ValueError(f"{name}: next-proto field-len must be 0 to 4")
    return node


def _ports(spec):
    if "port-set" in spec:
        return check_range("port-set", number(spec["port-set"]), 16)
    if "ports" in spec:
        mask = 0
        for port in spec["ports"]:
            mask |= 1 << check_range("port", number(port), 4)
        return mask
    return 0xFFFF


def load_graph(source, name=None, strict=True):
    """Graph of a CPL JSON object or file. Without strict, nodes whose descriptor the block refuses are kept."""
    if isinstance(source, (str, Path)):
        path = Path(source)
        text = json.loads(path.read_text())
        name = name or path.stem
    else:
        text = source
    names = [item["name"] for item in text["parse-nodes"]]
    ids = assign_node_ids(names)
    nodes = {}
    for item in text["parse-nodes"]:
        node = _node(item, ids[item["name"]])
        reason = node.breaks_limit()
        if strict and reason is not None:
            raise ValueError(f"{node.name}: {reason}")
        nodes[item["name"]] = node
    tables = {}
    for item in text.get("proto-tables", []):
        ents = []
        for ent in item["ents"]:
            default = bool(ent.get("default", False))
            key = 0 if default else number(ent["key"])
            mask = 0 if default else number(ent.get("mask"), 0xFFFFFFFF)
            ents.append(TableEntry(key=check_range("key", key, 32), mask=check_range("mask", mask, 32),
                                   node=ent["node"], default=default))
            if ent["node"] not in nodes:
                raise ValueError(f"table {item['name']} names unknown node {ent['node']}")
        tables[item["name"]] = ents
    parsers = []
    for item in text["parsers"]:
        limits = item.get("limits", {})
        counts = [number(v) for v in limits.get("counters", [255] * COUNTERS)]
        counts += [255] * (COUNTERS - len(counts))
        parser = Parser(
            name=item["name"],
            root=item["root-node"],
            ports=_ports(item),
            header_limit=check_range("headers limit", number(limits.get("headers")), 4),
            encap_limit=check_range("encaps limit", number(limits.get("encaps"), 2), 2),
            count_limits=[check_range("counter limit", v, 8) for v in counts],
        )
        if parser.root not in nodes:
            raise ValueError(f"parser {parser.name} names unknown root {parser.root}")
        parsers.append(parser)
    for node in nodes.values():
        if not node.leaf and node.table not in tables:
            raise ValueError(f"{node.name}: unknown table {node.table}")
    graph = Graph(name=name or "graph", nodes=nodes, tables=tables, parsers=parsers, source=text)
    graph.hash_profiles()
    return graph


CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"


def case(name):
    return load_graph(CASES / f"{name}.json")

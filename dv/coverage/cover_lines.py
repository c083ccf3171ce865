import rpe_model

# TLV length formats, by length multiplier and addend
FORMATS = {(1, 2): 0, (1, 0): 1, (4, 4): 2}
FORMAT_OTHER = 3

# kind of the last TLV of a region
END_OTHER = 0
END_PAD1 = 1
END_PADN = 2
END_LIST = 3
END_ZERO = 4
END_ERROR = 5

IPV6_PADN = 1
GENEVE_HEADER = 4
GRE_FLAGS = ("csum", "key", "seq")


def region_end(prof, region, outcome):
    if outcome.exception != rpe_model.NONE:
        return END_ERROR
    if not outcome.starts:
        return END_OTHER
    last = outcome.starts[-1]
    byte = region[last]
    if prof.pad1 is not None and byte == prof.pad1:
        return END_PAD1
    if prof.end is not None and byte == prof.end:
        return END_LIST
    kind = FORMATS.get((prof.len_mult, prof.len_add), FORMAT_OTHER)
    if kind == 0 and region[last + prof.type_off] & prof.type_mask == IPV6_PADN:
        return END_PADN
    if kind == 2 and len(region) - last == GENEVE_HEADER:
        return END_ZERO
    return END_OTHER


def gre_flags(graph, result, window):
    for step in result.trace:
        if not step.passed:
            continue
        flags = graph.nodes[step.node].flags
        names = [flag.name for flag in flags.flags] if flags is not None else []
        if not all(name in names for name in GRE_FLAGS):
            continue
        word = rpe_model.big_endian(window, step.cursor + flags.word_off, 2)
        value = 0
        for name in GRE_FLAGS:
            flag = flags.flags[names.index(name)]
            value = value << 1 | int(word & flag.mask == flag.value)
        return str(value)
    return "-"


def cover_line(ident, epoch, graph, result, data, err, seg, hold):
    """V <id> <epoch> <gre C,K,S> <region 0> <region 1>, a region as format and end digits."""
    if graph is None:
        return f"V {ident} {epoch} - - -"
    window = rpe_model.capture(data, err, seg, hold).window
    regions = []
    # a region after a failing one is dropped with the rest of the walk
    kept = [outcome for outcome in result.tlv if outcome.stage < len(result.trace)]
    for outcome in kept[:rpe_model.TLV_ENGINES]:
        prof = graph.nodes[result.trace[outcome.stage].node].tlvs
        # a second-pass region can lie past the head window, so its own bytes are taken
        region = outcome.region or rpe_model.read(window, outcome.offset, outcome.length)
        kind = FORMATS.get((prof.len_mult, prof.len_add), FORMAT_OTHER)
        regions.append(f"{kind}{region_end(prof, region, outcome)}")
    regions += ["-"] * (rpe_model.TLV_ENGINES - len(regions))
    return f"V {ident} {epoch} {gre_flags(graph, result, window)} {' '.join(regions)}"

import rpe_config
from rpe_model import CSUM_BAD, CSUM_UNVERIFIED, IPLEN_BAD, Faults, Head, Walk, WINDOW_BYTES

REG_PAR_STATUS = 0x080
REG_IRQ_ENABLE = 0x084
REG_PAR_COUNT = 0x088
REG_STATS_CTRL = 0x400
REG_PKT_IN = 0x480
REG_PKT_OUT = 0x488
REG_IP4_BAD = 0x490
REG_L4_BAD = 0x498
REG_L4_UNVERIFIED = 0x4A0
REG_RESUMED = 0x4A8
REG_IP_LENGTH_BAD = 0x4B0
REG_EXC = 0x500
REG_NODE = 0x600

EXC_COUNTERS = 16
NODE_COUNTERS = 64
COUNTER_MASK = (1 << 48) - 1
PAR_COUNT_MAX = 0xFFFFFFFF

PAR_ERROR = 1 << 0
PAR_OVERFLOW = 1 << 1


class Stats:
    """Statistics totals as the counter block must hold them."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.pkt_in = 0
        self.pkt_out = 0
        self.ip4_bad = 0
        self.l4_bad = 0
        self.l4_unverified = 0
        self.resumed = 0
        self.ip_length_bad = 0
        self.exc = [0] * EXC_COUNTERS
        self.node = [0] * NODE_COUNTERS

    def add(self, result):
        self.pkt_in = (self.pkt_in + 1) & COUNTER_MASK
        self.pkt_out = (self.pkt_out + 1) & COUNTER_MASK
        self.ip4_bad = (self.ip4_bad + int(result.ip4_bad)) & COUNTER_MASK
        self.l4_bad = (self.l4_bad + int(any(c.result == CSUM_BAD for c in result.l4))) & COUNTER_MASK
        self.l4_unverified = (self.l4_unverified + int(any(c.result == CSUM_UNVERIFIED for c in result.l4))) & COUNTER_MASK
        self.resumed = (self.resumed + int(result.resumed)) & COUNTER_MASK
        self.ip_length_bad = (self.ip_length_bad + int(result.ip_length_code == IPLEN_BAD)) & COUNTER_MASK
        self.exc[result.exception] = (self.exc[result.exception] + 1) & COUNTER_MASK
        for node_id in result.nodes:
            self.node[node_id] = (self.node[node_id] + 1) & COUNTER_MASK

    def add_cycle(self, results):
        """Reports of one cycle, at most one per head lane."""
        assert len(results) <= rpe_config.LANES, f"{len(results)} reports for {rpe_config.LANES} lanes"
        for result in results:
            self.add(result)

    def counters(self):
        """(address, value) of every counter, in address order."""
        rows = [(REG_PKT_IN, self.pkt_in), (REG_PKT_OUT, self.pkt_out), (REG_IP4_BAD, self.ip4_bad),
                (REG_L4_BAD, self.l4_bad), (REG_L4_UNVERIFIED, self.l4_unverified), (REG_RESUMED, self.resumed),
                (REG_IP_LENGTH_BAD, self.ip_length_bad)]
        rows += [(REG_EXC + 8 * code, value) for code, value in enumerate(self.exc)]
        rows += [(REG_NODE + 8 * node_id, value) for node_id, value in enumerate(self.node)]
        return rows

    def reads(self):
        """Low word, then high word, of every counter."""
        lines = []
        for address, value in self.counters():
            lines.append(f"R {address:03x} {value & 0xFFFFFFFF:x} ffffffff 0")
            lines.append(f"R {address + 4:03x} {value >> 32:x} ffffffff 0")
        return lines


class ParityCapture:
    """PAR_STATUS, PAR_COUNT and irq, fed with the walk reports in arrival order."""

    def __init__(self):
        self.enable = 0
        self.clear()

    def clear(self):
        self.status = 0
        self.count = 0

    # a write and the reports of the same cycle are applied write first, in lane order
    def report(self, where):
        if where is None:
            return
        table, stage, index = where
        if self.status & PAR_ERROR:
            self.status |= PAR_OVERFLOW
        else:
            self.status = PAR_ERROR | table << 4 | stage << 8 | index << 16 | self.status & PAR_OVERFLOW
        self.count = min(self.count + 1, PAR_COUNT_MAX)

    def report_cycle(self, reports):
        """Reports of one cycle in lane order, so the lowest lane is the older one."""
        assert len(reports) <= rpe_config.LANES, f"{len(reports)} reports for {rpe_config.LANES} lanes"
        for where in reports:
            self.report(where)

    def write_status(self, data):
        if data & PAR_ERROR:
            self.status &= PAR_OVERFLOW
        if data & PAR_OVERFLOW:
            self.status &= ~PAR_OVERFLOW

    def write_count(self):
        self.count = 0

    @property
    def irq(self):
        return int(bool(self.status & (PAR_ERROR | PAR_OVERFLOW)) and bool(self.enable & 1))

    def reads(self):
        return [f"R {REG_PAR_STATUS:03x} {self.status:x} ffffffff 0",
                f"R {REG_PAR_COUNT:03x} {self.count:x} ffffffff 0",
                f"R {REG_IRQ_ENABLE:03x} {self.enable:x} 1 0",
                f"I {self.irq}"]


def parity_faults(loader, epoch):
    """The loader's bad entries of epoch, with the lowest failing index of each table and stage."""
    faults = loader.faults(epoch)
    roots = []
    for (table, stage, index), entry in sorted(loader.entries.items()):
        if not (entry.bad and entry.member[epoch]):
            continue
        kind = entry.role[0]
        if kind == "root":
            roots.append(index)
        elif kind == "match":
            faults.match_index.setdefault(stage, index)
        else:
            faults.profile_index.setdefault(entry.role[1], index)
    if roots:
        faults.root_index = min(roots)
    return faults


def cut_result(graph, data, port, cut, epoch, faults=None, second_pass=False):
    """Walk of a packet that the skid FIFO cut after its first cut bytes."""
    size = min(cut, len(data))

    # past the head window only the second pass sees the cut
    if second_pass and size > WINDOW_BYTES:
        head = Head(window=bytes(data[:WINDOW_BYTES]), win_len=WINDOW_BYTES, whole=False, full=True, trunc=False,
                    gap=False, mac_err=False, out_len=size, cut=True, data=bytes(data[:size]))
    else:
        size = min(size, WINDOW_BYTES)
        head = Head(window=bytes(data[:size]) + bytes(WINDOW_BYTES - size), win_len=size, whole=False, full=False,
                    trunc=True, gap=False, mac_err=False, out_len=size, cut=True, data=bytes(data[:size]))
    walk = Walk(graph, head, port, faults=faults or Faults(), second_pass=second_pass)
    walk.run()
    return walk.result(epoch)

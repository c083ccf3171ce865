from collections import deque

import rpe_config

SEG_BYTES = 128

# chance that a round may reach a level, below which the level counts as out of reach
LEVEL_CHANCE = 1e-6

# driver constants of rpe_tb_rx_driver: beat cost in bytes per start and token bucket scale
START_COST = 20
TOKEN_SCALE = 3072

# lines after which the testbench waits for every packet to leave, and a reset
ROUND_ENDS = "DKQYZ"
# lines that take cycles while the queued packets are sent, so that the knobs then in force apply
TIMED = "WRUTSJ" + ROUND_ENDS


class LoadError(ValueError):
    pass


class Round:
    def __init__(self, index):
        self.index = index
        self.packets = []
        self.knobs = []

    def worst_knobs(self):
        """Knobs seen in the round, taken at their worst: most backpressure, fewest idles, no rate limit."""
        bp = max(k["bp_pct"] for k in self.knobs)
        idle = min(k["idle_pct"] for k in self.knobs)
        rates = {k["rate_gbps"] for k in self.knobs}
        rate = rates.pop() if len(rates) == 1 else 0
        return bp, idle, rate


def rounds(lines):
    """Packets and strays queued between the points where the testbench waits for an empty block."""
    knobs = {"idle_pct": 0, "bp_pct": 0, "rate_gbps": 0, "bp_mode": 0}
    current = Round(0)
    found = []
    for line in lines:
        kind = line[0]
        if kind in TIMED and current.packets:
            current.knobs.append(dict(knobs))
        if kind == "M":
            _, name, value = line.split()
            if name in knobs:
                knobs[name] = int(value)
        elif kind == "P":
            fields = line.split()
            hold, _, beat = fields[5].partition("@")
            current.packets.append((len(fields[6]) // 2, None if fields[4] == "a" else int(fields[4]), int(hold),
                                    int(beat) if beat else 1))
        elif kind == "B":
            current.packets.append(None)
        elif kind in ROUND_ENDS:
            if current.packets:
                found.append(current)
            current = Round(current.index + 1)
    if current.packets:
        current.knobs.append(dict(knobs))
        found.append(current)
    return found


def beats(packets, segments):
    """(written, hold, cost) of every receive beat, packed as rpe_tb_rx_driver packs them."""
    queue = deque(packets)
    current = None
    while queue or current is not None:
        if current is None and queue[0] is None:
            queue.popleft()
            yield False, 0, 0
            continue
        touched = []
        cost = 0
        for seg in range(segments):
            if current is None and queue and queue[0] is not None and queue[0][1] in (None, seg):
                length, _, hold, hold_beat = queue.popleft()
                current = [length, 0, hold, hold_beat, 0]
                cost += START_COST
            if current is not None:
                used = min(current[0] - current[1], SEG_BYTES)
                current[1] += used
                cost += used
                if not touched or touched[-1] is not current:
                    touched.append(current)
                if current[1] == current[0]:
                    current = None
        hold = 0
        for item in touched:
            item[4] += 1
            if item[3] == 0 or item[4] == item[3]:
                hold = max(hold, item[2])
        yield True, hold, cost


def cycles(round_, segments):
    """(write, random idle chance) of every receive cycle of a round, idle cycles included.

    A random idle is drawn at most once after a beat without a hold. With a rate the random idles
    are left out. That removes idle cycles, but an idle cycle also earns credit that a later beat
    can spend, so with both knobs set the result is close to a bound rather than a strict one.
    """
    _, idle, rate = round_.worst_knobs()
    chance = 0 if rate else idle / 100
    cap = 300 * segments * TOKEN_SCALE
    tokens = cap
    for written, hold, cost in beats(round_.packets, segments):
        if rate:
            tokens = min(tokens + rate * 1000, cap)
            while tokens < 0:
                yield False, 0.0
                tokens = min(tokens + rate * 1000, cap)
            tokens -= cost * TOKEN_SCALE
        yield written, 0.0
        for _ in range(hold):
            if rate:
                tokens = min(tokens + rate * 1000, cap)
            yield False, 0.0
        if hold == 0 and chance > 0:
            yield False, chance


def level_chance(round_, segments, barrier):
    """Chance that the skid FIFO holds more than barrier beats at some point of the round.

    The block is empty when a round starts, so no beat reaches the transmit port and nothing
    stalls for LATENCY cycles after the first write. Every later cycle is taken as stalled with
    the round's backpressure chance, although only a refused valid beat stalls, and the newest
    entry is never read, although only that of an open packet waits. Both make the level larger,
    so the chance is an upper bound.
    """
    bp, _, _ = round_.worst_knobs()
    serve = 1 - bp / 100
    level = [1.0] + [0.0] * barrier
    reached = 0.0

    def read(chances, share):
        keep = 1 - share
        return ([chances[0], chances[1] + chances[2] * share]
                + [chances[n] * keep + chances[n + 1] * share for n in range(2, barrier)]
                + [chances[barrier] * keep])

    free = None
    for written, idle in cycles(round_, segments):
        if free is None and written:
            free = rpe_config.LATENCY
        share = 1.0 if free else serve
        if free:
            free -= 1
        if idle:
            spare = read(level, share)
            level = [(1 - idle) * held + idle * served for held, served in zip(level, spare)]
            continue
        if written:
            # a write that finds barrier entries passes it, whatever is read in the same cycle
            reached += level[barrier]
            level[barrier] = 0.0
        level = read(level, share)
        if written:
            level = [0.0] + level[:-1]
    return reached


def level_bound(round_, segments, depth):
    """Smallest level that the round exceeds with a chance below LEVEL_CHANCE, and the chance of overflow."""
    bp, _, _ = round_.worst_knobs()
    if bp == 0:
        # with every cycle unstalled one read follows each write once the FIFO holds two entries
        return 2, 0.0
    overflow = level_chance(round_, segments, depth)
    if overflow >= LEVEL_CHANCE:
        return depth + 1, overflow
    low, high = 2, depth
    while low < high:
        middle = (low + high) // 2
        if level_chance(round_, segments, middle) < LEVEL_CHANCE:
            high = middle
        else:
            low = middle + 1
    return high, overflow


def check(name, lines, segments=rpe_config.SEGMENTS, depth=rpe_config.SKID_DEPTH):
    """Worst bound of the rounds of one stimulus, after raising an error for a round that may overflow."""
    worst = 0
    failed = []
    for round_ in rounds(lines):
        bound, overflow = level_bound(round_, segments, depth)
        worst = max(worst, bound)
        if bound > depth:
            bp, idle, rate = round_.worst_knobs()
            failed.append(f"round {round_.index} ({len(round_.packets)} packets, idle {idle}%, backpressure "
                          f"{bp}%, rate {rate} Gb/s) overflows the {depth}-beat skid FIFO with a chance of "
                          f"{overflow:.2g}")
    if failed:
        raise LoadError(f"{name}: " + "; ".join(failed))
    return worst

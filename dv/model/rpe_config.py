import os

# build configuration, the same choice as RPE_CONFIG_SMALL in rtl/rpe_pkg.sv
CONFIG = os.environ.get("RPE_CONFIG", "full")
if CONFIG not in ("full", "small"):
    raise ValueError(f"RPE_CONFIG = {CONFIG}, expected full or small")

SMALL = CONFIG == "small"

# segments per beat, the same choice as RPE_CONFIG_800G
SEGMENTS = int(os.environ.get("RPE_SEGMENTS", "2"))
if SEGMENTS not in (2, 4):
    raise ValueError(f"RPE_SEGMENTS = {SEGMENTS}, expected 2 or 4")
LANES = SEGMENTS
PASS_LANES = SEGMENTS // 2

STAGES = 2 if SMALL else 12
ENTRIES = 4 if SMALL else 32
RULES = 4
WINDOW_BYTES = 256
TLV_REGION_BYTES = 16 if SMALL else 64
TLV_RECORDS = 16
SKID_DEPTH = 64

LAT_HEAD = 2
LAT_STAGE = 3
LAT_TLV = 8
LAT_ASSEMBLE = 3
LAT_HASH = 1
LAT_EGRESS = 2
LATENCY = LAT_HEAD + STAGES * LAT_STAGE + LAT_TLV + LAT_ASSEMBLE + LAT_HASH + LAT_EGRESS

# second pass, L2 from the window close with the default HOLD_WAIT
HOLD_WAIT = 16
PASS_FIRST = LAT_HEAD + STAGES * LAT_STAGE
PASS_SHIFT = 2
PASS_SECOND = STAGES * LAT_STAGE + LAT_TLV + LAT_ASSEMBLE + LAT_HASH
PASS_WAIT = max(0, 2 * HOLD_WAIT + 1 - PASS_FIRST)
LATENCY2 = PASS_FIRST + PASS_WAIT + PASS_SHIFT + PASS_SECOND + LAT_EGRESS
PASS_STATUS_EMPTY = LATENCY2 << 8 | 1

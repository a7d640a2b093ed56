# ============================================================================
# fields.py : field codes and bit layouts of the ports
# ============================================================================

# Decision status
HIT = 0
P2C = 1
ROOT = 2
FALLBACK = 3
EMPTY = 4
NOPOOL = 5
LIMIT = 6
STATUS_NAMES = {HIT: "HIT", P2C: "P2C", ROOT: "ROOT", FALLBACK: "FALLBACK", EMPTY: "EMPTY", NOPOOL: "NOPOOL",
                LIMIT: "LIMIT"}

# Event types
EV_EVICTED = 1
EV_REHOMED = 2
EV_ECC_CORR = 3
EV_ECC_LOST = 4
EV_POOL_EMPTY = 5
EV_POOL_FULL = 6
EV_SYNC = 7

# TCP flags
FIN = 0x01
SYN = 0x02
RST = 0x04

# Admin states
ABSENT = 0
UP = 1
DRAIN = 2
DOWN = 3

# Opcodes
OP_POOL_SET = 1
OP_MEMBER_ADD = 2
OP_MEMBER_DRAIN = 3
OP_MEMBER_DOWN = 4
OP_EPOCH_COMMIT = 5
OP_SNAPSHOT = 6
OP_POOL_KEY = 7

# Error codes
ERR_NONE = 0
ERR_OPCODE = 1
ERR_POOL = 2
ERR_ALIGN = 3
ERR_OVERLAP = 4
ERR_UNSUPPORTED = 5
ERR_SLOT_RANGE = 6
ERR_WEIGHT = 7
ERR_SOURCE_FULL = 8
ERR_NOT_MEMBER = 9
ERR_RETIRING = 10
ERR_EXISTS = 11
ERR_RAMP = 12
ERR_KEY = 13

# Telemetry record kinds
KIND_DEPTH = 0
KIND_ECN = 1

# Global counters
GC_INSERTED = 0
GC_LIVE = 1
GC_AGED = 2
GC_CLOSED = 3
GC_RESET = 4
GC_EVICTED = 5
GC_ECC_LOST = 6
GC_ECC_CORR = 7
GC_PURGED = 8
GC_TEL_ACCEPT = 9
GC_TEL_OLD = 10
GC_TEL_UNMAPPED = 11
GC_EVENT_DROP = 12
GC_LOOKUPS = 13
GC_DECISIONS = 14
GC_SCAN_OPS = 15
GCNT_NAMES = [
    "INSERTED", "LIVE", "AGED", "CLOSED", "RESET", "EVICTED", "ECC_LOST", "ECC_CORR",
    "PURGED", "TEL_ACCEPT", "TEL_OLD", "TEL_UNMAPPED", "EVENT_DROP", "LOOKUPS",
    "DECISIONS", "SCAN_OPS",
]

# Event queue places, the output register included
EVENT_QUEUE_DEPTH = 32

# Snapshot counter groups
CG_SLOT_DEC = 0
CG_SLOT_NEW = 1
CG_POOL_LOOKUP = 2
CG_POOL_HIT = 3
CG_POOL_NEW = 4
CG_POOL_REHOME = 5
CG_POOL_FALLBK = 6
CG_POOL_EMPTY = 7
CG_POOL_FLOWLT = 8
CG_POOL_LIMIT = 9

# Registers
REG_ID = 0x000
REG_BUILD = 0x004
REG_STATUS = 0x008
REG_CMD_LO = 0x00C
REG_CMD_HI = 0x010
REG_ERR_INFO = 0x014
REG_ERR_COUNT = 0x018
REG_ERR_CLEAR = 0x01C
REG_DONE_COUNT = 0x020
REG_ERR_CMD_LO = 0x024
REG_ERR_CMD_HI = 0x028
REG_TICK_PERIOD = 0x040
REG_IDLE_TMO = 0x044
REG_CLOSE_TMO = 0x048
REG_SCAN_INTVL = 0x04C
REG_TEL_SCALE = 0x050
REG_PEND_SHIFT = 0x054
REG_TPEND_SHIFT = 0x058
REG_STALE_RATE = 0x05C
REG_EVENT_MASK = 0x060
REG_ECC_INJECT = 0x064
REG_FLOWLET_TICK_PERIOD = 0x068
REG_SCAN_FORCE = 0x06C
REG_RAMP_PERIOD = 0x070
REG_CONN_SELECT = 0x074
REG_CONN_COUNT = 0x078
REG_CONN_LIMIT = 0x07C
REG_GCNT_BASE = 0x080
REG_CNT_SELECT = 0x0C0
REG_CNT_DATA = 0x0C4
REG_SNAP_COUNT = 0x0C8
REG_SCAN_PASSES = 0x0CC
REG_TICK = 0x0D0
REG_FTICK = 0x0D4
REG_CONN_STATE = 0x0D8
REG_RAMP_TIME = 0x0DC
REG_TEL_KIND = 0x0E0
REG_SYNC_ROLE = 0x100
REG_SYNC_CTRL = 0x104
REG_SYNC_HB = 0x108
REG_SYNC_STATUS_PERIOD = 0x10C
REG_SYNC_TIMEOUT = 0x110
REG_WALK_INTVL = 0x114
REG_SYNC_STATUS = 0x118
REG_SYNC_SEQ = 0x11C
REG_SYNC_PEER = 0x120
REG_SCNT_BASE = 0x140
SYNC_REGISTERS = range(REG_SYNC_ROLE, REG_SYNC_PEER + 4, 4)

ID_VALUE = 0x53544C42

# Latency by build
LATENCY = {"default": 19, "minimal": 15, "layout": 19}


# ----------------------------------------------------------------------------
# Decision
# ----------------------------------------------------------------------------

class Decision:
    __slots__ = ("member", "hit", "status", "epoch", "pool", "seq", "rehome", "insert",
                 "delete", "closing", "flowlet", "reserved", "raw")

    def __init__(self, raw):
        self.raw = raw
        self.member = raw & 0xFFF
        self.hit = (raw >> 12) & 1
        self.status = (raw >> 13) & 7
        self.epoch = (raw >> 16) & 0xFF
        self.pool = (raw >> 24) & 0xFF
        self.seq = (raw >> 32) & 0xFFFF
        self.rehome = (raw >> 48) & 1
        self.insert = (raw >> 49) & 1
        self.delete = (raw >> 50) & 1
        self.closing = (raw >> 51) & 1
        self.flowlet = (raw >> 52) & 1
        self.reserved = raw >> 53

    def __str__(self):
        flags = "".join(name for name, bit in (("H", self.hit), ("R", self.rehome), ("I", self.insert),
                                               ("D", self.delete), ("C", self.closing),
                                               ("F", self.flowlet)) if bit)
        return (f"seq={self.seq} pool={self.pool} epoch={self.epoch} "
                f"{STATUS_NAMES.get(self.status, self.status)} member={self.member} [{flags}]")


def pack_event(kind, pool=0, slot=0, slot2=0, stash=0, sub=0, way=0, index=0, fp=0, syndrome=0):
    return (
        (kind & 0xF)
        | (pool & 0xFF) << 8
        | (slot & 0xFFF) << 16
        | (slot2 & 0xFFF) << 28
        | (stash & 1) << 40
        | (sub & 1) << 41
        | (way & 3) << 42
        | (index & 0x1FFF) << 44
        | (fp & ((1 << 64) - 1)) << 64
        | (syndrome & 0xFF) << 64
    )


def event_name(value):
    names = {EV_EVICTED: "EVICTED", EV_REHOMED: "REHOMED", EV_ECC_CORR: "ECC_CORR",
             EV_ECC_LOST: "ECC_LOST", EV_POOL_EMPTY: "POOL_EMPTY", EV_POOL_FULL: "POOL_FULL"}
    kind = value & 0xF
    if kind == EV_SYNC:
        return (f"SYNC cause={(value >> 16) & 0xF} role={(value >> 20) & 3} state={(value >> 22) & 3} "
                f"gen={(value >> 24) & 0xFF} seq={(value >> 32) & 0xFFFF} kind={(value >> 48) & 0xF}")
    return (f"{names.get(kind, kind)} pool={(value >> 8) & 0xFF} slot={(value >> 16) & 0xFFF} "
            f"slot2={(value >> 28) & 0xFFF} loc=s{(value >> 40) & 1}b{(value >> 41) & 1}"
            f"w{(value >> 42) & 3}i{(value >> 44) & 0x1FFF} fp={value >> 64:#x}")


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

def cmd_pool_set(pool, base, size_log, policy=0, d_code=0, weighted=0, alpha=0, hyst=0, stale=0, gap=0):
    return (
        OP_POOL_SET << 60
        | (pool & 0xFF)
        | (base & 0xFFF) << 8
        | (size_log & 0xF) << 20
        | (policy & 1) << 24
        | (d_code & 3) << 25
        | (weighted & 1) << 27
        | (alpha & 0xF) << 28
        | (hyst & 0xF) << 32
        | (stale & 0xFFFF) << 36
        | (gap & 0xFF) << 52
    )


def cmd_member_add(slot, pool, weight=1, source=None, limit=0, ramp=0):
    value = OP_MEMBER_ADD << 60 | (slot & 0xFFF) | (pool & 0xFF) << 12 | (weight & 0xFF) << 20
    if source is not None:
        value |= (source & 0xFFF) << 28 | 1 << 40
    return value | (limit & 0xFFFF) << 41 | (ramp & 7) << 57


def cmd_member_drain(slot):
    return OP_MEMBER_DRAIN << 60 | (slot & 0xFFF)


def cmd_member_down(slot):
    return OP_MEMBER_DOWN << 60 | (slot & 0xFFF)


def cmd_epoch_commit(pool):
    return OP_EPOCH_COMMIT << 60 | (pool & 0xFF)


def cmd_snapshot():
    return OP_SNAPSHOT << 60


def cmd_pool_key(pool, depth=1, ecn=0, gain=0, ecn_alpha=0, ecn_hyst=0):
    return (
        OP_POOL_KEY << 60
        | (pool & 0xFF)
        | (depth & 1) << 8
        | (ecn & 1) << 9
        | (gain & 0xF) << 12
        | (ecn_alpha & 0xF) << 16
        | (ecn_hyst & 0xF) << 20
    )


def pack_telemetry(source, seq, depth, kind=KIND_DEPTH):
    return (source & 0xFFF) | (kind & 3) << 12 | (seq & 0xFFFF) << 16 | (depth & 0xFFFFFFFF) << 32


def pack_ecn(source, seq, rate, upper=0):
    """ECN record, upper fills the ignored bits 63:48."""
    return pack_telemetry(source, seq, (rate & 0xFFFF) | (upper & 0xFFFF) << 16, KIND_ECN)


# ----------------------------------------------------------------------------
# Connection window
# ----------------------------------------------------------------------------

def conn_limit_word(limit0, limit1):
    return (limit0 & 0xFFFF) | (limit1 & 0xFFFF) << 16


def conn_state_word(stage, ramping, full0, full1, ramp, armed):
    return ((stage & 7) | (ramping & 1) << 3 | (full0 & 1) << 4 | (full1 & 1) << 5 | (ramp & 7) << 8
            | (armed & 1) << 12)

# ============================================================================
# hashes.py : flow key, fingerprint and bucket hashes
# ============================================================================

KEY_BITS = 304

POLY_FP = 0x42F0E1EBA9EA3693
POLY_BKT_A = 0x1EDC6F41
POLY_BKT_B = 0x04C11DB7


# ----------------------------------------------------------------------------
# Bitwise CRC
# ----------------------------------------------------------------------------

def crc_bitwise(value, nbits, width, poly):
    mask = (1 << width) - 1
    crc = 0
    for position in range(nbits - 1, -1, -1):
        bit = (value >> position) & 1
        top = (crc >> (width - 1)) & 1
        crc = (crc << 1) & mask
        if top ^ bit:
            crc ^= poly
    return crc


# ----------------------------------------------------------------------------
# Table-driven CRC
# ----------------------------------------------------------------------------

# The key is 38 bytes, so the CRC runs a byte at a time from the top byte.
# With a zero start and no final inversion this matches the bit-serial form.
class ByteCrc:
    def __init__(self, width, poly):
        self.width = width
        self.mask = (1 << width) - 1
        self.table = []
        for byte in range(256):
            self.table.append(crc_bitwise(byte, 8, width, poly) if width >= 8 else None)

    def __call__(self, value, nbits=KEY_BITS):
        assert nbits % 8 == 0
        crc = 0
        shift = self.width - 8
        for index in range(nbits // 8 - 1, -1, -1):
            byte = (value >> (8 * index)) & 0xFF
            crc = ((crc << 8) & self.mask) ^ self.table[((crc >> shift) ^ byte) & 0xFF]
        return crc


crc_fp = ByteCrc(64, POLY_FP)
crc_bkt_a = ByteCrc(32, POLY_BKT_A)
crc_bkt_b = ByteCrc(32, POLY_BKT_B)


# ----------------------------------------------------------------------------
# Lookup fields
# ----------------------------------------------------------------------------

def pack_lookup(pool, src, dst, sport, dport, proto, flags=0):
    return (
        (pool & 0xFF)
        | (src & ((1 << 128) - 1)) << 8
        | (dst & ((1 << 128) - 1)) << 136
        | (sport & 0xFFFF) << 264
        | (dport & 0xFFFF) << 280
        | (proto & 0xFF) << 296
        | (flags & 0xFF) << 304
    )


def flow_key(lookup):
    return lookup & ((1 << KEY_BITS) - 1)


def lookup_pool(lookup):
    return lookup & 0xFF


def lookup_flags(lookup):
    proto = (lookup >> 296) & 0xFF
    if proto != 6:
        return 0
    return (lookup >> 304) & 0xFF


def with_flags(lookup, flags):
    return (lookup & ~(0xFF << 304)) | ((flags & 0xFF) << 304)


class FlowHash:
    __slots__ = ("fp", "bucket_a", "bucket_b")

    def __init__(self, key, bkt_w):
        mask = (1 << bkt_w) - 1
        self.fp = crc_fp(key)
        self.bucket_a = crc_bkt_a(key) & mask
        self.bucket_b = crc_bkt_b(key) & mask


_cache = {}


def flow_hash(key, bkt_w):
    entry = _cache.get((key, bkt_w))
    if entry is None:
        if len(_cache) > 500000:
            _cache.clear()
        entry = FlowHash(key, bkt_w)
        _cache[(key, bkt_w)] = entry
    return entry


# ----------------------------------------------------------------------------
# Keys with chosen buckets
# ----------------------------------------------------------------------------

# The hashes are linear over GF(2) because they start from zero, so a key
# with chosen bucket indices is the base key plus a solution of a small
# linear system over the low bits of the source address.
def keys_for_buckets(base_key, bkt_w, bucket_a=None, bucket_b=None, count=1, free_bits=None):
    if free_bits is None:
        free_bits = list(range(8, 8 + 48))
    mask = (1 << bkt_w) - 1

    def signature(key):
        value = 0
        width = 0
        if bucket_a is not None:
            value |= crc_bkt_a(key) & mask
            width += bkt_w
        if bucket_b is not None:
            value |= (crc_bkt_b(key) & mask) << width
            width += bkt_w
        return value

    target = 0
    width = 0
    if bucket_a is not None:
        target |= bucket_a
        width += bkt_w
    if bucket_b is not None:
        target |= bucket_b << width
        width += bkt_w
    need = target ^ signature(base_key)

    # Gaussian elimination, rows are (signature, combination of free bits)
    pivots = {}
    nullspace = []
    for position in free_bits:
        row_sig = signature(1 << position)
        row_bits = 1 << position
        for bit in sorted(pivots, reverse=True):
            if (row_sig >> bit) & 1:
                pivot_sig, pivot_bits = pivots[bit]
                row_sig ^= pivot_sig
                row_bits ^= pivot_bits
        if row_sig == 0:
            nullspace.append(row_bits)
            continue
        lead = row_sig.bit_length() - 1
        pivots[lead] = (row_sig, row_bits)

    solution = 0
    residue = need
    for bit in sorted(pivots, reverse=True):
        if (residue >> bit) & 1:
            residue ^= pivots[bit][0]
            solution ^= pivots[bit][1]
    if residue:
        raise ValueError("bucket pair not reachable with these free bits")

    keys = []
    for index in range(count):
        extra = 0
        for bit, vector in enumerate(nullspace):
            if ((index + 1) >> bit) & 1:
                extra ^= vector
        if index >= (1 << len(nullspace)) - 1:
            raise ValueError("not enough free bits for that many keys")
        keys.append(base_key ^ solution ^ extra)
    return keys

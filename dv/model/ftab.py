# ============================================================================
# ftab.py : flow table with two subtables and a stash
# ============================================================================

WAYS = 4
STASH = 8

OK = 0
CORRECTABLE = 1
LOST = 2

# SECDED code word
DATA_BITS = 103
CHECK_BITS = 7
PARITY_BIT = 110
CODE_BITS = 111
VALID_BIT = 85
CLOSING_BIT = 84
STAMP_LOW = 86
MARK_BIT = 102
DATA_POSITIONS = [position for position in range(3, 128) if position & (position - 1)][:DATA_BITS]


def hamming_position(bit):
    if bit < DATA_BITS:
        return DATA_POSITIONS[bit]
    if bit < PARITY_BIT:
        return 1 << (bit - DATA_BITS)
    return 0


def syndrome(flips):
    """Syndrome of a code word with the given bits inverted."""
    position = 0
    for bit in flips:
        position ^= hamming_position(bit)
    return (len(flips) & 1) << 7 | position


def encode(data):
    word = data & ((1 << DATA_BITS) - 1)
    for check in range(CHECK_BITS):
        parity = 0
        for bit in range(DATA_BITS):
            if DATA_POSITIONS[bit] >> check & 1:
                parity ^= (data >> bit) & 1
        word |= parity << (DATA_BITS + check)
    return word | (bin(word).count("1") & 1) << PARITY_BIT


def decode_syndrome(word):
    position = (encode(word) ^ word) >> DATA_BITS & ((1 << CHECK_BITS) - 1)
    return (bin(word).count("1") & 1) << 7 | position


class Entry:
    __slots__ = ("valid", "closing", "fp", "member", "last_seen", "stamp", "mark", "error", "flips")

    def __init__(self):
        self.valid = 0
        self.closing = 0
        self.fp = 0
        self.member = 0
        self.last_seen = 0
        self.stamp = 0
        self.mark = 0
        self.error = OK
        self.flips = ()

    def write(self, fp, member, last_seen, closing=0, stamp=0, mark=0):
        self.valid = 1
        self.closing = closing
        self.fp = fp
        self.member = member
        self.last_seen = last_seen
        self.stamp = stamp & 0xFFFF
        self.mark = mark
        self.error = OK
        self.flips = ()

    def data_word(self):
        return (self.last_seen & 0xFF | (self.member & 0xFFF) << 8 | (self.fp & ((1 << 64) - 1)) << 20
                | self.closing << 84 | self.valid << 85 | self.stamp << STAMP_LOW | self.mark << MARK_BIT)

    def stored_valid(self):
        """The valid bit as the code word holds it, flips included."""
        return self.valid ^ (VALID_BIT in self.flips)

    def clear(self):
        self.valid = 0
        self.closing = 0
        self.error = OK
        self.flips = ()


class Location:
    __slots__ = ("stash", "sub", "way", "index")

    def __init__(self, stash, sub, way, index):
        self.stash = stash
        self.sub = sub
        self.way = way
        self.index = index

    def __eq__(self, other):
        return (self.stash, self.sub, self.way, self.index) == (other.stash, other.sub, other.way, other.index)

    def __hash__(self):
        return hash((self.stash, self.sub, self.way, self.index))

    def __repr__(self):
        if self.stash:
            return f"stash[{self.index}]"
        return f"{'AB'[self.sub]}[{self.index}].{self.way}"


class FlowTable:
    def __init__(self, bkt_w):
        self.buckets = 1 << bkt_w
        self.sub = [dict(), dict()]
        self.stash = [Entry() for _ in range(STASH)]

    def bucket(self, sub, index):
        row = self.sub[sub].get(index)
        if row is None:
            row = [Entry() for _ in range(WAYS)]
            self.sub[sub][index] = row
        return row

    def entry(self, location):
        if location.stash:
            return self.stash[location.index]
        return self.bucket(location.sub, location.index)[location.way]

    # Ways of one lookup in match order
    def lookup_locations(self, bucket_a, bucket_b):
        locations = [Location(0, 0, way, bucket_a) for way in range(WAYS)]
        locations += [Location(0, 1, way, bucket_b) for way in range(WAYS)]
        locations += [Location(1, 0, 0, entry) for entry in range(STASH)]
        return locations

    def scan_locations(self, index):
        locations = [Location(0, 0, way, index) for way in range(WAYS)]
        locations += [Location(0, 1, way, index) for way in range(WAYS)]
        locations.append(Location(1, 0, 0, index % STASH))
        return locations

    def valid_entries(self):
        for sub in (0, 1):
            for index, row in self.sub[sub].items():
                for way, entry in enumerate(row):
                    if entry.valid:
                        yield Location(0, sub, way, index), entry
        for number, entry in enumerate(self.stash):
            if entry.valid:
                yield Location(1, 0, 0, number), entry

    def live(self):
        return sum(1 for _ in self.valid_entries())

    # Insert placement
    def place(self, bucket_a, bucket_b, tick):
        row_a = self.bucket(0, bucket_a)
        row_b = self.bucket(1, bucket_b)
        count_a = sum(entry.valid for entry in row_a)
        count_b = sum(entry.valid for entry in row_b)
        if count_a < WAYS or count_b < WAYS:
            sub = 0 if count_a <= count_b else 1
            row = row_a if sub == 0 else row_b
            way = next(number for number, entry in enumerate(row) if not entry.valid)
            return Location(0, sub, way, bucket_a if sub == 0 else bucket_b), None
        for number, entry in enumerate(self.stash):
            if not entry.valid:
                return Location(1, 0, 0, number), None

        # Both buckets and the stash are full, so the oldest way goes
        best = None
        for sub, row, index in ((0, row_a, bucket_a), (1, row_b, bucket_b)):
            for way, entry in enumerate(row):
                age = (tick - entry.last_seen) % 256
                if best is None or age > best[0]:
                    best = (age, Location(0, sub, way, index))
        return best[1], best[1]

# ============================================================================
# test_sync_records.py : checks of the sync record builder (pytest)
# ============================================================================

import random

from env.sync_records import (BODY_BITS, KIND_DATA, KIND_HEARTBEAT, KIND_STATUS, KIND_WALK_END,
                              KIND_WALK_START, WALK, Record, bad_crc, crc16, data, geometry, marker,
                              reserved_mask, walk_locations)

CHECK_STRING = int.from_bytes(b"123456789", "big")


# ----------------------------------------------------------------------------
# Second CRC, a byte at a time from a table
# ----------------------------------------------------------------------------

def crc_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021 if crc & 0x8000 else crc << 1) & 0xFFFF
        table.append(crc)
    return table


TABLE = crc_table()


def crc16_bytes(value, nbytes=BODY_BITS // 8):
    crc = 0xFFFF
    for byte in value.to_bytes(nbytes, "big"):
        crc = ((crc << 8) & 0xFFFF) ^ TABLE[(crc >> 8) ^ byte]
    return crc


def crc16_division(value, nbits=BODY_BITS):
    """Remainder of (init x^nbits + value x^16) over the generator, by long division."""
    generator = 1 << 16 | 0x1021
    dividend = 0xFFFF << nbits ^ value << 16
    for position in range(dividend.bit_length() - 1, 15, -1):
        if dividend >> position & 1:
            dividend ^= generator << (position - 16)
    return dividend


# ----------------------------------------------------------------------------
# CRC
# ----------------------------------------------------------------------------

def test_check_value():
    # CRC-16 with these settings is the catalogued CRC-16/IBM-3740, check 0x29B1
    assert crc16(CHECK_STRING, 72) == 0x29B1
    assert crc16_bytes(CHECK_STRING, 9) == 0x29B1
    assert crc16_division(CHECK_STRING, 72) == 0x29B1


def test_crc_against_table():
    rng = random.Random(7)
    bodies = [0, (1 << BODY_BITS) - 1, 1, 1 << (BODY_BITS - 1)]
    bodies += [rng.getrandbits(BODY_BITS) for _ in range(500)]
    for body in bodies:
        assert crc16(body) == crc16_bytes(body), f"{body:#x}"
        assert crc16(body) == crc16_division(body), f"{body:#x}"


def test_single_bit_errors_detected():
    record = data(0x1234, 3, (0, 1, 2, 100), valid=1, member=77, fp=0xFEDCBA9876543210).pack()
    for position in range(192):
        damaged = Record.parse(record ^ 1 << position)
        assert not damaged.crc_ok, f"bit {position}"
    assert not Record.parse(bad_crc(data(1, 1, (0, 0, 0, 0)))).crc_ok


# ----------------------------------------------------------------------------
# Field layout
# ----------------------------------------------------------------------------

def test_data_record_by_hand():
    # kind 1, state WALK, seq 0xABCD, gen 7, subtable B way 2 of bucket 0x123,
    # valid, member 0x5A5, fingerprint 0x0123456789ABCDEF
    record = data(0xABCD, 7, (0, 1, 2, 0x123), valid=1, member=0x5A5, fp=0x0123456789ABCDEF)
    body = 0x0123456789ABCDEF_2D2A123A_07ABCD11
    assert record.body() == body
    packed = record.pack()
    assert packed & ((1 << BODY_BITS) - 1) == body
    assert packed >> BODY_BITS == crc16_division(body)
    assert packed >> BODY_BITS == crc16_bytes(body)


def test_heartbeat_of_the_specification():
    # The worked HEARTBEAT of the interface specification, default build
    record = marker(KIND_HEARTBEAT, 1, 0, geometry(0x080D0C0F), state=0)
    assert record.body() == 0x180D0C0F00000104
    assert record.pack() >> BODY_BITS == 0x4B7F


def test_marker_by_hand():
    # WALK_END of generation 0x42, seq 0xFFFF, state WAIT, layout build geometry
    build_word = 0x0809080F
    record = marker(KIND_WALK_END, 0xFFFF, 0x42, geometry(build_word), state=2)
    assert geometry(build_word) == 0x1809080F
    assert record.body() == 0x1809080F_42FFFF23


def test_parse_round_trip():
    rng = random.Random(11)
    for _ in range(200):
        location = rng.choice(walk_locations(rng.randrange(8192)))
        record = data(rng.getrandbits(16), rng.getrandbits(8), location, valid=1, closing=rng.getrandbits(1),
                      member=rng.getrandbits(12), fp=rng.getrandbits(64))
        parsed = Record.parse(record.pack())
        assert parsed.crc_ok and not parsed.reserved
        for name in ("kind", "state", "seq", "gen", "stash", "sub", "way", "index", "valid", "closing",
                     "member", "fp"):
            assert getattr(parsed, name) == getattr(record, name), name
    for kind in (KIND_WALK_START, KIND_WALK_END, KIND_HEARTBEAT, KIND_STATUS):
        word = rng.getrandbits(32)
        parsed = Record.parse(marker(kind, 5, 6, word).pack())
        assert (parsed.kind, parsed.geom, parsed.seq, parsed.gen, parsed.state) == (kind, word, 5, 6, WALK)
        assert parsed.crc_ok and not parsed.reserved


def test_invalid_data_is_zero():
    record = data(9, 2, (1, 0, 0, 5), valid=0, closing=1, member=300, fp=0xABC)
    assert record.body() >> 49 == 0
    assert Record.parse(record.pack()).index == 5


def test_reserved_bits():
    assert reserved_mask(KIND_DATA) & ((1 << 63) - 1) == 0xC0
    assert reserved_mask(KIND_HEARTBEAT) >> 64 == (1 << 112) - 1
    parsed = Record.parse(data(1, 1, (0, 0, 0, 0)).pack() | 1 << 150)
    assert parsed.reserved == 1 << 150 and not parsed.crc_ok


def test_walk_locations():
    locations = walk_locations(13)
    assert locations[:4] == [(0, 0, way, 13) for way in range(4)]
    assert locations[4:8] == [(0, 1, way, 13) for way in range(4)]
    assert locations[8] == (1, 0, 0, 5)

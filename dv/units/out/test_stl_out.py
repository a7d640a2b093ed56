# ============================================================================
# test_stl_out.py : event sources and live count of the output unit
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2
EV_DEPTH = 32
EVENT_TYPE_SYNC = 7

# Global counter indices
INSERTED, LIVE, AGED, CLOSED, RESET, EVICTED, ECC_LOST = 0, 1, 2, 3, 4, 5, 6
PURGED, EVENT_DROP = 8, 12


def enabled(data, mask):
    kind = data & 0xF
    return kind < 8 and bool(mask >> kind & 1)


def counter(dut, index):
    return (int(dut.gcnt_flat.value) >> (32 * index)) & 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    async def reset(self):
        dut = self.dut
        for name in ("lookup_accept", "dec_valid", "dec_data", "ev0_valid", "ev0_data", "ev1_valid",
                     "ev1_data", "ev2_valid", "ev2_data", "cnt_valid", "cnt_pool", "cnt_slot",
                     "cnt_flags", "gcnt_inserted", "gcnt_aged", "gcnt_closed", "gcnt_reset",
                     "gcnt_evicted", "gcnt_ecc_lost", "gcnt_purged", "gcnt_sync_added",
                     "gcnt_sync_removed", "gcnt_scan", "ecc_corr_count", "tel_cnt_accept",
                     "tel_cnt_old", "tel_cnt_unmapped", "tel_cnt_kind", "cnt_rd_valid", "cnt_rd_group",
                     "cnt_rd_index", "snap_req"):
            getattr(dut, name).value = 0
        dut.m_decision_tready.value = 1
        dut.m_event_tready.value = 0
        dut.event_mask.value = 0xFE
        dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        await RisingEdge(dut.clk)


def random_event(rng, source, number):
    """An event of a random type, 1 to 15, tagged with its source and number.

    Types 8 to 15 stand for corrupt events, which the queue never sends.
    """
    return rng.randrange(1, 16) | source << 4 | number << 8 | rng.getrandbits(64) << 64


# ----------------------------------------------------------------------------
# Event sources
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_three_sources(dut):
    """The third source fills only the places the other two leave, in source order."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(7)

    expected = deque()
    drops = 0
    sent = 0
    waited = 0
    taken_beside = 0
    sync_sent = 0
    held = None
    number = 0

    # Phases of light and heavy load, with and without back-pressure, and
    # with the SYNC type masked and enabled
    phases = [(0.3, 0.9, 0xFE), (0.9, 0.1, 0xFE), (0.7, 0.5, 0x7E), (0.95, 0.0, 0xFF),
              (0.5, 1.0, 0x80), (0.8, 0.6, 0xFE), (0.0, 1.0, 0xFE)]
    for load, ready_rate, mask in phases:
        dut.event_mask.value = mask
        for _ in range(600):
            offered = []
            for source in (0, 1):
                valid = rng.random() < load
                number += 1
                data = random_event(rng, source, number)
                getattr(dut, f"ev{source}_valid").value = int(valid)
                getattr(dut, f"ev{source}_data").value = data
                if valid:
                    offered.append(data)
            if held is None and rng.random() < load:
                number += 1
                held = random_event(rng, 2, number)
                if rng.random() < 0.5:
                    held = held & ~0xF | EVENT_TYPE_SYNC
            dut.ev2_valid.value = int(held is not None)
            dut.ev2_data.value = held if held is not None else rng.getrandbits(128)
            dut.m_event_tready.value = int(rng.random() < ready_rate)

            await ReadOnly()
            kept = [data for data in offered if enabled(data, mask)]
            if int(dut.m_event_tvalid.value) and int(dut.m_event_tready.value):
                assert expected, "event sent from an empty queue"
                got = int(dut.m_event_tdata.value)
                assert got == expected[0], f"event {got:#x} sent, the model gives {expected[0]:#x}"
                if got & 0xF == EVENT_TYPE_SYNC:
                    sync_sent += 1
                sent += 1
            room = EV_DEPTH - len(expected)
            if expected and int(dut.m_event_tvalid.value) and int(dut.m_event_tready.value):
                expected.popleft()
            if held is not None:
                ready = int(dut.ev2_ready.value)
                if not ready:
                    assert len(kept) == 2, "third source waits beside a free place"
                    waited += 1
                else:
                    if enabled(held, mask):
                        assert len(kept) < 2, "third source taken in a clock that both others fill"
                        if kept:
                            taken_beside += 1
                        kept.append(held)
                    held = None
            for data in kept:
                if room:
                    expected.append(data)
                    room -= 1
                else:
                    drops += 1
            await RisingEdge(dut.clk)

    for name in ("ev0_valid", "ev1_valid", "ev2_valid"):
        getattr(dut, name).value = 0
    dut.m_event_tready.value = 1
    for _ in range(EV_DEPTH + 8):
        await ReadOnly()
        if int(dut.m_event_tvalid.value):
            got = int(dut.m_event_tdata.value)
            assert got == expected.popleft(), f"event {got:#x} out of model order"
            sent += 1
        await RisingEdge(dut.clk)
    assert not expected, f"{len(expected)} events never sent"
    for _ in range(4):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert counter(dut, EVENT_DROP) == drops, f"EVENT_DROP {counter(dut, EVENT_DROP)}, model {drops}"
    dut._log.info("%d events sent, %d dropped, %d SYNC sent, third source waited %d clocks and "
                  "was taken beside another event %d times", sent, drops, sync_sent, waited, taken_beside)
    assert drops > 100 and waited > 50 and taken_beside > 100 and sync_sent > 100, "load too light"


# ----------------------------------------------------------------------------
# Live count
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_live_follows_sync_ops(dut):
    """LIVE rises on SYNC_ADDED and falls on SYNC_REMOVED, beside the other terms."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(19)

    live = 0
    totals = dict(inserted=0, sync_added=0, sync_removed=0, removed=0)
    removal_ports = ("gcnt_aged", "gcnt_closed", "gcnt_ecc_lost", "gcnt_purged")
    for step in range(3000):
        inserted = int(rng.random() < 0.4)
        sync_added = int(rng.random() < 0.4)
        sync_removed = int(live > 40 and rng.random() < 0.4)
        removals = {name: 0 for name in removal_ports}
        reset_deleted = evicted = 0
        if live > 40 and rng.random() < 0.3:
            removals[rng.choice(removal_ports)] = rng.randrange(1, 5)
            reset_deleted = int(rng.random() < 0.5)
            evicted = int(rng.random() < 0.5)
        removed = sum(removals.values()) + reset_deleted + evicted

        # Long runs of adds only and removes only
        if step % 1000 > 800:
            inserted = sync_added = 0
        dut.gcnt_inserted.value = inserted
        dut.gcnt_sync_added.value = sync_added
        dut.gcnt_sync_removed.value = sync_removed
        dut.gcnt_reset.value = reset_deleted
        dut.gcnt_evicted.value = evicted
        for name, value in removals.items():
            getattr(dut, name).value = value
        live += inserted + sync_added - sync_removed - removed
        assert live >= 0
        totals["inserted"] += inserted
        totals["sync_added"] += sync_added
        totals["sync_removed"] += sync_removed
        totals["removed"] += removed
        await RisingEdge(dut.clk)

        if step % 250 == 249:
            for name in ("gcnt_inserted", "gcnt_sync_added", "gcnt_sync_removed", "gcnt_reset",
                         "gcnt_evicted") + removal_ports:
                getattr(dut, name).value = 0
            for _ in range(4):
                await RisingEdge(dut.clk)
            await ReadOnly()
            assert counter(dut, LIVE) == live, f"LIVE {counter(dut, LIVE)}, model {live}"
            others = sum(counter(dut, index) for index in (AGED, CLOSED, RESET, EVICTED, ECC_LOST, PURGED))
            assert others == totals["removed"]
            assert (counter(dut, INSERTED) + totals["sync_added"] ==
                    counter(dut, LIVE) + others + totals["sync_removed"]), "flow count invariant"
            await RisingEdge(dut.clk)

    dut._log.info("LIVE %d after %d inserted, %d sync adds, %d sync removes and %d other removals",
                  live, totals["inserted"], totals["sync_added"], totals["sync_removed"], totals["removed"])
    assert totals["sync_added"] > 500 and totals["sync_removed"] > 500

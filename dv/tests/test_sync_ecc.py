# ============================================================================
# test_sync_ecc.py : ECC errors in the standby's replica
# ============================================================================

import cocotb

from env import BenchError
from model import fields as F
from model import sync
from model.ftab import CORRECTABLE, LOST
from model.hashes import flow_key, keys_for_buckets, with_flags
from test_sync_link import pair_in_sync
from test_sync_takeover import location_of, promote
from test_sync_walk import POOL, check_promoted, homes_of

# Clocks by which the ECC event of a scan op is placed before its arrival on m_event
EVENT_LEAD = 8


def single_error(bit):
    return 1 | bit << 8


def double_error(first, second):
    return 1 | first << 8 | second << 16 | 1 << 24


def ecc_events(events, kind):
    return [raw for raw in events if raw & 0xF == kind]


def sync_causes(bench, first=0):
    return [(raw >> 16) & 0xF for _, raw in bench.scoreboard.received_events[first:] if raw & 0xF == F.EV_SYNC]


async def replicate_with_error(pair, injection, known):
    """A new flow at the active whose sync op stores it at the standby with the injected error."""
    active, standby = pair.a, pair.b
    await standby.write(F.REG_ECC_INJECT, injection)
    lookup = active.random_flow(POOL, flags=F.SYN)
    known.append(lookup)
    records = await active.run_lookups([lookup])
    assert records[0][2].insert, f"the new flow was not inserted: {records[0][2]}"
    await pair.quiesce()
    location = location_of(standby, lookup)
    if location is None or location.stash:
        raise BenchError(f"the flow went to {location!r}, not to a way that takes the injection")
    entry = standby.model.table.entry(location)
    wanted = LOST if (injection >> 24) & 1 else CORRECTABLE
    assert entry.error == wanted, f"the model holds error {entry.error} at {location!r}, expected {wanted}"

    # Without the injection the checks below would pass on a clean way, so the run stops here
    value = await standby.read(F.REG_ECC_INJECT)
    assert value == standby.model.regs[F.REG_ECC_INJECT], \
        f"ECC_INJECT reads {value:#x} after the sync op that stored the flow at {location!r}, the model gives " \
        f"{standby.model.regs[F.REG_ECC_INJECT]:#x}"
    return lookup, location


async def meet_by_sync_op(pair, location, known):
    """A new flow whose location shares the error's index, so its sync op reads that way."""
    active = pair.a
    lookup = keys_for_buckets(active.random_flow(POOL, flags=F.SYN), active.build.bkt_w, location.index,
                              location.index)[0]
    known.append(lookup)
    records = await active.run_lookups([lookup])
    assert records[0][2].insert, f"the flow of the same index was not inserted: {records[0][2]}"
    met = location_of(active, lookup)
    assert met is not None and not met.stash and met.index == location.index, \
        f"the flow of index {location.index} went to {met!r}"
    return lookup


async def meet_by_scanner(pair, bench, index):
    """Run the block's scanner until it reports the ECC event of the bucket index.

    The scan op that met the error is handed to the model at its event, so
    the protocol states that follow keep their place in the sync streams.
    The other scan ops of the pass find nothing to change.
    """
    checker = pair.checker(bench)
    received = bench.scoreboard.received_events
    state = {"next": len(received), "cycle": None}

    def met(cycle):
        bench.model.scan_op(index, cycle)
        checker.note_states(cycle)

    def watch(cycle):
        while state["cycle"] is None and state["next"] < len(received):
            raw = received[state["next"]][1]
            state["next"] += 1
            if raw & 0xF in (F.EV_ECC_CORR, F.EV_ECC_LOST):
                state["cycle"] = cycle - EVENT_LEAD
                bench.scoreboard.call(state["cycle"], met, state["cycle"])

    bench.monitor.on_cycle.append(watch)
    start = await bench.gcnt(F.GC_SCAN_OPS)
    await bench.write(F.REG_SCAN_INTVL, 1)
    buckets = 1 << bench.build.bkt_w
    while state["cycle"] is None:
        if (await bench.gcnt(F.GC_SCAN_OPS) - start) % (1 << 32) > buckets + 2:
            break
        await bench.clocks(64)
    await bench.write(F.REG_SCAN_INTVL, 0)
    bench.monitor.on_cycle.remove(watch)
    if state["cycle"] is None:
        raise BenchError(f"a whole scanner pass of the standby met no ECC error at index {index}")
    return state["cycle"]


# ----------------------------------------------------------------------------
# Single-bit errors in the replica
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_standby_ecc_corrected(dut):
    pair, build, known = await pair_in_sync(dut, 731, flows=120)
    active, standby = pair.a, pair.b
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the layout or default build")
    homes = homes_of(active.scoreboard.outcomes)
    corrected = standby.model.gcnt[F.GC_ECC_CORR]

    # A sync op of the same index meets the first error and scrubs it
    first, location = await replicate_with_error(pair, single_error(52), known)
    await meet_by_sync_op(pair, location, known)
    await pair.quiesce()
    assert standby.model.gcnt[F.GC_ECC_CORR] == corrected + 1, "the model saw no corrected read by the sync op"

    # The standby's scanner meets the second, and a second pass finds both scrubbed
    second, location = await replicate_with_error(pair, single_error(93), known)
    await standby.scan_every_bucket()
    assert standby.model.gcnt[F.GC_ECC_CORR] == corrected + 2, "the model saw no corrected read by the scanner"
    await standby.scan_every_bucket()
    await pair.quiesce()
    assert standby.model.gcnt[F.GC_ECC_CORR] == corrected + 2, "the model corrected a scrubbed way again"

    # Counted, reported, kept, and the pair still IN_SYNC with equal tables
    await standby.check_counters()
    await standby.check_conn_counts()
    expected = ecc_events([raw for _, raw, _ in standby.model.events], F.EV_ECC_CORR)
    received = ecc_events([raw for _, raw in standby.scoreboard.received_events], F.EV_ECC_CORR)
    assert len(expected) == 2 and received == expected, \
        f"ECC_CORR events {[F.event_name(raw) for raw in received]}, expected {[F.event_name(raw) for raw in expected]}"
    assert standby.model.sync.standby_state == sync.IN_SYNC and active.model.sync.state == sync.IN_SYNC
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)
    pair.check_tables(active, standby)
    assert location_of(standby, first) is not None and location_of(standby, second) is not None

    # The promoted standby decides both flows, and the rest, as the active did
    homes.update(homes_of(active.scoreboard.outcomes))
    await pair.write_role(active, sync.ALONE)
    await promote(pair, standby)
    await standby.settle()
    await check_promoted(pair, standby, {key: (with_flags(lookup, 0), member)
                                         for key, (lookup, member) in homes.items()})
    await pair.finish(conn=True)


# ----------------------------------------------------------------------------
# Double-bit errors in the replica
# ----------------------------------------------------------------------------

async def lost_and_walked(pair, found_at, gen):
    """The standby left IN_SYNC for the loss, asked for a walk, and the active's walk took it back."""
    active, standby = pair.a, pair.b
    await pair.wait_in_sync(active, standby)
    await pair.quiesce()
    asked = [sync.Record(raw) for cycle, raw in pair.ba.taken if cycle >= found_at]
    assert any(record.kind == sync.STATUS and record.state == sync.OUT for record in asked), \
        "no STATUS asked for a walk after the loss"
    assert active.model.sync.gen == gen + 1 and standby.model.sync.standby_gen == gen + 1, \
        f"generation {active.model.sync.gen} at the active after the loss, expected {gen + 1}"
    pair.check_tables(active, standby)
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)


@cocotb.test()
async def test_standby_ecc_lost(dut):
    pair, build, known = await pair_in_sync(dut, 732, flows=120)
    active, standby = pair.a, pair.b
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the layout or default build")
    events = len(standby.scoreboard.received_events)

    # The standby's scanner meets the first lost way
    first, location = await replicate_with_error(pair, double_error(30, 60), known)
    gen = active.model.sync.gen
    found_at = await meet_by_scanner(pair, standby, location.index)
    await lost_and_walked(pair, found_at, gen)
    assert standby.model.gcnt[F.GC_ECC_LOST] == 1, "the model lost no flow to the scanner"
    assert location_of(standby, first) == location, "the walk did not restore the lost flow at its location"

    # A sync op of the same index meets the second
    second, location = await replicate_with_error(pair, double_error(20, 84), known)
    gen = active.model.sync.gen
    found_at = standby.cycle
    await meet_by_sync_op(pair, location, known)

    # The lookup is decided at the active before its record becomes a sync op
    await pair.quiesce()
    await lost_and_walked(pair, found_at, gen)
    assert standby.model.gcnt[F.GC_ECC_LOST] == 2, "the model lost no flow to the sync op"
    assert location_of(standby, second) == location, "the walk did not restore the second flow at its location"

    # Each loss was counted, reported and raised a SYNC event of cause ECC_LOST
    await standby.check_counters()
    await standby.check_conn_counts()
    expected = ecc_events([raw for _, raw, _ in standby.model.events], F.EV_ECC_LOST)
    received = ecc_events([raw for _, raw in standby.scoreboard.received_events], F.EV_ECC_LOST)
    assert len(expected) == 2 and received == expected, \
        f"ECC_LOST events {[F.event_name(raw) for raw in received]}, expected {[F.event_name(raw) for raw in expected]}"
    causes = sync_causes(standby, events)
    assert causes.count(sync.CAUSE_ECC_LOST) == 2, f"SYNC event causes at the standby: {causes}"

    # The promoted standby keeps the members of both flows and of every other flow
    homes = homes_of(active.scoreboard.outcomes)
    for lookup in (first, second):
        assert flow_key(lookup) in homes
    await pair.write_role(active, sync.ALONE)
    await promote(pair, standby)
    await standby.settle()
    await check_promoted(pair, standby, {key: (with_flags(lookup, 0), member)
                                         for key, (lookup, member) in homes.items()})
    await pair.finish(conn=True)

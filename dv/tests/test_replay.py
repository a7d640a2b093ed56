# ============================================================================
# test_replay.py : one random stream replayed after reset
# ============================================================================

import itertools
import random

import cocotb

from env import Bench, random_pause
from env.plant import Records, dropped_kinds
from model import fields as F
from model.hashes import pack_lookup

SEED = 61
PHASE_LOOKUPS = 4000
RECORD_PERIOD = 8
FOREIGN_POOL = 200
FLOWLET_POOL = 6
FTICK_PERIOD = 16
GAP = 8
HOT_FLOWS = 16
HOT_SHARE = 0.12
LIMITED_POOL = 7
LIMITED_BASE = 1600
LIMITS = (6, 8, 10, 12)
RAMP_LIMIT = 48
RAMP_CODE = 2
RAMP_PERIOD = 128
LIMITED_SHARE = 0.06
ECN_SHARE = 0.4
DROPPED_SHARE = 0.02


def source_of(slot):
    return 0x400 + slot


# ----------------------------------------------------------------------------
# Stream
# ----------------------------------------------------------------------------

class Pool:
    def __init__(self, number, base, size_log, members, policy=0, d_code=0, weighted=0, alpha=0, hyst=0,
                 weights=None, gap=0, limits=None):
        self.number = number
        self.key = None
        self.gap = gap
        self.limits = limits
        self.ramping = None
        self.base = base
        self.size_log = size_log
        self.members = members
        self.policy = policy
        self.d_code = d_code
        self.weighted = weighted
        self.alpha = alpha
        self.hyst = hyst
        self.weights = weights


class Phase:
    def __init__(self, commands, in_flight, lookups, gaps, records):
        self.commands = commands
        self.in_flight = in_flight
        self.lookups = lookups
        self.gaps = gaps
        self.records = records


def make_stream(build):
    """Pools and phases of the stream, the same for every run of one build."""
    rng = random.Random(SEED)
    weighted = build.has_weight

    def members(base, size_log, count):
        return sorted(rng.sample(range(base, base + (1 << size_log)), count))

    def pool(number, base, size_log, count, **options):
        slots = members(base, size_log, count)
        weights = [rng.randint(1, 8) for _ in slots] if options.get("weighted") else None
        return Pool(number, base, size_log, slots, alpha=rng.randrange(3), hyst=rng.randrange(3),
                    weights=weights, **options)

    # Pools of every d and policy
    pools = [
        pool(1, 0, 6, 24, d_code=0, weighted=weighted),
        pool(2, 128, 6, 20, d_code=1, weighted=weighted),
        pool(3, 256, 5, 16, d_code=2, weighted=weighted),
    ]
    if build.has_tree:
        pools.append(pool(4, 512, 5, 12, policy=1, weighted=weighted))
    small = Pool(5, 1024, 3, [1025, 1030])
    pools.append(small)
    numbers = [entry.number for entry in pools]
    sources = [source_of(slot) for entry in pools for slot in entry.members]

    known = []

    def lookups(count, new_share):
        stream = []
        for _ in range(count):
            if known and rng.random() > new_share:
                stream.append(rng.choice(known))
                continue
            number = rng.choice(numbers) if rng.random() < 0.97 else FOREIGN_POOL
            flow = pack_lookup(number, 0x0B000000 | rng.getrandbits(24), rng.getrandbits(128),
                               rng.getrandbits(16), rng.choice((80, 443)), 6, F.SYN)
            known.append(flow & ~(0xFF << 304))
            stream.append(flow)
        return stream

    def gaps(count):
        return [rng.random() < 0.25 for _ in range(count)]

    def records(count):
        return [(rng.choice(sources), rng.randrange(1 << 12)) for _ in range(count)]

    drained = pools[0].members[3]
    downed = pools[1].members[5]
    clocks = PHASE_LOOKUPS * 4 // 3
    phases = [
        Phase([], [], lookups(PHASE_LOOKUPS, 0.6), gaps(PHASE_LOOKUPS), records(clocks // RECORD_PERIOD)),
        Phase([F.cmd_member_drain(drained), F.cmd_epoch_commit(1),
               F.cmd_member_drain(small.members[0]), F.cmd_member_drain(small.members[1]),
               F.cmd_epoch_commit(small.number)],
              [], lookups(PHASE_LOOKUPS, 0.3), gaps(PHASE_LOOKUPS), records(clocks // RECORD_PERIOD)),
        Phase([F.cmd_member_add(1028, small.number, 1, source_of(1028))],
              [F.cmd_member_down(downed), F.cmd_epoch_commit(2), F.cmd_epoch_commit(small.number)],
              lookups(PHASE_LOOKUPS, 0.3), gaps(PHASE_LOOKUPS), records(clocks // RECORD_PERIOD)),
    ]
    if build.has_ftab:
        flowlet = add_flowlet_pool(phases)
        pools.append(flowlet)
        phases[1].commands += [F.cmd_member_drain(flowlet.members[2]), F.cmd_epoch_commit(flowlet.number)]
        pools.append(add_limited_pool(phases))
    add_ecn(pools, phases)
    return pools, phases


def add_ecn(pools, phases):
    """ECN records, records of dropped kinds and key switches, drawn apart like the other additions.

    Two pools are keyed from the start, two switch between phases and one
    switches with its commit under traffic.
    """
    rng = random.Random(SEED + 3)
    by_number = {pool.number: pool for pool in pools}
    by_number[1].key = (0, 1, 6, 1, 0)
    by_number[3].key = (1, 1, 3, 0, 1)
    phases[1].commands += [F.cmd_pool_key(1, 1, 1, 2, 2, 1), F.cmd_epoch_commit(1),
                           F.cmd_pool_key(small_pool(pools), 0, 1, 9), F.cmd_epoch_commit(small_pool(pools))]
    if 4 in by_number:
        phases[1].commands += [F.cmd_pool_key(4, 1, 1, 5), F.cmd_epoch_commit(4)]
    phases[2].commands.insert(0, F.cmd_pool_key(2, 0, 1, 12, 1, 1))

    sources = [source_of(slot) for pool in pools for slot in pool.members]
    for phase in phases:
        records = []
        for source, depth in phase.records:
            records.append((source, depth, F.KIND_DEPTH))
            if rng.random() < ECN_SHARE:
                records.append((rng.choice(sources), rng.choice((0, 0xFFFF, rng.getrandbits(16))), F.KIND_ECN))
            if rng.random() < DROPPED_SHARE:
                records.append((rng.choice(sources), rng.getrandbits(32), rng.choice((2, 3))))
        phase.records = records


def small_pool(pools):
    return next(pool.number for pool in pools if len(pool.members) == 2)


def add_flowlet_pool(phases):
    """Flowlet pool with hot flows mixed into every phase, drawn apart so the rest of the stream is unchanged."""
    rng = random.Random(SEED + 1)
    members = sorted(rng.sample(range(1536, 1552), 10))
    flowlet = Pool(FLOWLET_POOL, 1536, 4, members, gap=GAP)
    hot = [pack_lookup(FLOWLET_POOL, 0x0B800000 | number, rng.getrandbits(128), rng.getrandbits(16), 443, 6)
           for number in range(HOT_FLOWS)]

    for phase in phases:
        extra = int(len(phase.lookups) * HOT_SHARE)
        for _ in range(extra):
            phase.lookups.insert(rng.randrange(len(phase.lookups) + 1), rng.choice(hot))
        phase.gaps += [rng.random() < 0.25 for _ in range(extra)]
        for _ in range(extra // RECORD_PERIOD):
            phase.records.insert(rng.randrange(len(phase.records) + 1),
                                 (source_of(rng.choice(members)), rng.randrange(1 << 12)))
    return flowlet


def add_limited_pool(phases):
    """P2C pool whose members fill their limits, and a member with slow-start added before the second phase.

    Its lookups are new flows and packets of earlier ones, some with RST, so
    members fill, free a place and fill again. Drawn apart like the flowlet pool.
    """
    rng = random.Random(SEED + 2)
    slots = sorted(rng.sample(range(LIMITED_BASE, LIMITED_BASE + 16), len(LIMITS) + 1))
    members, ramping = slots[:-1], slots[-1]
    limited = Pool(LIMITED_POOL, LIMITED_BASE, 4, members, limits=list(LIMITS))
    known = []
    for phase in phases:
        extra = int(len(phase.lookups) * LIMITED_SHARE)
        for _ in range(extra):
            if known and rng.random() < 0.3:
                flow = rng.choice(known) | (F.RST if rng.random() < 0.5 else 0) << 304
            else:
                flow = pack_lookup(LIMITED_POOL, 0x0B400000 | rng.getrandbits(20), rng.getrandbits(128),
                                   rng.getrandbits(16), 443, 6, F.SYN)
                known.append(flow & ~(0xFF << 304))
            phase.lookups.insert(rng.randrange(len(phase.lookups) + 1), flow)
        phase.gaps += [rng.random() < 0.25 for _ in range(extra)]
        for _ in range(extra // RECORD_PERIOD):
            phase.records.insert(rng.randrange(len(phase.records) + 1),
                                 (source_of(rng.choice(members)), rng.randrange(1 << 12)))
    phases[1].commands += [F.cmd_member_add(ramping, LIMITED_POOL, 1, source_of(ramping), RAMP_LIMIT, RAMP_CODE),
                           F.cmd_epoch_commit(LIMITED_POOL)]
    limited.ramping = ramping
    return limited


# ----------------------------------------------------------------------------
# Port recorder
# ----------------------------------------------------------------------------

class Recorder:
    """Transfers on the four streams, in clocks from the first clock out of reset."""

    def __init__(self, dut):
        self.dut = dut
        self.origin = None
        self.lookups = []
        self.records = []
        self.decisions = []
        self.events = []

    def sample(self, cycle):
        dut = self.dut
        if self.origin is None:
            self.origin = cycle
        when = cycle - self.origin
        if int(dut.s_lookup_tvalid.value) and int(dut.s_lookup_tready.value):
            self.lookups.append((when, int(dut.s_lookup_tdata.value)))
        if int(dut.s_tel_tvalid.value) and int(dut.s_tel_tready.value):
            self.records.append((when, int(dut.s_tel_tdata.value)))
        if int(dut.m_decision_tvalid.value) and int(dut.m_decision_tready.value):
            self.decisions.append((when, str(dut.m_decision_tdata.value)))
        if int(dut.m_event_tvalid.value) and int(dut.m_event_tready.value):
            self.events.append((when, str(dut.m_event_tdata.value)))


def first_difference(name, first, second):
    for number, (one, two) in enumerate(itertools.zip_longest(first, second)):
        if one != two:
            return f"{name} {number} differs: first run {one}, second run {two}"
    return None


def known_decisions(recorder):
    for _, bits in recorder.decisions:
        if "x" not in bits.lower() and "z" not in bits.lower():
            yield F.Decision(int(bits, 2))


def flowlet_tally(recorder):
    """Flowlet decisions and kept hits of the flowlet pool."""
    flowlets = 0
    kept = 0
    for decision in known_decisions(recorder):
        if decision.pool == FLOWLET_POOL:
            flowlets += decision.flowlet
            kept += decision.hit
    return flowlets, kept


def limit_tally(recorder, ramping):
    """LIMIT decisions of the limited pool and new flows given to its ramping member."""
    limits = 0
    ramped = 0
    for decision in known_decisions(recorder):
        if decision.pool == LIMITED_POOL:
            limits += decision.status == F.LIMIT
            ramped += bool(decision.insert) and decision.member == ramping
    return limits, ramped


def describe(item, kind):
    if item is None:
        return "nothing"
    cycle, bits = item
    if "x" in bits.lower() or "z" in bits.lower():
        return f"cycle {cycle} {bits}"
    value = int(bits, 2)
    return f"cycle {cycle} " + (str(F.Decision(value)) if kind == "decision" else F.event_name(value))


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

async def play(bench, stream_of_build, run):
    dut = bench.dut
    bench.scoreboard.problems = []
    dut.rst.value = 1
    await bench.clocks(8)

    # Cycles count from the first clock out of reset
    recorder = Recorder(dut)
    bench.monitor.on_cycle.append(recorder.sample)
    build = await bench.start(decision_pause=random_pause(SEED + 1, 10), event_pause=random_pause(SEED + 2, 10))
    bench.monitor.limit = bench.cycle + 200000
    pools, phases = stream_of_build(build)

    # Configuration
    records = Records(bench)
    await bench.write(F.REG_TEL_SCALE, 1)
    if build.has_ftab:
        await bench.write(F.REG_FLOWLET_TICK_PERIOD, FTICK_PERIOD)
        await bench.write(F.REG_RAMP_PERIOD, RAMP_PERIOD)
    for pool in pools:
        if pool.limits:
            await bench.command(F.cmd_pool_set(pool.number, pool.base, pool.size_log))
            for slot, limit in zip(pool.members, pool.limits):
                await bench.command(F.cmd_member_add(slot, pool.number, 1, source_of(slot), limit))
            await bench.command(F.cmd_epoch_commit(pool.number))
            continue
        await bench.pool(pool.number, pool.base, pool.size_log, pool.members, policy=pool.policy,
                         d_code=pool.d_code, weighted=pool.weighted, alpha=pool.alpha, hyst=pool.hyst,
                         weights=pool.weights, sources=[source_of(slot) for slot in pool.members], gap=pool.gap,
                         commit=pool.key is None)
        if pool.key is not None:
            await bench.command(F.cmd_pool_key(pool.number, *pool.key))
            await bench.command(F.cmd_epoch_commit(pool.number))

    # Phases of lookups and records, with commands between and during them
    for phase in phases:
        for command in phase.commands:
            await bench.command(command)
        bench.lookups.set_pause_generator(itertools.chain([False], phase.gaps, itertools.repeat(False)))
        bench.tel.set_pause_generator(itertools.cycle([False] + [True] * (RECORD_PERIOD - 1)))
        for source, value, kind in phase.records:
            records.send(source, value, kind)
        for lookup in phase.lookups:
            bench.send_lookup(lookup)
        await bench.clocks(PHASE_LOOKUPS // 4)
        for command in phase.in_flight:
            await bench.in_flight_command(command)
        await bench.settle()
        bench.lookups.clear_pause_generator()
        bench.tel.clear_pause_generator()

    error = None
    try:
        await bench.finish()
        dropped = dropped_kinds(bench, recorder.origin)
        if await bench.read(F.REG_TEL_KIND) != dropped:
            raise AssertionError(f"TEL_KIND differs from the {dropped} records of kinds 2 and 3")
    except AssertionError as failure:
        error = f"run {run}: {failure}"
    bench.monitor.on_cycle.remove(recorder.sample)
    model = bench.model
    dut._log.info("run %d: %d lookups, %d records, %d decisions, %d events, %d of %d selections exact", run,
                  len(recorder.lookups), len(recorder.records), len(recorder.decisions), len(recorder.events),
                  model.exact_selections, model.selections)
    return recorder, error


# ----------------------------------------------------------------------------
# Replay
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_replay(dut):
    bench = Bench(dut, seed=SEED)
    streams = {}

    def stream_of_build(build):
        if build.name not in streams:
            streams[build.name] = make_stream(build)
        return streams[build.name]

    first, first_error = await play(bench, stream_of_build, 1)
    second, second_error = await play(bench, stream_of_build, 2)
    failures = [error for error in (first_error, second_error) if error]

    # The stimulus itself must repeat, or a difference below says nothing
    for name in ("lookups", "records"):
        difference = first_difference(name, getattr(first, name), getattr(second, name))
        if difference:
            failures.append(f"stimulus not repeated, {difference}")

    for name, kind in (("decisions", "decision"), ("events", "event")):
        ones = getattr(first, name)
        twos = getattr(second, name)
        for number, (one, two) in enumerate(itertools.zip_longest(ones, twos)):
            if one != two:
                failures.append(f"{kind} {number}: first run {describe(one, kind)}, "
                                f"second run {describe(two, kind)}")
                break

    # The flowlet pool must have both moved and kept flows, and the limited pool
    # must have refused flows and ramped, or their repeat shows nothing
    if bench.build.has_ftab:
        flowlets, kept = flowlet_tally(first)
        dut._log.info("flowlet pool: %d flowlet decisions and %d kept hits in each run", flowlets, kept)
        if not flowlets or not kept:
            failures.append(f"the flowlet pool gave {flowlets} flowlet decisions and {kept} kept hits")
        ramping = stream_of_build(bench.build)[0][-1].ramping
        limits, ramped = limit_tally(first, ramping)
        dut._log.info("limited pool: %d LIMIT decisions, %d new flows on the ramping member %d", limits, ramped,
                      ramping)
        if not limits or not ramped:
            failures.append(f"the limited pool gave {limits} LIMIT decisions and {ramped} new flows to its "
                            "ramping member")

    assert first.decisions, "the first run produced no decisions"
    assert not failures, "; ".join(failures)

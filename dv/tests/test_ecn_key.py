# ============================================================================
# test_ecn_key.py : ECN mark rate as a load key
# ============================================================================

import itertools
import random

import cocotb

from env import Bench
from env.cover import reached
from env.plant import Records
from model import fields as F
from model.hashes import flow_hash, flow_key, pack_lookup

SOURCE_BASE    = 0x100
DEPTH_ONLY     = (1, 0, 0)

# Sampler pools: pool, d code, weighted, depth enable, ECN enable, gain
SAMPLER_POOLS  = (
    (11, 0, 0, 0, 1, 9),
    (12, 1, 0, 1, 1, 8),
    (13, 2, 0, 1, 1, 15),
    (14, 0, 1, 1, 1, 4),
    (15, 1, 1, 0, 1, 12),
    (16, 2, 1, 1, 1, 0),
)
SAMPLER_ROUNDS = 6
SAMPLER_PROBES = 12
PROBE_SPACING  = 16
PEND_SHIFTS    = (0, 8, 13, 15, 4, 11)
LOADS          = (0, 1, 255, 4096, 30000, 60000, 65534, 65535)
RATES          = (0, 1, 0x100, 0x7FFF, 0x8000, 0xFFFF)

# Root pools: pool, base, weighted, depth enable, ECN enable, gain
ROOT_POOLS     = (
    (21, 512, 0, 0, 1, 8),
    (22, 544, 1, 1, 1, 6),
)
ROOT_ROUNDS    = 8

# Key switch of a pool that covers every slot
SWITCH_POOL    = 31
SWITCH_MEMBERS = 128
SWITCH_KEYS    = ((0, 1, 8), (1, 1, 4), (0, 1, 0))
COMMIT_SPACING = 256
WINDOW_PROBES  = 64
TPEND_OFF      = 15


def flow(pool, number):
    return pack_lookup(pool, 0x0E100000 + number, 0x0A000031, 5000 + number % 60000, 443, 6)


# ----------------------------------------------------------------------------
# Reference of the key (independent of the model)
# ----------------------------------------------------------------------------

def ecn_term(rate, gain):
    return min(0xFFFF, (rate << gain) >> 8)


def combined(load, rate, key):
    depth_on, ecn_on, gain = key
    return min(0xFFFF, (load if depth_on else 0) + (ecn_term(rate, gain) if ecn_on else 0))


def weigh(value, weighted, weight):
    return (value * (65536 // weight)) >> 16 if weighted else value


def depth_for(load):
    """Depth that publishes this load at TEL_SCALE 0, past 16 bits for a saturated load."""
    return 0x12345678 if load == 0xFFFF else load


def source_of(slot):
    return SOURCE_BASE + slot


async def keyed_pool(bench, pool, base, size_log, members, key, policy=0, d_code=0, weighted=0, weights=None,
                     sources=source_of):
    depth_on, ecn_on, gain = key
    await bench.pool(pool, base, size_log, members, policy=policy, d_code=d_code, weighted=weighted,
                     weights=weights, sources=[sources(slot) for slot in members], commit=False)
    await bench.command(F.cmd_pool_key(pool, depth_on, ecn_on, gain))
    await bench.command(F.cmd_epoch_commit(pool))


def send_loads(records, loads, rates, repeat=2, sources=source_of):
    """Depth and ECN records of each slot. Two of each retire both pending generations in any key."""
    for _ in range(repeat):
        for slot in sorted(loads):
            records.send(sources(slot), depth_for(loads[slot]), F.KIND_DEPTH)
            records.send(sources(slot), rates[slot], F.KIND_ECN)


# ----------------------------------------------------------------------------
# Sampler: exact winners with the ECN term and the sum saturating
# ----------------------------------------------------------------------------

class SamplerPool:
    def __init__(self, number, index, d_code, weighted, depth_on, ecn_on, gain, rng):
        self.number = number
        self.base = 32 * index
        self.members = list(range(self.base, self.base + 16))
        self.d_code = d_code
        self.weighted = weighted
        self.key = (depth_on, ecn_on, gain)
        self.weights = {slot: rng.randint(1, 255) for slot in self.members}


def draw_loads(rng, members):
    loads = {slot: rng.choice(LOADS) if rng.random() < 0.7 else rng.randrange(1 << 16) for slot in members}
    rates = {slot: rng.choice(RATES) if rng.random() < 0.7 else rng.randrange(1 << 16) for slot in members}
    return loads, rates


def expected_winner(model, pool, lookup, loads, rates, pending, pend_shift, tally):
    """P2C winner from the model's candidates and the reference key, with the saturations it met."""
    epoch = model.epochs[pool.number][-1]
    candidates = model.candidates(epoch, flow_hash(flow_key(lookup), model.build.bkt_w).fp)
    keys = {}
    for slot in candidates:
        load = loads[slot] if pool.key[0] else 0
        term = ecn_term(rates[slot], pool.key[2]) if pool.key[1] else 0
        raw = load + term + (pending.get(slot, 0) << pend_shift)
        tally["E term saturated"] += pool.key[1] and (rates[slot] << pool.key[2]) >> 8 > 0xFFFF
        tally["sum saturated"] += load + term > 0xFFFF
        tally["pending saturated"] += load + term < 0xFFFF < raw
        keys[slot] = weigh(min(0xFFFF, raw), pool.weighted, pool.weights[slot])
    best = min(keys.values())
    tally["ties"] += sum(value == best for value in keys.values()) > 1
    return min(candidates, key=lambda slot: (keys[slot], slot)), keys


@cocotb.test()
async def test_sampler_exact_saturating(dut):
    bench = Bench(dut, seed=91)
    build = await bench.start()
    rng = random.Random(91)
    records = Records(bench)
    await bench.write(F.REG_TEL_SCALE, 0)

    pools = []
    for index, settings in enumerate(SAMPLER_POOLS):
        pool = SamplerPool(*settings[:1], index, *settings[1:], rng)
        if pool.weighted and not build.has_weight:
            await bench.command(F.cmd_pool_set(pool.number, pool.base, 4, weighted=1), expect=F.ERR_UNSUPPORTED)
            continue
        weights = [pool.weights[slot] for slot in pool.members]
        await keyed_pool(bench, pool.number, pool.base, 4, pool.members, pool.key, d_code=pool.d_code,
                         weighted=pool.weighted, weights=weights)
        pools.append(pool)

    tally = {"E term saturated": 0, "sum saturated": 0, "pending saturated": 0, "ties": 0}
    problems = []
    probes = 0
    exact_before = bench.model.exact_selections
    selections_before = bench.model.selections
    number = 0
    for round_number in range(SAMPLER_ROUNDS):
        pend_shift = PEND_SHIFTS[round_number % len(PEND_SHIFTS)]
        await bench.write(F.REG_PEND_SHIFT, pend_shift)
        loads = {}
        rates = {}
        for pool in pools:
            pool_loads, pool_rates = draw_loads(rng, pool.members)
            loads.update(pool_loads)
            rates.update(pool_rates)
        send_loads(records, loads, rates)
        await bench.settle(extra=48)

        # Probes of every pool in turn, each selection settled before the next
        stream = []
        for _ in range(SAMPLER_PROBES):
            for pool in pools:
                number += 1
                stream.append(flow(pool.number, number))
        first = len(bench.scoreboard.outcomes)
        bench.lookups.set_pause_generator(itertools.cycle([False] + [True] * (PROBE_SPACING - 1)))
        await bench.send_lookups(stream)
        await bench.settle()
        bench.lookups.clear_pause_generator()

        by_number = {pool.number: pool for pool in pools}
        pending = {}
        for accepted, lookup, decision in bench.scoreboard.outcomes[first:]:
            pool = by_number[lookup & 0xFF]
            winner, keys = expected_winner(bench.model, pool, lookup, loads, rates, pending, pend_shift, tally)
            probes += 1
            if decision.status != F.P2C or decision.member != winner:
                problems.append(f"round {round_number} pool {pool.number} lookup at {accepted}: {decision}, "
                                f"reference winner {winner} of keys {keys}")
            member = decision.member if decision.status == F.P2C else winner
            pending[member] = pending.get(member, 0) + 1

    exact = bench.model.exact_selections - exact_before
    selections = bench.model.selections - selections_before
    dut._log.info("%d probes in %d pools, %d of %d selections with one possible outcome, %s", probes,
                  len(pools), exact, selections, tally)
    if exact != probes or selections != probes:
        problems.append(f"{exact} of {selections} selections had one possible outcome, {probes} probes sent")
    problems += [f"no probe met {name}" for name, count in tally.items() if not count]
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:6])
    reached("ECN term saturated by its gain")


# ----------------------------------------------------------------------------
# Root: argmin of the key once records quiesce
# ----------------------------------------------------------------------------

def root_values(rng, round_number, key, members):
    """Loads and rates of one round, with many ties and some rounds saturated throughout."""
    depth_on, ecn_on, gain = key
    if round_number == 0:
        return {slot: 0xFFFF for slot in members}, {slot: 0xFFFF for slot in members}
    if not depth_on:
        rates = {slot: rng.choice((0x100, 0x200, 0x300, 0x400, 0xFFFF)) for slot in members}

        # Depth records that would move the root if the key used them
        low = min(members, key=lambda slot: (rates[slot], slot))
        loads = {slot: 0 for slot in members}
        loads[low] = 0xFFFF
        return loads, rates
    step = 1 << max(0, 8 - gain)
    loads = {slot: rng.choice((0, 100, 200, 300, 60000)) for slot in members}
    rates = {slot: step * rng.choice((0, 100, 200, 0xFF)) for slot in members}
    return loads, {slot: min(0xFFFF, rate) for slot, rate in rates.items()}


def expected_root(members, loads, rates, key, weighted, weights, eligible=None):
    keys = {}
    for slot in members:
        if eligible is not None and slot not in eligible:
            continue
        keys[slot] = weigh(combined(loads[slot], rates[slot], key), weighted, weights.get(slot, 1))
    return min(keys, key=lambda slot: (keys[slot], slot)), keys


@cocotb.test()
async def test_root_argmin(dut):
    bench = Bench(dut, seed=92)
    build = await bench.start()
    if not build.has_tree:
        await bench.command(F.cmd_pool_set(ROOT_POOLS[0][0], ROOT_POOLS[0][1], 5, policy=1),
                            expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return

    rng = random.Random(92)
    records = Records(bench)
    await bench.write(F.REG_TEL_SCALE, 0)
    pools = []
    for number, base, weighted, depth_on, ecn_on, gain in ROOT_POOLS:
        members = list(range(base, base + 32))
        weights = {slot: rng.randint(1, 255) for slot in members} if weighted else {}
        await keyed_pool(bench, number, base, 5, members, (depth_on, ecn_on, gain), policy=1,
                         weighted=weighted, weights=[weights[slot] for slot in members] if weighted else None)
        pools.append((number, members, weighted, weights, (depth_on, ecn_on, gain)))

    problems = []
    lowest_ties = 0
    probe = 0
    for round_number in range(ROOT_ROUNDS):
        values = {}
        loads = {}
        rates = {}
        for number, members, _, _, key in pools:
            values[number] = root_values(rng, round_number, key, members)
            loads.update(values[number][0])
            rates.update(values[number][1])
        send_loads(records, loads, rates)
        await bench.settle(extra=0)
        await bench.clocks(bench.model.tree_window)

        for number, members, weighted, weights, key in pools:
            probe += 1
            root, keys = expected_root(members, *values[number], key, weighted, weights)
            lowest_ties += sum(value == keys[root] for value in keys.values()) > 1
            outcomes = await bench.run_lookups([flow(number, 100000 + probe)])
            accepted, _, decision = outcomes[0]
            roots = bench.model.possible_roots(number, accepted)
            if decision.status != F.ROOT or decision.member != root or roots != {root}:
                problems.append(f"round {round_number} pool {number}: {decision}, argmin {root} at key {keys[root]}, "
                                f"model roots {roots}")

    dut._log.info("%d root probes, %d with a tie at the lowest key", probe, lowest_ties)
    if not lowest_ties:
        problems.append("no probe met a tie at the lowest key")
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:6])


# ----------------------------------------------------------------------------
# Key switch of a 4,096-slot least-loaded pool
# ----------------------------------------------------------------------------

def switch_members():
    """Members spread over the whole range and every bank, ascending."""
    return [32 * index + (5 * index) % 32 for index in range(SWITCH_MEMBERS)]


def switch_values(members):
    """Depth lowest at the top of the range and ECN lowest at its bottom.

    Until the feeder reaches them, the top slots keep a low depth key while
    the bottom slots already carry their new ECN keys, so a root of the new
    epoch can name a member that no single setting puts first.
    """
    count = len(members)
    loads = {slot: 60 + 16 * (count - 1 - index) for index, slot in enumerate(members)}
    rates = {slot: 0x100 + 0x40 * index for index, slot in enumerate(members)}
    return loads, rates


def model_roots(model, pool, cycle):
    """Roots that the model allows under the pool's newest epoch alone, as after the tree bound."""
    epoch = model.epochs[pool][-1]
    low = {}
    high = {}
    for slot in epoch.desc.slots():
        class_low, class_high = model.slot_class(epoch, slot, cycle)
        key_low, key_high = model.tree_key([epoch], slot, cycle)
        low[slot] = (class_low, key_low, slot)
        high[slot] = (class_high, key_high, slot)
    bound = min(high.values())
    return {slot for slot in low if low[slot] <= bound}


async def commit_with_probes(bench, number):
    """Lookups spread over a commit, until DONE_COUNT counts it. Returns the clock it was seen."""
    while True:
        number += 1
        bench.send_lookup(flow(SWITCH_POOL, number))
        await bench.clocks(COMMIT_SPACING)
        done = await bench.read(F.REG_DONE_COUNT)
        if (done - bench.scoreboard.commands_done) % (1 << 32):
            await bench.wait_done()
            return bench.cycle, number


async def window_probes(bench, done_at, bound, number):
    """Lookups spread over the tree bound after the commit, then one at the bound."""
    spacing = bound // WINDOW_PROBES
    while bench.cycle < done_at + bound - spacing:
        number += 1
        bench.send_lookup(flow(SWITCH_POOL, number))
        await bench.clocks(spacing)
    await bench.until(done_at + bound)
    number += 1
    bench.send_lookup(flow(SWITCH_POOL, number))
    await bench.settle()
    return number


@cocotb.test()
async def test_key_switch_4096(dut):
    bench = Bench(dut, seed=93)
    build = await bench.start()
    if not build.has_tree:
        await bench.command(F.cmd_pool_set(SWITCH_POOL, 0, build.slot_w, policy=1), expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return
    assert build.slots == 4096, f"the key switch needs a build of 4,096 slots, BUILD gives {build.slots}"

    records = Records(bench)
    await bench.write(F.REG_TEL_SCALE, 0)
    await bench.write(F.REG_TPEND_SHIFT, TPEND_OFF)
    members = switch_members()
    sources = {slot: SOURCE_BASE + index for index, slot in enumerate(members)}.get
    drained = members[SWITCH_MEMBERS // 2]
    await keyed_pool(bench, SWITCH_POOL, 0, 12, members, DEPTH_ONLY, policy=1, sources=sources)
    await bench.command(F.cmd_member_drain(drained))
    await bench.command(F.cmd_epoch_commit(SWITCH_POOL))

    # The drained member holds the lowest key under every setting
    loads, rates = switch_values(members)
    loads[drained] = 0
    rates[drained] = 0
    send_loads(records, loads, rates, repeat=1, sources=sources)
    await bench.settle(extra=0)
    await bench.clocks(bench.model.tree_window)
    eligible = set(members) - {drained}

    problems = []
    bound = 2 * build.slots + 256
    number = 0
    key = DEPTH_ONLY
    outcomes = await bench.run_lookups([flow(SWITCH_POOL, number)])
    root, _ = expected_root(members, loads, rates, key, 0, {}, eligible)
    if outcomes[0][2].member != root or outcomes[0][2].status != F.ROOT:
        problems.append(f"before the switches: {outcomes[0][2]}, argmin {root}")

    for new_key in SWITCH_KEYS:
        # POOL_KEY writes only the shadow settings
        await bench.command(F.cmd_pool_key(SWITCH_POOL, *new_key))
        number += 1
        outcomes = await bench.run_lookups([flow(SWITCH_POOL, number)])
        if outcomes[0][2].member != root:
            problems.append(f"POOL_KEY {new_key} moved the root before its commit: {outcomes[0][2]}, argmin {root}")

        first = len(bench.scoreboard.outcomes)
        await bench.push(F.cmd_epoch_commit(SWITCH_POOL))
        issued = bench.cycle
        done_at, number = await commit_with_probes(bench, number)
        number = await window_probes(bench, done_at, bound, number)

        key = new_key
        root, keys = expected_root(members, loads, rates, key, 0, {}, eligible)
        inside = 0
        other = 0
        for accepted, _, decision in bench.scoreboard.outcomes[first:]:
            if accepted >= done_at + bound:
                roots = model_roots(bench.model, SWITCH_POOL, accepted)
                if decision.status != F.ROOT or decision.member != root or roots != {root}:
                    problems.append(f"key {key}: lookup at {accepted - done_at} clocks after the commit ended "
                                    f"got {decision}, argmin {root} at key {keys[root]}, model roots {roots}")
                continue
            inside += 1
            other += decision.member != root
            if decision.status != F.ROOT or decision.member not in eligible:
                problems.append(f"key {key}: lookup at {accepted - issued} clocks after the commit was issued "
                                f"got {decision}, not an eligible member")
        dut._log.info("key %s: commit took %d clocks, %d lookups inside the window, %d of them not on the "
                      "new argmin %d", key, done_at - issued, inside, other, root)
        if not inside:
            problems.append(f"key {key}: no lookup fell inside the window")

    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:6])
    reached("commit that switches a pool's key")


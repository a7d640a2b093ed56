# ============================================================================
# test_soak.py : constrained-random soak of the whole block
# ============================================================================

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import Bench, BenchError, burst_pause, random_pause
from env.plant import Records, dropped_kinds
from model import fields as F
from model.hashes import keys_for_buckets, pack_lookup
from model.stl_model import COUNT_DELAY, SCAN_SPACING

REGION_LOG = 6
POOL_COUNT = 4
ROUNDS = 6
RESET_ROUND = 3
LOOKUPS_PER_ROUND = 3000
KNOWN_PER_POOL = 300
FIRST_SOURCE = 0x100
UNMAPPED_SOURCE = 0xE00
STALE_LIMITS = (20, 40, 80)
FLOWLET_PERIODS = (2, 4, 8)
FLOWLET_BURSTS = 6
LIMITED_SHARE = 0.6
SMALL_LIMITS = (1, 12)
LARGE_LIMIT = 400
RAMP_PERIODS = (0, 16, 64, 256)
RAMP_PERIOD_WEIGHTS = (1, 3, 3, 3)
KEY_ENABLES = ((1, 0), (0, 1), (1, 1))
KEY_SWITCHES = (1, 3)
OTHER_KIND_SHARE = 0.5

# Positions of the code word that an injection may use
CODE_BITS = list(range(111))
VALID_BIT = 85


# ----------------------------------------------------------------------------
# Stimulus state of one run
# ----------------------------------------------------------------------------

class Soak:
    def __init__(self, bench, build, seed):
        self.bench = bench
        self.build = build
        self.rng = random.Random(seed * 7919 + 17)
        self.next_source = FIRST_SOURCE
        self.retired_sources = set()
        self.locked_sources = set()
        self.provoked = set()
        self.seen = {"flows": 0, "refused": 0, "commands": 0, "records": 0, "injections": 0, "valid bit": 0,
                     "limit changes": 0, "sources left": 0, "own slot full": 0}
        self.tel_sent = {}
        self.stale_limits = {}
        self.traffic_done = False

        # One 64-slot region per pool, so ranges move only inside their region
        regions = self.rng.sample(range(build.slots >> REGION_LOG), POOL_COUNT)
        ids = self.rng.sample(range(1, 250), POOL_COUNT + 4)
        self.regions = {pool: region << REGION_LOG for pool, region in zip(ids, regions)}
        self.spare_pools = ids[POOL_COUNT:]
        self.flows = {pool: [] for pool in ids}

        # The flowlet pool draws from a generator of its own, so the rest of
        # each seed's stimulus does not change with it
        self.flowlet_rng = random.Random(seed * 7919 + 29)
        self.flowlet_pool = ids[0] if build.has_ftab else None
        self.flowlet_period = self.flowlet_rng.choice(FLOWLET_PERIODS)
        self.flowlet_gap = self.flowlet_rng.randrange(2, 7)
        self.flowlet_flows = []
        self.flowlet_tally = {"flowlets": 0, "kept": 0}

        # Limits and ramps draw from a generator of their own too. Every
        # member of a limited pool gets a small limit, so its pool fills.
        self.limit_rng = random.Random(seed * 7919 + 43)
        self.limited = set()
        if build.has_ftab:
            self.limited = {pool for pool in ids[:POOL_COUNT] if self.limit_rng.random() < LIMITED_SHARE}
            self.limited = self.limited or {ids[POOL_COUNT - 1]}
        self.limit_tally = {"LIMIT": 0, "ramping": 0}

        # ECN records, dropped kinds and key switches draw from a generator of
        # their own as well
        self.ecn_rng = random.Random(seed * 7919 + 53)
        self.records = Records(bench)
        self.ecn_sent = {}
        self.reset_at = 0
        self.ecn_tally = {"ECN records": 0, "dropped kinds": 0, "key switches": 0, "commits at once": 0}

    @property
    def model(self):
        return self.bench.model

    def flow(self, pool):
        rng = self.rng
        proto = 6 if rng.random() < 0.9 else 17
        return pack_lookup(pool, (0xFFFF << 32) | rng.getrandbits(32), rng.getrandbits(128),
                           rng.getrandbits(16), rng.choice((80, 443, 8080)), proto)

    # ------------------------------------------------------------------
    # Views of the model's shadow state
    # ------------------------------------------------------------------
    def shadow_range(self, pool):
        desc = self.model.shadow_desc.get(pool)
        return list(desc.slots()) if desc else []

    def slots_in(self, pool, states):
        return [slot for slot in self.shadow_range(pool)
                if self.model.slots[slot].admin in states
                and (self.model.slots[slot].pool in (pool, None))]

    def usable_sources(self):
        return {source: slots for source, slots in self.model.sources.items()
                if slots and source not in self.retired_sources}

    def fresh_source(self):
        source = self.next_source
        self.next_source += 1
        return source

    # ------------------------------------------------------------------
    # Commands that must pass
    # ------------------------------------------------------------------
    def pool_set(self, pool, move=False):
        rng = self.rng
        build = self.build
        region = self.regions[pool]
        current = self.model.shadow_desc.get(pool)
        if current is None or move:
            size_log = rng.randrange(3, REGION_LOG + 1)
            base = region + (rng.randrange(1 << (REGION_LOG - size_log)) << size_log)
        else:
            size_log = current.size_log
            base = current.base
        policy = int(build.has_tree and rng.random() < 0.3)
        weighted = int(build.has_weight and rng.random() < 0.5)

        # Half of the descriptors draw a new stale limit, often while marks are set
        if pool not in self.stale_limits or rng.random() < 0.5:
            limit = rng.choice(STALE_LIMITS) if rng.random() < 0.4 else 0
            self.seen["limit changes"] += pool in self.stale_limits and limit != self.stale_limits[pool]
            self.stale_limits[pool] = limit
        stale = self.stale_limits[pool]
        command = F.cmd_pool_set(pool, base, size_log, policy, rng.randrange(3), weighted,
                                 rng.randrange(4), rng.randrange(4), stale, self.gap_of(pool))

        # Sources that lose a slot to the new range stay in use
        kept = range(base, base + (1 << size_log))
        for slots in self.model.sources.values():
            self.seen["sources left"] += any(self.model.slots[slot].pool == pool and slot not in kept
                                             for slot in slots)
        return command

    def gap_of(self, pool):
        """Flowlet gap of a POOL_SET, zero in one of five so that commits switch the mode."""
        if pool != self.flowlet_pool or self.flowlet_rng.random() < 0.2:
            return 0
        return self.flowlet_gap

    def free_slots(self, pool):
        # Without the flow table a slot is never retiring, so a slot taken down
        # is free only once a commit has taken it out of the active state too
        return [slot for slot in self.slots_in(pool, (F.ABSENT, F.DOWN))
                if not (self.model.slots[slot].admin == F.DOWN and self.model.retiring(slot))
                and self.model.active_state(slot) not in (F.UP, F.DRAIN)]

    def member_add(self, pool):
        rng = self.rng
        free = self.free_slots(pool)
        if not free:
            return None
        slot = rng.choice(free)
        source = None
        if rng.random() < 0.7:
            shared = sorted((len(slots), source) for source, slots in self.usable_sources().items()
                            if len(slots) < 4)
            if shared and rng.random() < 0.6:
                source = shared[-1][1] if rng.random() < 0.5 else rng.choice(shared)[1]
            else:
                source = self.fresh_source()
        limit, ramp = self.conn_settings(pool)
        return F.cmd_member_add(slot, pool, rng.randrange(1, 256), source, limit, ramp)

    def conn_settings(self, pool):
        """Limit and ramp code of a MEMBER_ADD, now and then a large ramped limit outside the limited pools."""
        rng = self.limit_rng
        if not self.build.has_ftab:
            return 0, 0
        if pool in self.limited:
            limit = rng.randint(*SMALL_LIMITS)
        elif rng.random() < 0.2:
            limit = LARGE_LIMIT
        else:
            return 0, 0
        ramp = rng.randint(1, 4) if rng.random() < 0.5 else 0
        return limit, ramp

    def pool_key(self, pool):
        rng = self.ecn_rng
        depth_on, ecn_on = rng.choice(KEY_ENABLES)
        self.ecn_tally["key switches"] += 1
        return F.cmd_pool_key(pool, depth_on, ecn_on, rng.randrange(16), rng.randrange(4), rng.randrange(4))

    def member_drain(self, pool):
        slots = self.slots_in(pool, (F.UP,))
        return F.cmd_member_drain(self.rng.choice(slots)) if slots else None

    def member_down(self, pool):
        slots = self.slots_in(pool, (F.UP, F.DRAIN))
        return F.cmd_member_down(self.rng.choice(slots)) if slots else None

    # ------------------------------------------------------------------
    # Commands that must be refused, by error code
    # ------------------------------------------------------------------
    def refused(self, code, pool=None):
        rng = self.rng
        build = self.build
        model = self.model
        pools = [pool for pool in self.regions if pool in model.shadow_desc]
        if not pools:
            return None
        if pool is None:
            pool = rng.choice(pools)
        desc = model.shadow_desc[pool]
        spare = next((spare for spare in self.spare_pools if spare not in model.shadow_desc), None)

        if code == F.ERR_OPCODE:
            return rng.choice([0, 9, 8, 11, 15]) << 60 | rng.getrandbits(48)
        if code == F.ERR_POOL:
            return F.cmd_epoch_commit(spare) if spare is not None else None
        if code == F.ERR_ALIGN:
            choices = [F.cmd_pool_set(pool, desc.base + 1, 3), F.cmd_pool_set(pool, 0, build.slot_w + 1)]
            if build.slots < 4096:
                choices.append(F.cmd_pool_set(pool, build.slots, 3))
            return rng.choice(choices)
        if code == F.ERR_OVERLAP:
            return F.cmd_pool_set(spare, desc.base, 3) if spare is not None else None
        if code == F.ERR_UNSUPPORTED:
            choices = [F.cmd_pool_set(pool, desc.base, desc.size_log, d_code=3),
                       F.cmd_pool_set(pool, desc.base, desc.size_log, stale=32768 + rng.randrange(32768))]
            if not build.has_tree:
                choices.append(F.cmd_pool_set(pool, desc.base, desc.size_log, policy=1))
            if not build.has_weight:
                choices.append(F.cmd_pool_set(pool, desc.base, desc.size_log, weighted=1))
            command = rng.choice(choices)
            if not build.has_ftab and self.limit_rng.random() < 0.3:
                command = F.cmd_member_add(self.limit_rng.choice(list(desc.slots())), pool, 1, None,
                                           self.limit_rng.randint(1, 0xFFFF), self.limit_rng.randrange(8))
            return command
        if code == F.ERR_SLOT_RANGE:
            others = [other for other in pools if other != pool]
            if build.slots < 4096 and rng.random() < 0.5:
                return F.cmd_member_drain(build.slots + rng.randrange(4096 - build.slots))
            if others:
                outside = model.shadow_desc[rng.choice(others)].base
                return F.cmd_member_add(outside, pool)
            return None
        if code == F.ERR_WEIGHT:
            return F.cmd_member_add(rng.choice(list(desc.slots())), pool, 0)
        if code == F.ERR_SOURCE_FULL:
            # Half of the tries name a slot that the full source already maps
            full = [source for source, slots in self.usable_sources().items() if len(slots) >= 4]
            if not full:
                return None
            source = rng.choice(full)
            own = [slot for slot in model.sources[source] if desc.contains(slot)]
            slots = own if own and rng.random() < 0.5 else list(desc.slots())
            slot = rng.choice(slots)
            self.seen["own slot full"] += slot in own
            return F.cmd_member_add(slot, pool, 1, source)
        if code == F.ERR_NOT_MEMBER:
            slots = self.slots_in(pool, (F.ABSENT, F.DOWN))
            return F.cmd_member_drain(rng.choice(slots)) if slots else None
        if code == F.ERR_RETIRING:
            slots = [slot for slot in self.slots_in(pool, (F.DOWN,)) if model.retiring(slot)]
            return F.cmd_member_add(rng.choice(slots), pool) if slots else None
        if code == F.ERR_EXISTS:
            slots = self.slots_in(pool, (F.UP, F.DRAIN))
            return F.cmd_member_add(rng.choice(slots), pool) if slots else None
        if code == F.ERR_RAMP:
            slot = self.limit_rng.choice(list(desc.slots()))
            return F.cmd_member_add(slot, pool, 1, None, 0, self.limit_rng.randint(1, 7))
        if code == F.ERR_KEY:
            rng = self.ecn_rng
            return F.cmd_pool_key(pool, 0, 0, rng.randrange(16), rng.randrange(16), rng.randrange(16))
        return None

    def base_codes(self):
        codes = list(range(F.ERR_OPCODE, F.ERR_EXISTS + 1))
        if not self.build.has_ftab:
            codes.remove(F.ERR_RETIRING)
        return codes

    def error_codes(self):
        """Every code the build can give. RAMP is planned apart from the others to keep their random sequence."""
        return self.base_codes() + ([F.ERR_RAMP] if self.build.has_ftab else []) + [F.ERR_KEY]

    # ------------------------------------------------------------------
    # Command batch of one round
    # ------------------------------------------------------------------
    def batch(self):
        rng = self.rng
        plan = []
        for _ in range(rng.randrange(8, 16)):
            pool = rng.choice(list(self.regions))
            kind = rng.choices(("add", "drain", "down", "commit", "set", "move", "refuse"),
                               (30, 8, 8, 18, 6, 3, 20))[0]
            plan.append((kind, pool))

        # Codes not provoked yet get a refusal each, so every run covers them all
        for _ in set(self.base_codes()) - self.provoked:
            plan.insert(rng.randrange(len(plan) + 1), ("refuse", rng.choice(list(self.regions))))
        if F.ERR_RAMP in set(self.error_codes()) - self.provoked:
            plan.insert(self.limit_rng.randrange(len(plan) + 1), ("ramp", None))

        # Key switches, made active by a commit at once or by the closing commits
        rng = self.ecn_rng
        for _ in range(rng.randint(*KEY_SWITCHES)):
            plan.insert(rng.randrange(len(plan) + 1), ("key", rng.choice(list(self.regions))))
        if F.ERR_KEY not in self.provoked:
            plan.insert(rng.randrange(len(plan) + 1), ("key refuse", None))
        plan += [("commit", pool) for pool in self.regions]
        return plan

    def make(self, kind, pool):
        """Command of one planned step, made from the model's state when the step runs."""
        if kind == "ramp":
            pools = [pool for pool in self.regions if pool in self.model.shadow_desc]
            if not pools:
                return None, F.ERR_NONE
            return self.refused(F.ERR_RAMP, self.limit_rng.choice(pools)), F.ERR_RAMP
        if kind == "key refuse":
            pools = [pool for pool in self.regions if pool in self.model.shadow_desc]
            if not pools:
                return None, F.ERR_NONE
            return self.refused(F.ERR_KEY, self.ecn_rng.choice(pools)), F.ERR_KEY
        if kind == "key":
            return self.pool_key(pool), F.ERR_NONE
        if kind == "refuse":
            codes = self.base_codes()
            self.rng.shuffle(codes)
            for code in sorted(codes, key=lambda code: code in self.provoked):
                command = self.refused(code)
                if command is not None:
                    return command, code
            return None, F.ERR_NONE
        if pool not in self.model.shadow_desc and kind != "set":
            kind = "set"
        if kind == "set":
            return self.pool_set(pool), F.ERR_NONE
        if kind == "add":
            return self.member_add(pool), F.ERR_NONE
        if kind == "drain":
            return self.member_drain(pool), F.ERR_NONE
        if kind == "down":
            return self.member_down(pool), F.ERR_NONE
        return F.cmd_epoch_commit(pool), F.ERR_NONE

    def sources_touched(self, command):
        """Sources whose mapping the command changes when it ends."""
        opcode = command >> 60
        slot = command & 0xFFF
        touched = set()
        if opcode == F.OP_MEMBER_ADD and (command >> 40) & 1:
            touched.add((command >> 28) & 0xFFF)
        if opcode in (F.OP_MEMBER_ADD, F.OP_MEMBER_DOWN):
            touched.update(source for source, slots in self.model.sources.items() if slot in slots)

        # Records of a pool's slots use the alpha and hysteresis of the active
        # descriptor, which is uncertain while its commit runs
        if opcode == F.OP_EPOCH_COMMIT:
            pool = command & 0xFF
            history = self.model.epochs.get(pool)
            slots = set(self.shadow_range(pool)) | (set(history[-1].desc.slots()) if history else set())
            touched.update(source for source, mapped in self.model.sources.items() if slots & set(mapped))
        return touched

    # ------------------------------------------------------------------
    # Records of the other kinds
    # ------------------------------------------------------------------
    def other_kind_record(self):
        """Now and then an ECN record of a mapped source, or one of a dropped kind."""
        rng = self.ecn_rng
        if rng.random() >= OTHER_KIND_SHARE:
            return
        usable = [source for source in self.usable_sources() if source not in self.locked_sources]
        if rng.random() < 0.1 or not usable:
            source = rng.choice(usable) if usable and rng.random() < 0.5 else UNMAPPED_SOURCE + rng.randrange(256)
            self.records.send(source, rng.getrandbits(32), rng.choice((2, 3)), rng.getrandbits(16))
            self.ecn_tally["dropped kinds"] += 1
            return

        # Numbers of the ECN kind run apart from the depth numbers of the source
        source = rng.choice(usable)
        last = self.ecn_sent.get(source, rng.getrandbits(16))
        seq = rng.choices(((last + 1), last, last - rng.randrange(1, 3000), last + rng.randrange(100, 30000)),
                          (80, 8, 8, 4))[0] & 0xFFFF
        if (seq - last) % 65536 in range(1, 32768):
            self.ecn_sent[source] = seq
        rate = rng.choice((0, 0xFFFF, rng.getrandbits(16), rng.getrandbits(8)))
        self.records.send(source, rate, F.KIND_ECN, seq)
        self.ecn_tally["ECN records"] += 1

    # ------------------------------------------------------------------
    # Lookup stream of one round
    # ------------------------------------------------------------------
    def lookups(self, count):
        rng = self.rng
        pools = list(self.regions)
        stream = []
        for _ in range(count):
            draw = rng.random()
            if draw < 0.04:
                stream.append(self.flow(rng.choice(self.spare_pools)))
                continue
            pool = rng.choice(pools)
            known = self.flows[pool]
            if known and rng.random() < 0.6:
                lookup = rng.choice(known)
            else:
                lookup = self.flow(pool)
                if len(known) < KNOWN_PER_POOL:
                    known.append(lookup)
                else:
                    known[rng.randrange(len(known))] = lookup
                self.seen["flows"] += 1
            flags = rng.choices((0, F.SYN, F.FIN, F.RST, F.SYN | F.FIN), (70, 18, 6, 5, 1))[0]
            stream.append(lookup | flags << 304)

        # Keys that share one bucket pair fill both buckets and reach the stash
        if self.build.has_ftab:
            pool = rng.choice(pools)
            mask = (1 << self.build.bkt_w) - 1
            keys = keys_for_buckets(self.flow(pool), self.build.bkt_w, rng.getrandbits(16) & mask,
                                    rng.getrandbits(16) & mask, count=rng.randrange(9, 14))
            position = rng.randrange(len(stream))
            stream[position:position] = keys + keys[:3]
            self.flows[pool] += keys[:2]
        if self.flowlet_pool is not None:
            self.flowlet_bursts(stream)
        return stream

    def count_flowlets(self, outcomes):
        for _, _, decision in outcomes:
            self.limit_tally["LIMIT"] += decision.status == F.LIMIT
            if decision.pool == self.flowlet_pool:
                self.flowlet_tally["flowlets"] += decision.flowlet
                self.flowlet_tally["kept"] += decision.hit

    def flowlet_bursts(self, stream):
        """Bursts of the flowlet pool with spacings below and above its gap."""
        rng = self.flowlet_rng
        span = 3 * self.flowlet_gap * self.flowlet_period
        for _ in range(FLOWLET_BURSTS):
            if self.flowlet_flows and rng.random() < 0.6:
                lookup = rng.choice(self.flowlet_flows)
            else:
                lookup = pack_lookup(self.flowlet_pool, (0xFFFE << 32) | rng.getrandbits(32), rng.getrandbits(128),
                                     rng.getrandbits(16), 443, 6)
                self.flowlet_flows.append(lookup)
            position = rng.randrange(len(stream) + 1)
            for _ in range(rng.randrange(4, 9)):
                position = min(position, len(stream))
                stream.insert(position, lookup)
                position += 1 + rng.randrange(span)


# ----------------------------------------------------------------------------
# Concurrent parts of a round
# ----------------------------------------------------------------------------

async def wait_model(bench, limit=20000):
    """Wait until the model has counted every command that DONE_COUNT counted."""
    start = bench.cycle
    while bench.model.done_count < bench.pushed:
        if bench.cycle - start > limit:
            raise BenchError(f"the model saw {bench.model.done_count} of {bench.pushed} commands")
        await bench.clocks(1)


async def run_command(soak, command, expect):
    bench = soak.bench
    touched = soak.sources_touched(command)

    # Records of a source whose mapping changes wait for the command to end
    soak.locked_sources |= touched
    await bench.tel.wait()
    issue = bench.cycle
    await bench.push(command)
    await bench.wait_done()
    bench.dut._log.info("command %#018x issued at %d, done by %d", command, issue, bench.cycle)
    await wait_model(bench)
    soak.locked_sources -= touched
    soak.seen["commands"] += 1

    error = bench.model.commands[-1]["error"]
    if error != expect:
        raise BenchError(f"the model gives error {error} for {command:#018x}, the soak meant {expect}")
    if error:
        soak.provoked.add(error)
        soak.seen["refused"] += 1
        await bench.check_errors()
        await bench.write(F.REG_ERR_CLEAR, 1)


async def command_task(soak):
    for kind, pool in soak.batch():
        if kind in ("key", "key refuse"):
            command, expect = soak.make(kind, pool)
            if command is not None:
                await run_command(soak, command, expect)
            if kind == "key" and pool in soak.model.shadow_desc and soak.ecn_rng.random() < 0.5:
                await run_command(soak, F.cmd_epoch_commit(pool), F.ERR_NONE)
                soak.ecn_tally["commits at once"] += 1
            await soak.bench.clocks(soak.ecn_rng.randrange(0, 100))
            continue
        if kind == "move" and pool in soak.model.shadow_desc:
            # A new range is committed at once, so no slot is added to a range
            # that a later POOL_SET takes away again before any commit
            await run_command(soak, soak.pool_set(pool, move=True), F.ERR_NONE)
            await run_command(soak, F.cmd_epoch_commit(pool), F.ERR_NONE)
        else:
            command, expect = soak.make("set" if kind == "move" else kind, pool)
            if command is not None:
                await run_command(soak, command, expect)
        await soak.bench.clocks(soak.rng.randrange(0, 100))


async def setup_pools(soak):
    if soak.flowlet_pool is not None:
        await soak.bench.write(F.REG_FLOWLET_TICK_PERIOD, soak.flowlet_period)
    for pool in soak.regions:
        await run_command(soak, soak.pool_set(pool), F.ERR_NONE)
        for _ in range(soak.rng.randrange(3, 9)):
            command = soak.member_add(pool)
            if command is not None:
                await run_command(soak, command, F.ERR_NONE)
        await run_command(soak, F.cmd_epoch_commit(pool), F.ERR_NONE)


async def telemetry_task(soak):
    bench = soak.bench
    rng = soak.rng
    while not soak.traffic_done:
        await bench.clocks(rng.randrange(2, 40))
        usable = [source for source in soak.usable_sources() if source not in soak.locked_sources]
        if usable and rng.random() < 0.92:
            source = rng.choice(usable)
        else:
            source = UNMAPPED_SOURCE + rng.randrange(256)
        last = soak.tel_sent.get(source, rng.getrandbits(16))
        seq = rng.choices(((last + 1), last, last - rng.randrange(1, 3000), last + rng.randrange(100, 30000)),
                          (80, 8, 8, 4))[0] & 0xFFFF
        if (seq - last) % 65536 in range(1, 32768):
            soak.tel_sent[source] = seq
        bench.send_telemetry(source, rng.getrandbits(rng.choice((8, 12, 16, 20))), seq)
        soak.seen["records"] += 1
        soak.other_kind_record()
        await bench.tel.wait()


def set_backpressure(soak):
    bench = soak.bench
    rng = soak.rng
    seed = rng.getrandbits(32)
    decision = rng.choice((random_pause(seed, rng.randrange(0, 40)), burst_pause(seed + 1)))
    event = rng.choice((random_pause(seed + 2, rng.randrange(0, 70)), burst_pause(seed + 3, 60)))
    bench.decisions.set_pause_generator(decision)
    bench.events.set_pause_generator(event)
    bench.lookups.set_pause_generator(random_pause(seed + 4, rng.choice((0, 0, 5, 20))))


async def traffic(soak, count):
    bench = soak.bench
    set_backpressure(soak)
    soak.traffic_done = False
    tel = cocotb.start_soon(telemetry_task(soak))
    commands = cocotb.start_soon(command_task(soak))
    first = len(bench.scoreboard.outcomes)
    for lookup in soak.lookups(count):
        bench.send_lookup(lookup)
    await bench.lookups.wait()
    await commands
    soak.traffic_done = True
    await tel
    bench.lookups.clear_pause_generator()
    await bench.settle()
    soak.count_flowlets(bench.scoreboard.outcomes[first:])


# ----------------------------------------------------------------------------
# Quiet points: registers, aging, injections and checks
# ----------------------------------------------------------------------------

async def set_registers(soak):
    bench = soak.bench
    rng = soak.rng
    await bench.write(F.REG_PEND_SHIFT, rng.randrange(0, 10))
    await bench.write(F.REG_TPEND_SHIFT, rng.randrange(0, 6))
    await bench.write(F.REG_TEL_SCALE, rng.randrange(0, 5))
    await bench.write(F.REG_STALE_RATE, rng.randrange(1, 4))
    mask = 0x3E if rng.random() < 0.7 else 0x3E & ~(1 << rng.randrange(1, 6))
    if soak.limit_rng.random() < 0.8:
        mask |= 1 << F.EV_POOL_FULL
    await bench.write(F.REG_EVENT_MASK, mask)
    await bench.write(F.REG_RAMP_PERIOD, soak.limit_rng.choices(RAMP_PERIODS, RAMP_PERIOD_WEIGHTS)[0])


async def inject(soak):
    bench = soak.bench
    rng = soak.rng
    if not bench.build.has_ecc or rng.random() < 0.3:
        return
    first, second = rng.sample(CODE_BITS, 2)
    double = int(rng.random() < 0.5)

    # Half of the double-bit errors include the valid bit, whose lost way
    # counts as no flow
    if double and rng.random() < 0.5:
        first = VALID_BIT if second != VALID_BIT else first
        soak.seen["valid bit"] += 1
    if not double:
        first = rng.choice(CODE_BITS)
    value = 1 | first << 8 | second << 16 | double << 24
    await bench.write(F.REG_ECC_INJECT, value)
    bench.dut._log.info("ECC_INJECT %#x at %d", value, bench.cycle)
    soak.seen["injections"] += 1


def spaced(rng, first, last, count, spacing):
    """Positions from first to last, at least spacing apart, so every idle clock holds a scan op."""
    draws = sorted(rng.sample(range(first, last - (spacing - 1) * (count - 1)), count))
    return {draw + number * (spacing - 1) for number, draw in enumerate(draws)}


async def age(soak, round_number):
    """Short timeouts, a few tick moves, then scan ops quiet or under traffic."""
    bench = soak.bench
    rng = soak.rng
    full_size = bench.build.bkt_w >= 12
    if not bench.build.has_ftab:
        return
    await bench.write(F.REG_IDLE_TMO, rng.choice((0, 1, 2, 3)))
    await bench.write(F.REG_CLOSE_TMO, rng.choice((1, 2)))
    await bench.advance_tick(rng.randrange(1, 3), period=rng.choice((16, 64, 200)))
    if round_number == 1 or not full_size and rng.random() < 0.5:
        # Full-size passes are long and run at the least scan op spacing
        interval = 1 if full_size else rng.randrange(1, 5)
        await bench.scan_every_bucket(interval)
    else:
        # Exact scan ops between lookups, one in each idle clock
        bench.release_sinks()
        pools = [pool for pool in soak.flows if soak.flows[pool]]
        frames = [rng.choice(soak.flows[rng.choice(pools)]) for _ in range(600)] if pools else bench.filler(600)
        gaps = spaced(rng, 64, len(frames), 40, SCAN_SPACING)
        idle, ops = await bench.stream_with_gaps(frames, gaps)
        if ops != len(idle):
            raise BenchError(f"{len(idle)} idle clocks in the stream, SCAN_OPS moved {ops}")
    passes = await bench.read(F.REG_SCAN_PASSES)
    bench.scoreboard.call(bench.cycle, setattr, bench.model, "scan_passes", passes)


async def compare_snapshot(soak):
    bench = soak.bench
    await bench.command(F.cmd_snapshot())
    slots = set()
    for pool in soak.regions:
        slots.update(soak.shadow_range(pool))
    slots = soak.rng.sample(sorted(slots), min(12, len(slots)))
    selects = [group << 12 | pool for group in range(F.CG_POOL_LOOKUP, F.CG_POOL_EMPTY + 1)
               for pool in soak.regions]
    selects += [group << 12 | slot for group in (F.CG_SLOT_DEC, F.CG_SLOT_NEW) for slot in slots]
    selects += [F.CG_POOL_LIMIT << 12 | pool for pool in soak.regions]
    if soak.flowlet_pool is not None:
        selects.append(F.CG_POOL_FLOWLT << 12 | soak.flowlet_pool)
    for select in selects:
        await bench.write(F.REG_CNT_SELECT, select)
        bench.scoreboard.expect_equal(f"snapshot counter {select >> 12}:{select & 0xFFF}",
                                      await bench.read(F.REG_CNT_DATA), bench.model.counter_value(select))


async def check_conn(soak):
    """Window of every slot a pool of the run can hold, and the sum of the live counts against LIVE.

    An entry lost to an uncorrectable error keeps its member's count one
    high, so the sum exceeds LIVE by the lost entries whose counts the model
    still holds.
    """
    bench = soak.bench
    model = bench.model
    await bench.settle(extra=bench.latency + COUNT_DELAY + 16)
    if not bench.build.has_ftab:
        for base in soak.regions.values():
            await bench.read_conn(base)
        return
    total = 0
    for base in sorted(soak.regions.values()):
        for slot in range(base, base + (1 << REGION_LOG)):
            count, _, state = await bench.read_conn(slot)
            total += count
            soak.limit_tally["ramping"] += (state >> 3) & 1
    held = model.count_sum() - model.gcnt[F.GC_LIVE]
    bench.scoreboard.expect_equal(f"sum of CONN_COUNT against LIVE and {held} counts held by lost entries",
                                  total, await bench.gcnt(F.GC_LIVE) + held)
    soak.seen["held counts"] = held


async def checkpoint(soak):
    bench = soak.bench
    bench.release_sinks()
    await bench.check_counters()
    await bench.check_errors()
    bench.scoreboard.expect_equal("TEL_KIND", await bench.read(F.REG_TEL_KIND), dropped_kinds(bench, soak.reset_at))
    await check_conn(soak)
    await bench.clocks(200)
    bench.scoreboard.check_events()


# ----------------------------------------------------------------------------
# Reset in mid-traffic, then a bus access and a lookup at the first edge
# ----------------------------------------------------------------------------

async def reset_in_traffic(soak):
    bench = soak.bench
    dut = bench.dut
    rng = soak.rng
    await checkpoint(soak)

    set_backpressure(soak)
    for lookup in soak.lookups(600):
        bench.send_lookup(lookup)
    for source in list(soak.usable_sources())[:6]:
        bench.send_telemetry(source, rng.getrandbits(16), (soak.tel_sent.get(source, 0) + 1) & 0xFFFF)
    for kind, pool in soak.batch()[:4]:
        if kind in ("ramp", "key refuse"):
            continue
        command, _ = soak.make("commit" if kind == "refuse" else kind, pool)
        if command is not None:
            await bench.push(command)
    await bench.clocks(rng.randrange(50, 400))

    await FallingEdge(dut.clk)
    dut.rst.value = 1
    for _ in range(rng.randrange(1, 6)):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.check_quiet_in_reset()
    bench.lookups.clear()
    bench.tel.clear()
    bench.lookups.clear_pause_generator()
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}
    soak.tel_sent = {}
    soak.ecn_sent = {}
    soak.stale_limits = {}
    soak.retired_sources |= set(range(FIRST_SOURCE, soak.next_source))
    for pool in soak.flows:
        soak.flows[pool] = []

    # Everything is driven here so it is present at the first edge with rst low
    first_lookup = soak.flow(rng.choice(list(soak.regions)))
    pend_shift = rng.randrange(0, 10)
    dut.rst.value = 0
    dut.s_axil_araddr.value = F.REG_ID
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = F.REG_PEND_SHIFT
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = pend_shift
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_lookup_tdata.value = first_lookup
    dut.s_lookup_tvalid.value = 1
    dut.s_tel_tvalid.value = 0
    bench.scoreboard.call(bench.cycle, bench.model.write_register, F.REG_PEND_SHIFT, pend_shift)

    state = {"accepted": None, "early": False}

    def watch(cycle):
        if bench.monitor.lookup_accepted and state["accepted"] is None:
            state["accepted"] = cycle
            dut.s_lookup_tvalid.value = 0

    bench.monitor.on_cycle.append(watch)
    release = bench.cycle
    soak.reset_at = release
    data, taken = await bench.raw_bus_handshakes()
    dut._log.info("handshake clocks after reset: %s", taken)
    if data != F.ID_VALUE:
        raise BenchError(f"ID reads {data} at the first edge after reset")
    if any(taken.get(channel) != 1 for channel in ("ar", "aw", "w")) or "b" not in taken:
        raise BenchError(f"bus requests at the first edge after reset were taken at {taken}")

    # The lookup waits for the sweep, so no read may see INIT_DONE low after it was taken
    while True:
        status = await bench.read(F.REG_STATUS)
        if status & 1:
            break
        if state["accepted"] is not None:
            state["early"] = True
        if bench.cycle - release > 2 * (1 << max(bench.build.bkt_w, bench.build.slot_w)) + 500:
            raise BenchError("INIT_DONE still low after reset")
    await bench.settle()
    bench.monitor.on_cycle.remove(watch)
    if state["early"] or state["accepted"] is None:
        raise BenchError(f"lookup driven at the first edge after reset taken at {state['accepted']}, "
                         "before the sweep ended or never")
    dut._log.info("lookup of the first edge taken %d clocks after reset", state["accepted"] - release)
    if await bench.read(F.REG_PEND_SHIFT) != pend_shift:
        raise BenchError("the write at the first edge after reset did not take")

    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()
    await bench.check_counters([name for name in F.GCNT_NAMES if name != "SCAN_OPS"])
    await set_registers(soak)
    await setup_pools(soak)


# ----------------------------------------------------------------------------
# Closing phase for codes the rounds missed
# ----------------------------------------------------------------------------

async def provoke(soak, code):
    for pool in [pool for pool in soak.regions if pool in soak.model.shadow_desc]:
        command = soak.refused(code, pool)
        if command is not None:
            await run_command(soak, command, code)
            return True
    return False


async def prepare(soak, code):
    pools = [pool for pool in soak.regions if pool in soak.model.shadow_desc]
    if not pools:
        return
    pool = max(pools, key=lambda pool: len(soak.free_slots(pool)))

    # Member to refuse again or to take down
    if code in (F.ERR_EXISTS, F.ERR_RETIRING, F.ERR_NOT_MEMBER) and not soak.slots_in(pool, (F.UP, F.DRAIN)):
        command = soak.member_add(pool)
        if command is not None:
            await run_command(soak, command, F.ERR_NONE)

    # Down slot, retiring until two scan passes after a commit
    if code in (F.ERR_RETIRING, F.ERR_NOT_MEMBER):
        command = soak.member_down(pool)
        if command is not None:
            await run_command(soak, command, F.ERR_NONE)

    # Fresh source on four free slots
    if code == F.ERR_SOURCE_FULL:
        source = soak.fresh_source()
        free = [(slot, other) for other in pools for slot in soak.free_slots(other)]
        for slot, other in free[:4]:
            await run_command(soak, F.cmd_member_add(slot, other, soak.rng.randrange(1, 256), source), F.ERR_NONE)


async def close_codes(soak):
    """Provoke every code still missing, with commands made from the model's state."""
    missing = sorted(set(soak.error_codes()) - soak.provoked)
    soak.bench.dut._log.info("error codes left to the closing phase: %s", missing)
    for code in missing:
        if not await provoke(soak, code):
            await prepare(soak, code)
            await provoke(soak, code)


# ----------------------------------------------------------------------------
# Soak
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_soak(dut):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    soak = Soak(bench, build, seed)
    dut._log.info("seed %d, %d slots, pools %s", seed, build.slots,
                  {pool: base for pool, base in soak.regions.items()})

    await set_registers(soak)
    await setup_pools(soak)
    # A full-size run is cut to four rounds to stay within its time budget
    rounds = 4 if build.bkt_w >= 12 else ROUNDS
    for round_number in range(rounds):
        if round_number == min(RESET_ROUND, rounds - 2):
            await reset_in_traffic(soak)
        await inject(soak)
        await traffic(soak, LOOKUPS_PER_ROUND)
        await age(soak, round_number)
        await checkpoint(soak)
        await compare_snapshot(soak)
        await set_registers(soak)
        dut._log.info("round %d done at cycle %d: %s, %d lookups checked", round_number, bench.cycle,
                      soak.seen, bench.scoreboard.lookups_checked)

    # Codes are closed after the rounds to keep the random sequence of every seed
    await close_codes(soak)

    # Every refusal the build can give was provoked and matched
    missing = sorted(set(soak.error_codes()) - soak.provoked)
    counters = {name: bench.model.gcnt[index] for index, name in enumerate(F.GCNT_NAMES)}
    dut._log.info("model counters at the end: %s", counters)
    if soak.flowlet_pool is not None:
        dut._log.info("flowlet pool %d: %s", soak.flowlet_pool, soak.flowlet_tally)
    dut._log.info("limited pools %s: %s", sorted(soak.limited), soak.limit_tally)
    dut._log.info("other kinds and keys: %s", soak.ecn_tally)
    await bench.finish()
    assert all(soak.ecn_tally.values()), f"ECN records, dropped kinds or key switches missing: {soak.ecn_tally}"
    assert not missing, f"error codes never provoked: {missing}"
    assert not build.has_ftab or soak.limit_tally["LIMIT"], "no lookup of the run was decided LIMIT"
    assert soak.flowlet_pool is None or all(soak.flowlet_tally.values()), \
        f"the flowlet pool was never both kept and moved: {soak.flowlet_tally}"

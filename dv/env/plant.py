# ============================================================================
# plant.py : backend queues that close the balance loop
# ============================================================================

import heapq
import random
from collections import deque

from cocotbext.axi import AxiStreamFrame

from model import fields as F
from model.hashes import pack_lookup
from model.stl_model import BANK_ORDERS

BANKS = 8


class Plant:
    """Backend queues in bytes, drained at fixed rates, with late depth reports."""

    def __init__(self, rates, job, delay, period, warmup):
        self.rates = list(rates)
        self.members = len(self.rates)
        self.depth = [0.0] * self.members
        self.job = job
        self.delay = delay
        self.period = period
        self.stride = period // self.members
        self.warmup = warmup
        self.clock = 0
        self.reports = deque()

        # Depth statistics
        self.samples = 0
        self.sum_max = 0.0
        self.sum_mean = 0.0
        self.sum_max_time = 0.0
        self.sum_mean_time = 0.0

        # New flows per record interval
        self.window = [0] * self.members
        self.windows = 0
        self.top_share = 0.0

    def arrive(self, index, size=None, new=True):
        self.depth[index] += self.job if size is None else size
        if new and self.clock >= self.warmup:
            self.window[index] += 1

    def step(self):
        """Advance one clock and return the (member, depth) reports due now."""
        clock = self.clock
        self.clock += 1

        # Drain
        for index, rate in enumerate(self.rates):
            self.depth[index] = max(0.0, self.depth[index] - rate)

        # Sample one member per stride, deliver after the delay
        if clock % self.stride == 0:
            index = (clock // self.stride) % self.members
            self.reports.append((clock + self.delay, index, int(self.depth[index])))
        due = []
        while self.reports and self.reports[0][0] <= clock:
            _, index, depth = self.reports.popleft()
            due.append((index, depth))

        if clock < self.warmup:
            return due

        # Statistics
        times = [depth / rate for depth, rate in zip(self.depth, self.rates)]
        self.samples += 1
        self.sum_max += max(self.depth)
        self.sum_mean += sum(self.depth) / self.members
        self.sum_max_time += max(times)
        self.sum_mean_time += sum(times) / self.members
        if (clock + 1) % self.stride == 0:
            flows = sum(self.window)
            if flows:
                self.top_share += max(self.window) / flows
                self.windows += 1
            self.window = [0] * self.members
        return due

    @property
    def ratio(self):
        return self.sum_max / self.sum_mean if self.sum_mean else float("inf")

    @property
    def ratio_time(self):
        return self.sum_max_time / self.sum_mean_time if self.sum_mean_time else float("inf")

    @property
    def herd(self):
        return self.top_share / self.windows if self.windows else 0.0

    @property
    def mean_depth(self):
        return self.sum_mean / self.samples if self.samples else 0.0


# ----------------------------------------------------------------------------
# Connection to the testbench
# ----------------------------------------------------------------------------

def connect(bench, plant, slots, sources):
    """Feed the plant with the decisions of the slots and send its reports."""
    index = {slot: number for number, slot in enumerate(slots)}
    outcomes = bench.scoreboard.outcomes
    seen = len(outcomes)

    def on_cycle(cycle):
        nonlocal seen
        while seen < len(outcomes):
            decision = outcomes[seen][2]
            seen += 1
            if decision.status in (F.P2C, F.ROOT, F.FALLBACK) and decision.member in index:
                plant.arrive(index[decision.member])
        for number, depth in plant.step():
            bench.send_telemetry(sources[number], depth)

    bench.monitor.on_cycle.append(on_cycle)
    return on_cycle


def connect_connections(bench, plant, slots, sources, traffic, observe=None):
    """Feed the plant with the packets of connections as the block places them.

    observe, when given, is called with the acceptance cycle and the decision
    of every packet that reached the plant.
    """
    index = {slot: number for number, slot in enumerate(slots)}
    outcomes = bench.scoreboard.outcomes
    seen = len(outcomes)
    state = {"matched": 0, "member": {}, "problems": []}

    def on_cycle(cycle):
        nonlocal seen
        while seen < len(outcomes):
            accepted, lookup, decision = outcomes[seen]
            seen += 1
            position = state["matched"]
            if position >= len(traffic.packets):
                state["problems"].append(f"decision {decision} after the last packet of the run")
                continue
            state["matched"] += 1
            connection, size, new = traffic.packets[position]
            close = position in traffic.closes
            if lookup != traffic.lookup(connection, new, close):
                state["problems"].append(f"packet {position} was accepted out of order")
            if decision.member not in index or decision.status not in (F.HIT, F.P2C, F.ROOT, F.FALLBACK):
                state["problems"].append(f"packet {position} of connection {connection}: {decision}")
                continue
            placed = state["member"].get(connection)
            if decision.status == F.HIT and placed != decision.member:
                state["problems"].append(f"packet {position} hit member {decision.member}, "
                                         f"connection {connection} was placed on {placed}")
            if close and not decision.delete:
                state["problems"].append(f"RST packet {position} of connection {connection} deleted nothing")
            state["member"][connection] = decision.member
            if close:
                del state["member"][connection]
            plant.arrive(index[decision.member], size, new)
            if observe is not None:
                observe(accepted, decision)
        for number, depth in plant.step():
            bench.send_telemetry(sources[number], depth)

    bench.monitor.on_cycle.append(on_cycle)
    return on_cycle, state


# ----------------------------------------------------------------------------
# Records of every kind
# ----------------------------------------------------------------------------

ALL_MARKED = 0xFFFF


def mark_rate(marked, joined):
    """Marks per 65,536 packets, 0xFFFF when all were marked and 0 when none joined."""
    return min(ALL_MARKED, marked * 65536 // joined) if joined else 0


class Records:
    """Sends records of every kind, numbered per source and kind.

    Depth records go through the bench, which numbers them itself. The other
    kinds start from their own base, by default spread over the sources, so
    the numbers of two kinds of one source are unrelated, as when a server
    and the switch in front of it both report.
    """

    def __init__(self, bench, first=0x8000, spread=97):
        self.bench = bench
        self.first = first
        self.spread = spread
        self.last = {}
        self.sent = [0] * 4

    def send(self, source, value, kind=F.KIND_ECN, seq=None):
        self.sent[kind & 3] += 1
        if kind == F.KIND_DEPTH:
            self.bench.send_telemetry(source, value, seq)
            return self.bench.tel_seq[source]
        if seq is None:
            seq = self.last.get((source, kind), self.first + self.spread * source) + 1
        seq &= 0xFFFF
        self.last[(source, kind)] = seq
        record = F.pack_telemetry(source, seq, value, kind)
        self.bench.tel.send_nowait(AxiStreamFrame(record.to_bytes(8, "little")))
        return seq


def dropped_kinds(bench, since=0):
    """Records of kinds 2 and 3 that the port took from the given cycle on."""
    return sum(1 for cycle, record in bench.monitor.tel_accepted if cycle >= since and (record >> 12) & 3 >= 2)


# ----------------------------------------------------------------------------
# Members behind shared links
# ----------------------------------------------------------------------------

class LinkPlant(Plant):
    """Backend queues behind shared links, with late depth and ECN reports.

    A flow first joins its member's link as one packet. A link with a rate
    forwards up to that many bytes per clock, in arrival order, into the
    member queues, and marks a flow that finds its queue above the
    threshold. A link without a rate forwards every byte in the clock it
    arrives and marks nothing. Each member reports the marked share of the
    flows that joined its link since its previous ECN report, half a report
    stride after its depth.
    """

    def __init__(self, rates, links, link_rates, threshold, job, delay, period, warmup):
        super().__init__(rates, job, delay, period, warmup)
        self.links = list(links)
        self.link_rates = list(link_rates)
        self.threshold = threshold
        count = len(self.link_rates)
        self.queue = [deque() for _ in range(count)]
        self.link_depth = [0.0] * count

        # Marks, counted from reset and differenced at each report
        self.joined = [0] * count
        self.marked = [0] * count
        self.marked_since = [(0, 0)] * self.members

        # Delay statistics and new flows per link
        self.sum_worst_delay = 0.0
        self.link_flows = [0] * count

    def arrive(self, index, size=None, new=True):
        size = self.job if size is None else size
        link = self.links[index]
        if self.link_rates[link] is not None:
            self.joined[link] += 1
            self.marked[link] += self.link_depth[link] > self.threshold
        self.queue[link].append([index, size])
        self.link_depth[link] += size
        if new and self.clock >= self.warmup:
            self.window[index] += 1
            self.link_flows[link] += 1

    def ecn_rate(self, index):
        link = self.links[index]
        joined, marked = self.marked_since[index]
        self.marked_since[index] = (self.joined[link], self.marked[link])
        return mark_rate(self.marked[link] - marked, self.joined[link] - joined)

    def step(self):
        """Advance one clock and return the (member, value, kind) reports due now."""
        clock = self.clock
        self.clock += 1

        # Links forward in arrival order, then members drain
        for link, queue in enumerate(self.queue):
            budget = self.link_rates[link]
            while queue and (budget is None or budget > 0):
                head = queue[0]
                moved = head[1] if budget is None else min(budget, head[1])
                head[1] -= moved
                if budget is not None:
                    budget -= moved
                self.depth[head[0]] += moved
                self.link_depth[link] = max(0.0, self.link_depth[link] - moved)
                if head[1] <= 0:
                    queue.popleft()
        for index, rate in enumerate(self.rates):
            self.depth[index] = max(0.0, self.depth[index] - rate)

        # Depth samples open each stride and ECN samples fall half a stride later
        phase = clock % self.stride
        index = (clock // self.stride) % self.members
        if phase == 0:
            self.reports.append((clock + self.delay, index, int(self.depth[index]), F.KIND_DEPTH))
        elif phase == self.stride // 2:
            self.reports.append((clock + self.delay, index, self.ecn_rate(index), F.KIND_ECN))
        due = []
        while self.reports and self.reports[0][0] <= clock:
            _, index, value, kind = self.reports.popleft()
            due.append((index, value, kind))

        if clock < self.warmup:
            return due

        # Statistics
        delays = []
        times = []
        for link, depth, rate in zip(self.links, self.depth, self.rates):
            times.append(depth / rate)
            link_rate = self.link_rates[link]
            delays.append(times[-1] + (self.link_depth[link] / link_rate if link_rate else 0.0))
        self.samples += 1
        self.sum_max += max(self.depth)
        self.sum_mean += sum(self.depth) / self.members
        self.sum_max_time += max(times)
        self.sum_mean_time += sum(times) / self.members
        self.sum_worst_delay += max(delays)
        if (clock + 1) % self.stride == 0:
            flows = sum(self.window)
            if flows:
                self.top_share += max(self.window) / flows
                self.windows += 1
            self.window = [0] * self.members
        return due

    @property
    def worst_delay(self):
        return self.sum_worst_delay / self.samples if self.samples else float("inf")

    @property
    def marks(self):
        return sum(self.marked)

    def link_share(self, link):
        flows = sum(self.link_flows)
        return self.link_flows[link] / flows if flows else 0.0


def connect_links(bench, plant, slots, sources, records):
    """Feed a link plant with the decisions of the slots and send both kinds of its reports."""
    index = {slot: number for number, slot in enumerate(slots)}
    outcomes = bench.scoreboard.outcomes
    seen = len(outcomes)

    def on_cycle(cycle):
        nonlocal seen
        while seen < len(outcomes):
            decision = outcomes[seen][2]
            seen += 1
            if decision.status in (F.P2C, F.ROOT, F.FALLBACK) and decision.member in index:
                plant.arrive(index[decision.member])
        for number, value, kind in plant.step():
            records.send(sources[number], value, kind)

    bench.monitor.on_cycle.append(on_cycle)
    return on_cycle


# ----------------------------------------------------------------------------
# Connection traffic
# ----------------------------------------------------------------------------

SYN_BYTES = 72
MIN_FRAME = 72
MAX_FRAME = 1518


class Traffic:
    """Packets of connections, one per clock, with one new connection in each group.

    With close set, a connection that ends sends a RST packet in the next
    clock that opens no connection, and every connection still open at the
    end of the run sends one after the last clock.
    """

    def __init__(self, pool, clocks, lifetime, group, seed, close=False):
        self.pool = pool
        self.packets = []
        self.closes = set()
        rng = random.Random(seed)
        live = []
        place = {}
        ends = []
        closing = deque()
        count = 0

        for start in range(0, clocks, group):
            # The first connection opens at clock 0 so that no packet lacks one
            new_at = start + rng.randrange(group) if start else 0
            for clock in range(start, min(start + group, clocks)):
                while ends and ends[0][0] <= clock:
                    _, number = heapq.heappop(ends)
                    last = live.pop()
                    if last != number:
                        live[place[number]] = last
                        place[last] = place[number]
                    del place[number]
                    if close:
                        closing.append(number)

                if clock == new_at:
                    number = count
                    count += 1
                    heapq.heappush(ends, (clock + rng.expovariate(1.0 / lifetime), number))
                    place[number] = len(live)
                    live.append(number)
                    self.packets.append((number, SYN_BYTES, True))
                    continue
                if closing:
                    self.closes.add(len(self.packets))
                    self.packets.append((closing.popleft(), MIN_FRAME, False))
                    continue

                # A packet after every connection ended goes to the newest one
                number = rng.choice(live) if live else count - 1
                if rng.random() < 0.5:
                    size = MIN_FRAME
                else:
                    size = rng.randint(MIN_FRAME, MAX_FRAME)
                self.packets.append((number, size, False))

        if close:
            for number in list(closing) + sorted(live):
                self.closes.add(len(self.packets))
                self.packets.append((number, MIN_FRAME, False))
        self.connections = count

    def lookup(self, connection, new, close=False):
        flags = F.SYN if new else F.RST if close else 0
        return pack_lookup(self.pool, 0x0C000000 << 32 | self.pool << 24 | connection, 0x0A000007,
                           10000 + (connection & 0x7FFF), 443, 6, flags)

    def lookups(self):
        return [self.lookup(connection, new, position in self.closes)
                for position, (connection, _, new) in enumerate(self.packets)]

    @property
    def offered(self):
        return sum(size for _, size, _ in self.packets) / len(self.packets)

    @property
    def connection_bytes(self):
        return sum(size for _, size, _ in self.packets) / self.connections


# ----------------------------------------------------------------------------
# References outside the block
# ----------------------------------------------------------------------------

def exact_choice(plant, weights, rng):
    """Candidates come from two banks in a row of the bank order table, as in the block."""
    per_bank = plant.members // BANKS
    order = BANK_ORDERS[rng.randrange(len(BANK_ORDERS))]
    best = None
    for bank in order[:2]:
        index = bank + BANKS * rng.randrange(per_bank)
        key = (plant.depth[index] / weights[index], index)
        if best is None or key < best:
            best = key
    return best[1]


def exact_p2c(plant, weights, clocks, seed):
    """Weighted P2C, d = 2, that sees every depth at once and has no pending count."""
    rng = random.Random(seed)
    for _ in range(clocks):
        plant.arrive(exact_choice(plant, weights, rng))
        plant.step()
    return plant


def replay(plant, traffic, choose):
    member = {}
    for connection, size, new in traffic.packets:
        if new:
            member[connection] = choose()
        plant.arrive(member[connection], size, new)
        plant.step()
    return plant


def exact_p2c_connections(plant, weights, traffic, seed):
    rng = random.Random(seed)
    return replay(plant, traffic, lambda: exact_choice(plant, weights, rng))


def random_connections(plant, traffic, seed):
    """Placement in proportion to service rate, with no knowledge of the queues."""
    rng = random.Random(seed)
    members = range(plant.members)
    return replay(plant, traffic, lambda: rng.choices(members, weights=plant.rates)[0])


# ----------------------------------------------------------------------------
# Fabric paths
# ----------------------------------------------------------------------------

class Fabric:
    """Paths that each queue packets in a FIFO server and then hold them for a fixed delay.

    A spine, when given as (paths, clocks per packet, threshold), is a FIFO
    server shared by those paths after their own servers, and the fixed delay
    of such a path is counted from the spine. The spine marks a packet that
    finds at least the threshold of packets in it, and each path reports the
    marked share of its packets that joined the spine since its previous ECN
    report, half a report period after its depth.
    """

    def __init__(self, delays, service, packet_bytes, period, delay, warmup, window, spine=None):
        self.delays = list(delays)
        self.paths = len(self.delays)
        self.service = service
        self.packet_bytes = packet_bytes
        self.stride = period // self.paths
        self.delay = delay
        self.warmup = warmup
        self.window = window
        self.clock = 0
        self.free = [0] * self.paths
        self.leaving = [deque() for _ in range(self.paths)]
        self.reports = deque()

        # Spine and its marks since each path's previous ECN report
        self.spine_paths, self.spine_service, self.spine_threshold = spine or ((), 0, 0)
        self.ecn_offset = period // 2
        self.joining = []
        self.joins = 0
        self.spine = deque()
        self.spine_free = 0
        self.joined = [0] * self.paths
        self.marked = [0] * self.paths
        self.marks = 0
        self.ecn_reports = deque()
        self.ecn_due = []

        # Delivery order per flow
        self.delivered = {}
        self.reorders = []
        self.packets = 0
        self.sojourn_low = float("inf")
        self.sojourn_high = 0

        # Path statistics
        self.sent = [0] * self.paths
        self.measured = [0] * self.paths
        self.windows = 0
        self.sum_busiest = 0.0
        self.sum_sent = 0.0
        self.samples = 0
        self.sum_deepest = 0.0
        self.sum_depth = 0.0
        self.sum_worst_wait = 0.0

    def send(self, path, flow, number):
        """Queue packet number of a flow on a path at the current clock."""
        start = max(self.clock, self.free[path])
        self.free[path] = start + self.service
        self.leaving[path].append(start + self.service)
        self.packets += 1
        if self.clock >= self.warmup:
            self.sent[path] += 1
            self.measured[path] += 1
        if path in self.spine_paths:
            heapq.heappush(self.joining, (start + self.service, self.joins, path, flow, number, self.clock))
            self.joins += 1
        else:
            self.deliver(path, flow, number, self.clock, start + self.service + self.delays[path])

    def deliver(self, path, flow, number, sent, arrival):
        sojourn = arrival - sent
        self.sojourn_low = min(self.sojourn_low, sojourn)
        self.sojourn_high = max(self.sojourn_high, sojourn)

        # Packets on one path stay in order, so only a change of path can overtake
        last = self.delivered.get(flow)
        if last is not None and arrival <= last[0]:
            self.reorders.append((flow, number, last[2], last[1], path, last[0], arrival))
        self.delivered[flow] = (arrival, path, number)

    def depth(self, path):
        return len(self.leaving[path])

    def join_spine(self, clock):
        """Packets that left their servers by this clock join the spine in that order."""
        while self.joining and self.joining[0][0] <= clock:
            leave, _, path, flow, number, sent = heapq.heappop(self.joining)
            while self.spine and self.spine[0] <= leave:
                self.spine.popleft()
            marked = len(self.spine) >= self.spine_threshold
            self.joined[path] += 1
            self.marked[path] += marked
            self.marks += marked
            self.spine_free = max(leave, self.spine_free) + self.spine_service
            self.spine.append(self.spine_free)
            self.deliver(path, flow, number, sent, self.spine_free + self.delays[path])

    def step(self):
        """Advance one clock and return the (path, depth in bytes) reports due now."""
        clock = self.clock
        self.clock += 1

        # Server departures
        for queue in self.leaving:
            while queue and queue[0] <= clock:
                queue.popleft()
        self.join_spine(clock)

        # Sample one path per stride, deliver after the delay
        if clock % self.stride == 0:
            path = (clock // self.stride) % self.paths
            self.reports.append((clock + self.delay, path, self.depth(path) * self.packet_bytes))
        due = []
        while self.reports and self.reports[0][0] <= clock:
            _, path, depth = self.reports.popleft()
            due.append((path, depth))

        # ECN samples follow each depth sample after half a report period
        if self.spine_paths:
            late = clock - self.ecn_offset
            if late >= 0 and late % self.stride == 0:
                path = (late // self.stride) % self.paths
                self.ecn_reports.append((clock + self.delay, path, mark_rate(self.marked[path], self.joined[path])))
                self.marked[path] = 0
                self.joined[path] = 0
            self.ecn_due = []
            while self.ecn_reports and self.ecn_reports[0][0] <= clock:
                _, path, rate = self.ecn_reports.popleft()
                self.ecn_due.append((path, rate))

        if clock < self.warmup:
            return due

        # Statistics
        depths = [self.depth(path) for path in range(self.paths)]
        waits = [max(0, self.free[path] - clock) for path in range(self.paths)]
        for path in self.spine_paths:
            waits[path] += max(0, self.spine_free - clock)
        self.samples += 1
        self.sum_deepest += max(depths)
        self.sum_depth += sum(depths) / self.paths
        self.sum_worst_wait += max(waits)
        if (clock + 1 - self.warmup) % self.window == 0:
            self.windows += 1
            self.sum_busiest += max(self.sent)
            self.sum_sent += sum(self.sent) / self.paths
            self.sent = [0] * self.paths
        return due

    @property
    def busiest(self):
        return self.sum_busiest / self.sum_sent if self.sum_sent else float("inf")

    @property
    def deepest(self):
        return self.sum_deepest / self.sum_depth if self.sum_depth else float("inf")

    @property
    def mean_depth(self):
        return self.sum_depth / self.samples if self.samples else 0.0

    @property
    def worst_wait(self):
        return self.sum_worst_wait / self.samples if self.samples else 0.0

    def share(self, paths):
        """Share of the measured packets sent on the given paths."""
        total = sum(self.measured)
        return sum(self.measured[path] for path in paths) / total if total else 0.0

    @property
    def spread(self):
        """Largest difference in path delay, queueing included, seen by any two packets."""
        return self.sojourn_high - self.sojourn_low if self.packets else 0


class Bursts:
    """Long flows that send bursts of evenly spaced packets between idle gaps.

    Each flow has its own shape, a (burst, spacing) pair of packets per burst
    and clocks between them, and every flow draws its idle gaps from one range.
    """

    def __init__(self, pool, shapes, idle, clocks, seed):
        self.pool = pool
        self.shapes = list(shapes)
        self.flows = len(self.shapes)
        rng = random.Random(seed)
        wanted = []
        for flow, (burst, spacing) in enumerate(self.shapes):
            start = rng.randrange(spacing * burst + idle[1])
            while start < clocks:
                wanted += [(start + spacing * number, flow) for number in range(burst)]
                start += spacing * (burst - 1) + rng.randint(*idle)
        wanted.sort()

        # The port takes one lookup a clock, so packets that want one clock go out in turn
        self.packets = []
        last = -1
        for clock, flow in wanted:
            clock = max(clock, last + 1)
            if clock >= clocks:
                break
            self.packets.append((clock, flow))
            last = clock

        # Shortest idle time between bursts as sent
        previous = {}
        self.shortest_idle = None
        for clock, flow in self.packets:
            spacing = self.shapes[flow][1]
            if flow in previous and clock - previous[flow] > spacing * 4:
                idle_time = clock - previous[flow]
                if self.shortest_idle is None or idle_time < self.shortest_idle:
                    self.shortest_idle = idle_time
            previous[flow] = clock

    def share(self, flows):
        """Fraction of the packets sent by the given flows."""
        flows = set(flows)
        return sum(1 for _, flow in self.packets if flow in flows) / len(self.packets)

    def lookup(self, flow):
        return pack_lookup(self.pool, 0x0D000000 << 32 | self.pool << 24 | flow, 0x0A000009,
                           20000 + flow, 443, 6)

    def lookups(self):
        return [self.lookup(flow) for _, flow in self.packets]

    def pauses(self):
        """Pause pattern that sends each packet in its clock, counted from the first."""
        yield False
        previous = self.packets[0][0] - 1
        for clock, _ in self.packets:
            for _ in range(clock - previous - 1):
                yield True
            yield False
            previous = clock
        while True:
            yield False

    @property
    def load(self):
        return len(self.packets) / (self.packets[-1][0] + 1)


def connect_fabric(bench, fabric, slots, sources, traffic, records=None):
    """Send the packets of each decision down the path its member names.

    With records given, the ECN reports of a fabric with a spine are sent as well.
    """
    index = {slot: number for number, slot in enumerate(slots)}
    flow_of = {traffic.lookup(flow): flow for flow in range(traffic.flows)}
    outcomes = bench.scoreboard.outcomes
    seen = len(outcomes)
    state = {"matched": 0, "flowlets": 0, "moves": 0, "member": {}, "problems": []}

    def on_cycle(cycle):
        nonlocal seen
        while seen < len(outcomes):
            _, lookup, decision = outcomes[seen]
            seen += 1
            flow = flow_of.get(lookup)
            if flow is None:
                state["problems"].append(f"decision {decision} for a lookup of no flow")
                continue
            if decision.member not in index or decision.status not in (F.HIT, F.P2C, F.ROOT, F.FALLBACK):
                state["problems"].append(f"packet {state['matched']} of flow {flow}: {decision}")
                continue
            state["flowlets"] += decision.flowlet
            previous = state["member"].get(flow)
            if previous is not None and previous != decision.member:
                state["moves"] += 1
            state["member"][flow] = decision.member
            fabric.send(index[decision.member], flow, state["matched"])
            state["matched"] += 1
        for path, depth in fabric.step():
            bench.send_telemetry(sources[path], depth)
        if records is not None:
            for path, rate in fabric.ecn_due:
                records.send(sources[path], rate, F.KIND_ECN)

    bench.monitor.on_cycle.append(on_cycle)
    return on_cycle, state

# ============================================================================
# plant.py : backend queues that close the balance loop
# ============================================================================

import random
from collections import deque

from model import fields as F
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

    def arrive(self, index):
        self.depth[index] += self.job
        if self.clock >= self.warmup:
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


# ----------------------------------------------------------------------------
# Reference with exact depths
# ----------------------------------------------------------------------------

def exact_p2c(plant, weights, clocks, seed):
    """Weighted P2C, d = 2, that sees every depth at once and has no pending count.

    Candidates come from two banks in a row of the bank order table, as in the
    block, so only the knowledge of the queues differs.
    """
    rng = random.Random(seed)
    per_bank = plant.members // BANKS
    for _ in range(clocks):
        order = BANK_ORDERS[rng.randrange(len(BANK_ORDERS))]
        best = None
        for bank in order[:2]:
            index = bank + BANKS * rng.randrange(per_bank)
            key = (plant.depth[index] / weights[index], index)
            if best is None or key < best:
                best = key
        plant.arrive(best[1])
        plant.step()
    return plant

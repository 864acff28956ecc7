#!/usr/bin/env python3
"""Page-level model of the scheduler's round, stints, spills ahead and victim rule."""

import argparse
import random

CONTEXTS = 4
STINT_DEFAULT = 1536
QUANTUM_DEFAULT = 256


class Tenant:
    """One tenant's TREE job as the round sees it: its pages, their cost and its deficit."""

    def __init__(self, index, prefix, nodes, grp, weight=1):
        self.index = index
        self.weight = weight
        self.rows = nodes * grp
        self.pages = []
        for start in range(0, prefix, 16):
            self.pages.append(min(16, prefix - start))
        for start in range(0, nodes, 16):
            self.pages.append(min(16, nodes - start))

    def cost(self, tokens):
        return max(self.rows * ((tokens + 3) // 4), 16 * tokens)

    def array_cycles(self, tokens):
        return self.rows * ((tokens + 3) // 4)


class Timing:
    """Durations in cycles, drawn once per trial from the ranges the case allows."""

    def __init__(self, rng, latency):
        self.latency = latency
        self.arrival = [rng.randint(0, 3 * latency) for _ in range(16)]
        self.setup = rng.randint(2 * latency, 4 * latency + 1000)
        self.spill = rng.randint(900, 1300 + 2 * latency)
        self.fill = rng.randint(1600, 1800 + 4 * latency)
        self.finalize = rng.randint(300, 600 + 2 * latency)
        self.page_slack = rng.uniform(1.0, 1.25)


class Model:
    """Run every job to its end and count spills and fills.

    rule "round" takes a tenant's next visit by round order alone, and rule "deficit" skips the
    picks at which a tenant's deficit stays at or below zero. stint_unit "cost" counts a stint in
    charged cycles and "array" in array cycles.
    """

    def __init__(self, tenants, timing, quantum, stint, rule, stint_unit):
        self.tenants = {tenant.index: tenant for tenant in tenants}
        self.order = sorted(self.tenants)
        self.timing = timing
        self.quantum = quantum
        self.stint = stint
        self.rule = rule
        self.stint_unit = stint_unit
        self.spills = 0
        self.fills = 0

    def credit(self, index):
        return self.tenants[index].weight * self.quantum

    def picks_until_visit(self, index, deficit):
        """How many picks of the tenant until one of them issues a page."""
        if self.rule == "round":
            return 1
        picks = 1
        while deficit + picks * self.credit(index) <= 0:
            picks += 1
        return picks

    def distance(self, index, current, backlogged, deficit):
        """Visits from the current one until the tenant's next visit, by the rule in force."""
        if index == current:
            return 0
        ring = [tenant for tenant in self.order if tenant in backlogged]
        if index not in ring:
            return 10 ** 9
        position = ring.index(index)
        base = ring.index(current) if current in ring else 0
        offset = (position - base) % len(ring)
        if offset == 0:
            offset = len(ring)
        return offset + (self.picks_until_visit(index, deficit[index]) - 1) * len(ring)

    def run(self):
        timing = self.timing
        now = 0
        pages = {index: list(tenant.pages) for index, tenant in self.tenants.items()}
        deficit = {index: 0 for index in self.tenants}
        arrival = {index: timing.arrival[position] for position, index in enumerate(self.order)}
        resident = {}
        spilled = set()
        needs_stint = set()
        ready_at = {}
        retire_at = {index: 0 for index in self.tenants}
        last_page = {index: -1 for index in self.tenants}
        freeing = []
        waiting_new = []
        backlogged = set()
        spill_busy = 0
        loader_busy = 0
        current = None
        finished = set()

        def free_contexts():
            return CONTEXTS - len(resident) - len(freeing)

        for _ in range(200000):
            # Release contexts whose spill or finalize has ended
            for entry in list(freeing):
                if entry <= now:
                    freeing.remove(entry)

            # Admit arrivals
            for index in self.order:
                if index not in backlogged and index not in finished and arrival[index] <= now and index not in waiting_new:
                    waiting_new.append(index)

            # Give a new job a free context, else take over the context whose last page is oldest
            while waiting_new and loader_busy <= now:
                index = waiting_new[0]
                if free_contexts() > 0:
                    loader_busy = now + timing.setup
                elif spill_busy <= now:
                    victims = [tenant for tenant in resident if tenant != current and pages[tenant]
                               and ready_at[tenant] <= now]
                    if not victims:
                        break
                    victim = min(victims, key=lambda tenant: last_page[tenant])
                    start = max(now, retire_at[victim])
                    spill_busy = start + timing.spill
                    loader_busy = start + timing.setup
                    del resident[victim]
                    spilled.add(victim)
                    self.spills += 1
                else:
                    break
                waiting_new.pop(0)
                resident[index] = True
                ready_at[index] = loader_busy
                backlogged.add(index)
                if current is None:
                    current = index
                    deficit[index] += self.credit(index)

            # Spill ahead while tenants outnumber contexts and no context is free
            next_visit = self.next_tenant(current, backlogged, deficit)
            if (spill_busy <= now and len(backlogged) > CONTEXTS and free_contexts() == 0 and spilled | set(waiting_new)):
                candidates = [tenant for tenant in resident if tenant not in (current, next_visit) and pages[tenant]
                              and ready_at[tenant] <= now]
                if candidates:
                    victim = max(candidates, key=lambda tenant: self.distance(tenant, current, backlogged, deficit))
                    start = max(now, retire_at[victim])
                    spill_busy = start + timing.spill
                    freeing.append(spill_busy)
                    del resident[victim]
                    spilled.add(victim)
                    self.spills += 1

            # Fill the spilled tenant whose visit comes first into a free context
            if spilled and free_contexts() > 0 and loader_busy <= now and not waiting_new:
                target = min(spilled, key=lambda tenant: self.distance(tenant, current, backlogged, deficit))
                spilled.discard(target)
                loader_busy = now + timing.fill
                resident[target] = True
                ready_at[target] = loader_busy
                needs_stint.add(target)
                self.fills += 1

            if not backlogged and not waiting_new and len(finished) == len(self.tenants):
                break

            # Stream the current visit once its tenant is resident and ready
            if current is None or current not in resident or ready_at[current] > now:
                now += 16
                continue
            tenant = self.tenants[current]
            streamed = 0
            stint = current in needs_stint
            needs_stint.discard(current)
            while pages[current] and (deficit[current] > 0 or (stint and streamed < self.stint)):
                tokens = pages[current].pop(0)
                cost = tenant.cost(tokens)
                deficit[current] -= cost
                streamed += cost if self.stint_unit == "cost" else tenant.array_cycles(tokens)
                now += int(cost * timing.page_slack)
                last_page[current] = now
            retire_at[current] = now + timing.latency
            if not pages[current]:
                del resident[current]
                freeing.append(now + timing.latency + timing.finalize)
                backlogged.discard(current)
                finished.add(current)
            current = self.advance(current, backlogged, deficit)
        return self.spills, self.fills

    def next_tenant(self, current, backlogged, deficit):
        if current is None or not backlogged:
            return None
        ring = [tenant for tenant in self.order if tenant in backlogged]
        return min(ring, key=lambda tenant: self.distance(tenant, current, backlogged, deficit))

    def advance(self, current, backlogged, deficit):
        """Pick the next tenant, crediting every pick, and skip those still in debt."""
        ring = [tenant for tenant in self.order if tenant in backlogged]
        if not ring:
            return None
        position = 0
        for offset, tenant in enumerate(ring):
            if tenant > current:
                position = offset
                break
        for step in range(len(ring) * 1000):
            tenant = ring[(position + step) % len(ring)]
            deficit[tenant] += self.credit(tenant)
            if deficit[tenant] > 0:
                return tenant
        raise RuntimeError("no tenant reaches a positive deficit")


def bounds(tenants, latency, quantum=QUANTUM_DEFAULT, stint=STINT_DEFAULT, trials=40, seed=1):
    """Lowest and highest spill and fill counts over the rule variants and drawn timings."""
    rng = random.Random(seed)
    spills = []
    fills = []
    for rule in ("round", "deficit"):
        for unit in ("cost", "array"):
            for _ in range(trials):
                timing = Timing(rng, latency)
                model = Model(tenants, timing, quantum, stint, rule, unit)
                spill_count, fill_count = model.run()
                spills.append(spill_count)
                fills.append(fill_count)
    return (min(spills), max(spills)), (min(fills), max(fills))


def six_jobs():
    return [Tenant(index, 512, 16, 4) for index in range(3, 9)]


def ten_jobs():
    shapes = [(420, 16, 4), (377, 12, 5), (451, 16, 3), (300, 8, 8), (509, 16, 4), (333, 10, 6), (470, 16, 2),
              (402, 14, 4), (365, 16, 1), (488, 9, 7)]
    return [Tenant(index, *shape) for index, shape in enumerate(shapes)]


CASES = {
    "review_spill_six": (six_jobs, 250),
    "review_par_changed_spilled": (lambda: [Tenant(3, 1000, 16, 4)] + [Tenant(index, 512, 16, 4) for index in range(4, 9)],
                                   250),
    "spill_ten_tenants": (ten_jobs, 400),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--stint", type=int, default=STINT_DEFAULT)
    parser.add_argument("--quantum", type=int, default=QUANTUM_DEFAULT)
    args = parser.parse_args()
    for name, (jobs, latency) in CASES.items():
        (spill_low, spill_high), (fill_low, fill_high) = bounds(jobs(), latency, args.quantum, args.stint, args.trials)
        print(f"sched_model: {name}: spills {spill_low}..{spill_high} fills {fill_low}..{fill_high}")


if __name__ == "__main__":
    main()

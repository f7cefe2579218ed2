#!/usr/bin/env python3
"""Cycle model of the held-space rules at the level of rates.

The data mesh is a fixed delay of 3H + 6 cycles to the egress decision and the
acknowledgement mesh one of H + 4 cycles, so only the sink, the one-message ports
and the space rules limit a flow. Classes, credits and reordering are left out.
"""

import argparse
import collections
import random
import sys

STORE = 256
MAX_COST = 72


def cost(flits):
    return max(2, -(-flits // 4))


class Build:
    def __init__(self, side):
        self.side = side
        self.nodes = side * side
        self.share = (STORE - MAX_COST - 2) // (self.nodes - 1)
        self.own = 2
        self.pool = STORE - (self.nodes - 1) * self.share - self.own

    def hops(self, a, b):
        return abs(a % self.side - b % self.side) + abs(a // self.side - b // self.side)

    def share_at(self, s, d):
        return self.own if s == d else self.share


class Space:
    __slots__ = ("lease", "used", "asked")

    def __init__(self):
        self.lease = 0
        self.used = 0
        self.asked = False


class Admission:
    def __init__(self, node, model):
        self.node = node
        self.model = model
        self.space = collections.defaultdict(Space)
        self.frames = collections.deque()
        self.head = None
        self.busy_until = 0
        self.inbox = collections.deque()
        self.give = collections.Counter()
        self.ask = {}
        self.pointer = 0
        self.waits = 0
        self.requests = 0
        self.first_beat = None
        self.last_beat = None
        self.sent_flits = 0

    def free(self, d):
        sp = self.space[d]
        return self.model.build.share_at(self.node, d) + sp.lease - sp.used

    def give_back(self, d, keep=0):
        sp = self.space[d]
        r = min(sp.lease, self.free(d) - keep)
        if r > 0:
            sp.lease -= r
            self.give[d] += r

    def request(self, d, c):
        b = self.model.build
        sp = self.space[d]
        if self.free(d) + b.pool - sp.lease < c:
            return
        self.give_back(d)
        f = self.free(d)
        share = b.share_at(self.node, d)
        if self.model.rules.double:
            need = min(MAX_COST, b.pool - sp.lease, max(c - f, share + sp.lease, self.model.rules.floor))
        else:
            need = min(MAX_COST, b.pool - sp.lease, c - f)
        assert need > 0
        sp.asked = True
        self.ask[d] = need
        self.requests += 1

    def decide(self, now):
        if self.head is None:
            if not self.frames or now < self.busy_until:
                return
            d, n = self.frames.popleft()
            self.head = [d, n, False]
            if self.first_beat is None:
                self.first_beat = now
        d, n, counted = self.head
        c = cost(n)
        sp = self.space[d]
        if self.free(d) >= c:
            sp.used += c
            self.model.send(self.node, d, n, now)
            self.head = None
            self.busy_until = now + n
            self.sent_flits += n
            self.last_beat = now + n - 1
            if self.model.rules.ahead and not sp.asked and self.free(d) < c:
                self.request(d, c)
            return
        if not counted:
            self.head[2] = True
            self.waits += 1
        if not sp.asked:
            self.request(d, c)

    def take(self, now):
        if not self.inbox or self.inbox[0][0] >= now:
            return
        _, kind, d, pages, wanted = self.inbox.popleft()
        sp = self.space[d]
        rules = self.model.rules
        if kind == "ack":
            sp.used -= pages
            assert sp.used >= 0
            if wanted or (rules.give_while_asking and sp.asked):
                self.give_back(d)

        elif kind == "grant":
            assert sp.asked
            sp.lease += pages
            assert sp.lease <= self.model.build.pool
            sp.asked = False
        elif kind == "recall":
            self.give_back(d)

    def emit(self, now):
        pending = [d for d in self.give if self.give[d] > 0] + list(self.ask)
        if not pending:
            return
        nodes = self.model.build.nodes
        d = min(set(pending), key=lambda x: (x - self.pointer) % nodes)
        self.pointer = (d + 1) % nodes
        if self.give[d] > 0:
            self.model.to_egress(self.node, d, "return", self.give.pop(d), now)
        else:
            self.model.to_egress(self.node, d, "request", self.ask.pop(d), now)


class Egress:
    def __init__(self, node, model):
        self.node = node
        self.model = model
        b = model.build
        self.pool = b.pool
        self.lease = [0] * b.nodes
        self.pending = [0] * b.nodes
        self.recalled = [False] * b.nodes
        self.chosen = None
        self.last = b.nodes - 1
        self.inbox = collections.deque()
        self.arrivals = []
        self.store = collections.deque()
        self.reading = None
        self.acks = collections.deque()
        self.unit_out = None
        self.turn = 0
        self.delivered_flits = 0
        self.first_delivery = None
        self.last_delivery = None
        self.messages = collections.Counter()

    def fits(self):
        return self.pool >= self.pending[self.chosen]

    def take(self, now):
        if not self.inbox or self.inbox[0][0] >= now:
            return
        _, kind, s, pages = self.inbox.popleft()
        if kind == "return":
            self.pool += pages
            self.lease[s] -= pages
            assert self.lease[s] >= 0
        else:
            assert self.pending[s] == 0 and s != self.chosen
            self.pending[s] = pages

    def grant_unit(self):
        b = self.model.build
        if self.chosen is None:
            for k in range(1, b.nodes + 1):
                s = (self.last + k) % b.nodes
                if self.pending[s]:
                    self.chosen = s
                    self.recalled = [False] * b.nodes
                    break
        if self.chosen is None or self.unit_out is not None:
            return
        s = self.chosen
        if self.fits():
            need = self.pending[s]
            self.pool -= need
            self.lease[s] += need
            self.pending[s] = 0
            self.unit_out = ("grant", s, need)
            self.last = s
            self.chosen = None
            return
        if not self.model.rules.recall:
            return
        for o in range(b.nodes):
            if self.model.rules.ack_recalls and any(a[0] == o for a in self.acks):
                continue
            if o != s and self.lease[o] > 0 and not self.recalled[o]:
                self.recalled[o] = True
                self.unit_out = ("recall", o, 0)
                return

    def read(self, now):
        while self.arrivals and self.arrivals[0][0] <= now:
            _, s, n = self.arrivals.pop(0)
            self.store.append((now, s, n))
        if self.reading is None and self.store:
            start, s, n = self.store.popleft()
            self.reading = [s, n, start, 0]
        if self.reading is not None:
            s, n, start, done = self.reading
            if now >= start + done:
                self.reading[3] += 1
                self.delivered_flits += 1
                if self.first_delivery is None:
                    self.first_delivery = now
                self.last_delivery = now
                if done + 1 == n:
                    self.acks.append((s, cost(n)))
                    self.reading = None

    def emit(self, now):
        have_ack = bool(self.acks)
        have_unit = self.unit_out is not None
        if not have_ack and not have_unit:
            return
        if have_ack and have_unit:
            use_unit = self.turn == 1
            self.turn ^= 1
        else:
            use_unit = have_unit
        if use_unit:
            kind, s, pages = self.unit_out
            self.unit_out = None
            self.model.to_admission(self.node, s, kind, pages, False, now)
        else:
            s, pages = self.acks.popleft()
            wanted = self.chosen is not None and not self.fits()
            if wanted and self.model.rules.spare_chosen and s == self.chosen:
                wanted = False
            if wanted and self.model.rules.ack_recalls:
                self.recalled[s] = True
            self.model.to_admission(self.node, s, "ack", pages, wanted, now)
        self.messages[kind if use_unit else "ack"] += 1


class Rules:
    def __init__(self, variant=None):
        self.double = True
        self.ahead = True
        self.recall = True
        self.give_while_asking = False
        self.ack_recalls = False
        self.spare_chosen = False
        self.floor = 0
        if variant is None:
            return
        if variant == "earlier":
            self.give_while_asking = True
            self.double = False
            self.ahead = False
        elif variant == "no_ahead":
            self.ahead = False
        elif variant == "no_double":
            self.double = False
        elif variant == "no_recall":
            self.recall = False
        elif variant.startswith("floor"):
            self.floor = int(variant[5:])
        elif variant == "spare_chosen":
            self.spare_chosen = True
        elif variant == "ack_recalls":
            self.ack_recalls = True
        elif variant == "proposed":
            self.ack_recalls = True
            self.spare_chosen = True
        else:
            raise ValueError(f"unknown variant {variant}")


class Model:
    def __init__(self, side, rules):
        self.build = Build(side)
        self.rules = rules
        n = self.build.nodes
        self.admission = [Admission(i, self) for i in range(n)]
        self.egress = [Egress(i, self) for i in range(n)]
        self.in_flight = []

    def send(self, s, d, n, now):
        h = self.build.hops(s, d)
        arrivals = self.egress[d].arrivals
        arrivals.append((now + 3 * h + 6, s, n))
        arrivals.sort(key=lambda a: a[0])

    def to_egress(self, s, d, kind, pages, now):
        self.in_flight.append((now + self.build.hops(s, d) + 4, "e", d, (kind, s, pages)))

    def to_admission(self, d, s, kind, pages, wanted, now):
        self.in_flight.append((now + self.build.hops(s, d) + 4, "a", s, (kind, d, pages, wanted)))

    def deliver(self, now):
        keep = []
        for t, side, node, msg in self.in_flight:
            if t > now:
                keep.append((t, side, node, msg))
            elif side == "e":
                self.egress[node].inbox.append((t,) + msg)
            else:
                self.admission[node].inbox.append((t,) + msg)
        self.in_flight = keep

    def busy(self):
        return (self.in_flight
                or any(a.frames or a.head or a.inbox or a.give or a.ask for a in self.admission)
                or any(e.store or e.arrivals or e.reading or e.acks or e.unit_out or e.inbox
                       for e in self.egress))

    def run(self, limit):
        now = getattr(self, "now", 0)
        limit += now
        while now < limit:
            self.deliver(now)
            for a in self.admission:
                a.decide(now)
                a.take(now)
            for a in self.admission:
                a.emit(now)
            for e in self.egress:
                e.take(now)
                e.grant_unit()
                e.read(now)
                e.emit(now)
            now += 1
            if not self.busy():
                break
        self.now = now + 100
        return now


def rate(flits, first, last):
    return flits / (last - first + 1) if flits else 0.0


def frames_to(rng, count, dests, lengths):
    return [(rng.choice(dests), rng.choice(lengths)) for _ in range(count)]


def lone(args, side, src, dests, lengths, count):
    m = Model(side, Rules(args.variant))
    rng = random.Random(args.seed)
    m.admission[src].frames.extend(frames_to(rng, count, dests, lengths))
    m.run(args.limit)
    a = m.admission[src]
    return rate(a.sent_flits, a.first_beat, a.last_beat), a


def hot(args, side, sink, sources, lengths, count):
    m = Model(side, Rules(args.variant))
    rng = random.Random(args.seed)
    for s in sources:
        m.admission[s].frames.extend(frames_to(rng, count, [sink], lengths))
    end = m.run(args.limit)
    e = m.egress[sink]
    return rate(e.delivered_flits, e.first_delivery, e.last_delivery), e, m, end


def main():
    p = argparse.ArgumentParser()
    p.add_argument("case")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--count", type=int, default=3000)
    p.add_argument("--flits", default="1")
    p.add_argument("--src", type=int, default=5)
    p.add_argument("--dest", type=int, default=9)
    p.add_argument("--side", type=int, default=4)
    p.add_argument("--limit", type=int, default=2_000_000)
    p.add_argument("--variant", default=None)
    p.add_argument("--sources", default=None)
    p.add_argument("--at-least", type=float, default=None)
    args = p.parse_args()
    if "-" in args.flits:
        lo, hi = (int(x) for x in args.flits.split("-"))
        lengths = list(range(lo, hi + 1))
    else:
        lengths = [int(x) for x in args.flits.split(",")]

    if args.case == "flow":
        r, a = lone(args, args.side, args.src, [args.dest], lengths, args.count)
        print(f"flow {args.src}->{args.dest} rate {r:.3f} waits {a.waits} requests {a.requests}")
    elif args.case == "lone":
        n = args.side * args.side
        dests = [d for d in range(n) if d != args.src]
        r, a = lone(args, args.side, args.src, dests, lengths, args.count)
        print(f"lone {args.src} rate {r:.3f} waits {a.waits} requests {a.requests}")
    elif args.case == "phases":
        m = Model(args.side, Rules(args.variant))
        rng = random.Random(args.seed)
        n = args.side * args.side
        dests = [d for d in range(n) if d != args.src]
        a = m.admission[args.src]
        r = 1.0
        for size in lengths:
            a.first_beat = None
            a.sent_flits = 0
            waits = a.waits
            a.frames.extend(frames_to(rng, args.count // size if args.count else 1200 // size, dests, [size]))
            m.run(args.limit)
            p = rate(a.sent_flits, a.first_beat, a.last_beat)
            r = min(r, p)
            print(f"phase {size}-flit from {args.src} rate {p:.3f} waits {a.waits - waits}")
    elif args.case == "hot":
        n = args.side * args.side
        sources = [s for s in range(n) if s != args.dest]
        if args.sources:
            sources = [int(x) for x in args.sources.split(",")]
        r, e, m, end = hot(args, args.side, args.dest, sources, lengths, args.count)
        print(f"hot {args.dest} sink rate {r:.3f} messages {dict(e.messages)} cycles {end}")
        for s in sources:
            a = m.admission[s]
            print(f"  source {s} rate {rate(a.sent_flits, a.first_beat, a.last_beat):.3f} requests {a.requests}")
    else:
        raise SystemExit(f"unknown case {args.case}")
    if args.at_least is not None and r < args.at_least:
        print(f"rate {r:.3f} below {args.at_least}")
        sys.exit(1)


if __name__ == "__main__":
    main()

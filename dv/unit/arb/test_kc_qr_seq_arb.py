from collections import Counter

import cocotb

from arb_model import CLIENTS, DEBT_MAX, QR_AGE_LIMIT, SLOTS, ArbModel
from test_kc_seq_arb import ALL, Bench, mask_of, pack, read


def lone_of(bound, clients):
    """Slots whose client holds no other bound slot."""
    held = Counter(clients[s] for s in range(SLOTS) if bound >> s & 1)
    return mask_of(s for s in range(SLOTS) if bound >> s & 1 and held[clients[s]] == 1)


class QrBench(Bench):
    def __init__(self, dut, seed=0):
        super().__init__(dut, seed)
        self.model = ArbModel(lone_first=True, oldest_in_client=True, age_limit=QR_AGE_LIMIT, charge_all=True)
        self.most_debt = 0
        self.lone = 0
        self.rank = list(range(SLOTS))

    def inputs(self):
        return self.clients, self.weights, self.lone, self.rank

    def drive(self, cand, clients=None, weights=None):
        super().drive(cand, clients, weights)
        self.dut.lone_i.value = self.lone
        ahead = [int(self.rank[a] < self.rank[b]) for a in range(SLOTS) for b in range(SLOTS)]
        self.dut.ahead_i.value = pack(ahead, 1)

    async def reset(self):
        self.dut.lone_i.value = 0
        self.dut.ahead_i.value = 0
        await super().reset()

    def compare(self, cand, expected, when):
        super().compare(cand, expected, when)

        # credit and debt registers against the model, before the cycle
        arb = self.dut.u_arb
        credit = read(arb.credit_q)
        debt = read(arb.g_charge_all.debt_q)
        seen_credit = [credit >> (4 * c) & 0xF for c in range(CLIENTS)]
        seen_debt = [debt >> (7 * c) & 0x7F for c in range(CLIENTS)]
        if seen_credit != self.model.credit or seen_debt != self.model.debt:
            raise AssertionError(
                f"cycle {self.cycle} {when}: credit {seen_credit} debt {seen_debt}, "
                f"model {self.model.credit} {self.model.debt}")

    async def step(self, cand, clients=None, weights=None, lone=None, rank=None):
        if lone is not None:
            self.lone = lone
        if rank is not None:
            self.rank = list(rank)
        grant = await super().step(cand, clients, weights)
        if grant.valid:
            self.cov["debt"] += grant.debt
            self.cov["reload_debt"] += grant.reload and any(self.model.debt)
        self.cov["debt_full"] += DEBT_MAX in self.model.debt
        self.most_debt = max(self.most_debt, *self.model.debt)
        grant.clients = list(self.clients)
        grant.rank = list(self.rank)
        return grant


def waits(bench, since=0):
    """Longest wait of each slot between raising a request and its grant, with held requests."""
    longest = Counter()
    start = {}
    for cycle, grant in bench.grants:
        if cycle < since:
            continue
        for s in range(SLOTS):
            if grant.request >> s & 1:
                start.setdefault(s, cycle)
        if grant.valid:
            longest[grant.slot] = max(longest[grant.slot], cycle - start.pop(grant.slot))
    return longest


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_lone_slot(dut):
    """A lone slot at weight 1 beside three saturating clients at 8:4:2 is served without waiting for its turn."""
    bench = QrBench(dut, 41)
    await bench.reset()
    clients = [0] * 3 + [1] * 2 + [2] * 2 + [3] + [0] * 8
    weights = [8, 4, 2, 1]
    busy = mask_of(range(7))

    # slot 7 asks again 19 cycles after each grant, below the rate of one slot
    lone_waits = []
    asked = None
    idle = 0
    for _ in range(3000):
        if asked is None and idle == 0:
            asked = bench.cycle
        cand = busy | (1 << 7 if asked is not None else 0)
        grant = await bench.step(cand, clients, weights, lone=lone_of(busy | 1 << 7, clients))
        if asked is not None and grant.slot == 7:
            lone_waits.append(bench.cycle - 1 - asked)
            asked = None
            idle = 19
        elif asked is None:
            idle -= 1

    # A lone request waits only behind aged grants. These come from the later slots of each
    # client, which the ring order leaves to the age rule while the first slot keeps asking.
    gaps = Counter(lone_waits)
    dut._log.info(f"waits of the lone slot: {dict(gaps)}")
    assert len(lone_waits) >= 140
    for cycle, grant in bench.grants:
        if grant.valid and grant.request >> 7 & 1:
            assert grant.slot == 7 or grant.aged, f"cycle {cycle}: lone slot 7 passed over for {grant}"

    # every grant is charged, so the three saturating clients keep 8:4:2 with their aged grants
    counts = Counter(clients[grant.slot] for cycle, grant in bench.grants if cycle >= 500 and grant.valid)
    heavy = counts[0] + counts[1] + counts[2]
    for client, weight in enumerate(weights[:3]):
        ratio = counts[client] / heavy / (weight / 14)
        dut._log.info(f"client {client}: {counts[client]} grants, {ratio:.3f} of its share among clients 0 to 2")
        assert 0.95 <= ratio <= 1.05, f"client {client} at {ratio:.3f} of its share"
    bench.report()
    bench.need("lone", "aged", "weighted", "reload", "debt")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_lone_rotation(dut):
    """Three lone slots that always ask take turns, and the slots of the fourth client are served by age."""
    bench = QrBench(dut, 43)
    await bench.reset()
    clients = [0] * 13 + [1, 2, 3]
    lone = lone_of(ALL, clients)
    assert lone == mask_of([13, 14, 15])
    for _ in range(1500):
        await bench.step(ALL, clients, [15, 1, 1, 1], lone=lone)

    lone_slots = [grant.slot for _, grant in bench.grants if grant.valid and grant.lone]
    assert all(b == {13: 14, 14: 15, 15: 13}[a] for a, b in zip(lone_slots, lone_slots[1:])), \
        f"lone order {lone_slots[:12]}"
    assert all(grant.aged or grant.lone for _, grant in bench.grants if grant.valid), \
        "a weighted grant while a lone slot asked"
    longest = waits(bench)
    dut._log.info(f"longest waits: {dict(sorted(longest.items()))}")
    assert max(longest.values()) <= QR_AGE_LIMIT + SLOTS - 1
    assert all(longest[s] >= QR_AGE_LIMIT for s in range(13))
    bench.report()
    bench.need("lone", "aged", "debt_full")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_ring_order(dut):
    """Within the chosen client the slot whose job bound first is served, as jobs bind and end."""
    bench = QrBench(dut, 47)
    await bench.reset()
    rng = bench.rng
    clients = [s % CLIENTS for s in range(SLOTS)]
    rank = list(range(SLOTS))
    rng.shuffle(rank)
    order = SLOTS
    request = 0
    for cycle in range(4000):
        # a job ends on a slot that does not ask and the next one binds there, last in the order
        if rng.random() < 0.05:
            free = [s for s in range(SLOTS) if not request >> s & 1]
            if free:
                slot = rng.choice(free)
                clients[slot] = rng.randrange(CLIENTS)
                rank[slot] = order
                order += 1
        request |= mask_of(s for s in range(SLOTS) if rng.random() < 0.15)
        grant = await bench.step(request, clients, [4, 2, 1, 1], lone=0, rank=rank)
        if grant.valid:
            request &= ~(1 << grant.slot)

    # every weighted grant names the earliest bound candidate of its client
    turns = Counter()
    for cycle, grant in bench.grants:
        if grant.valid and not grant.aged:
            client = grant.clients[grant.slot]
            own = [s for s in range(SLOTS) if grant.request >> s & 1 and grant.clients[s] == client]
            first = min(own, key=lambda s: grant.rank[s])
            assert grant.slot == first, f"cycle {cycle}: slot {grant.slot} of client {client}, {first} bound first"
            turns["several" if len(own) > 1 else "one"] += 1
            turns["not lowest"] += grant.slot != min(own)
    dut._log.info(f"weighted grants: {dict(turns)}")
    assert turns["several"] > 500 and turns["not lowest"] > 200
    bench.report()
    bench.need("aged", "weighted", "reload")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_qr_wait_bound(dut):
    """Every slot asks in every cycle with both rules on, which the age limit still bounds."""
    bench = QrBench(dut, 53)
    await bench.reset()
    rng = bench.rng
    layouts = [
        ([s // 4 for s in range(SLOTS)], [8, 4, 2, 1]),
        ([0] * 13 + [1, 2, 3], [15, 1, 1, 1]),
        ([0] * 15 + [3], [1, 1, 1, 15]),
        ([rng.randrange(CLIENTS) for _ in range(SLOTS)], [4, 2, 1, 1]),
    ]
    for clients, weights in layouts:
        first = bench.cycle
        rank = rng.sample(range(SLOTS), SLOTS)
        for _ in range(800):
            await bench.step(ALL, clients, weights, lone=lone_of(ALL, clients), rank=rank)
        longest = waits(bench, first)
        dut._log.info(f"clients {clients}: longest wait {max(longest.values())}")
        assert len(longest) == SLOTS, f"slots never served: {set(range(SLOTS)) - set(longest)}"
        assert max(longest.values()) <= QR_AGE_LIMIT + SLOTS - 1
    bench.report()
    bench.need("aged", "weighted", "lone", "age_queue")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_qr_random(dut):
    """Random binds, job ends, requests and weights, with resets in between."""
    bench = QrBench(dut, 59)
    await bench.reset()
    rng = bench.rng
    clients = [rng.randrange(CLIENTS) for _ in range(SLOTS)]
    weights = [rng.randrange(16) for _ in range(CLIENTS)]
    bound = mask_of(s for s in range(SLOTS) if rng.random() < 0.5)
    rank = rng.sample(range(SLOTS), SLOTS)
    order = SLOTS
    request = 0
    density = 0.1
    resets_at = set(rng.sample(range(200, 5900), 5))
    for cycle in range(6000):
        if cycle % 500 == 0:
            density = rng.choice([0.02, 0.1, 0.3, 0.6])
        if rng.random() < 0.01:
            weights = [rng.choice([0, 1, 15, rng.randrange(16)]) for _ in range(CLIENTS)]

        # job ends and binds on slots that do not ask
        for s in range(SLOTS):
            if request >> s & 1 or rng.random() > 0.01:
                continue
            if bound >> s & 1:
                bound &= ~(1 << s)
            else:
                bound |= 1 << s
                clients[s] = rng.randrange(CLIENTS)
                rank[s] = order
                order += 1
        request |= bound & mask_of(s for s in range(SLOTS) if rng.random() < density)

        # a job end reaches the lone flags a cycle late, so some are missing for a cycle
        lone = lone_of(bound, clients)
        if rng.random() < 0.05:
            lone &= rng.getrandbits(SLOTS)
        grant = await bench.step(request, clients, weights, lone=lone, rank=rank)
        if grant.valid:
            request &= ~(1 << grant.slot)
        if cycle in resets_at:
            await bench.reset_now(rng.randint(1, 4))
            request = 0
    bench.report()
    bench.need("aged", "weighted", "lone", "reload", "reset", "reset_visible", "debt", "reload_debt")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_qr_shares(dut):
    """Every slot asks in every cycle with uneven slot counts, and each client gets its weight's share."""
    bench = QrBench(dut, 61)
    await bench.reset()
    rng = bench.rng

    # no client is lone, and no client's aged grants reach its share
    cases = [
        ([8, 4, 2, 1], [5, 3, 6, 2]),
        ([8, 4, 2, 1], [7, 4, 3, 2]),
        ([1, 1, 1, 1], [2, 3, 4, 7]),
        ([1, 1, 1, 1], [6, 2, 5, 3]),
    ]
    for weights, held in cases:
        await bench.reset_now(2)
        clients = [c for c in range(CLIENTS) for _ in range(held[c])]
        rng.shuffle(clients)
        rank = rng.sample(range(SLOTS), SLOTS)
        first = bench.cycle
        bench.most_debt = 0
        for _ in range(6000):
            await bench.step(ALL, clients, weights, lone=0, rank=rank)

        # shares after the first age queue has drained
        window = [grant for cycle, grant in bench.grants if cycle >= first + 1000]
        assert all(grant.valid for grant in window)
        counts = Counter(clients[grant.slot] for grant in window)
        aged = Counter(clients[grant.slot] for grant in window if grant.aged)
        for client in range(CLIENTS):
            target = weights[client] / sum(weights)
            ratio = counts[client] / len(window) / target
            dut._log.info(f"weights {weights} slots {held} client {client}: {ratio:.3f} of its share, "
                          f"aged grants {aged[client] / len(window):.3f} against a share of {target:.3f}")
            assert 0.95 <= ratio <= 1.05, f"weights {weights} slots {held}: client {client} at {ratio:.3f}"
        dut._log.info(f"weights {weights} slots {held}: most debt {bench.most_debt}")
        assert bench.most_debt < DEBT_MAX
    bench.report()
    bench.need("aged", "weighted", "reload", "debt", "reload_debt")

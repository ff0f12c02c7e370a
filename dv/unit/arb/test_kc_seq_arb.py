import copy
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from arb_model import AGE_LIMIT, CLIENTS, SLOTS, ArbModel

ALL = (1 << SLOTS) - 1


def read(signal):
    value = signal.value
    if not value.is_resolvable:
        raise AssertionError(f"{signal._name} is not known: {value}")
    return int(value)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def mask_of(slots):
    return sum(1 << s for s in slots)


def effective(weights):
    return [max(w, 1) for w in weights]


class Bench:
    def __init__(self, dut, seed=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ArbModel()
        self.cycle = 0
        self.grants = []
        self.cov = Counter()
        self.clients = [s % CLIENTS for s in range(SLOTS)]
        self.weights = [1] * CLIENTS
        self.at_edge = False

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.cand_i.value = 0
        dut.client_i.value = 0
        dut.weight_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset()
        self.at_edge = True

    def inputs(self):
        """The model's inputs besides the requests."""
        return self.clients, self.weights

    def drive(self, cand, clients=None, weights=None):
        if clients is not None:
            self.clients = list(clients)
        if weights is not None:
            self.weights = list(weights)
        self.dut.cand_i.value = cand
        self.dut.client_i.value = pack(self.clients, 2)
        self.dut.weight_i.value = pack(self.weights, 4)

    def compare(self, cand, expected, when):
        valid = read(self.dut.grant_valid_o)
        slot = read(self.dut.grant_slot_o) if valid else None
        if valid != expected.valid or (valid and slot != expected.slot):
            raise AssertionError(
                f"cycle {self.cycle} {when}: cand {cand:04x} clients {self.clients} weights {self.weights}, "
                f"expected {expected}, seen {'slot ' + str(slot) if valid else 'no grant'}; "
                f"model before the cycle: {self.model.state()}")
        if valid and not cand >> slot & 1:
            raise AssertionError(f"cycle {self.cycle}: slot {slot} granted without a request")

    async def step(self, cand, clients=None, weights=None):
        """Drive one cycle after the falling edge, check the grant and advance the model at the rising edge."""
        # the cycle that releases reset is driven at the releasing edge
        if not self.at_edge:
            await FallingEdge(self.dut.clk_i)
        self.at_edge = False
        self.drive(cand, clients, weights)
        await Timer(1, unit="ns")
        self.compare(cand, self.model.decide(cand, *self.inputs()), "grant")
        grant = self.model.step(cand, *self.inputs())
        grant.request = cand
        if grant.valid:
            self.cov["aged" if grant.aged else "lone" if grant.lone else "weighted"] += 1
            self.cov["reload"] += grant.reload
            self.cov["zero_weight"] += grant.reload and 0 in self.weights
            saturated = sum(1 for s in range(SLOTS) if self.model.age[s] == self.model.age_limit)
            self.cov["age_queue"] += saturated >= 2
        self.grants.append((self.cycle, grant))
        self.cycle += 1
        return grant

    async def reset_now(self, cycles):
        """Assert reset between edges, hold it for some cycles and release it at a falling edge."""
        before = copy.deepcopy(self.model)
        self.model.reset()
        await Timer(2, unit="ns")
        self.dut.rst_ni.value = 0

        # requests whose grant differs between the old state and the reset state show an asynchronous reset
        cand = read(self.dut.cand_i)
        for _ in range(64):
            if before.decide(cand, *self.inputs()).slot != self.model.decide(cand, *self.inputs()).slot:
                self.cov["reset_visible"] += 1
                break
            cand = self.rng.getrandbits(SLOTS)
        self.drive(cand)
        await Timer(1, unit="ns")
        self.compare(cand, self.model.decide(cand, *self.inputs()), "just after the reset edge")
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            cand = self.rng.getrandbits(SLOTS)
            self.drive(cand)
            await Timer(1, unit="ns")
            self.compare(cand, self.model.decide(cand, *self.inputs()), "in reset")
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.at_edge = True
        self.cov["reset"] += 1

    def slots_granted(self, since=0):
        return [grant.slot for cycle, grant in self.grants if cycle >= since and grant.valid]

    def report(self):
        self.dut._log.info(f"{self.cycle} cycles, " + ", ".join(f"{k}={v}" for k, v in sorted(self.cov.items())))

    def need(self, *names):
        missing = [name for name in names if self.cov[name] == 0]
        assert not missing, f"not reached: {missing}"


def shares_of(slots, clients):
    counts = Counter(clients[s] for s in slots)
    return [counts[c] / len(slots) for c in range(CLIENTS)]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_weighted_shares(dut):
    """Weights 4:2:1:1 and 8:4:2:2 with every client saturating, per-round counts and long-run shares."""
    bench = Bench(dut)
    await bench.reset()

    cases = [
        ([4, 2, 1, 1], [0, 0, 0, 0, 1, 1, 2, 3] + [0] * 8, 0x00FF),
        ([8, 4, 2, 2], [0] * 8 + [1] * 4 + [2] * 2 + [3] * 2, ALL),
    ]
    for weights, clients, cand in cases:
        await bench.reset_now(2)
        first = bench.cycle
        for _ in range(2000):
            await bench.step(cand, clients, weights)
        slots = bench.slots_granted(first)
        assert len(slots) == 2000, "a cycle with requests had no grant"

        # every round grants each client exactly its weight
        length = sum(weights)
        for start in range(0, len(slots) - length + 1, length):
            counts = Counter(clients[s] for s in slots[start:start + length])
            assert [counts[c] for c in range(CLIENTS)] == weights, \
                f"weights {weights}: round at grant {start} gave {dict(counts)}"

        # each client's slots take turns
        for client in range(CLIENTS):
            own = [s for s in slots if clients[s] == client]
            mine = [s for s in range(SLOTS) if clients[s] == client and cand >> s & 1]
            assert all(b == mine[(mine.index(a) + 1) % len(mine)] for a, b in zip(own, own[1:])), \
                f"client {client} does not rotate over its slots {mine}"

        shares = shares_of(slots, clients)
        for client in range(CLIENTS):
            target = weights[client] / length
            dut._log.info(f"weights {weights} client {client}: share {shares[client]:.4f}, target {target:.4f}")
            assert abs(shares[client] - target) <= 0.02 * target + 1e-9, \
                f"client {client} share {shares[client]:.4f} against {target:.4f}"
    assert bench.cov["aged"] == 0, "an aged grant where every slot is served within its round"
    bench.report()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_weight_changes(dut):
    """Weights rewritten in the middle of rounds, including zero weights that count as one."""
    bench = Bench(dut, 5)
    await bench.reset()
    clients = [0, 1, 2, 3] + [bench.rng.randrange(CLIENTS) for _ in range(12)]
    cand = 0x000F
    phases = [[4, 2, 1, 1], [0, 0, 0, 0], [0, 3, 0, 2], [6, 0, 1, 0], [1, 7, 2, 5], [0, 0, 0, 9]]
    for weights in phases:
        first = bench.cycle
        for _ in range(bench.rng.randint(1, 5)):
            await bench.step(cand, clients)
        for _ in range(900):
            await bench.step(cand, clients, weights)

        # the first round after the change may still run on the old credit
        slots = bench.slots_granted(first)[sum(effective(weights)) + 40:]
        shares = shares_of(slots, clients)
        targets = [w / sum(effective(weights)) for w in effective(weights)]
        dut._log.info(f"weights {weights}: shares {[round(x, 3) for x in shares]}")
        for client in range(CLIENTS):
            assert abs(shares[client] - targets[client]) < 0.03, \
                f"weights {weights}: client {client} share {shares[client]:.3f} against {targets[client]:.3f}"

    # heavy weights with a weight change inside nearly every round, served partly by age
    for _ in range(1500):
        if bench.rng.random() < 0.05:
            bench.weights = [bench.rng.choice([0, 1, 15, bench.rng.randrange(16)]) for _ in range(CLIENTS)]
        await bench.step(0x0F0F, clients)
    bench.report()
    bench.need("zero_weight", "aged", "reload")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_round_robin_in_client(dut):
    """Slots of one client are taken in ascending order after the last weighted grant, with wrap-around."""
    bench = Bench(dut, 7)
    await bench.reset()

    # every slot on client 1: starts after slot 0 and waits 15 cycles, one short of the age limit
    clients = [1] * SLOTS
    for _ in range(160):
        await bench.step(ALL, clients, [3, 1, 2, 1])
    expected = [(k + 1) % SLOTS for k in range(160)]
    assert bench.slots_granted() == expected, f"order {bench.slots_granted()[:20]}"
    assert bench.cov["aged"] == 0

    # changing subsets of the slots of one client beside two others
    clients = [2 if s % 3 else bench.rng.choice([0, 3]) for s in range(SLOTS)]
    two = [s for s in range(SLOTS) if clients[s] == 2]
    held = 0
    for cycle in range(1500):
        if cycle % 7 == 0:
            held = mask_of(bench.rng.sample(two, bench.rng.randint(1, len(two))))
        others = mask_of(s for s in range(SLOTS) if clients[s] != 2 and bench.rng.random() < 0.5)
        await bench.step(held | others, clients, [2, 1, 6, 1])

    # check the rotation of client 2 against its requests
    turns = 0
    last = 0
    for cycle, grant in bench.grants[160:]:
        if grant.valid and not grant.aged and clients[grant.slot] == 2:
            ahead = [(last + k) % SLOTS for k in range(1, SLOTS + 1)]
            first = next(s for s in ahead if grant.request >> s & 1 and clients[s] == 2)
            assert grant.slot == first, f"cycle {cycle}: slot {grant.slot} taken, {first} is next after {last}"
            turns += 1
            last = grant.slot
    assert turns > 100
    bench.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_age_single_slot(dut):
    """A weight-1 client loses to three weight-15 clients and is served by age after exactly 16 waiting cycles."""
    bench = Bench(dut, 11)
    await bench.reset()
    clients = [0] * 5 + [1] * 5 + [2] * 5 + [3]
    cand = mask_of([0, 5, 10, 15])
    for _ in range(1200):
        await bench.step(cand, clients, [15, 15, 15, 1])

    # gaps between grants of slot 15
    times = [cycle for cycle, grant in bench.grants if grant.valid and grant.slot == 15]
    gaps = Counter(b - a for a, b in zip(times, times[1:]))
    dut._log.info(f"gaps between grants of slot 15: {dict(gaps)}")
    assert max(gaps) == AGE_LIMIT + 1, f"slot 15 waited {max(gaps) - 1} cycles"
    assert gaps[AGE_LIMIT + 1] >= 40

    # one weighted grant per round of 46 weighted grants, the rest by age
    aged = [grant for _, grant in bench.grants if grant.valid and grant.aged]
    assert aged and all(grant.slot == 15 for grant in aged)
    weighted = [grant.slot for _, grant in bench.grants if grant.valid and not grant.aged]
    for start in range(0, len(weighted) - 46 + 1, 46):
        counts = Counter(clients[s] for s in weighted[start:start + 46])
        assert [counts[c] for c in range(CLIENTS)] == [15, 15, 15, 1], f"weighted round {dict(counts)}"

    # a slot of the same client that comes and goes takes the weighted grant, the other waits
    second = bench.cycle
    for cycle in range(1200):
        extra = 1 << 14 if cycle % 23 < 12 else 0
        await bench.step(cand | extra, clients[:14] + [3, 3])
    times = [cycle for cycle, grant in bench.grants if cycle >= second and grant.valid and grant.slot == 15]
    assert max(b - a for a, b in zip(times, times[1:])) == AGE_LIMIT + 1
    bench.report()
    bench.need("aged", "reload")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_age_order(dut):
    """Slots that reach the age limit together are served in the order they started waiting."""
    bench = Bench(dut, 13)
    await bench.reset()
    clients = [0, 1, 2] + [3] * 13
    weights = [15, 15, 15, 1]
    heavy = mask_of([0, 1, 2])

    # a fixed start, where higher slots start first and two pairs start in the same cycle, then random raises
    schedule = {0: [13, 14], 1: [4], 2: [15, 3], 3: [9], 5: [12, 5]}
    request = 0
    starts = {}
    served = []
    for cycle in range(2500):
        raised = schedule.get(cycle, []) if cycle < 60 else \
            [s for s in range(3, SLOTS) if bench.rng.random() < 0.03]
        for slot in raised:
            if not request >> slot & 1:
                request |= 1 << slot
                starts[slot] = bench.cycle
        grant = await bench.step(heavy | request, clients, weights)
        if grant.valid and grant.slot >= 3:
            request &= ~(1 << grant.slot)
            served.append((bench.cycle - 1, grant.slot, starts.pop(grant.slot), grant.aged))
        if cycle == 59:
            early = [(start, slot) for _, slot, start, aged in served if aged]
            dut._log.info(f"aged grants of the fixed start (start, slot): {early}")
            assert len(early) >= 6

    # aged grants leave in the order of the first waiting cycle, lower slot first
    order = [(start, slot) for _, slot, start, aged in served if aged]
    assert order == sorted(order), "aged grants out of waiting order"
    bench.report()
    bench.need("aged", "age_queue")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_every_slot(dut):
    """Every slot requests in every cycle, which the age limit bounds."""
    bench = Bench(dut, 17)
    await bench.reset()
    layouts = [
        ([s // 4 for s in range(SLOTS)], [4, 2, 1, 1]),
        ([0] * SLOTS, [0, 5, 5, 5]),
        ([bench.rng.randrange(CLIENTS) for _ in range(SLOTS)], [15, 1, 9, 3]),
        ([3] + [0] * 15, [15, 15, 15, 1]),
    ]
    last = {s: -1 for s in range(SLOTS)}
    for clients, weights in layouts:
        first = bench.cycle
        for _ in range(600):
            await bench.step(ALL, clients, weights)
        slots = bench.slots_granted(first)
        assert len(slots) == 600
        for cycle, grant in bench.grants[-600:]:
            assert cycle - last[grant.slot] - 1 <= AGE_LIMIT + SLOTS - 1, \
                f"slot {grant.slot} waited {cycle - last[grant.slot] - 1} cycles"
            last[grant.slot] = cycle
    bench.report()
    bench.need("aged", "weighted", "age_queue")


async def random_traffic(bench, cycles, resets=0):
    rng = bench.rng
    resets_at = set(rng.sample(range(200, cycles - 50), resets))
    clients = [rng.randrange(CLIENTS) for _ in range(SLOTS)]
    weights = [rng.randrange(16) for _ in range(CLIENTS)]
    request = 0
    mode = "held"
    for cycle in range(cycles):
        if cycle % 400 == 0:
            mode = rng.choice(["held", "held", "noise", "dense"])
        if rng.random() < 0.01:
            weights = [rng.choice([0, 1, 15, rng.randrange(16)]) for _ in range(CLIENTS)]
        for s in range(SLOTS):
            if not request >> s & 1 and rng.random() < 0.02:
                clients[s] = rng.randrange(CLIENTS)
        if mode == "held":
            request |= mask_of(s for s in range(SLOTS) if rng.random() < 0.05)
            cand = request
        elif mode == "dense":
            request |= mask_of(s for s in range(SLOTS) if rng.random() < 0.3)
            cand = request
        else:
            cand = rng.getrandbits(SLOTS) & rng.getrandbits(SLOTS)
        grant = await bench.step(cand, clients, weights)
        if grant.valid:
            request &= ~(1 << grant.slot)
        if cycle in resets_at:
            await bench.reset_now(rng.randint(1, 4))
            request = 0


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_random_requests(dut):
    """Random requests, client maps and weights on fixed seeds."""
    for seed in (101, 202, 303):
        bench = Bench(dut, seed)
        if seed == 101:
            await bench.reset()
        else:
            await bench.reset_now(2)
        await random_traffic(bench, 2500)
        bench.report()
        bench.need("aged", "weighted", "reload", "zero_weight", "age_queue")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_midway(dut):
    """Reset asserted between clock edges while slots wait and credit is left."""
    bench = Bench(dut, 29)
    await bench.reset()
    await random_traffic(bench, 2500, resets=6)

    # a reset in the middle of an age queue
    clients = [0, 1, 2] + [3] * 13
    for _ in range(40):
        await bench.step(ALL, clients, [15, 15, 15, 1])
    assert any(bench.model.age[s] == AGE_LIMIT for s in range(SLOTS))
    await bench.reset_now(2)
    for _ in range(40):
        await bench.step(ALL, clients, [15, 15, 15, 1])
    bench.report()
    bench.need("reset", "reset_visible", "aged")

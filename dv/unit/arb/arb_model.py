"""Cycle model of the sequencer's weighted issue arbiter."""

SLOTS = 16
CLIENTS = 4
AGE_LIMIT = 16
QR_AGE_LIMIT = 64
DEBT_MAX = 127


class Grant:
    def __init__(self, slot=None, aged=False, reload=False, lone=False):
        self.valid = slot is not None
        self.slot = slot
        self.aged = aged
        self.reload = reload
        self.lone = lone
        self.debt = False

    def __repr__(self):
        if not self.valid:
            return "no grant"
        kind = "aged" if self.aged else "lone" if self.lone else \
            "weighted, new round" if self.reload else "weighted"
        return f"slot {self.slot} ({kind})"


class ArbModel:
    """lone_first, oldest_in_client, the longer age limit and charge_all are the rules of the QR engine.

    With charge_all every grant is charged to its client, and a charge that finds no credit is kept
    as debt, which the next reload pays from the weight.
    """

    def __init__(self, lone_first=False, oldest_in_client=False, age_limit=AGE_LIMIT, charge_all=False):
        self.lone_first = lone_first
        self.oldest_in_client = oldest_in_client
        self.age_limit = age_limit
        self.charge_all = charge_all
        self.reset()

    def reset(self):
        self.credit = [0] * CLIENTS
        self.debt = [0] * CLIENTS
        self.client_ptr = 0
        self.slot_ptr = [0] * CLIENTS
        self.lone_ptr = 0
        self.age = [0] * SLOTS
        self.start = [None] * SLOTS
        self.waited = [0] * SLOTS
        self.cycle = 0

    def state(self):
        waiting = {s: (self.age[s], self.start[s]) for s in range(SLOTS) if self.age[s]}
        return (f"credit {self.credit} debt {self.debt} client_ptr {self.client_ptr} slot_ptr {self.slot_ptr} "
                f"lone_ptr {self.lone_ptr} "
                f"waiting slot:(age, start) {waiting}")

    def decide(self, cand, clients, weights, lone=0, rank=None):
        """The grant of this cycle, from the state and the inputs, without updating the state.

        lone is a mask of the slots whose client holds no other slot, and rank[s] the position of
        slot s's job in the bind order of all slots, lower for an earlier bind.
        """
        slots = [s for s in range(SLOTS) if cand >> s & 1]
        if not slots:
            return Grant()

        waiting = [s for s in slots if self.age[s] > 0]
        if waiting:
            oldest = min(waiting, key=lambda s: (self.start[s], s))
            if self.age[oldest] >= self.age_limit:
                return Grant(oldest, aged=True)

        if self.lone_first:
            lone_slots = [s for s in slots if lone >> s & 1]
            if lone_slots:
                slot = next((self.lone_ptr + k) % SLOTS for k in range(1, SLOTS + 1)
                            if (self.lone_ptr + k) % SLOTS in lone_slots)
                return Grant(slot, lone=True)

        reload = self.new_round(slots, clients)
        wanting = {clients[s] for s in slots}
        pool = {c for c in wanting if self.credit[c] > 0}
        if reload:
            paid = {c for c in wanting if max(weights[c], 1) > self.debt[c]}
            pool = paid if self.charge_all and paid else wanting
        client = next((self.client_ptr + k) % CLIENTS for k in range(1, CLIENTS + 1)
                      if (self.client_ptr + k) % CLIENTS in pool)
        if self.oldest_in_client:
            slot = min((s for s in slots if clients[s] == client), key=lambda s: rank[s])
        else:
            slot = next((self.slot_ptr[client] + k) % SLOTS for k in range(1, SLOTS + 1)
                        if (self.slot_ptr[client] + k) % SLOTS in slots
                        and clients[(self.slot_ptr[client] + k) % SLOTS] == client)
        return Grant(slot, reload=reload)

    def new_round(self, slots, clients):
        """No requesting client has credit left."""
        return not any(self.credit[clients[s]] > 0 for s in slots)

    def charge(self, client, reload, weights):
        if reload:
            for c in range(CLIENTS):
                quota = max(weights[c], 1)
                self.credit[c] = max(quota - self.debt[c], 0)
                self.debt[c] = max(self.debt[c] - quota, 0)
        if self.credit[client] > 0:
            self.credit[client] -= 1
            return False
        self.debt[client] = min(self.debt[client] + 1, DEBT_MAX)
        return True

    def step(self, cand, clients, weights, lone=0, rank=None):
        """Decide, then move the state to the next cycle."""
        grant = self.decide(cand, clients, weights, lone, rank)
        if grant.valid and self.charge_all:
            slots = [s for s in range(SLOTS) if cand >> s & 1]
            grant.reload = self.new_round(slots, clients)
            grant.debt = self.charge(clients[grant.slot], grant.reload, weights)
        if grant.lone:
            self.lone_ptr = grant.slot
        elif grant.valid and not grant.aged:
            client = clients[grant.slot]
            if not self.charge_all:
                if grant.reload:
                    self.credit = [max(w, 1) for w in weights]
                self.credit[client] -= 1
            self.client_ptr = client
            self.slot_ptr[client] = grant.slot

        grant.waited = self.waited[grant.slot] if grant.valid else 0
        for s in range(SLOTS):
            if cand >> s & 1 and s != grant.slot:
                if self.age[s] == 0:
                    self.start[s] = self.cycle
                self.age[s] = min(self.age[s] + 1, self.age_limit)
                self.waited[s] += 1
            else:
                self.age[s] = 0
                self.start[s] = None
                self.waited[s] = 0
        self.cycle += 1
        return grant

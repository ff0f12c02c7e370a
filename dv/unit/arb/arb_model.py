"""Cycle model of the sequencer's weighted issue arbiter."""

SLOTS = 16
CLIENTS = 4
AGE_LIMIT = 16


class Grant:
    def __init__(self, slot=None, aged=False, reload=False, lone=False):
        self.valid = slot is not None
        self.slot = slot
        self.aged = aged
        self.reload = reload
        self.lone = lone

    def __repr__(self):
        if not self.valid:
            return "no grant"
        kind = "aged" if self.aged else "lone" if self.lone else \
            "weighted, new round" if self.reload else "weighted"
        return f"slot {self.slot} ({kind})"


class ArbModel:
    """lone_first and oldest_in_client select the rules of the QR engine, both off for kc_chol."""

    def __init__(self, lone_first=False, oldest_in_client=False):
        self.lone_first = lone_first
        self.oldest_in_client = oldest_in_client
        self.reset()

    def reset(self):
        self.credit = [0] * CLIENTS
        self.client_ptr = 0
        self.slot_ptr = [0] * CLIENTS
        self.lone_ptr = 0
        self.age = [0] * SLOTS
        self.start = [None] * SLOTS
        self.waited = [0] * SLOTS
        self.cycle = 0

    def state(self):
        waiting = {s: (self.age[s], self.start[s]) for s in range(SLOTS) if self.age[s]}
        return (f"credit {self.credit} client_ptr {self.client_ptr} slot_ptr {self.slot_ptr} "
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
            if self.age[oldest] >= AGE_LIMIT:
                return Grant(oldest, aged=True)

        if self.lone_first:
            lone_slots = [s for s in slots if lone >> s & 1]
            if lone_slots:
                slot = next((self.lone_ptr + k) % SLOTS for k in range(1, SLOTS + 1)
                            if (self.lone_ptr + k) % SLOTS in lone_slots)
                return Grant(slot, lone=True)

        wanting = {clients[s] for s in slots}
        pool = {c for c in wanting if self.credit[c] > 0}
        reload = not pool
        if reload:
            pool = wanting
        client = next((self.client_ptr + k) % CLIENTS for k in range(1, CLIENTS + 1)
                      if (self.client_ptr + k) % CLIENTS in pool)
        if self.oldest_in_client:
            slot = min((s for s in slots if clients[s] == client), key=lambda s: rank[s])
        else:
            slot = next((self.slot_ptr[client] + k) % SLOTS for k in range(1, SLOTS + 1)
                        if (self.slot_ptr[client] + k) % SLOTS in slots
                        and clients[(self.slot_ptr[client] + k) % SLOTS] == client)
        return Grant(slot, reload=reload)

    def step(self, cand, clients, weights, lone=0, rank=None):
        """Decide, then move the state to the next cycle."""
        grant = self.decide(cand, clients, weights, lone, rank)
        if grant.lone:
            self.lone_ptr = grant.slot
        elif grant.valid and not grant.aged:
            client = clients[grant.slot]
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
                self.age[s] = min(self.age[s] + 1, AGE_LIMIT)
                self.waited[s] += 1
            else:
                self.age[s] = 0
                self.start[s] = None
                self.waited[s] = 0
        self.cycle += 1
        return grant

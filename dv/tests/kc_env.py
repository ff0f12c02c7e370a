import logging
import os
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.queue import Queue
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, Lock, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi.axi_channels import (
    AxiARSink,
    AxiAWSink,
    AxiBSource,
    AxiBTransaction,
    AxiBus,
    AxiRSource,
    AxiRTransaction,
    AxiWSink,
)

import kc_model as km

CLOCK_NS = 3
LATENCY = 100
MEM_BASE = 0x4000_0000
MEM_SIZE = 0x4_0000
RING_AREA = 0x1000
JOB_STRIDE = 0x400
L_OFFSET = 0x200
MAX_READS = 16
MAX_WRITES = 128
BEAT = 32

# dot units of the simulated block, set by the make target with the top parameter
DOT_UNITS = int(os.environ.get("KC_DOT_UNITS", km.DOT_UNITS))
if DOT_UNITS not in km.DOT_UNIT_COUNTS:
    raise ValueError(f"KC_DOT_UNITS {DOT_UNITS}, the block is built with {km.DOT_UNIT_COUNTS}")

# a column takes up to eight passes at one unit, so waits grow by that factor
# and stay exactly as they were at eight units
PASSES = km.DOT_UNITS // DOT_UNITS


def stretched(cycles):
    return cycles * PASSES


def cycle_now():
    return int(get_sim_time("ps")) // (CLOCK_NS * 1000)


def value_of(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


def pause_pattern(seed, busy):
    rng = random.Random(seed)
    while True:
        yield rng.random() < busy


def client_of_id(awid):
    return awid - 1 if 1 <= awid <= km.NUM_CLIENTS else None


class AxiMemory:
    def __init__(self, dut, env, seed):
        self.dut = dut
        self.env = env
        self.clock = dut.clk
        self.data = bytearray(MEM_SIZE)
        bus = AxiBus.from_prefix(dut, "m_axi")
        reset = dut.rst_ni
        self.aw = AxiAWSink(bus.write.aw, self.clock, reset, reset_active_level=False)
        self.w = AxiWSink(bus.write.w, self.clock, reset, reset_active_level=False)
        self.b = AxiBSource(bus.write.b, self.clock, reset, reset_active_level=False)
        self.ar = AxiARSink(bus.read.ar, self.clock, reset, reset_active_level=False)
        self.r = AxiRSource(bus.read.r, self.clock, reset, reset_active_level=False)
        for log in (self.aw, self.w, self.b, self.ar, self.r):
            log.log.setLevel(logging.WARNING)

        # backpressure on every channel
        for index, channel in enumerate((self.aw, self.w, self.b, self.ar, self.r)):
            channel.set_pause_generator(pause_pattern(seed * 16 + index, 0.3))

        # one queued beat at a time, so responses that fall due later can
        # still be interleaved with a burst that is being sent
        self.b.queue_occupancy_limit = 1
        self.r.queue_occupancy_limit = 1
        self.interleave = True
        self.choice = random.Random(seed * 16 + 7)

        self.b_queue = deque()
        self.r_queue = deque()
        self.b_event = Event()
        self.r_event = Event()
        self.write_errors = {}
        self.read_errors = {}
        self.read_rules = []
        self.write_rules = []
        self.read_delays = []
        self.b_jitter = 0
        self.b_latency = LATENCY
        self.b_due = {}
        self.b_holds = {}

        # responses in the cycle after the handshake that completes a write
        self.respond_next_cycle = False
        self.tasks = []
        self.start()

    def start(self):
        self.tasks = [
            cocotb.start_soon(self._write_loop()),
            cocotb.start_soon(self._b_loop()),
            cocotb.start_soon(self._read_loop()),
            cocotb.start_soon(self._r_loop()),
        ]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.clear()
        self.b_queue.clear()
        self.r_queue.clear()
        self.b_due = {}

    def fail_reads(self, start, end, response=2, whole_burst=True, count=1, skip=0):
        """Answer the next count read bursts that overlap [start, end) with an error.

        Without whole_burst only the beats inside the range fail. The first
        skip overlapping bursts are answered normally. The start address of
        every failed burst is kept in hits.
        """
        rule = {"start": start, "end": end, "response": response, "whole": whole_burst,
                "count": count, "skip": skip, "hits": []}
        self.read_rules.append(rule)
        return rule

    def fail_writes(self, start, end, response=2, awid=None, count=None):
        rule = {"start": start, "end": end, "response": response, "awid": awid,
                "count": count, "hits": []}
        self.write_rules.append(rule)
        return rule

    def delay_reads(self, start, end, cycles):
        self.read_delays.append((start, end, cycles))

    def hold_responses(self, awid, until):
        """Hold every write response of awid until cycle until, which AXI allows for as long as it likes."""
        self.b_holds[awid] = until

    def clear_rules(self):
        self.read_rules = []
        self.write_rules = []
        self.read_delays = []
        self.b_jitter = 0
        self.b_latency = LATENCY
        self.b_holds = {}
        self.respond_next_cycle = False

    def _write_response(self, awid, address):
        response = self.write_errors.get(address, 0)
        for rule in self.write_rules:
            if rule["count"] == 0 or not rule["start"] <= address < rule["end"]:
                continue
            if rule["awid"] is not None and rule["awid"] != awid:
                continue
            if rule["count"] is not None:
                rule["count"] -= 1
            rule["hits"].append(address)
            response = rule["response"]
        return response

    def _read_responses(self, address, beats):
        responses = [self.read_errors.get(address, 0)] * beats
        end = address + BEAT * beats
        for rule in self.read_rules:
            if rule["count"] == 0 or not (address < rule["end"] and rule["start"] < end):
                continue
            if rule["skip"]:
                rule["skip"] -= 1
                continue
            if rule["count"] is not None:
                rule["count"] -= 1
            rule["hits"].append(address)
            for beat in range(beats):
                beat_address = address + BEAT * beat
                if rule["whole"] or (beat_address < rule["end"] and rule["start"] < beat_address + BEAT):
                    responses[beat] = rule["response"]
        return responses

    def contains(self, address, length=1):
        return MEM_BASE <= address and address + length <= MEM_BASE + MEM_SIZE

    def read(self, address, length):
        offset = address - MEM_BASE
        return bytes(self.data[offset : offset + length])

    def write(self, address, data):
        offset = address - MEM_BASE
        self.data[offset : offset + len(data)] = data

    async def _write_loop(self):
        while True:
            aw = await self.aw.recv()
            address = int(aw.awaddr)
            awid = int(aw.awid)
            for beat in range(int(aw.awlen) + 1):
                w = await self.w.recv()
                strobe = int(w.wstrb)
                data = int(w.wdata).to_bytes(BEAT, "little")
                last = int(w.wlast)
                if last != (beat == int(aw.awlen)):
                    self.env.error(f"write 0x{address:08x}: wlast {last} on beat {beat}")
                beat_address = (address & ~(BEAT - 1)) + BEAT * beat
                self.env.on_write_data(awid, beat_address, strobe, data)
                if not self.contains(beat_address, BEAT):
                    continue
                offset = beat_address - MEM_BASE
                for byte in range(BEAT):
                    if strobe >> byte & 1:
                        self.data[offset + byte] = data[byte]
            response = self._write_response(awid, address)
            due = max(cycle_now() + self.b_latency, self.b_holds.get(awid, 0))
            if self.b_jitter:
                # responses of one id keep their order, so the jitter only
                # reorders responses across ids
                due = max(due + self.choice.randrange(self.b_jitter + 1), self.b_due.get(awid, 0))
                self.b_due[awid] = due
            self.b_queue.append((due, awid, response))
            self.b_event.set()

    async def _next_due(self, queue, event, active):
        while True:
            while queue:
                active.append(list(queue.popleft()))
            now = cycle_now()
            due = [entry for entry in active if entry[0] <= now]
            if due:
                return due
            if active:
                # wake early for a new entry, which can fall due first when
                # delays or jitter are in use
                event.clear()
                await First(ClockCycles(self.clock, min(entry[0] for entry in active) - now), event.wait())
            else:
                event.clear()
                await event.wait()

    def _pick(self, due, key):
        """Oldest due entry of a random ID, so each ID stays in order."""
        heads = {}
        for entry in due:
            heads.setdefault(key(entry), entry)
        if not self.interleave:
            return due[0]
        return heads[self.choice.choice(sorted(heads))]

    async def _b_loop(self):
        active = []
        while True:
            due = await self._next_due(self.b_queue, self.b_event, active)
            entry = self._pick(due, lambda e: e[1])
            active.remove(entry)
            _, awid, response = entry
            if self.respond_next_cycle:
                await self._present_response(awid, response)
            else:
                await self.b.send(AxiBTransaction(bid=awid, bresp=response))

    async def _present_response(self, awid, response):
        """B driven from the edge at which the response fell due, a cycle before the channel source would."""

        # a response the source still holds goes first
        if not self.b.idle():
            await self.b.wait()
        bus = self.b.bus
        bus.bid.value = awid
        bus.bresp.value = response
        bus.bvalid.value = 1
        while True:
            await RisingEdge(self.clock)
            if value_of(self.dut.rst_ni) != 1 or value_of(bus.bready) == 1:
                break
        bus.bvalid.value = 0

    async def _read_loop(self):
        while True:
            ar = await self.ar.recv()
            address = int(ar.araddr)
            due = cycle_now() + LATENCY
            for start, end, cycles in self.read_delays:
                if start <= address < end:
                    due += cycles
            responses = self._read_responses(address, int(ar.arlen) + 1)
            self.r_queue.append((due, ar, 0, responses))
            self.r_event.set()

    async def _r_loop(self):
        active = []
        while True:
            due = await self._next_due(self.r_queue, self.r_event, active)
            entry = self._pick(due, lambda e: int(e[1].arid))
            _, ar, beat, responses = entry
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            beat_address = (address & ~(BEAT - 1)) + BEAT * beat
            if self.contains(beat_address, BEAT):
                data = int.from_bytes(self.read(beat_address, BEAT), "little")
            else:
                data = 0
            entry[2] += 1
            if entry[2] == beats:
                active.remove(entry)
            await self.r.send(
                AxiRTransaction(
                    rid=int(ar.arid),
                    rdata=data,
                    rresp=responses[beat],
                    rlast=int(beat == beats - 1),
                )
            )


class BusMonitor:
    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.reset()
        cocotb.start_soon(self._run())

    def reset(self):
        self.reads = {}
        self.writes = deque()
        self.write_count = 0
        self.aw_count = 0
        self.w_count = 0
        self.w_last_cycles = {}
        self.held_aw = None
        self.held_ar = None
        self.open_burst = None
        self.record_responses = {}
        self.record_writes = {}
        self.trace = None

    def note(self, *event):
        if self.trace is not None:
            self.trace.append((cycle_now(), *event))

    def _address_checks(self, kind, address, length, size, burst, lock, cache, prot, qos):
        name = f"{kind} 0x{address:08x}"
        if size != 5:
            self.env.error(f"{name}: size {size}")
        if burst != 1:
            self.env.error(f"{name}: burst {burst}")
        if lock or cache or prot or qos:
            self.env.error(f"{name}: lock {lock} cache {cache} prot {prot} qos {qos}")
        if address % BEAT:
            self.env.error(f"{name}: not aligned to 32 bytes")
        if not self.env.in_windows(address, address + BEAT * (length + 1)):
            self.env.error(f"{name} len {length}: outside every window")

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if cycle_now() < 2:
                continue
            if value_of(dut.rst_ni) != 1:
                for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid",
                             "m_axi_bready", "m_axi_rready", "s_apb_pready"):
                    if value_of(getattr(dut, name)) != 0:
                        self.env.error(f"{name} not low in reset")
                if value_of(dut.irq) != 0:
                    self.env.error("irq not low in reset")
                continue
            self._sample_aw()
            self._sample_ar()
            self._sample_r()
            self._sample_w()
            self._sample_b()

    def _sample_aw(self):
        dut = self.dut
        valid = value_of(dut.m_axi_awvalid)
        if valid is None:
            self.env.error("awvalid unknown")
            return
        if not valid:
            if self.held_aw is not None:
                self.env.error(f"awvalid dropped before awready on {self.held_aw}")
            self.held_aw = None
            return
        payload = tuple(
            value_of(getattr(dut, f"m_axi_aw{field}"))
            for field in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")
        )
        if self.held_aw is not None and payload != self.held_aw:
            self.env.error(f"aw payload changed while waiting: {self.held_aw} -> {payload}")
        if not value_of(dut.m_axi_awready):
            self.held_aw = payload
            return
        self.held_aw = None
        awid, address, length, size, burst, lock, cache, prot, qos = payload
        self._address_checks("write", address, length, size, burst, lock, cache, prot, qos)
        if length != 0:
            self.env.error(f"write 0x{address:08x}: awlen {length}")
        self.write_count += 1
        if self.write_count > MAX_WRITES:
            self.env.error(f"{self.write_count} writes outstanding")
        self.writes.append((awid, address, self.aw_count, cycle_now()))
        self.aw_count += 1
        self.note("aw", awid, address)
        if client_of_id(awid) is not None:
            self.record_writes[address] = self.record_writes.get(address, 0) + 1
        if self.write_count >= 32:
            self.env.cover("writes_outstanding_32")
        self.env.on_write_address(awid, address)

    def _sample_ar(self):
        dut = self.dut
        valid = value_of(dut.m_axi_arvalid)
        if valid is None:
            self.env.error("arvalid unknown")
            return
        if not valid:
            if self.held_ar is not None:
                self.env.error(f"arvalid dropped before arready on {self.held_ar}")
            self.held_ar = None
            return
        payload = tuple(
            value_of(getattr(dut, f"m_axi_ar{field}"))
            for field in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")
        )
        if self.held_ar is not None and payload != self.held_ar:
            self.env.error(f"ar payload changed while waiting: {self.held_ar} -> {payload}")
        if not value_of(dut.m_axi_arready):
            self.held_ar = payload
            return
        self.held_ar = None
        arid, address, length, size, burst, lock, cache, prot, qos = payload
        self._address_checks("read", address, length, size, burst, lock, cache, prot, qos)
        if length > 7:
            self.env.error(f"read 0x{address:08x}: arlen {length}")
        if address // 256 != (address + BEAT * (length + 1) - 1) // 256:
            self.env.error(f"read 0x{address:08x} len {length}: crosses 256 bytes")
        if arid in self.reads:
            self.env.error(f"read 0x{address:08x}: arid {arid} already outstanding")
        self.reads[arid] = address
        self.note("ar", arid, address, length)
        self.env.cover(f"arlen_{length}")
        if len(self.reads) == MAX_READS:
            self.env.cover("reads_outstanding_16")
        if len(self.reads) > MAX_READS:
            self.env.error(f"{len(self.reads)} reads outstanding")
        self.env.on_read_address(arid, address, length)

    def _sample_r(self):
        dut = self.dut
        if value_of(dut.m_axi_rvalid) and value_of(dut.m_axi_rready):
            rid = value_of(dut.m_axi_rid)
            if self.open_burst is not None and rid != self.open_burst:
                self.env.cover("r_interleaved")
            if value_of(dut.m_axi_rlast):
                self.note("r", rid, self.reads.pop(rid, None))
                self.open_burst = None
            else:
                self.open_burst = rid

    def _sample_w(self):
        dut = self.dut
        if value_of(dut.m_axi_wvalid) and value_of(dut.m_axi_wready) and value_of(dut.m_axi_wlast):
            self.w_last_cycles[self.w_count] = cycle_now()
            self.w_count += 1

    def _sample_b(self):
        dut = self.dut
        if not (value_of(dut.m_axi_bvalid) and value_of(dut.m_axi_bready)):
            return
        bid = value_of(dut.m_axi_bid)
        for index, (awid, address, burst, aw_cycle) in enumerate(self.writes):
            if awid == bid:
                del self.writes[index]
                break
        else:
            self.env.error(f"write response on id {bid} with no write outstanding")
            return
        self.write_count -= 1

        # AXI4 wants both the AW and the last W handshake of a burst before its response,
        # and W follows the order of AW, so the nth last beat closes the nth burst
        now = cycle_now()
        w_cycle = self.w_last_cycles.pop(burst, None)
        if aw_cycle >= now:
            self.env.error(f"write 0x{address:08x}: response on id {bid} in the cycle of its AW handshake")
        if w_cycle is None or w_cycle >= now:
            self.env.error(f"write 0x{address:08x}: response on id {bid} before the W handshake of its last beat")
        self.note("b", bid, address, value_of(dut.m_axi_bresp))
        if client_of_id(bid) is not None:
            self.record_responses[address] = self.record_responses.get(address, 0) + 1

    def outstanding_writes(self, start, end):
        return [address for awid, address, _, _ in self.writes if awid == 0 and start <= address < end]


class RegisterPort:
    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.host = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk)
        self.host.log.setLevel(logging.WARNING)
        # the host raises inside its own task on an unexpected pslverr, so the
        # completion is captured here instead and compared with the model
        self.host.pslverr_present = False
        self.completions = Queue()
        self.lock = Lock()
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.s_apb_psel) and value_of(dut.s_apb_penable) and value_of(dut.s_apb_pready):
                self.completions.put_nowait(
                    (value_of(dut.s_apb_pslverr), value_of(dut.s_apb_prdata))
                )

    def start_write(self, address, data, strobe=0xF, privileged=False):
        self.host.write_nowait(address, data, strb=strobe, prot=int(privileged))

    async def finish(self):
        return await self.completions.get()

    async def write(self, address, data, strobe=0xF, privileged=False, expect_error=None):
        async with self.lock:
            self.host.write_nowait(address, data, strb=strobe, prot=int(privileged))
            error, _ = await self.completions.get()
            await self.host.wait()
        if expect_error is not None and bool(error) != expect_error:
            self.env.error(
                f"apb write 0x{address:03x} = 0x{data:08x} strobe {strobe:x} "
                f"priv {int(privileged)}: pslverr {error}, expected {int(expect_error)}"
            )
        return bool(error)

    async def read(self, address, privileged=False):
        async with self.lock:
            self.host.read_nowait(address, prot=int(privileged))
            error, data = await self.completions.get()
            await self.host.wait()
            self.host.queue_rx.clear()
        return data, bool(error)


class Env:
    def __init__(self, dut, seed=1, inst_id=0x5A):
        self.dut = dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.errors = []
        self.log = logging.getLogger("cocotb.kc_env")
        self.model = km.RegisterModel(inst_id, DOT_UNITS)
        self.dot_units = DOT_UNITS
        self.inst_id = inst_id
        self.coverage = {}
        self.windows = {}
        self.forbidden = []
        self.record_ranges = {}
        self.record_next = {}
        self.job_ranges = {}
        self.read_ranges = None
        self.write_ranges = None
        self.expected = None

        dut.inst_id.value = inst_id
        dut.rst_ni.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_arready.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

        self.memory = AxiMemory(dut, self, seed)
        fill = np.random.default_rng(seed + 1000).integers(0, 256, MEM_SIZE, dtype=np.uint8)
        self.memory.data[:] = fill.tobytes()
        self.expected = bytearray(self.memory.data)
        self.baseline = bytearray(self.memory.data)
        self.monitor = BusMonitor(dut, self)
        self.regs = RegisterPort(dut, self)

    # error collection

    def error(self, message):
        if len(self.errors) < 200:
            self.log.error(message)
        self.errors.append(message)

    def cover(self, name):
        self.coverage[name] = self.coverage.get(name, 0) + 1

    def report_coverage(self):
        names = sorted(self.coverage)
        self.log.info("cover points hit: " + ", ".join(f"{n}={self.coverage[n]}" for n in names))

    def check(self, condition, message):
        if not condition:
            self.error(message)

    def finish(self):
        self.report_coverage()
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    # reset

    async def reset(self, cycles=8):
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_ni.value = 1
        await ClockCycles(self.dut.clk, 4)
        self.model.reset()
        self.windows = {}

    async def reset_in_traffic(self, first_access):
        await FallingEdge(self.dut.clk)
        self.dut.rst_ni.value = 0
        self.memory.stop()
        self.monitor.reset()
        await ClockCycles(self.dut.clk, 6)
        self.memory.start()
        self.model.reset()
        self.windows = {}
        self.record_ranges = {}
        self.record_next = {}
        await FallingEdge(self.dut.clk)
        first_access()
        await RisingEdge(self.dut.clk)
        self.dut.rst_ni.value = 1

    # memory

    def write_memory(self, address, data):
        self.memory.write(address, data)
        offset = address - MEM_BASE
        self.expected[offset : offset + len(data)] = data
        self.baseline[offset : offset + len(data)] = data

    def untouched(self, start, end):
        """True when [start, end) still holds what the testbench last wrote there."""
        return self.memory.data[start - MEM_BASE : end - MEM_BASE] == self.baseline[start - MEM_BASE : end - MEM_BASE]

    def restrict_traffic(self):
        """From now on reads must fall in a ring or a posted A range, data writes in a posted L range."""
        self.read_ranges = [tuple(r) for r in self.record_ranges.values()]
        self.write_ranges = []

    def expect_bytes(self, writes):
        for address, value in writes.items():
            self.expected[address - MEM_BASE] = value

    def check_memory(self, label):
        actual = self.memory.data
        if actual == self.expected:
            return
        difference = np.nonzero(
            np.frombuffer(bytes(actual), dtype=np.uint8)
            != np.frombuffer(bytes(self.expected), dtype=np.uint8)
        )[0]
        shown = ", ".join(
            f"0x{MEM_BASE + int(o):08x}: 0x{actual[o]:02x} expected 0x{self.expected[o]:02x}"
            for o in difference[:8]
        )
        self.error(f"{label}: {len(difference)} bytes differ from expected, {shown}")

    def accept_memory(self):
        self.expected = bytearray(self.memory.data)
        self.baseline = bytearray(self.memory.data)

    # window bookkeeping

    def in_windows(self, start, end):
        return any(km.inside(start, end, b, l) for b, l in self.windows.values())

    def forbid(self, start, end, label):
        self.forbidden.append((start, end, label))

    def on_read_address(self, arid, address, length):
        end = address + BEAT * (length + 1)
        for client, (ring_start, ring_end) in self.record_ranges.items():
            if ring_start <= address < ring_end and end > ring_end:
                self.error(f"descriptor read 0x{address:08x} len {length} runs past the end of ring {client}")
        for start, stop, label in self.forbidden:
            if address < stop and start < end:
                self.error(f"read 0x{address:08x} len {length} touches {label}")
        if self.read_ranges is not None and not any(
            start <= address and end <= stop for start, stop in self.read_ranges
        ):
            self.error(f"read 0x{address:08x} len {length} outside every ring and posted A range")

    def on_write_address(self, awid, address):
        for start, stop, label in self.forbidden:
            if start <= address < stop:
                self.error(f"write 0x{address:08x} touches {label}")
        client = client_of_id(awid)
        if client is not None:
            ring = self.record_ranges.get(client)
            if ring is None or not ring[0] <= address < ring[1]:
                self.error(f"record write 0x{address:08x} on id {awid} outside its ring")
                return
            expected = ring[0] + BEAT * self.record_next.get(client, 0)
            if address != expected:
                self.error(f"record write 0x{address:08x} out of ring order, expected 0x{expected:08x}")
            self.record_next[client] = (address - ring[0] + BEAT) % (ring[1] - ring[0]) // BEAT
            for job in self.job_ranges.get(address, ()):
                pending = self.monitor.outstanding_writes(*job)
                if pending:
                    self.error(
                        f"record 0x{address:08x} issued with data writes "
                        f"{[hex(a) for a in pending]} still outstanding"
                    )
                start, stop = job[0] - MEM_BASE, job[1] - MEM_BASE
                if self.memory.data[start:stop] != self.expected[start:stop]:
                    self.error(f"record 0x{address:08x} issued before its data was complete")
        elif awid != 0:
            self.error(f"write 0x{address:08x} on id {awid}")
        elif self.write_ranges is not None and not any(
            start <= address < stop for start, stop in self.write_ranges
        ):
            self.error(f"data write 0x{address:08x} outside every posted L range")

    def on_write_data(self, awid, address, strobe, data):
        if client_of_id(awid) is not None and strobe != (1 << BEAT) - 1:
            self.error(f"record write 0x{address:08x} with strobe 0x{strobe:08x}")

    # registers

    async def read_reg(self, address, privileged=False, check=True, label=""):
        data, error = await self.regs.read(address, privileged)
        if check:
            expected, expected_error = self.model.read(address, privileged)
            if data != expected or error != expected_error:
                self.error(
                    f"{label}apb read 0x{address:03x}: 0x{data:08x} pslverr {int(error)}, "
                    f"expected 0x{expected:08x} pslverr {int(expected_error)}"
                )
        return data

    async def write_reg(self, address, data, strobe=0xF, privileged=False):
        expected_error = self.model.write(address, data, strobe, privileged)
        return await self.regs.write(address, data, strobe, privileged, expected_error)

    async def client_write(self, client, offset, data, privileged=False):
        return await self.write_reg(km.client_address(client, offset), data, privileged=privileged)

    async def client_read(self, client, offset, check=True):
        return await self.read_reg(km.client_address(client, offset), check=check)

    def check_irq(self, label=""):
        seen = value_of(self.dut.irq)
        expected = self.model.irq_lines()
        self.check(seen == expected, f"{label}irq_o {seen}, expected {expected}")

    async def check_dot_units(self):
        """CONFIG must report the count that the run was set for."""
        config = await self.read_reg(km.REG_CONFIG, label="dot units: ")
        self.dot_units = (config & km.CONFIG_DOT_MASK) >> km.CONFIG_DOT_SHIFT
        self.check(self.dot_units == DOT_UNITS,
                   f"CONFIG reports {self.dot_units} dot units, the run is set for {DOT_UNITS}")

    async def wait_drained(self, client, budget=None):
        budget = budget or stretched(4000)
        start = cycle_now()
        while True:
            status = await self.client_read(client, km.STATUS, check=False)
            if status & 2:
                return True
            if cycle_now() - start > budget:
                self.error(f"client {client} not drained after {budget} cycles, status 0x{status:x}")
                return False
            await ClockCycles(self.dut.clk, 10)


class JobSlot:
    def __init__(self, index):
        self.a_addr = MEM_BASE + RING_AREA + JOB_STRIDE * index
        self.l_addr = self.a_addr + L_OFFSET


class Client:
    def __init__(self, env, index, ring_base, ring_size, win_base=MEM_BASE,
                 win_limit=MEM_BASE + MEM_SIZE, epsilon=0):
        self.env = env
        self.index = index
        self.ring = km.Ring(ring_base, ring_size)
        self.win_base = win_base
        self.win_limit = win_limit
        self.epsilon = epsilon
        self.head = 0
        self.tail = 0
        self.pending = deque()
        self.results = []
        self.retired = []
        self.poll_cycles = 20

    async def configure(self, irq_enable=0):
        env = self.env
        c = self.index
        env.write_memory(self.ring.base, bytes(km.RING_ENTRY_BYTES * self.ring.size))
        await env.client_write(c, km.WIN_BASE, self.win_base, privileged=True)
        await env.client_write(c, km.WIN_LIMIT, self.win_limit, privileged=True)
        await env.client_write(c, km.RING_BASE, self.ring.base)
        await env.client_write(c, km.RING_SIZE, self.ring.size)
        await env.client_write(c, km.EPSILON, self.epsilon)
        await env.client_write(c, km.IRQ_ENABLE, irq_enable)
        env.windows[c] = (self.win_base, self.win_limit)
        env.record_ranges[c] = (self.ring.base, self.ring.base + 32 * self.ring.size)
        env.record_next[c] = 0
        await self.enable()
        self.head = 0
        self.tail = 0

    async def disable(self):
        env = self.env
        await env.client_write(self.index, km.CTRL, 0)
        if await env.wait_drained(self.index):
            env.model.became_drained(self.index)

    async def enable(self):
        refused = await self.env.client_write(self.index, km.CTRL, 1)
        self.env.check(not refused, f"client {self.index}: enable refused")

    async def resize(self, size):
        """Write RING_SIZE on a drained client, which restarts the ring."""
        env = self.env
        self.ring = km.Ring(self.ring.base, size)
        env.write_memory(self.ring.base, bytes(km.RING_ENTRY_BYTES * size))
        await env.client_write(self.index, km.RING_SIZE, size)
        env.record_ranges[self.index] = (self.ring.base, self.ring.base + 32 * size)
        env.record_next[self.index] = 0
        self.head = 0
        self.tail = 0

    async def sync_head(self):
        head = await self.env.client_read(self.index, km.HEAD, check=False)
        advanced = (head - self.head) % self.ring.size
        if advanced > len(self.pending):
            self.env.error(f"client {self.index}: HEAD {head} past the tail, head was {self.head}")
            return head
        for _ in range(advanced):
            self._retire(*self.pending.popleft())
        if advanced:
            self.env.model.record_returned(self.index, advanced)
        self.head = head
        return head

    def free_entries(self):
        return self.ring.size - 1 - len(self.pending)

    def post(self, desc, read_error=False, write_error=False):
        env = self.env
        index, phase = self.ring.take()
        address = self.ring.entry_address(index)
        env.write_memory(address, desc.to_bytes())
        parsed = km.Descriptor.from_bytes(env.memory.read(address, km.RING_ENTRY_BYTES))
        job = km.run_job(parsed, env.memory.read, self.win_base, self.win_limit,
                         self.epsilon, read_error, write_error)
        record = km.record_bytes(job.record(phase))
        env.expect_bytes(job.writes)
        if job.status in (km.BAD_DESC, km.WINDOW_ERR):
            n = desc.order if 1 <= desc.order <= 16 else 16
            env.forbid(desc.l_addr, desc.l_addr + km.l_bytes(n), f"L of bad entry {index}")
            if env.memory.contains(desc.a_addr):
                env.forbid(desc.a_addr, desc.a_addr + km.a_bytes(n), f"A of bad entry {index}")
            if desc.opcode == 1 and env.memory.contains(desc.b_addr):
                env.forbid(desc.b_addr, desc.b_addr + 32 * min(desc.nrhs, 4), f"B of bad entry {index}")
        else:
            env.job_ranges[address] = [(desc.l_addr, desc.l_addr + km.l_bytes(desc.order))]
            if desc.opcode == 1:
                env.job_ranges[address].append((desc.b_addr, desc.b_addr + km.b_bytes(desc)))
            if env.read_ranges is not None:
                env.read_ranges.append((desc.a_addr, desc.a_addr + km.round_up(km.a_bytes(desc.order), BEAT)))
                if desc.opcode == 1:
                    env.read_ranges.append((desc.b_addr, desc.b_addr + km.b_bytes(desc)))
            if env.write_ranges is not None:
                env.write_ranges.append((desc.l_addr, desc.l_addr + km.l_bytes(desc.order)))
                if desc.opcode == 1:
                    env.write_ranges.append((desc.b_addr, desc.b_addr + km.b_bytes(desc)))
        self.pending.append((index, address, record, job))
        self.tail = self.ring.fetch
        return job

    async def ring_doorbell(self):
        await self.env.client_write(self.index, km.TAIL, self.tail)

    async def collect(self, budget, keep=0):
        env = self.env
        start = cycle_now()
        while len(self.pending) > keep:
            before = len(self.pending)
            head = await self.sync_head()
            if len(self.pending) < before:
                start = cycle_now()
            elif cycle_now() - start > budget:
                env.error(
                    f"client {self.index}: HEAD stuck at {head} for {budget} cycles, "
                    f"{len(self.pending)} records missing, next entry {self.pending[0][0]}"
                )
                return False
            if len(self.pending) > keep:
                await ClockCycles(env.dut.clk, self.poll_cycles)
        return True

    def _retire(self, index, address, record, job):
        env = self.env
        seen = env.memory.read(address, km.RING_ENTRY_BYTES)
        env.expected[address - MEM_BASE : address - MEM_BASE + 32] = record
        responses = env.monitor.record_responses.get(address, 0)
        if responses < 1:
            env.error(f"client {self.index}: HEAD passed entry {index} before its record response")
        else:
            env.monitor.record_responses[address] = responses - 1
        self.results.append((job, seen))
        self.retired.append(address)
        self.check_retired(index, address, record, job, seen)

    def check_retired(self, index, address, record, job, seen):
        env = self.env
        decoded = km.decode_record(seen)
        env.cover(f"status_{km.STATUS_NAMES.get(decoded['status'], decoded['status'])}")
        env.cover(f"phase_{decoded['phase']}")
        if job.result is not None:
            env.cover(f"order_{job.desc.order}")
            if job.result.sat:
                env.cover("sat")
            if job.status == km.NOT_PD:
                env.cover(f"fail_col_{job.result.fail_col}")
            if any(r == 2**18 - 1 for r in job.result.rcp[: job.result.recips_written]):
                env.cover("rcp_limit")
        if seen != record:
            got = km.decode_record(seen)
            want = km.decode_record(record)
            env.error(
                f"client {self.index} entry {index} tag 0x{job.desc.user_tag:04x} order "
                f"{job.desc.order}: record {describe(got)}, expected {describe(want)}"
            )
        if job.result is not None and job.writes:
            check_job_memory(env, job, f"entry {index} ")


def describe(record):
    words = " ".join(f"{w:08x}" for w in record["raw"][:2])
    return (
        f"[{km.STATUS_NAMES.get(record['status'], record['status'])} phase {record['phase']} "
        f"sat {record['sat']} col {record['fail_col']} lfrac {record['lfrac']} "
        f"tag 0x{record['user_tag']:04x} words {words}]"
    )


def check_job_memory(env, job, label):
    desc = job.desc
    n = desc.order
    r = job.result
    for i in range(r.rows_written):
        for k in range(i + 1):
            address = desc.l_addr + i * (i + 1) + 2 * k
            seen = int.from_bytes(env.memory.read(address, 2), "little", signed=True)
            if seen != r.l_out[i][k]:
                env.error(f"{label}order {n}: L[{i}][{k}] = {seen}, expected {r.l_out[i][k]}")
                return
    for j in range(r.recips_written):
        address = desc.l_addr + km.recip_offset(n) + 4 * j
        seen = int.from_bytes(env.memory.read(address, 4), "little")
        if seen != r.recip_word(j):
            env.error(
                f"{label}order {n}: reciprocal {j} = 0x{seen:08x}, expected 0x{r.recip_word(j):08x}"
            )
            return
    for k, x in enumerate(r.solutions):
        seen = km.unpack_b(env.memory.read(desc.b_addr + 32 * k, 2 * n), n)
        if seen != list(x):
            env.error(f"{label}order {n}: solution {k} = {seen}, expected {list(x)}")
            return


async def run_batch(env, client, descs, stall_budget=None, chunk_rng=None):
    """Post descriptors as ring space allows and collect every record.

    With chunk_rng, TAIL is written after random groups of one to eight entries.
    """
    stall_budget = stall_budget or stretched(3000)
    queue = deque(descs)
    while queue or client.pending:
        posted = 0
        while queue and client.free_entries() > 0:
            client.post(queue.popleft())
            posted += 1
            if chunk_rng is not None and (not queue or chunk_rng.integers(0, 8) == 0):
                await client.ring_doorbell()
                posted = 0
        if posted:
            await client.ring_doorbell()
        keep = max(len(client.pending) - 4, 0) if queue else 0
        if not await client.collect(stall_budget, keep):
            env.finish()
    return True
